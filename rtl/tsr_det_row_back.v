// Backward recursion unit of the row detector. A launch names the last cell of a run, its
// length and whether it ends at the row end. The unit then reads the cells back to the run's
// first cell, one a cycle, starts from equal metrics, and writes the state metrics of every
// output cell (all cells of a final run, the first 16 of a windowed one) relative to state 0.
`include "tsr_det_defs.vh"

module tsr_det_row_back #(
    parameter SLOT_W = 6,
    parameter RUN_W  = 5
) (
    input clk,
    input rst_n,

    input launch,
    input [SLOT_W-1:0] launch_slot,
    input launch_final,
    input [RUN_W-1:0] launch_steps,
    output free,

    output rd_en,
    output [SLOT_W-1:0] rd_slot,
    input rd_first,
    input rd_last,
    input [`TSR_DET_U_W-1:0] rd_u,
    input [3*`TSR_DET_TGT_TAP_W-1:0] rd_taps,

    output wr_en,
    output [SLOT_W-1:0] wr_slot,
    output [3*(`TSR_DET_D_W-1)-1:0] wr_data
);

  localparam M_W = `TSR_DET_D_W;
  localparam REL_W = M_W - 1;
  localparam G_W = `TSR_DET_GAMMA_W;
  localparam DELTA_W = G_W + 1;
  localparam TAG_W = SLOT_W + 2;

  // Run state
  reg active_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [RUN_W-1:0] step_reg;
  reg [RUN_W-1:0] steps_reg;
  reg final_reg;

  wire run_end = (step_reg == steps_reg);

  assign free = !active_reg || run_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
    end else if (launch) begin
      active_reg <= 1'b1;
    end else if (run_end) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (launch) begin
      slot_reg  <= launch_slot;
      step_reg  <= {RUN_W{1'b0}};
      steps_reg <= launch_steps;
      final_reg <= launch_final;
    end else if (active_reg) begin
      slot_reg <= slot_reg - 1'b1;
      step_reg <= step_reg + 1'b1;
    end
  end

  assign rd_en   = active_reg;
  assign rd_slot = slot_reg;

  // Step tag: restart at the cut, write once past the warm-up
  wire step_restart = (step_reg == {RUN_W{1'b0}});
  wire step_write = final_reg || step_reg[RUN_W-1];

  wire branch_valid;
  wire [TAG_W-1:0] branch_tag;
  wire [8*G_W-1:0] branch_gamma;
  wire [4*DELTA_W-1:0] branch_delta;

  tsr_det_row_branch #(
      .BACKWARD(1),
      .TAG_W(TAG_W)
  ) u_branch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(active_reg),
      .in_tag({step_restart, step_write, slot_reg}),
      .in_first(rd_first),
      .in_last(rd_last),
      .in_u(rd_u),
      .in_taps(rd_taps),
      .out_valid(branch_valid),
      .out_tag(branch_tag),
      .out_gamma(branch_gamma),
      .out_delta(branch_delta)
  );

  wire branch_restart = branch_tag[TAG_W-1];
  wire branch_write = branch_tag[TAG_W-2];
  wire [SLOT_W-1:0] branch_slot = branch_tag[SLOT_W-1:0];

  // Recursion
  reg [4*M_W-1:0] beta_reg;
  wire [4*M_W-1:0] beta_next;

  tsr_det_row_acs #(
      .BACKWARD(1)
  ) u_acs (
      .restart(branch_restart),
      .metric(beta_reg),
      .gamma(branch_gamma),
      .delta(branch_delta),
      .metric_next(beta_next)
  );

  always @(posedge clk) begin
    if (branch_valid) begin
      beta_reg <= beta_next;
    end
  end

  // Write of the metrics relative to state 0
  reg wr_en_reg;
  reg [SLOT_W-1:0] wr_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg <= 1'b0;
    end else begin
      wr_en_reg <= branch_valid && branch_write;
    end
  end

  always @(posedge clk) begin
    if (branch_valid) begin
      wr_slot_reg <= branch_slot;
    end
  end

  genvar s;
  generate
    for (s = 1; s < 4; s = s + 1) begin : g_relative
      wire [M_W-1:0] relative = beta_reg[s*M_W+:M_W] - beta_reg[0+:M_W];

      // The spread stays below 2^20, so the top bit only repeats the sign
      wire unused_sign = relative[M_W-1];

      assign wr_data[(s-1)*REL_W+:REL_W] = relative[REL_W-1:0];
    end
  endgenerate

  assign wr_en   = wr_en_reg;
  assign wr_slot = wr_slot_reg;

endmodule
