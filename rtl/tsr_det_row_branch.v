// Branch metrics of the row trellis, three stages from a cell to its eight squared errors.
// Branch k = 4a + 2b + d joins state (a, b) to state (b, d), with x(c-1), x(c) and x(c+1) as
// bits (1 for -1). The two branches that meet in one add-compare-select differ only in their outer
// symbol, so their difference is -4 R h, with h the outer tap and R the error without it, and we
// get it from one small multiply beside the squares. The tap is negated a stage early, which keeps
// the negation off the multiply's path.
`include "tsr_det_defs.vh"

module tsr_det_row_branch #(
    parameter BACKWARD = 0,
    parameter TAG_W = 1
) (
    input clk,
    input rst_n,
    input in_valid,
    input [TAG_W-1:0] in_tag,
    input in_first,
    input in_last,
    input [`TSR_DET_U_W-1:0] in_u,
    input [3*`TSR_DET_TGT_TAP_W-1:0] in_taps,
    output out_valid,
    output [TAG_W-1:0] out_tag,
    output [8*`TSR_DET_GAMMA_W-1:0] out_gamma,
    output [4*(`TSR_DET_GAMMA_W+1)-1:0] out_delta
);

  localparam U_W = `TSR_DET_U_W;
  localparam TAP_W = `TSR_DET_TGT_TAP_W;
  localparam G_W = `TSR_DET_GAMMA_W;
  localparam DELTA_W = G_W + 1;
  localparam ERR_W = 11;
  localparam MAG_W = 10;
  localparam OUTER_W = TAP_W + 1;
  // |R h| is at most 512 x 128, so the product fits two bits below the difference
  localparam PROD_W = DELTA_W - 2;

  // Stage 1: cell, with the taps beyond the row ends cleared
  reg valid1_reg;
  reg [TAG_W-1:0] tag1_reg;
  reg signed [U_W-1:0] u1_reg;
  reg signed [TAP_W-1:0] left1_reg;
  reg signed [TAP_W-1:0] centre1_reg;
  reg signed [TAP_W-1:0] right1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid1_reg <= 1'b0;
    end else begin
      valid1_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      tag1_reg <= in_tag;
      u1_reg <= in_u;
      left1_reg <= in_first ? {TAP_W{1'b0}} : in_taps[0+:TAP_W];
      centre1_reg <= in_taps[TAP_W+:TAP_W];
      right1_reg <= in_last ? {TAP_W{1'b0}} : in_taps[2*TAP_W+:TAP_W];
    end
  end

  // Stage 2: error magnitudes |u - v| and the pair errors R
  wire signed [ERR_W-1:0] u_wide = {{(ERR_W - U_W) {u1_reg[U_W-1]}}, u1_reg};
  wire signed [ERR_W-1:0] left_wide = {{(ERR_W - TAP_W) {left1_reg[TAP_W-1]}}, left1_reg};
  wire signed [ERR_W-1:0] centre_wide = {{(ERR_W - TAP_W) {centre1_reg[TAP_W-1]}}, centre1_reg};
  wire signed [ERR_W-1:0] right_wide = {{(ERR_W - TAP_W) {right1_reg[TAP_W-1]}}, right1_reg};

  wire [8*MAG_W-1:0] mag2_next;
  wire [4*ERR_W-1:0] pair2_next;

  genvar k;
  generate
    for (k = 0; k < 8; k = k + 1) begin : g_error
      localparam A = (k >> 2) & 1;
      localparam B = (k >> 1) & 1;
      localparam D = k & 1;
      wire signed [ERR_W-1:0] left_term = (A != 0) ? -left_wide : left_wide;
      wire signed [ERR_W-1:0] centre_term = (B != 0) ? -centre_wide : centre_wide;
      wire signed [ERR_W-1:0] right_term = (D != 0) ? -right_wide : right_wide;
      wire signed [ERR_W-1:0] error = u_wide - left_term - centre_term - right_term;
      wire [ERR_W-1:0] magnitude = error[ERR_W-1] ? -error : error;

      // |u - v| is at most 640
      wire unused_high = magnitude[ERR_W-1];

      assign mag2_next[k*MAG_W+:MAG_W] = magnitude[MAG_W-1:0];
    end

    for (k = 0; k < 4; k = k + 1) begin : g_pair
      localparam HIGH = (k >> 1) & 1;
      localparam LOW = k & 1;
      wire signed [ERR_W-1:0] pair_error;

      if (BACKWARD != 0) begin : g_back
        wire signed [ERR_W-1:0] left_term = (HIGH != 0) ? -left_wide : left_wide;
        wire signed [ERR_W-1:0] centre_term = (LOW != 0) ? -centre_wide : centre_wide;
        assign pair_error = u_wide - left_term - centre_term;
      end else begin : g_fwd
        wire signed [ERR_W-1:0] centre_term = (HIGH != 0) ? -centre_wide : centre_wide;
        wire signed [ERR_W-1:0] right_term = (LOW != 0) ? -right_wide : right_wide;
        assign pair_error = u_wide - centre_term - right_term;
      end

      assign pair2_next[k*ERR_W+:ERR_W] = pair_error;
    end
  endgenerate

  wire signed [OUTER_W-1:0] outer1 = (BACKWARD != 0) ? {right1_reg[TAP_W-1], right1_reg} :
      {left1_reg[TAP_W-1], left1_reg};

  reg valid2_reg;
  reg [TAG_W-1:0] tag2_reg;
  reg [8*MAG_W-1:0] mag2_reg;
  reg [4*ERR_W-1:0] pair2_reg;
  reg signed [OUTER_W-1:0] outer2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid2_reg <= 1'b0;
    end else begin
      valid2_reg <= valid1_reg;
    end
  end

  always @(posedge clk) begin
    if (valid1_reg) begin
      tag2_reg   <= tag1_reg;
      mag2_reg   <= mag2_next;
      pair2_reg  <= pair2_next;
      outer2_reg <= -outer1;
    end
  end

  // Stage 3: squares and pair differences
  wire [8*G_W-1:0] gamma3_next;
  wire [4*DELTA_W-1:0] delta3_next;

  generate
    for (k = 0; k < 8; k = k + 1) begin : g_square
      wire [MAG_W-1:0] magnitude = mag2_reg[k*MAG_W+:MAG_W];
      wire [2*MAG_W-1:0] square = magnitude * magnitude;

      wire unused_high = square[2*MAG_W-1];

      assign gamma3_next[k*G_W+:G_W] = square[G_W-1:0];
    end

    for (k = 0; k < 4; k = k + 1) begin : g_delta
      wire signed [ ERR_W-1:0] pair_error = pair2_reg[k*ERR_W+:ERR_W];
      wire signed [PROD_W-1:0] product = pair_error * outer2_reg;

      assign delta3_next[k*DELTA_W+:DELTA_W] = {product, 2'b00};
    end
  endgenerate

  reg valid3_reg;
  reg [TAG_W-1:0] tag3_reg;
  reg [8*G_W-1:0] gamma3_reg;
  reg [4*DELTA_W-1:0] delta3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid3_reg <= 1'b0;
    end else begin
      valid3_reg <= valid2_reg;
    end
  end

  always @(posedge clk) begin
    if (valid2_reg) begin
      tag3_reg   <= tag2_reg;
      gamma3_reg <= gamma3_next;
      delta3_reg <= delta3_next;
    end
  end

  assign out_valid = valid3_reg;
  assign out_tag   = tag3_reg;
  assign out_gamma = gamma3_reg;
  assign out_delta = delta3_reg;

endmodule
