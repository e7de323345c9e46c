// Add-compare-select of the four-state row trellis, one step, combinational.
// Metrics are kept modulo 2^M_W. Their spread stays below 2^20, so the sign of a candidate
// difference is exact, and we take it from one three-input sum of the two metrics and the
// precomputed branch difference, in parallel with the two candidate sums.
`include "tsr_det_defs.vh"

module tsr_det_row_acs #(
    parameter BACKWARD = 0
) (
    input restart,
    input [4*`TSR_DET_D_W-1:0] metric,
    input [8*`TSR_DET_GAMMA_W-1:0] gamma,
    input [4*(`TSR_DET_GAMMA_W+1)-1:0] delta,
    output [4*`TSR_DET_D_W-1:0] metric_next
);

  localparam M_W = `TSR_DET_D_W;
  localparam G_W = `TSR_DET_GAMMA_W;
  localparam DELTA_W = G_W + 1;

  // A restart begins from equal metrics at a row start or a cut
  wire [4*M_W-1:0] start_metric = restart ? {4 * M_W{1'b0}} : metric;

  genvar n;
  generate
    for (n = 0; n < 4; n = n + 1) begin : g_state
      localparam HIGH = (n >> 1) & 1;
      localparam LOW = n & 1;

      // Backward: state (a, b) from (b, d); forward: state (b, d) from (a, b)
      localparam FROM0 = (BACKWARD != 0) ? 2 * LOW : HIGH;
      localparam FROM1 = (BACKWARD != 0) ? 2 * LOW + 1 : 2 + HIGH;
      localparam BRANCH0 = (BACKWARD != 0) ? 4 * HIGH + 2 * LOW : 2 * HIGH + LOW;
      localparam BRANCH1 = (BACKWARD != 0) ? 4 * HIGH + 2 * LOW + 1 : 4 + 2 * HIGH + LOW;

      wire [M_W-1:0] metric0 = start_metric[FROM0*M_W+:M_W];
      wire [M_W-1:0] metric1 = start_metric[FROM1*M_W+:M_W];
      wire [M_W-1:0] gamma0 = {{(M_W - G_W) {1'b0}}, gamma[BRANCH0*G_W+:G_W]};
      wire [M_W-1:0] gamma1 = {{(M_W - G_W) {1'b0}}, gamma[BRANCH1*G_W+:G_W]};
      wire [DELTA_W-1:0] pair_delta = delta[n*DELTA_W+:DELTA_W];
      wire [M_W-1:0] delta_wide = {{(M_W - DELTA_W) {pair_delta[DELTA_W-1]}}, pair_delta};

      wire [M_W-1:0] sum0 = metric0 + gamma0;
      wire [M_W-1:0] sum1 = metric1 + gamma1;
      wire [M_W-1:0] compare = metric0 - metric1 + delta_wide;

      assign metric_next[n*M_W+:M_W] = compare[M_W-1] ? sum0 : sum1;
    end
  endgenerate

endmodule
