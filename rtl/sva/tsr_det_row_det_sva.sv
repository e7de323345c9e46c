`include "tsr_det_defs.vh"

// Checkers of the row detector, bound into it at the end of the file
module tsr_det_row_det_sva #(
    parameter SLOT_W  = 6,
    parameter LATENCY = 72
) (
    input clk,
    input rst_n,

    input in_valid,
    input in_first,
    input in_last,
    input in_ctx,
    input [`TSR_DET_CTXS*3*`TSR_DET_TGT_TAP_W-1:0] ctx_taps,
    input [`TSR_DET_CTXS*`TSR_DET_WEIGHT_W-1:0] ctx_weight,
    input out_valid,
    input out_first,
    input out_last,
    input [`TSR_DET_LLR_W-1:0] out_llr,

    input busy,
    input [SLOT_W-1:0] slot_ptr_reg,
    input head_found,
    input unit_sel_reg,
    input [1:0] back_free,
    input [1:0] back_wr_en,
    input [2*SLOT_W-1:0] back_wr_slot,
    input hold_valid_reg,
    input [SLOT_W-1:0] hold_slot
);

  localparam SLOTS = 1 << SLOT_W;

  // Row framing at the input
  logic in_row;
  logic [`TSR_DET_COL_W:0] in_cells;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_row   <= 1'b0;
      in_cells <= '0;
    end else if (in_valid) begin
      in_row   <= !in_last;
      in_cells <= in_first ? 1 : in_cells + 1'b1;
    end
  end

  a_row_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_last |=> in_valid && !in_first)
  else $error("row detector input has a gap or a new row inside a row");

  a_row_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_row |-> in_first)
  else $error("row detector cell outside a row without in_first");

  a_row_min_length :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !in_last)
  else $error("row detector row of one cell");

  a_row_max_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first |-> in_cells < `TSR_DET_W_MAX)
  else $error("row detector row longer than 384 cells");

  // Fixed latency and output framing, against the input delayed in the checker
  logic [LATENCY-1:0] valid_pipe;
  logic [LATENCY-1:0] first_pipe;
  logic [LATENCY-1:0] last_pipe;
  logic [LATENCY-1:0] ctx_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
    end
    first_pipe <= {first_pipe[LATENCY-2:0], in_first};
    last_pipe  <= {last_pipe[LATENCY-2:0], in_last};
    ctx_pipe   <= {ctx_pipe[LATENCY-2:0], in_ctx};
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == valid_pipe[LATENCY-1])
  else $error("row detector output off the fixed latency");

  a_out_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_first == first_pipe[LATENCY-1] && out_last == last_pipe[LATENCY-1])
  else $error("row detector out_first or out_last off its cell");

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_first, out_last, out_llr}
  ))
  else $error("row detector output unknown while valid");

  // A context's taps and weight hold from its first cell in to the LLR of its last cell
  localparam CTXS = `TSR_DET_CTXS;
  localparam CTX_W = 3 * `TSR_DET_TGT_TAP_W + `TSR_DET_WEIGHT_W;

  for (genvar c = 0; c < CTXS; c++) begin : g_ctx
    wire [CTX_W-1:0] values = {
      ctx_weight[c*`TSR_DET_WEIGHT_W+:`TSR_DET_WEIGHT_W],
      ctx_taps[c*3*`TSR_DET_TGT_TAP_W+:3*`TSR_DET_TGT_TAP_W]
    };
    wire cell_in = in_valid && (in_ctx == c);
    wire cell_out = valid_pipe[LATENCY-2] && (ctx_pipe[LATENCY-2] == c);
    logic [`TSR_DET_COL_W:0] cells;
    logic held;
    logic [CTX_W-1:0] held_values;

    // $stable failed in Verilator in this loop with a false antecedent, so we keep the values here
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cells <= '0;
        held  <= 1'b0;
      end else begin
        if (cell_in != cell_out) cells <= cell_in ? cells + 1'b1 : cells - 1'b1;
        held <= cell_in || cells != 0;
      end
      held_values <= values;
    end

    a_ctx_stable :
    assert property (@(posedge clk) disable iff (!rst_n) held |-> values == held_values)
    else $error("row detector context %0d changed its taps or weight with cells inside", c);

    a_ctx_known :
    assert property (@(posedge clk) disable iff (!rst_n) cell_in |-> !$isunknown(values))
    else $error("row detector context %0d unknown at a cell", c);
  end

  // Run launches and metric store
  a_launch_free :
  assert property (@(posedge clk) disable iff (!rst_n) head_found |-> back_free[unit_sel_reg])
  else $error("row detector run launched on a busy backward unit");

  a_store_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n)
      &back_wr_en |-> back_wr_slot[0+:SLOT_W] != back_wr_slot[SLOT_W+:SLOT_W])
  else $error("row detector metric slot written by both units at once");

  // Every cell's backward metrics are written once, before the forward side reads them
  logic [SLOTS-1:0] stored;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored <= '0;
    end else begin
      if (hold_valid_reg) stored[hold_slot] <= 1'b0;
      if (back_wr_en[0]) stored[back_wr_slot[0+:SLOT_W]] <= 1'b1;
      if (back_wr_en[1]) stored[back_wr_slot[SLOT_W+:SLOT_W]] <= 1'b1;
    end
  end

  a_store_before_read :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_reg |-> stored[hold_slot])
  else $error("row detector cell read before its backward metrics were written");

  a_store_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_wr_en[0] |-> !stored[back_wr_slot[0+:SLOT_W]])
  else $error("row detector metric slot written again before it was read");

  a_store_no_overwrite_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_wr_en[1] |-> !stored[back_wr_slot[SLOT_W+:SLOT_W]])
  else $error("row detector metric slot written again before it was read");

  // Idle
  a_idle_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |=> $stable(slot_ptr_reg))
  else $error("row detector history moved while idle");

endmodule

bind tsr_det_row_det tsr_det_row_det_sva u_row_det_sva (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_first(in_first),
    .in_last(in_last),
    .in_ctx(in_ctx),
    .ctx_taps(ctx_taps),
    .ctx_weight(ctx_weight),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last(out_last),
    .out_llr(out_llr),
    .busy(busy),
    .slot_ptr_reg(slot_ptr_reg),
    .head_found(head_found),
    .unit_sel_reg(unit_sel_reg),
    .back_free(back_free),
    .back_wr_en(back_wr_en),
    .back_wr_slot(back_wr_slot),
    .hold_valid_reg(hold_valid_reg),
    .hold_slot(hold_slot)
);
