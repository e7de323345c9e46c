// The scheduler under proof, its reset and its mode vector, shared by the scheduler harnesses

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Mode vector: the tables, threshold and tag only travel with the frame, so they are tied off
  wire [`TSR_MODE_W-1:0] head_mode;
  assign head_mode[`TSR_MODE_N] = head_n;
  assign head_mode[`TSR_MODE_R] = head_r;
  assign head_mode[`TSR_MODE_P] = head_p;
  assign head_mode[`TSR_MODE_CAP] = head_cap;
  assign head_mode[`TSR_MODE_ES] = head_early_stop;
  assign head_mode[`TSR_MODE_BYP] = 1'b0;
  assign head_mode[`TSR_MODE_THR] = {`TSR_THR_W{1'b0}};
  assign head_mode[`TSR_MODE_ALPHA] = {(`TSR_MODE_BETA_LSB - `TSR_MODE_ALPHA_LSB) {1'b0}};
  assign head_mode[`TSR_MODE_BETA] = {(`TSR_MODE_W - `TSR_MODE_BETA_LSB) {1'b0}};

  wire pop;
  wire mark_oldest;
  wire fill_free;
  wire fill_half;
  wire disp_valid;
  wire [`TSR_IDX_W-1:0] disp_group;
  wire [E-1:0] disp_mask;
  wire disp_cols;
  wire disp_first;
  wire disp_half;
  wire [5:0] disp_n;
  wire [`TSR_ALPHA_W-1:0] disp_alpha;
  wire [5:0] act_n;
  wire [2:0] act_r;
  wire [2:0] act_p;
  wire act_bypass_en;
  wire [`TSR_THR_W-1:0] act_thr;
  wire [`TSR_BETA_W-1:0] act_beta;
  wire act_cols;
  wire act_dec_half;
  wire xs_start;
  wire [1:0] rec_valid;
  wire [2*`TSR_REC_W-1:0] rec;
  wire decoding;
  wire [E-1:0] eng_done;
  wire [E-1:0] eng_busy;
  wire disp_busy;

  tsr_scheduler #(
      .ENGINES(E)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_loaded(head_loaded),
      .head_marked(head_marked),
      .head_len_err(head_len_err),
      .head_dropped(head_dropped),
      .head_half(head_half),
      .head_tag({`TSR_TAG_W{1'b0}}),
      .head_mode(head_mode),
      .pop(pop),
      .mark_oldest(mark_oldest),
      .any_unmarked(any_unmarked),
      .abort_req(abort_req),
      .fill_free(fill_free),
      .fill_half(fill_half),
      .load_done(load_done),
      .load_dropped(load_dropped),
      .load_half(load_half),
      .disp_valid(disp_valid),
      .disp_group(disp_group),
      .disp_mask(disp_mask),
      .disp_cols(disp_cols),
      .disp_first(disp_first),
      .disp_half(disp_half),
      .disp_n(disp_n),
      .disp_alpha(disp_alpha),
      .disp_busy(disp_busy),
      .act_n(act_n),
      .act_r(act_r),
      .act_p(act_p),
      .act_bypass_en(act_bypass_en),
      .act_thr(act_thr),
      .act_beta(act_beta),
      .act_cols(act_cols),
      .act_dec_half(act_dec_half),
      .eng_done(eng_done),
      .eng_failed(eng_failed),
      .eng_busy(eng_busy),
      .xs_start(xs_start),
      .xs_zero(xs_zero),
      .rec_valid(rec_valid),
      .rec(rec),
      .rec_release(rec_release),
      .rec_release_half(rec_release_half),
      .decoding(decoding)
  );
