// Bound checkers of a detector stage
`include "tsr_det_defs.vh"

module tsr_det_stage_sva #(
    parameter STAGE = 1
) (
    input clk,
    input rst_n,
    input [2*`TSR_DET_MODE_BITS-1:0] ctx_mode,
    input ready,
    input start,
    input start_ctx,
    input [`TSR_DET_STRIPE_W-1:0] start_stripe,
    input start_last,
    input [`TSR_DET_LLR_SLOT_W-1:0] start_wr_slot,
    input rd_done,
    input wr_done,
    input z_rd_en,
    input [`TSR_DET_COL_ADDR_W-1:0] z_rd_addr,
    input [2:0] prev_rd_en,
    // Stage 1 only checks that no previous-ring read happens, so it leaves these unused
    /* verilator lint_off UNUSEDSIGNAL */
    input [3*`TSR_DET_COL_ADDR_W-1:0] prev_rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input llr_wr_en,
    input [`TSR_DET_LLR_SLOT_W-1:0] llr_wr_slot,
    input [`TSR_DET_COL_ADDR_W-1:0] llr_wr_addr,
    input [`TSR_DET_COL_WORD_W-1:0] llr_wr_data,
    input [`TSR_DET_STRIPE_ROWS-1:0] out_valid,
    input [`TSR_DET_STRIPE_ROWS-1:0] out_first,
    input [`TSR_DET_STRIPE_ROWS-1:0] out_last
);

  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam ROWS = `TSR_DET_STRIPE_ROWS;
  localparam SLOT_W = `TSR_DET_LLR_SLOT_W;
  localparam LLR_W = `TSR_DET_LLR_W;
  localparam DEPTH = 16;

  // Stripes in flight, with what they were started with
  logic [W_W-1:0] w_q[DEPTH];
  logic [ROWS-1:0] rows_q[DEPTH];
  logic first_q[DEPTH];
  logic last_q[DEPTH];
  logic [SLOT_W-1:0] slot_q[DEPTH];
  logic ctx_q[DEPTH];
  int ctx_stripes[2];
  logic [1:0] mode_held;
  logic [2*MODE_BITS-1:0] held_mode;
  int started;
  int read;
  int written;
  int reads;
  int writes;

  wire [W_W-1:0] start_w = ctx_mode[start_ctx*MODE_BITS+`TSR_DET_MODE_W_LSB+:W_W];
  wire [H_W-1:0] start_h = ctx_mode[start_ctx*MODE_BITS+`TSR_DET_MODE_H_LSB+:H_W];
  logic [ROWS-1:0] start_rows;

  always_comb begin
    for (int i = 0; i < ROWS; i++) begin
      start_rows[i] = (4 * start_stripe + i < start_h);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 0;
      read <= 0;
      written <= 0;
      reads <= 0;
      writes <= 0;
      ctx_stripes <= '{0, 0};
      mode_held <= 2'b00;
    end else begin
      for (int c = 0; c < 2; c++) begin
        ctx_stripes[c] <= ctx_stripes[c] + int'(start && start_ctx == c) -
            int'(wr_done && ctx_q[written%DEPTH] == c);
        mode_held[c] <= (start && start_ctx == c) || ctx_stripes[c] != 0;
      end
      if (start) begin
        w_q[started%DEPTH] <= start_w;
        rows_q[started%DEPTH] <= start_rows;
        first_q[started%DEPTH] <= (start_stripe == 0);
        last_q[started%DEPTH] <= start_last;
        slot_q[started%DEPTH] <= start_wr_slot;
        ctx_q[started%DEPTH] <= start_ctx;
        started <= started + 1;
      end
      if (rd_done) begin
        read  <= read + 1;
        reads <= 0;
      end else if (z_rd_en) begin
        reads <= reads + 1;
      end
      if (wr_done) begin
        written <= written + 1;
        writes  <= 0;
      end else if (llr_wr_en) begin
        writes <= writes + 1;
      end
    end
  end

  wire [W_W-1:0] rd_w = w_q[read%DEPTH];
  /* verilator lint_off UNUSEDSIGNAL */
  wire rd_first = first_q[read%DEPTH];
  wire rd_last = last_q[read%DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [W_W-1:0] wr_w = w_q[written%DEPTH];
  wire [ROWS-1:0] wr_rows = rows_q[written%DEPTH];
  wire [SLOT_W-1:0] wr_slot = slot_q[written%DEPTH];

  // Bytes of rows past the page's last row
  function automatic logic outside_rows_zero(input logic [ROWS*LLR_W-1:0] data,
                                             input logic [ROWS-1:0] rows);
    outside_rows_zero = 1'b1;
    for (int i = 0; i < ROWS; i++) begin
      if (!rows[i] && data[i*LLR_W+:LLR_W] != 0) outside_rows_zero = 1'b0;
    end
  endfunction

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ready)
  else $error("start while not ready");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) started - written <= DEPTH - 1)
  else $error("more stripes in flight than the checker tracks");

  // Reads
  a_z_read_in_stripe :
  assert property (@(posedge clk) disable iff (!rst_n) z_rd_en |-> read < started)
  else $error("z read outside a started stripe");

  a_z_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) z_rd_en |-> int'(z_rd_addr) == reads &&
      z_rd_addr < rd_w)
  else $error("z reads not in column order or past W - 1");

  a_rd_done_last_column :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> read < started && z_rd_en &&
      z_rd_addr == rd_w - 1)
  else $error("rd_done not with the read of column W - 1");

  generate
    if (STAGE == 1) begin : g_first
      a_no_prev_read :
      assert property (@(posedge clk) disable iff (!rst_n) prev_rd_en == 3'b000)
      else $error("stage 1 read a previous LLR ring");
    end else begin : g_later
      a_prev_with_z :
      assert property (@(posedge clk) disable iff (!rst_n) (|prev_rd_en) |-> z_rd_en &&
          prev_rd_en[1])
      else $error("previous LLR read without the z read of its column");

      a_prev_column :
      assert property (@(posedge clk) disable iff (!rst_n) z_rd_en |-> prev_rd_en[1] && (
          prev_rd_addr == {3{z_rd_addr}}))
      else $error("previous LLR reads not of the z column");

      a_prev_up_inside :
      assert property (@(posedge clk) disable iff (!rst_n) z_rd_en |-> prev_rd_en[0] == !rd_first)
      else $error("stripe k - 1 read at k = 0 or not read inside the page");

      a_prev_down_inside :
      assert property (@(posedge clk) disable iff (!rst_n) z_rd_en |-> prev_rd_en[2] == !rd_last)
      else $error("stripe k + 1 read past the last stripe or not read inside the page");
    end
  endgenerate

  // Writes
  a_write_in_stripe :
  assert property (@(posedge clk) disable iff (!rst_n) llr_wr_en |-> written < started)
  else $error("LLR write outside a started stripe");

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) llr_wr_en |-> int'(llr_wr_addr) == writes &&
      llr_wr_addr < wr_w && llr_wr_slot == wr_slot)
  else $error("LLR writes not in column order, past W - 1 or to another slot");

  a_write_outside_rows :
  assert property (@(posedge clk) disable iff (!rst_n) llr_wr_en |-> outside_rows_zero(
      llr_wr_data, wr_rows
  ))
  else $error("nonzero LLR of a row past the page's last row");

  a_wr_done_last_column :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> written < read && llr_wr_en &&
      llr_wr_addr == wr_w - 1)
  else $error("wr_done before rd_done or not with the write of column W - 1");

  // The row detectors read a context's taps and weight until the stripe's last LLR column. The
  // mode of the cycle before is kept here, because Verilator failed $stable in a loop like this.
  always_ff @(posedge clk) held_mode <= ctx_mode;

  for (genvar c = 0; c < 2; c++) begin : g_ctx
    a_mode_stable :
    assert property (@(posedge clk) disable iff (!rst_n) mode_held[c] |->
        ctx_mode[c*MODE_BITS+:MODE_BITS] == held_mode[c*MODE_BITS+:MODE_BITS])
    else $error("context %0d mode changed while a stripe of its page was in the stage", c);
  end

  // The four row detectors run in step
  a_detectors_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid == {ROWS{out_valid[0]}}) && (
      !out_valid[0] || (out_first == {ROWS{out_first[0]}} && out_last == {ROWS{out_last[0]}})))
  else $error("row detectors out of step");

endmodule

bind tsr_det_stage tsr_det_stage_sva #(
    .STAGE(STAGE)
) u_stage_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_mode(ctx_mode),
    .ready(ready),
    .start(start),
    .start_ctx(start_ctx),
    .start_stripe(start_stripe),
    .start_last(start_last),
    .start_wr_slot(start_wr_slot),
    .rd_done(rd_done),
    .wr_done(wr_done),
    .z_rd_en(z_rd_en),
    .z_rd_addr(z_rd_addr),
    .prev_rd_en(prev_rd_en),
    .prev_rd_addr(prev_rd_addr),
    .llr_wr_en(llr_wr_en),
    .llr_wr_slot(llr_wr_slot),
    .llr_wr_addr(llr_wr_addr),
    .llr_wr_data(llr_wr_data),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last(out_last)
);
