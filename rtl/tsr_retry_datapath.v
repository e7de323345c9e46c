`include "tsr_retry_defs.vh"

// Datapath of the retry engine. Twelve lanes add a beat's weighted LLRs to the old
// accumulations and scale the sums by the output gain. A beat is registered as it issues,
// together with its own weight, gain and marks. The next stage forms the new accumulations,
// which are written to the spare buffer two cycles after the issue, and the output gain has
// a stage of its own, so the output beat follows a cycle later. The pipe never stalls, and
// the pass statistics are summed beside it.
module tsr_retry_datapath (
    input clk,
    input rst_n,

    input                           run_start,
    input [`TSR_RETRY_WEIGHT_W-1:0] run_weight,
    input [  `TSR_RETRY_GAIN_W-1:0] run_gain,

    input                           issue_valid,
    input [`TSR_RETRY_LLR_BITS-1:0] issue_llr,
    input [  `TSR_RETRY_ADDR_W-1:0] issue_addr,
    input                           issue_first,
    input                           issue_last,
    input                           issue_use_old,
    input                           issue_write,
    input                           issue_send,
    input                           issue_zero,
    input [  `TSR_RETRY_WORD_W-1:0] old_word,

    output                         wr_en,
    output [`TSR_RETRY_ADDR_W-1:0] wr_addr,
    output [`TSR_RETRY_WORD_W-1:0] wr_data,

    output                           out_valid,
    output [`TSR_RETRY_LLR_BITS-1:0] out_data,
    output                           out_first,
    output                           out_last,

    output                          busy,
    output [`TSR_RETRY_FLIPS_W-1:0] flips_sum,
    output [  `TSR_RETRY_MAG_W-1:0] mag_sum
);

  localparam LANES = `TSR_RETRY_LANES;
  localparam LLR_W = `TSR_RETRY_LLR_W;
  localparam LLR_BITS = `TSR_RETRY_LLR_BITS;
  localparam ACC_W = `TSR_RETRY_ACC_W;
  localparam WORD_W = `TSR_RETRY_WORD_W;
  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam WEIGHT_W = `TSR_RETRY_WEIGHT_W;
  localparam GAIN_W = `TSR_RETRY_GAIN_W;
  localparam WEIGHT_SHIFT = `TSR_RETRY_WEIGHT_SHIFT;
  localparam GAIN_SHIFT = `TSR_RETRY_GAIN_SHIFT;
  localparam FLIPS_W = `TSR_RETRY_FLIPS_W;
  localparam MAG_W = `TSR_RETRY_MAG_W;

  // c = R(w L, 3) lies in -126..118, and a beat has at most 12 flips and 192 of magnitude
  localparam WEIGHTED_W = WEIGHT_W + LLR_W + 1;
  localparam TERM_W = WEIGHTED_W - WEIGHT_SHIFT - 1;
  localparam SCALED_W = ACC_W + GAIN_W + 1;
  localparam ROUNDED_W = SCALED_W - GAIN_SHIFT;
  localparam BEAT_FLIPS_W = 4;
  localparam BEAT_MAG_W = 8;

  localparam [WEIGHTED_W-1:0] WEIGHT_HALF = 1 << (WEIGHT_SHIFT - 1);
  localparam [SCALED_W-1:0] GAIN_HALF = 1 << (GAIN_SHIFT - 1);

  // Issued beat
  reg beat_valid_reg;
  reg [LLR_BITS-1:0] beat_llr_reg;
  reg [WORD_W-1:0] beat_old_reg;
  reg [WEIGHT_W-1:0] beat_weight_reg;
  reg [GAIN_W-1:0] beat_gain_reg;
  reg [ADDR_W-1:0] beat_addr_reg;
  reg beat_first_reg;
  reg beat_last_reg;
  reg beat_write_reg;
  reg beat_send_reg;

  // A START beat and a close beat add to zero, whatever the reader's FIFO shows at its head
  always @(posedge clk) begin
    if (issue_valid) begin
      beat_llr_reg <= issue_zero ? {LLR_BITS{1'b0}} : issue_llr;
      beat_old_reg <= (issue_use_old && !issue_zero) ? old_word : {WORD_W{1'b0}};
      beat_weight_reg <= run_weight;
      beat_gain_reg <= run_gain;
      beat_addr_reg <= issue_addr;
      beat_first_reg <= issue_first;
      beat_last_reg <= issue_last;
      beat_write_reg <= issue_write;
      beat_send_reg <= issue_send;
    end
  end

  // c = R(w L, 3) and A = sat9(A_old + c) of each lane, with its flip and |L|. The two top
  // bits of the sum differ only on overflow.
  wire [WORD_W-1:0] acc_next;
  wire [LANES-1:0] lane_flip;
  wire [LANES*LLR_W-1:0] lane_mag;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_acc
      wire signed [LLR_W-1:0] llr = beat_llr_reg[lane*LLR_W+:LLR_W];
      wire signed [ACC_W-1:0] old = beat_old_reg[lane*ACC_W+:ACC_W];
      wire signed [WEIGHTED_W-1:0] weighted = $signed({1'b0, beat_weight_reg}) * llr;
      wire [WEIGHTED_W-1:0] weighted_rounded = weighted + WEIGHT_HALF -
          {{(WEIGHTED_W - 1) {1'b0}}, weighted[WEIGHTED_W-1]};
      wire [TERM_W-1:0] term = weighted_rounded[WEIGHTED_W-2:WEIGHT_SHIFT];
      wire [WEIGHT_SHIFT-1:0] unused_fraction = weighted_rounded[WEIGHT_SHIFT-1:0];
      wire unused_sign_copy = weighted_rounded[WEIGHTED_W-1];
      wire [ACC_W:0] sum = {old[ACC_W-1], old} + {{(ACC_W + 1 - TERM_W) {term[TERM_W-1]}}, term};

      assign acc_next[lane*ACC_W+:ACC_W] = (sum[ACC_W] == sum[ACC_W-1]) ? sum[ACC_W-1:0] :
          {sum[ACC_W], {(ACC_W - 1) {!sum[ACC_W]}}};
      assign lane_flip[lane] = (llr != 0) && (old != 0) && (llr[LLR_W-1] != old[ACC_W-1]);
      assign lane_mag[lane*LLR_W+:LLR_W] = llr[LLR_W-1] ? -llr : llr;
    end
  endgenerate

  // Beat totals
  reg [BEAT_FLIPS_W-1:0] beat_flips;
  reg [BEAT_MAG_W-1:0] beat_mag;
  integer index;

  always @(*) begin
    beat_flips = {BEAT_FLIPS_W{1'b0}};
    beat_mag   = {BEAT_MAG_W{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      beat_flips = beat_flips + {{(BEAT_FLIPS_W - 1) {1'b0}}, lane_flip[index]};
      beat_mag   = beat_mag + {{(BEAT_MAG_W - LLR_W) {1'b0}}, lane_mag[index*LLR_W+:LLR_W]};
    end
  end

  // Accumulation stage, which also drives the write request
  reg acc_valid_reg;
  reg [WORD_W-1:0] acc_reg;
  reg [GAIN_W-1:0] acc_gain_reg;
  reg [ADDR_W-1:0] acc_addr_reg;
  reg acc_first_reg;
  reg acc_last_reg;
  reg acc_write_reg;
  reg acc_send_reg;
  reg [BEAT_FLIPS_W-1:0] acc_flips_reg;
  reg [BEAT_MAG_W-1:0] acc_mag_reg;

  always @(posedge clk) begin
    if (beat_valid_reg) begin
      acc_reg <= acc_next;
      acc_gain_reg <= beat_gain_reg;
      acc_addr_reg <= beat_addr_reg;
      acc_first_reg <= beat_first_reg;
      acc_last_reg <= beat_last_reg;
      acc_write_reg <= beat_write_reg;
      acc_send_reg <= beat_send_reg;
      acc_flips_reg <= beat_flips;
      acc_mag_reg <= beat_mag;
    end
  end

  assign wr_en   = acc_valid_reg && acc_write_reg;
  assign wr_addr = acc_addr_reg;
  assign wr_data = acc_reg;

  // O = sat5(R(A G, 8))
  wire [LLR_BITS-1:0] out_next;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_out
      wire signed [ACC_W-1:0] acc = acc_reg[lane*ACC_W+:ACC_W];
      wire signed [SCALED_W-1:0] scaled = acc * $signed({1'b0, acc_gain_reg});
      wire [SCALED_W-1:0] scaled_rounded = scaled + GAIN_HALF -
          {{(SCALED_W - 1) {1'b0}}, scaled[SCALED_W-1]};
      wire [ROUNDED_W-1:0] rounded = scaled_rounded[SCALED_W-1:GAIN_SHIFT];
      wire [GAIN_SHIFT-1:0] unused_fraction = scaled_rounded[GAIN_SHIFT-1:0];
      wire fits = (rounded[ROUNDED_W-1:LLR_W-1] == {(ROUNDED_W - LLR_W + 1) {1'b0}}) ||
          (rounded[ROUNDED_W-1:LLR_W-1] == {(ROUNDED_W - LLR_W + 1) {1'b1}});

      assign out_next[lane*LLR_W+:LLR_W] = fits ? rounded[LLR_W-1:0] :
          {rounded[ROUNDED_W-1], {(LLR_W - 1) {!rounded[ROUNDED_W-1]}}};
    end
  endgenerate

  // Output stage
  reg out_valid_reg;
  reg [LLR_BITS-1:0] out_data_reg;
  reg out_first_reg;
  reg out_last_reg;

  always @(posedge clk) begin
    if (acc_valid_reg && acc_send_reg) begin
      out_data_reg  <= out_next;
      out_first_reg <= acc_first_reg;
      out_last_reg  <= acc_last_reg;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;
  assign out_first = out_first_reg;
  assign out_last  = out_last_reg;

  // Beats in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_valid_reg <= 1'b0;
      acc_valid_reg  <= 1'b0;
      out_valid_reg  <= 1'b0;
    end else begin
      beat_valid_reg <= issue_valid;
      acc_valid_reg  <= beat_valid_reg;
      out_valid_reg  <= acc_valid_reg && acc_send_reg;
    end
  end

  assign busy = beat_valid_reg || acc_valid_reg || out_valid_reg;

  // Pass statistics of the running job
  reg [FLIPS_W-1:0] flips_sum_reg;
  reg [  MAG_W-1:0] mag_sum_reg;

  always @(posedge clk) begin
    if (!rst_n || run_start) begin
      flips_sum_reg <= {FLIPS_W{1'b0}};
      mag_sum_reg   <= {MAG_W{1'b0}};
    end else if (acc_valid_reg) begin
      flips_sum_reg <= flips_sum_reg + {{(FLIPS_W - BEAT_FLIPS_W) {1'b0}}, acc_flips_reg};
      mag_sum_reg   <= mag_sum_reg + {{(MAG_W - BEAT_MAG_W) {1'b0}}, acc_mag_reg};
    end
  end

  assign flips_sum = flips_sum_reg;
  assign mag_sum   = mag_sum_reg;

endmodule
