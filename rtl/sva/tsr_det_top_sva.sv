`include "tsr_det_defs.vh"

// Checkers of the top: every ring access against the sequencer's slot states
module tsr_det_top_sva (
    input clk,
    input rst_n,

    input [1:0] raw_wr_en,
    input [2*`TSR_DET_RAW_BANK_W-1:0] raw_wr_bank,
    input [1:0] raw_wr_slot,
    input [2*`TSR_DET_STRIPE_ROWS-1:0] raw_rd_en,
    input [2*`TSR_DET_STRIPE_ROWS*`TSR_DET_RAW_BANK_W-1:0] raw_rd_bank,
    input z_wr_en,
    input [`TSR_DET_Z_SLOT_W-1:0] z_wr_slot,
    input [`TSR_DET_STAGES-1:0] z_rd_en,
    input [`TSR_DET_STAGES*`TSR_DET_Z_SLOT_W-1:0] z_rd_slot,
    input [`TSR_DET_STAGES-1:0] llr_wr_en,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] llr_wr_slot,
    input [(`TSR_DET_STAGES-1)*3-1:0] next_rd_en,
    input [(`TSR_DET_STAGES-1)*3*`TSR_DET_LLR_SLOT_W-1:0] next_rd_slot,
    input [`TSR_DET_STAGES-1:0] out_rd_en,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] out_rd_slot,

    input eq_start,
    input eq_rd_done,
    input eq_wr_done,
    input [`TSR_DET_STAGES-1:0] stage_start,
    input [`TSR_DET_STAGES-1:0] stage_rd_done,
    input [`TSR_DET_STAGES-1:0] stage_wr_done,
    input out_start,
    input out_rd_done,

    input [`TSR_DET_RAW_SLOTS*2-1:0] raw_state,
    input [`TSR_DET_Z_SLOTS*2-1:0] z_state,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOTS*2-1:0] llr_state
);

  localparam BW = `TSR_DET_RAW_BANK_W;
  localparam ZW = `TSR_DET_Z_SLOT_W;
  localparam LW = `TSR_DET_LLR_SLOT_W;
  localparam LS = `TSR_DET_LLR_SLOTS;
  localparam [1:0] WRITING = 2'd1;
  localparam [1:0] COMPLETE = 2'd2;

  // Stripes started and not yet done: 0 equalizer, 1 to 3 stages, 4 output
  wire [4:0] start = {out_start, stage_start, eq_start};
  wire [4:0] rd_done = {out_rd_done, stage_rd_done, eq_rd_done};
  wire [4:0] wr_done = {1'b0, stage_wr_done, eq_wr_done};
  int rd_open[5];
  int wr_open[5];

  always_ff @(posedge clk) begin
    for (int u = 0; u < 5; u++) begin
      if (!rst_n) begin
        rd_open[u] <= 0;
        wr_open[u] <= 0;
      end else begin
        rd_open[u] <= rd_open[u] + start[u] - rd_done[u];
        wr_open[u] <= wr_open[u] + (start[u] && u < 4) - wr_done[u];
      end
    end
  end

  // Slot states seen by every access of this cycle
  logic raw_wr_bad;
  logic raw_rd_bad;
  logic z_wr_bad;
  logic z_rd_bad;
  logic [2:0] llr_wr_bad;
  logic [2:0] llr_rd_bad;

  always_comb begin
    raw_wr_bad = 1'b0;
    for (int p = 0; p < 2; p++) begin
      if (raw_wr_en[p] && (raw_wr_bank[p*BW+1+:BW-1] != raw_wr_slot ||
                           raw_state[raw_wr_bank[p*BW+1+:BW-1]*2+:2] != WRITING)) begin
        raw_wr_bad = 1'b1;
      end
    end
    raw_rd_bad = 1'b0;
    for (int p = 0; p < 8; p++) begin
      if (raw_rd_en[p] && raw_state[raw_rd_bank[p*BW+1+:BW-1]*2+:2] != COMPLETE) begin
        raw_rd_bad = 1'b1;
      end
    end
    z_wr_bad = z_wr_en && z_state[z_wr_slot*2+:2] != WRITING;
    z_rd_bad = 1'b0;
    for (int p = 0; p < 3; p++) begin
      if (z_rd_en[p] && z_state[z_rd_slot[p*ZW+:ZW]*2+:2] != COMPLETE) begin
        z_rd_bad = 1'b1;
      end
    end
    for (int r = 0; r < 3; r++) begin
      llr_wr_bad[r] = llr_wr_en[r] && llr_state[(r*LS+llr_wr_slot[r*LW+:LW])*2+:2] != WRITING;
      llr_rd_bad[r] = out_rd_en[r] && llr_state[(r*LS+out_rd_slot[r*LW+:LW])*2+:2] != COMPLETE;
      if (r < 2) begin
        for (int p = 0; p < 3; p++) begin
          if (next_rd_en[r*3+p] &&
              llr_state[(r*LS+next_rd_slot[(r*3+p)*LW+:LW])*2+:2] != COMPLETE) begin
            llr_rd_bad[r] = 1'b1;
          end
        end
      end
    end
  end

  // Writes only into slots being written, reads only from complete slots
  a_raw_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !raw_wr_bad)
  else $error("raw ring written outside the slot reserved for the input");

  a_raw_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !raw_rd_bad)
  else $error("raw ring slot read before its stripe was complete");

  a_z_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !z_wr_bad)
  else $error("z ring slot written while not allocated to the equalizer");

  a_z_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !z_rd_bad)
  else $error("z ring slot read before its stripe was complete");

  generate
    for (genvar r = 0; r < 3; r++) begin : g_ring
      a_llr_write_slot :
      assert property (@(posedge clk) disable iff (!rst_n) !llr_wr_bad[r])
      else $error("LLR ring %0d slot written while not allocated to its stage", r + 1);

      a_llr_read_complete :
      assert property (@(posedge clk) disable iff (!rst_n) !llr_rd_bad[r])
      else $error("LLR ring %0d slot read before its stripe was complete", r + 1);
    end
  endgenerate

  // Units touch their rings only for stripes they were started on
  a_eq_reads_started :
  assert property (@(posedge clk) disable iff (!rst_n) |raw_rd_en |-> rd_open[0] + eq_start > 0)
  else $error("equalizer reads the raw ring with no stripe started");

  a_eq_writes_started :
  assert property (@(posedge clk) disable iff (!rst_n) z_wr_en |-> wr_open[0] > 0)
  else $error("equalizer writes the z ring with no stripe started");

  generate
    for (genvar s = 0; s < 3; s++) begin : g_stage
      wire reads = z_rd_en[s] || (s > 0 && |next_rd_en[(s>0?s-1 : 0)*3+:3]);

      a_stage_reads_started :
      assert property (@(posedge clk) disable iff (!rst_n)
          reads |-> rd_open[s+1] + stage_start[s] > 0)
      else $error("stage %0d reads a ring with no stripe started", s + 1);

      a_stage_writes_started :
      assert property (@(posedge clk) disable iff (!rst_n) llr_wr_en[s] |-> wr_open[s+1] > 0)
      else $error("stage %0d writes its ring with no stripe started", s + 1);
    end
  endgenerate

  a_out_reads_started :
  assert property (@(posedge clk) disable iff (!rst_n) |out_rd_en |-> rd_open[4] + out_start > 0)
  else $error("output reads an LLR ring with no stripe started");

endmodule

bind tsr_det_top tsr_det_top_sva u_top_sva (
    .clk(clk),
    .rst_n(rst_n),
    .raw_wr_en(raw_wr_en),
    .raw_wr_bank(raw_wr_bank),
    .raw_wr_slot(raw_wr_slot),
    .raw_rd_en(raw_rd_en),
    .raw_rd_bank(raw_rd_bank),
    .z_wr_en(z_wr_en),
    .z_wr_slot(z_wr_slot),
    .z_rd_en(z_rd_en),
    .z_rd_slot(z_rd_slot),
    .llr_wr_en(llr_wr_en),
    .llr_wr_slot(llr_wr_slot),
    .next_rd_en(next_rd_en),
    .next_rd_slot(next_rd_slot),
    .out_rd_en(out_rd_en),
    .out_rd_slot(out_rd_slot),
    .eq_start(eq_start),
    .eq_rd_done(eq_rd_done),
    .eq_wr_done(eq_wr_done),
    .stage_start(stage_start),
    .stage_rd_done(stage_rd_done),
    .stage_wr_done(stage_wr_done),
    .out_start(out_start),
    .out_rd_done(out_rd_done),
    .raw_state(u_seq.raw_state_reg),
    .z_state(u_seq.z_state_reg),
    .llr_state(u_seq.llr_state_reg)
);
