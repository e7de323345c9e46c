`include "tsr_defs.vh"

// Iteration scheduler. A frame starts when the head job is loaded and unmarked, its decision half
// is free and the engines are idle. Each half-iteration dispatches one group of words every II
// cycles and closes at a barrier once every word is done and the cross syndromes have settled,
// where we pick the next half-iteration or the frame's end. Aborts are resolved here too.
module tsr_scheduler #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n,

    input head_valid,
    input head_loaded,
    input head_marked,
    input head_len_err,
    input head_dropped,
    input head_half,
    input [`TSR_TAG_W-1:0] head_tag,
    input [`TSR_MODE_W-1:0] head_mode,
    output pop,
    output mark_oldest,
    input any_unmarked,
    input abort_req,

    output fill_free,
    output fill_half,
    input  load_done,
    input  load_dropped,
    input  load_half,

    output disp_valid,
    output [`TSR_IDX_W-1:0] disp_group,
    output [ENGINES-1:0] disp_mask,
    output disp_cols,
    output disp_first,
    output disp_half,
    output [`TSR_IDX_W-1:0] disp_n,
    output [`TSR_ALPHA_W-1:0] disp_alpha,
    input disp_busy,

    output [`TSR_IDX_W-1:0] act_n,
    output [`TSR_R_W-1:0] act_r,
    output [`TSR_P_W-1:0] act_p,
    output act_bypass_en,
    output [`TSR_THR_W-1:0] act_thr,
    output [`TSR_BETA_W-1:0] act_beta,
    output act_cols,
    output act_dec_half,

    input [ENGINES-1:0] eng_done,
    input [ENGINES-1:0] eng_failed,
    input [ENGINES-1:0] eng_busy,

    output xs_start,
    input  xs_zero,

    output [1:0] rec_valid,
    output [2*`TSR_REC_W-1:0] rec,
    input rec_release,
    input rec_release_half,
    output decoding
);

  localparam IDX_W = `TSR_IDX_W;
  localparam WORD_W = IDX_W + 1;
  localparam R_W = `TSR_R_W;
  localparam P_W = `TSR_P_W;
  localparam HI_W = `TSR_HI_W;
  localparam TAG_W = `TSR_TAG_W;
  localparam ALPHA_W = `TSR_ALPHA_W;
  localparam BETA_W = `TSR_BETA_W;
  localparam ALPHA_TABLE_W = `TSR_HI_MAX * ALPHA_W;
  localparam BETA_TABLE_W = `TSR_HI_MAX * BETA_W;
  localparam REC_W = `TSR_REC_W;
  localparam ENGINE_SHIFT = $clog2(ENGINES);
  localparam COUNT_W = $clog2(ENGINES + 1);

  // Group spacing in cycles, minus one
  localparam TIMER_W = 7;
  localparam [TIMER_W-1:0] II_SHORT = `TSR_II - 1;
  localparam [TIMER_W-1:0] II_LONG = 2 * `TSR_II - 1;

  // xs_zero is valid four cycles after the last done pulse
  localparam SETTLE_W = 2;
  localparam [SETTLE_W-1:0] SETTLE_LAST = 2'd3;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_RUN = 2'd1;
  localparam [STATE_W-1:0] STATE_SETTLE = 2'd2;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;

  // Active set
  reg [TAG_W-1:0] act_tag_reg;
  reg [IDX_W-1:0] act_n_reg;
  reg [R_W-1:0] act_r_reg;
  reg [P_W-1:0] act_p_reg;
  reg [HI_W-1:0] act_cap_reg;
  reg act_early_stop_reg;
  reg act_bypass_en_reg;
  reg [`TSR_THR_W-1:0] act_thr_reg;
  reg [ALPHA_TABLE_W-1:0] act_alpha_reg;
  reg [BETA_TABLE_W-1:0] act_beta_reg;
  reg act_len_err_reg;
  reg act_smp_half_reg;
  reg act_marked_reg;
  reg act_cols_reg;

  // Half-iteration progress
  reg [HI_W-1:0] hi_reg;
  reg [WORD_W-1:0] word_base_reg;
  reg [TIMER_W-1:0] timer_reg;
  reg [IDX_W-1:0] done_count_reg;
  reg [IDX_W-1:0] fail_count_reg;
  reg [IDX_W-1:0] prev_fail_reg;
  reg [SETTLE_W-1:0] settle_reg;
  reg xs_start_reg;

  // Buffer halves and records
  reg [1:0] smp_full_reg;
  reg fill_half_reg;
  reg dec_half_reg;
  reg [1:0] rec_valid_reg;
  reg [2*REC_W-1:0] rec_reg;

  // Done and failed pulses this cycle
  reg [COUNT_W-1:0] done_pulses;
  reg [COUNT_W-1:0] fail_pulses;
  always @* begin : count_pulses
    integer e;
    done_pulses = {COUNT_W{1'b0}};
    fail_pulses = {COUNT_W{1'b0}};
    for (e = 0; e < ENGINES; e = e + 1) begin
      done_pulses = done_pulses + {{(COUNT_W - 1) {1'b0}}, eng_done[e]};
      fail_pulses = fail_pulses + {{(COUNT_W - 1) {1'b0}}, eng_done[e] & eng_failed[e]};
    end
  end

  wire [IDX_W-1:0] done_count_next = done_count_reg + {{(IDX_W - COUNT_W) {1'b0}}, done_pulses};
  wire [IDX_W-1:0] fail_count_next = fail_count_reg + {{(IDX_W - COUNT_W) {1'b0}}, fail_pulses};

  // Frame start and retire of a marked job
  wire state_idle = (state_reg == STATE_IDLE);
  wire rec_free = !rec_valid_reg[dec_half_reg];
  wire engines_idle = (eng_busy == {ENGINES{1'b0}}) && !disp_busy;
  wire head_ready = head_valid && head_loaded && !head_marked && !head_dropped;
  wire head_retire = head_valid && head_marked && (head_loaded || head_dropped);
  wire frame_start = state_idle && head_ready && rec_free && engines_idle;
  wire retire = state_idle && head_retire && rec_free;

  // Dispatch
  wire [WORD_W-1:0] act_n_wide = {1'b0, act_n_reg};
  wire words_left = (word_base_reg < act_n_wide);
  wire [IDX_W-1:0] words_dispatched = words_left ? word_base_reg[IDX_W-1:0] : act_n_reg;
  wire [TIMER_W-1:0] group_interval = (act_p_reg == `TSR_P_TWO_PASS) ? II_LONG : II_SHORT;
  wire timer_done = (timer_reg == {TIMER_W{1'b0}});
  wire state_run = (state_reg == STATE_RUN);
  wire dispatch = state_run && !act_marked_reg && words_left && timer_done && !disp_busy;

  reg [ENGINES-1:0] dispatch_mask;
  always @* begin : mask_words
    integer e;
    for (e = 0; e < ENGINES; e = e + 1) begin
      dispatch_mask[e] = (word_base_reg + e[WORD_W-1:0]) < act_n_wide;
    end
  end

  wire [`TSR_IDX_W-1:0] group_index = word_base_reg[`TSR_IDX_W-1:0] >> ENGINE_SHIFT;

  // Barrier and frame end
  // A marked frame skips the barrier and ends as soon as its dispatched words are done.
  wire half_done = state_run && !act_marked_reg && (done_count_next == act_n_reg);
  wire drain_done = state_run && act_marked_reg && (done_count_next == words_dispatched);
  wire settle_last = (state_reg == STATE_SETTLE) && (settle_reg == SETTLE_LAST);
  wire converged = (fail_count_reg == {IDX_W{1'b0}}) && xs_zero;
  wire frame_stop = act_marked_reg || (act_early_stop_reg && converged) || (hi_reg >= act_cap_reg);
  wire frame_end = drain_done || (settle_last && frame_stop);
  wire next_half = settle_last && !frame_stop;
  wire half_start = frame_start || next_half;

  // Abort target: the active frame, else a frame starting now, else the oldest unmarked job queued
  wire abort_active = abort_req && !state_idle && !act_marked_reg && !frame_end;
  wire abort_start = abort_req && frame_start;
  wire abort_queue = abort_req && !abort_active && !abort_start && any_unmarked;

  // Record of the ending frame
  // A drained frame counts its last half-iteration only if every word of it was dispatched.
  wire drained_half = (words_dispatched == act_n_reg);
  reg [HI_W-1:0] end_hi;
  reg [IDX_W-1:0] end_fail;
  always @* begin
    if (drain_done && !drained_half) begin
      end_hi   = hi_reg - 1'b1;
      end_fail = prev_fail_reg;
    end else begin
      end_hi   = hi_reg;
      end_fail = fail_count_next;
    end
  end

  reg [REC_W-1:0] rec_data;
  always @* begin
    rec_data = {REC_W{1'b0}};
    if (retire) begin
      rec_data[`TSR_REC_TAG] = head_tag;
      rec_data[`TSR_REC_N] = head_mode[`TSR_MODE_N];
      rec_data[`TSR_REC_K] = head_mode[`TSR_MODE_N] -
          {{(IDX_W - R_W) {1'b0}}, head_mode[`TSR_MODE_R]};
      rec_data[`TSR_REC_LENERR] = head_len_err;
      rec_data[`TSR_REC_ABORT] = 1'b1;
    end else begin
      rec_data[`TSR_REC_TAG] = act_tag_reg;
      rec_data[`TSR_REC_N] = act_n_reg;
      rec_data[`TSR_REC_K] = act_n_reg - {{(IDX_W - R_W) {1'b0}}, act_r_reg};
      rec_data[`TSR_REC_LENERR] = act_len_err_reg;
      rec_data[`TSR_REC_ABORT] = act_marked_reg;
      rec_data[`TSR_REC_HI] = end_hi;
      rec_data[`TSR_REC_CONV] = !act_marked_reg && converged;
      rec_data[`TSR_REC_FAIL] = end_fail;
    end
  end

  wire rec_write = frame_end || retire;

  // Sample half released by this cycle's end or retire
  wire smp_release = frame_end || (retire && !head_dropped);
  wire smp_release_half = frame_end ? act_smp_half_reg : head_half;
  wire smp_load = load_done && !load_dropped;

  // State
  always @* begin
    state_next = state_reg;
    case (state_reg)
      STATE_IDLE: begin
        if (frame_start) state_next = STATE_RUN;
      end
      STATE_RUN: begin
        if (drain_done) state_next = STATE_IDLE;
        else if (half_done) state_next = STATE_SETTLE;
      end
      STATE_SETTLE: begin
        if (frame_end) state_next = STATE_IDLE;
        else if (next_half) state_next = STATE_RUN;
      end
      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // Active set, loaded at frame start
  always @(posedge clk) begin
    if (!rst_n) begin
      act_tag_reg <= {TAG_W{1'b0}};
      act_n_reg <= {IDX_W{1'b0}};
      act_r_reg <= {R_W{1'b0}};
      act_p_reg <= {P_W{1'b0}};
      act_cap_reg <= {HI_W{1'b0}};
      act_early_stop_reg <= 1'b0;
      act_bypass_en_reg <= 1'b0;
      act_thr_reg <= {`TSR_THR_W{1'b0}};
      act_len_err_reg <= 1'b0;
      act_smp_half_reg <= 1'b0;
    end else if (frame_start) begin
      act_tag_reg <= head_tag;
      act_n_reg <= head_mode[`TSR_MODE_N];
      act_r_reg <= head_mode[`TSR_MODE_R];
      act_p_reg <= head_mode[`TSR_MODE_P];
      act_cap_reg <= head_mode[`TSR_MODE_CAP];
      act_early_stop_reg <= head_mode[`TSR_MODE_ES];
      act_bypass_en_reg <= head_mode[`TSR_MODE_BYP];
      act_thr_reg <= head_mode[`TSR_MODE_THR];
      act_len_err_reg <= head_len_err;
      act_smp_half_reg <= head_half;
    end
  end

  // The alpha and beta tables shift by one entry per half-iteration, so entry 0 is the current one.
  always @(posedge clk) begin
    if (!rst_n) begin
      act_alpha_reg <= {ALPHA_TABLE_W{1'b0}};
      act_beta_reg  <= {BETA_TABLE_W{1'b0}};
    end else if (frame_start) begin
      act_alpha_reg <= head_mode[`TSR_MODE_ALPHA];
      act_beta_reg  <= head_mode[`TSR_MODE_BETA];
    end else if (next_half) begin
      act_alpha_reg <= act_alpha_reg >> ALPHA_W;
      act_beta_reg  <= act_beta_reg >> BETA_W;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      act_marked_reg <= 1'b0;
    end else if (frame_start) begin
      act_marked_reg <= abort_start;
    end else if (abort_active) begin
      act_marked_reg <= 1'b1;
    end
  end

  // Half-iteration counters
  always @(posedge clk) begin
    if (!rst_n) begin
      hi_reg <= {HI_W{1'b0}};
      act_cols_reg <= 1'b0;
      prev_fail_reg <= {IDX_W{1'b0}};
    end else if (frame_start) begin
      hi_reg <= {{(HI_W - 1) {1'b0}}, 1'b1};
      act_cols_reg <= 1'b0;
      prev_fail_reg <= {IDX_W{1'b0}};
    end else if (next_half) begin
      hi_reg <= hi_reg + 1'b1;
      act_cols_reg <= !act_cols_reg;
      prev_fail_reg <= fail_count_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || half_start) begin
      word_base_reg <= {WORD_W{1'b0}};
      timer_reg <= {TIMER_W{1'b0}};
      done_count_reg <= {IDX_W{1'b0}};
      fail_count_reg <= {IDX_W{1'b0}};
    end else begin
      if (dispatch) begin
        word_base_reg <= word_base_reg + ENGINES[WORD_W-1:0];
        timer_reg <= group_interval;
      end else if (timer_reg != {TIMER_W{1'b0}}) begin
        timer_reg <= timer_reg - 1'b1;
      end
      done_count_reg <= done_count_next;
      fail_count_reg <= fail_count_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || half_done) begin
      settle_reg <= {SETTLE_W{1'b0}};
    end else if (state_reg == STATE_SETTLE) begin
      settle_reg <= settle_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      xs_start_reg <= 1'b0;
    end else begin
      xs_start_reg <= half_start;
    end
  end

  // Sample halves
  always @(posedge clk) begin
    if (!rst_n) begin
      smp_full_reg  <= 2'b00;
      fill_half_reg <= 1'b0;
    end else begin
      if (smp_release) smp_full_reg[smp_release_half] <= 1'b0;
      if (smp_load) begin
        smp_full_reg[load_half] <= 1'b1;
        fill_half_reg <= !load_half;
      end
    end
  end

  // Frame records
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 2'b00;
      dec_half_reg  <= 1'b0;
    end else begin
      if (rec_release) rec_valid_reg[rec_release_half] <= 1'b0;
      if (rec_write) begin
        rec_valid_reg[dec_half_reg] <= 1'b1;
        dec_half_reg <= !dec_half_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_reg <= {2 * REC_W{1'b0}};
    end else if (rec_write) begin
      rec_reg[dec_half_reg*REC_W+:REC_W] <= rec_data;
    end
  end

  // Outputs
  assign pop = frame_start || retire;
  assign mark_oldest = abort_queue;

  assign fill_free = !smp_full_reg[fill_half_reg];
  assign fill_half = fill_half_reg;

  assign disp_valid = dispatch;
  assign disp_group = group_index;
  assign disp_mask = dispatch_mask;
  assign disp_cols = act_cols_reg;
  assign disp_first = (hi_reg == {{(HI_W - 1) {1'b0}}, 1'b1});
  assign disp_half = act_smp_half_reg;
  assign disp_n = act_n_reg;
  assign disp_alpha = act_alpha_reg[ALPHA_W-1:0];

  assign act_n = act_n_reg;
  assign act_r = act_r_reg;
  assign act_p = act_p_reg;
  assign act_bypass_en = act_bypass_en_reg;
  assign act_thr = act_thr_reg;
  assign act_beta = act_beta_reg[BETA_W-1:0];
  assign act_cols = act_cols_reg;
  assign act_dec_half = dec_half_reg;

  assign xs_start = xs_start_reg;

  assign rec_valid = rec_valid_reg;
  assign rec = rec_reg;
  assign decoding = !state_idle;

endmodule
