// Miter of the retry engine's datapath against a mutated copy on the same inputs
`include "tsr_retry_defs.vh"

module tsr_fv_retry_datapath_equiv (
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
    input [  `TSR_RETRY_WORD_W-1:0] old_word
);

  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam WORD_W = `TSR_RETRY_WORD_W;
  localparam LLR_BITS = `TSR_RETRY_LLR_BITS;
  localparam FLIPS_W = `TSR_RETRY_FLIPS_W;
  localparam MAG_W = `TSR_RETRY_MAG_W;

  // Both copies take the same inputs, and each names its outputs after itself
`define TSR_FV_DATAPATH_COPY(module_name, copy) \
  wire copy``_wr_en; \
  wire [ADDR_W-1:0] copy``_wr_addr; \
  wire [WORD_W-1:0] copy``_wr_data; \
  wire copy``_out_valid; \
  wire [LLR_BITS-1:0] copy``_out_data; \
  wire copy``_out_first; \
  wire copy``_out_last; \
  wire copy``_busy; \
  wire [FLIPS_W-1:0] copy``_flips_sum; \
  wire [MAG_W-1:0] copy``_mag_sum; \
  module_name copy ( \
      .*, \
      .wr_en(copy``_wr_en), \
      .wr_addr(copy``_wr_addr), \
      .wr_data(copy``_wr_data), \
      .out_valid(copy``_out_valid), \
      .out_data(copy``_out_data), \
      .out_first(copy``_out_first), \
      .out_last(copy``_out_last), \
      .busy(copy``_busy), \
      .flips_sum(copy``_flips_sum), \
      .mag_sum(copy``_mag_sum) \
  );

  `TSR_FV_DATAPATH_COPY(tsr_retry_datapath, gold)
  `TSR_FV_DATAPATH_COPY(tsr_retry_datapath_mutant, mutant)
`undef TSR_FV_DATAPATH_COPY

  // The first cycle is a reset cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Ports agree from the cycle after the first reset cycle. The beat registers are not reset,
  // so the write request is compared with wr_en and the output beat with out_valid. The output
  // unit and the store take them in those cycles only.
  wire same_write = mutant_wr_en == gold_wr_en &&
      (!gold_wr_en || (mutant_wr_addr == gold_wr_addr && mutant_wr_data == gold_wr_data));
  wire same_status = mutant_busy == gold_busy && mutant_flips_sum == gold_flips_sum &&
      mutant_mag_sum == gold_mag_sum;

  // Lemmas for the induction: each stage holds the same beat in both copies while it is valid
`define TSR_FV_SAME(name) (mutant.name == gold.name)
  wire same_valid = `TSR_FV_SAME(beat_valid_reg) && `TSR_FV_SAME(acc_valid_reg) &&
      `TSR_FV_SAME(out_valid_reg);
  wire same_beat = !gold.beat_valid_reg || (`TSR_FV_SAME(beat_llr_reg) && `TSR_FV_SAME(beat_old_reg) &&
      `TSR_FV_SAME(beat_weight_reg) && `TSR_FV_SAME(beat_gain_reg) && `TSR_FV_SAME(beat_addr_reg) &&
      `TSR_FV_SAME(beat_first_reg) && `TSR_FV_SAME(beat_last_reg) && `TSR_FV_SAME(beat_write_reg) &&
      `TSR_FV_SAME(beat_send_reg));
  wire same_acc = !gold.acc_valid_reg || (`TSR_FV_SAME(acc_reg) && `TSR_FV_SAME(acc_gain_reg) &&
      `TSR_FV_SAME(acc_addr_reg) && `TSR_FV_SAME(acc_first_reg) && `TSR_FV_SAME(acc_last_reg) &&
      `TSR_FV_SAME(acc_write_reg) && `TSR_FV_SAME(acc_send_reg) && `TSR_FV_SAME(acc_flips_reg) &&
      `TSR_FV_SAME(acc_mag_reg));
`undef TSR_FV_SAME

  // An output task takes the stage lemmas as proven by the stages task and compares three
  // lanes of the output beat, so that the multiplier comparisons are solved side by side
`ifdef OUTPUT_GROUP
  localparam GROUP_BITS = 3 * `TSR_RETRY_LLR_W;
  localparam GROUP_LSB = `OUTPUT_GROUP * GROUP_BITS;

  wire same_group = mutant_out_valid == gold_out_valid &&
      (!gold_out_valid || (mutant_out_data[GROUP_LSB+:GROUP_BITS] == gold_out_data[GROUP_LSB+:GROUP_BITS] &&
                           mutant_out_first == gold_out_first && mutant_out_last == gold_out_last));

  always @(*) begin
    if (started) begin
      s_valid: assume (same_valid);
      s_acc: assume (same_acc);
      a_out: assert (same_group);
    end
  end
`else
  always @(*) begin
    if (started) begin
      a_write: assert (same_write);
      a_status: assert (same_status);
      l_valid: assert (same_valid);
      l_beat: assert (same_beat);
      l_acc: assert (same_acc);
    end
  end
`endif

  // Reachability
  always @(posedge clk) begin
    if (started && rst_n) begin
      c_write: cover (gold_wr_en && gold_wr_data != {WORD_W{1'b0}});
      c_send_after_quiet: cover (gold_out_valid && gold_out_data != {LLR_BITS{1'b0}} && !gold.acc_valid_reg);
      c_flips: cover (gold_flips_sum > 15'd12);
    end
  end

endmodule
