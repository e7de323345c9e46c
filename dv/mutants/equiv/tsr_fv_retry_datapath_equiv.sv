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

  // Original
  wire gold_wr_en;
  wire [ADDR_W-1:0] gold_wr_addr;
  wire [WORD_W-1:0] gold_wr_data;
  wire gold_out_valid;
  wire [LLR_BITS-1:0] gold_out_data;
  wire gold_out_first;
  wire gold_out_last;
  wire gold_busy;
  wire [FLIPS_W-1:0] gold_flips_sum;
  wire [MAG_W-1:0] gold_mag_sum;

  tsr_retry_datapath gold (
      .clk(clk),
      .rst_n(rst_n),
      .run_start(run_start),
      .run_weight(run_weight),
      .run_gain(run_gain),
      .issue_valid(issue_valid),
      .issue_llr(issue_llr),
      .issue_addr(issue_addr),
      .issue_first(issue_first),
      .issue_last(issue_last),
      .issue_use_old(issue_use_old),
      .issue_write(issue_write),
      .issue_send(issue_send),
      .issue_zero(issue_zero),
      .old_word(old_word),
      .wr_en(gold_wr_en),
      .wr_addr(gold_wr_addr),
      .wr_data(gold_wr_data),
      .out_valid(gold_out_valid),
      .out_data(gold_out_data),
      .out_first(gold_out_first),
      .out_last(gold_out_last),
      .busy(gold_busy),
      .flips_sum(gold_flips_sum),
      .mag_sum(gold_mag_sum)
  );

  // Mutant
  wire mutant_wr_en;
  wire [ADDR_W-1:0] mutant_wr_addr;
  wire [WORD_W-1:0] mutant_wr_data;
  wire mutant_out_valid;
  wire [LLR_BITS-1:0] mutant_out_data;
  wire mutant_out_first;
  wire mutant_out_last;
  wire mutant_busy;
  wire [FLIPS_W-1:0] mutant_flips_sum;
  wire [MAG_W-1:0] mutant_mag_sum;

  tsr_retry_datapath_mutant mutant (
      .clk(clk),
      .rst_n(rst_n),
      .run_start(run_start),
      .run_weight(run_weight),
      .run_gain(run_gain),
      .issue_valid(issue_valid),
      .issue_llr(issue_llr),
      .issue_addr(issue_addr),
      .issue_first(issue_first),
      .issue_last(issue_last),
      .issue_use_old(issue_use_old),
      .issue_write(issue_write),
      .issue_send(issue_send),
      .issue_zero(issue_zero),
      .old_word(old_word),
      .wr_en(mutant_wr_en),
      .wr_addr(mutant_wr_addr),
      .wr_data(mutant_wr_data),
      .out_valid(mutant_out_valid),
      .out_data(mutant_out_data),
      .out_first(mutant_out_first),
      .out_last(mutant_out_last),
      .busy(mutant_busy),
      .flips_sum(mutant_flips_sum),
      .mag_sum(mutant_mag_sum)
  );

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
  wire same_valid = mutant.beat_valid_reg == gold.beat_valid_reg &&
      mutant.acc_valid_reg == gold.acc_valid_reg && mutant.out_valid_reg == gold.out_valid_reg;
  wire same_beat = !gold.beat_valid_reg || (mutant.beat_llr_reg == gold.beat_llr_reg &&
                                            mutant.beat_old_reg == gold.beat_old_reg &&
                                            mutant.beat_weight_reg == gold.beat_weight_reg &&
                                            mutant.beat_gain_reg == gold.beat_gain_reg &&
                                            mutant.beat_addr_reg == gold.beat_addr_reg &&
                                            mutant.beat_first_reg == gold.beat_first_reg &&
                                            mutant.beat_last_reg == gold.beat_last_reg &&
                                            mutant.beat_write_reg == gold.beat_write_reg &&
                                            mutant.beat_send_reg == gold.beat_send_reg);
  wire same_acc = !gold.acc_valid_reg || (mutant.acc_reg == gold.acc_reg &&
                                          mutant.acc_gain_reg == gold.acc_gain_reg &&
                                          mutant.acc_addr_reg == gold.acc_addr_reg &&
                                          mutant.acc_first_reg == gold.acc_first_reg &&
                                          mutant.acc_last_reg == gold.acc_last_reg &&
                                          mutant.acc_write_reg == gold.acc_write_reg &&
                                          mutant.acc_send_reg == gold.acc_send_reg &&
                                          mutant.acc_flips_reg == gold.acc_flips_reg &&
                                          mutant.acc_mag_reg == gold.acc_mag_reg);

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
