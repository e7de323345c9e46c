`include "tsr_defs.vh"

// Soft-output unit of an engine. For one word at a time it steps the symbols in stream
// order, works out for every candidate how it differs from Y0 at that symbol (its
// flipped LRBs and its correction at degree n-1-s), and runs a 16-wide min tree per bit
// over the candidates that disagree with the decision. The competitor metric less the
// best metric, or beta where there is no competitor, gives W = sat(r' - R_in). At p = 5
// each symbol takes two passes through the tree (candidates 0..15, then 16..31).
module tsr_soft_out (
    input clk,
    input rst_n,
    input [`TSR_IDX_W-1:0] mode_n,
    input [`TSR_P_W-1:0] mode_p,
    input [`TSR_BETA_W-1:0] beta,

    // word start from the selector, side information from the engine
    input start,
    input start_buf,
    input [`TSR_SLOT_W-1:0] start_slot,
    input start_bypass,
    input [`TSR_IDX_W-1:0] start_word,
    input [`TSR_PMAX*`TSR_POS_W-1:0] start_lrb_pos,
    input start_best_ok,
    input [`TSR_PAT_W-1:0] start_best_index,
    input [`TSR_METRIC_W-1:0] start_best_metric,
    input [`TSR_T_W-1:0] start_best_cnt,
    input [`TSR_TMAX*`TSR_SYM_W-1:0] start_best_deg,
    input [`TSR_TMAX*`TSR_SYM_W-1:0] start_best_val,

    // candidate list read port
    output list_buf,
    output list_half,
    input [`TSR_LANES-1:0] list_ok,
    input [`TSR_LANES*`TSR_METRIC_W-1:0] list_metric,
    input [`TSR_LANES*`TSR_T_W-1:0] list_cnt,
    input [`TSR_LANES*`TSR_TMAX*`TSR_SYM_W-1:0] list_deg,
    input [`TSR_LANES*`TSR_TMAX*`TSR_SYM_W-1:0] list_val,

    // word buffer read port, data one cycle after the request
    output rd_en,
    output [`TSR_SLOT_W-1:0] rd_slot,
    output [`TSR_IDX_W-1:0] rd_addr,
    input [`TSR_SOFT_SYM_W-1:0] rd_data,

    // write-back
    output wr_valid,
    output [`TSR_IDX_W-1:0] wr_word,
    output [`TSR_IDX_W-1:0] wr_sym,
    output [`TSR_SOFT_SYM_W-1:0] wr_ext,
    output [`TSR_SYM_W-1:0] wr_dec,
    output done,
    output failed
);

  localparam LANES = `TSR_LANES;
  localparam SYM_W = `TSR_SYM_W;
  localparam IDX_W = `TSR_IDX_W;
  localparam BIT_W = `TSR_BIT_W;
  localparam T_W = `TSR_T_W;
  localparam SLOT_W = `TSR_SLOT_W;
  localparam PMAX = `TSR_PMAX;
  localparam POS_W = `TSR_POS_W;
  localparam TMAX = `TSR_TMAX;
  localparam METRIC_W = `TSR_METRIC_W;
  localparam SOFT_W = `TSR_SOFT_W;
  localparam PAT_W = `TSR_PAT_W;
  localparam CORR_W = TMAX * SYM_W;
  // Min-tree key: none flag above the metric, so a missing competitor sorts last
  localparam KEY_W = METRIC_W + 1;
  localparam KEY_NONE = KEY_W - 1;
  // r' - R_in before saturation
  localparam SUM_W = METRIC_W + 2;
  localparam signed [SUM_W-1:0] SOFT_MAX = `TSR_SOFT_MAX;
  localparam signed [SUM_W-1:0] SOFT_MIN = -`TSR_SOFT_MAX;

  function [KEY_W-1:0] key_min;
    input [KEY_W-1:0] left;
    input [KEY_W-1:0] right;
    begin
      key_min = (left <= right) ? left : right;
    end
  endfunction

  // Correction value of one candidate at degree m
  function [SYM_W-1:0] corr_at;
    input [T_W-1:0] cnt;
    input [CORR_W-1:0] deg;
    input [CORR_W-1:0] val;
    input [IDX_W-1:0] degree;
    integer u;
    begin
      corr_at = {SYM_W{1'b0}};
      for (u = 0; u < TMAX; u = u + 1) begin
        if (u < cnt && deg[u*SYM_W+:SYM_W] == degree) begin
          corr_at = corr_at ^ val[u*SYM_W+:SYM_W];
        end
      end
    end
  endfunction

  // Bits of this symbol flipped by a pattern
  function [SYM_W-1:0] flips_at;
    input [PAT_W-1:0] pattern;
    input [PMAX*SYM_W-1:0] hits;
    integer q;
    begin
      flips_at = {SYM_W{1'b0}};
      for (q = 0; q < PMAX; q = q + 1) begin
        if (pattern[q]) begin
          flips_at = flips_at | hits[q*SYM_W+:SYM_W];
        end
      end
    end
  endfunction

  // Word registers, held for the whole word
  reg word_buf_reg;
  reg [SLOT_W-1:0] word_slot_reg;
  reg word_bypass_reg;
  reg [IDX_W-1:0] word_index_reg;
  reg [PMAX*POS_W-1:0] word_lrb_pos_reg;
  reg word_best_ok_reg;
  reg [PAT_W-1:0] word_best_index_reg;
  reg [METRIC_W-1:0] word_best_metric_reg;
  reg [T_W-1:0] word_best_cnt_reg;
  reg [CORR_W-1:0] word_best_deg_reg;
  reg [CORR_W-1:0] word_best_val_reg;

  // Word fields that the later stages need travel with each symbol, because the next
  // word can start while the tail of this one is still in the pipeline.
  localparam TAG_SLOT_LSB = 0;
  localparam TAG_BEST_OK_BIT = TAG_SLOT_LSB + SLOT_W;
  localparam TAG_METRIC_LSB = TAG_BEST_OK_BIT + 1;
  localparam TAG_BYPASS_BIT = TAG_METRIC_LSB + METRIC_W;
  localparam TAG_INDEX_LSB = TAG_BYPASS_BIT + 1;
  localparam TAG_W = TAG_INDEX_LSB + IDX_W;

  wire [TAG_W-1:0] word_tag = {
    word_index_reg, word_bypass_reg, word_best_metric_reg, word_best_ok_reg, word_slot_reg
  };

  // Symbol sequencer
  reg step_active_reg;
  reg step_half_reg;
  reg [IDX_W-1:0] step_sym_reg;
  reg [IDX_W-1:0] step_deg_reg;

  wire two_pass = (mode_p == `TSR_P_TWO_PASS);
  wire step_last_half = !two_pass || step_half_reg;
  wire step_last_sym = (step_sym_reg == mode_n - 1'b1);

  always @(posedge clk) begin
    if (start) begin
      word_buf_reg <= start_buf;
      word_slot_reg <= start_slot;
      word_bypass_reg <= start_bypass;
      word_index_reg <= start_word;
      word_lrb_pos_reg <= start_lrb_pos;
      word_best_ok_reg <= start_best_ok;
      word_best_index_reg <= start_best_index;
      word_best_metric_reg <= start_best_metric;
      word_best_cnt_reg <= start_best_cnt;
      word_best_deg_reg <= start_best_deg;
      word_best_val_reg <= start_best_val;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_active_reg <= 1'b0;
      step_half_reg <= 1'b0;
      step_sym_reg <= {IDX_W{1'b0}};
      step_deg_reg <= {IDX_W{1'b0}};
    end else if (start) begin
      step_active_reg <= 1'b1;
      step_half_reg <= 1'b0;
      step_sym_reg <= {IDX_W{1'b0}};
      step_deg_reg <= mode_n - 1'b1;
    end else if (step_active_reg) begin
      if (!step_last_half) begin
        step_half_reg <= 1'b1;
      end else begin
        step_half_reg <= 1'b0;
        step_sym_reg  <= step_sym_reg + 1'b1;
        step_deg_reg  <= step_deg_reg - 1'b1;
        if (step_last_sym) begin
          step_active_reg <= 1'b0;
        end
      end
    end
  end

  // Stage 0: candidate differences from Y0 at this symbol
  reg [PMAX*SYM_W-1:0] lrb_hits;
  reg [SYM_W-1:0] cand_diff[0:LANES-1];
  reg [SYM_W-1:0] best_diff;
  integer q;
  integer lane;

  always @(*) begin
    for (q = 0; q < PMAX; q = q + 1) begin
      lrb_hits[q*SYM_W+:SYM_W] = {SYM_W{1'b0}};
      if (q < mode_p && word_lrb_pos_reg[q*POS_W+BIT_W+:IDX_W] == step_sym_reg) begin
        lrb_hits[q*SYM_W+:SYM_W] = {{(SYM_W - 1) {1'b0}}, 1'b1} << word_lrb_pos_reg[q*POS_W+:BIT_W];
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      cand_diff[lane] = flips_at(
        {step_half_reg, lane[3:0]}, lrb_hits
      ) ^ corr_at(
        list_cnt[lane*T_W+:T_W],
        list_deg[lane*CORR_W+:CORR_W],
        list_val[lane*CORR_W+:CORR_W],
        step_deg_reg
      );
    end
    best_diff = {SYM_W{1'b0}};
    if (word_best_ok_reg) begin
      best_diff = flips_at(word_best_index_reg, lrb_hits) ^
          corr_at(word_best_cnt_reg, word_best_deg_reg, word_best_val_reg, step_deg_reg);
    end
  end

  assign list_buf  = word_buf_reg;
  assign list_half = step_half_reg;

  reg diff_valid_reg;
  reg diff_half_reg;
  reg diff_last_half_reg;
  reg diff_last_sym_reg;
  reg [IDX_W-1:0] diff_sym_reg;
  reg [SYM_W-1:0] diff_cand_reg[0:LANES-1];
  reg [LANES-1:0] diff_ok_reg;
  reg [METRIC_W-1:0] diff_metric_reg[0:LANES-1];
  reg [SYM_W-1:0] diff_best_reg;
  reg [TAG_W-1:0] diff_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= step_active_reg;
    end
  end

  always @(posedge clk) begin
    if (step_active_reg) begin
      diff_half_reg <= step_half_reg;
      diff_last_half_reg <= step_last_half;
      diff_last_sym_reg <= step_last_sym;
      diff_sym_reg <= step_sym_reg;
      diff_best_reg <= best_diff;
      diff_tag_reg <= word_tag;
      diff_ok_reg <= list_ok;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        diff_cand_reg[lane]   <= cand_diff[lane];
        diff_metric_reg[lane] <= list_metric[lane*METRIC_W+:METRIC_W];
      end
    end
  end

  // Stage 1: disagreeing candidates and the first two tree levels, 16 to 4
  reg [KEY_W-1:0] leaf_key[0:SYM_W*LANES-1];
  reg [KEY_W-1:0] pair_key[0:SYM_W*LANES/2-1];
  reg [KEY_W-1:0] quad_key[0:SYM_W*LANES/4-1];
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        // Candidates that agree, or hold no result, give the all-ones key, so their
        // metric fields (never written for idle lanes) cannot reach the tree.
        if (diff_ok_reg[lane] && (diff_cand_reg[lane][bit_index] != diff_best_reg[bit_index])) begin
          leaf_key[bit_index*LANES+lane] = {1'b0, diff_metric_reg[lane]};
        end else begin
          leaf_key[bit_index*LANES+lane] = {KEY_W{1'b1}};
        end
      end
      for (lane = 0; lane < LANES / 2; lane = lane + 1) begin
        pair_key[bit_index*LANES/2+lane] =
            key_min(leaf_key[bit_index*LANES+2*lane], leaf_key[bit_index*LANES+2*lane+1]);
      end
      for (lane = 0; lane < LANES / 4; lane = lane + 1) begin
        quad_key[bit_index*LANES/4+lane] =
            key_min(pair_key[bit_index*LANES/2+2*lane], pair_key[bit_index*LANES/2+2*lane+1]);
      end
    end
  end

  reg quad_valid_reg;
  reg quad_half_reg;
  reg quad_last_half_reg;
  reg quad_last_sym_reg;
  reg [IDX_W-1:0] quad_sym_reg;
  reg [SYM_W-1:0] quad_best_reg;
  reg [TAG_W-1:0] quad_tag_reg;
  reg [KEY_W-1:0] quad_key_reg[0:SYM_W*LANES/4-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      quad_valid_reg <= 1'b0;
    end else begin
      quad_valid_reg <= diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (diff_valid_reg) begin
      quad_half_reg <= diff_half_reg;
      quad_last_half_reg <= diff_last_half_reg;
      quad_last_sym_reg <= diff_last_sym_reg;
      quad_sym_reg <= diff_sym_reg;
      quad_best_reg <= diff_best_reg;
      quad_tag_reg <= diff_tag_reg;
      for (lane = 0; lane < SYM_W * LANES / 4; lane = lane + 1) begin
        quad_key_reg[lane] <= quad_key[lane];
      end
    end
  end

  // Stage 2: 4 to 1 per bit, and the soft input is requested for the last half
  assign rd_en   = quad_valid_reg && quad_last_half_reg;
  assign rd_slot = quad_tag_reg[TAG_SLOT_LSB+:SLOT_W];
  assign rd_addr = quad_sym_reg;

  reg [KEY_W-1:0] bit_key[0:SYM_W-1];

  always @(*) begin
    for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
      bit_key[bit_index] = key_min(
        key_min(
          quad_key_reg[bit_index*4], quad_key_reg[bit_index*4+1]
        ),
        key_min(
          quad_key_reg[bit_index*4+2], quad_key_reg[bit_index*4+3])
      );
    end
  end

  reg min_valid_reg;
  reg min_half_reg;
  reg min_last_half_reg;
  reg min_last_sym_reg;
  reg [IDX_W-1:0] min_sym_reg;
  reg [SYM_W-1:0] min_best_reg;
  reg [TAG_W-1:0] min_tag_reg;
  reg [KEY_W-1:0] min_key_reg[0:SYM_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      min_valid_reg <= 1'b0;
    end else begin
      min_valid_reg <= quad_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (quad_valid_reg) begin
      min_half_reg <= quad_half_reg;
      min_last_half_reg <= quad_last_half_reg;
      min_last_sym_reg <= quad_last_sym_reg;
      min_sym_reg <= quad_sym_reg;
      min_best_reg <= quad_best_reg;
      min_tag_reg <= quad_tag_reg;
      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
        min_key_reg[bit_index] <= bit_key[bit_index];
      end
    end
  end


  // Stage 3: merge the halves, decision and reliability
  reg [KEY_W-1:0] half0_key_reg[0:SYM_W-1];
  reg [KEY_W-1:0] comp_key[0:SYM_W-1];
  reg [SYM_W-1:0] decision;
  reg [METRIC_W-1:0] reliability[0:SYM_W-1];

  always @(posedge clk) begin
    if (min_valid_reg && !min_last_half_reg) begin
      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
        half0_key_reg[bit_index] <= min_key_reg[bit_index];
      end
    end
  end

  always @(*) begin
    for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
      comp_key[bit_index] = min_half_reg ?
          key_min(half0_key_reg[bit_index], min_key_reg[bit_index]) : min_key_reg[bit_index];
      decision[bit_index] = rd_data[bit_index*SOFT_W+SOFT_W-1] ^ min_best_reg[bit_index];
      if (comp_key[bit_index][KEY_NONE]) begin
        reliability[bit_index] = {{(METRIC_W - `TSR_BETA_W) {1'b0}}, beta};
      end else begin
        reliability[bit_index] = comp_key[bit_index][METRIC_W-1:0] -
            min_tag_reg[TAG_METRIC_LSB+:METRIC_W];
      end
    end
  end

  reg out_valid_reg;
  reg out_last_reg;
  reg [IDX_W-1:0] out_sym_reg;
  reg [SYM_W-1:0] out_dec_reg;
  reg out_failed_reg;
  reg [IDX_W-1:0] out_word_reg;
  reg [SOFT_W*SYM_W-1:0] out_rin_reg;
  reg [METRIC_W-1:0] out_reliability_reg[0:SYM_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      out_valid_reg <= min_valid_reg && min_last_half_reg;
      out_last_reg  <= min_valid_reg && min_last_half_reg && min_last_sym_reg;
    end
  end

  always @(posedge clk) begin
    if (min_valid_reg && min_last_half_reg) begin
      out_sym_reg <= min_sym_reg;
      out_dec_reg <= decision;
      out_failed_reg <= !min_tag_reg[TAG_BEST_OK_BIT] && !min_tag_reg[TAG_BYPASS_BIT];
      out_word_reg <= min_tag_reg[TAG_INDEX_LSB+:IDX_W];
      out_rin_reg <= min_tag_reg[TAG_BYPASS_BIT] ? {SOFT_W * SYM_W{1'b0}} : rd_data;
      for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
        out_reliability_reg[bit_index] <= reliability[bit_index];
      end
    end
  end

  // Stage 4: W = sat(r' - R_in), and W = beta * d for a bypassed word, whose R_in was
  // replaced by zero in the stage register
  reg signed [SUM_W-1:0] signed_reliability;
  reg signed [SUM_W-1:0] soft_in;
  reg signed [SUM_W-1:0] extrinsic_sum;
  reg [SOFT_W*SYM_W-1:0] extrinsic;

  always @(*) begin
    for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
      signed_reliability = $signed({2'b00, out_reliability_reg[bit_index]});
      if (out_dec_reg[bit_index]) begin
        signed_reliability = -signed_reliability;
      end
      soft_in = {
        {(SUM_W - SOFT_W) {out_rin_reg[bit_index*SOFT_W+SOFT_W-1]}},
        out_rin_reg[bit_index*SOFT_W+:SOFT_W]
      };
      extrinsic_sum = signed_reliability - soft_in;
      if (extrinsic_sum > SOFT_MAX) begin
        extrinsic[bit_index*SOFT_W+:SOFT_W] = SOFT_MAX[SOFT_W-1:0];
      end else if (extrinsic_sum < SOFT_MIN) begin
        extrinsic[bit_index*SOFT_W+:SOFT_W] = SOFT_MIN[SOFT_W-1:0];
      end else begin
        extrinsic[bit_index*SOFT_W+:SOFT_W] = extrinsic_sum[SOFT_W-1:0];
      end
    end
  end

  reg wr_valid_reg;
  reg done_reg;
  reg failed_reg;
  reg [IDX_W-1:0] wr_word_reg;
  reg [IDX_W-1:0] wr_sym_reg;
  reg [SOFT_W*SYM_W-1:0] wr_ext_reg;
  reg [SYM_W-1:0] wr_dec_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      done_reg <= 1'b0;
      failed_reg <= 1'b0;
    end else begin
      wr_valid_reg <= out_valid_reg;
      done_reg <= out_last_reg;
      failed_reg <= out_last_reg && out_failed_reg;
    end
  end

  always @(posedge clk) begin
    if (out_valid_reg) begin
      wr_word_reg <= out_word_reg;
      wr_sym_reg  <= out_sym_reg;
      wr_ext_reg  <= extrinsic;
      wr_dec_reg  <= out_dec_reg;
    end
  end

  assign wr_valid = wr_valid_reg;
  assign wr_word = wr_word_reg;
  assign wr_sym = wr_sym_reg;
  assign wr_ext = wr_ext_reg;
  assign wr_dec = wr_dec_reg;
  assign done = done_reg;
  assign failed = failed_reg;

endmodule
