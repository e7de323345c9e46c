// Test plan cover points of the read detector, bound into tsr_det_top
`include "tsr_det_defs.vh"

module tsr_det_cover (
    input logic clk,
    input logic rst_n,

    // Jobs as their pages open
    input logic job_pop,
    input logic [`TSR_DET_JOB_BITS-1:0] job_data,
    input logic page_open,
    input logic page_done,

    // Host
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic submit_overflow,
    input logic submit_mode_error,
    input logic status_full,
    input logic status_pop,

    // Input
    input logic [2:0] input_state,
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tlast,
    input logic s_axis_tuser,
    input logic [`TSR_DET_RAW_WORD_W-1:0] s_axis_tdata,
    input logic job_valid,
    input logic close_error,
    input logic open_from_held,
    input logic held_last,

    // Output
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic m_axis_tlast
);

  localparam [2:0] INPUT_IDLE = 3'd0;
  localparam [2:0] INPUT_PAGE = 3'd1;
  localparam [2:0] INPUT_LATE = 3'd3;
  localparam STALL_LONG = 1000;
  localparam LANES = 8;

  // Mode of the job taken by a page
  wire [`TSR_DET_W_W-1:0] width = job_data[`TSR_DET_MODE_W_LSB+:`TSR_DET_W_W];
  wire [`TSR_DET_H_W-1:0] height = job_data[`TSR_DET_MODE_H_LSB+:`TSR_DET_H_W];
  wire [`TSR_DET_S_W-1:0] stages = job_data[`TSR_DET_MODE_S_LSB+:`TSR_DET_S_W];
  wire [`TSR_DET_GAIN_W-1:0] gain = job_data[`TSR_DET_MODE_GAIN_LSB+:`TSR_DET_GAIN_W];

  logic eq_max, eq_min, tgt_max, tgt_min, weight_max;
  always_comb begin
    eq_max = 1'b0;
    eq_min = 1'b0;
    tgt_max = 1'b0;
    tgt_min = 1'b0;
    weight_max = 1'b0;
    for (int i = 0; i < `TSR_DET_EQ_TAPS; i++) begin
      eq_max |= `TSR_DET_EQ_TAP(job_data, i) == 8'h7f;
      eq_min |= `TSR_DET_EQ_TAP(job_data, i) == 8'h80;
    end
    for (int j = 0; j < `TSR_DET_TGT_TAPS; j++) begin
      tgt_max |= `TSR_DET_TGT_TAP(job_data, j) == 8'h7f;
      tgt_min |= `TSR_DET_TGT_TAP(job_data, j) == 8'h80;
    end
    for (int s = 0; s < `TSR_DET_STAGES; s++)
    weight_max |= `TSR_DET_WEIGHT(job_data, s) == {`TSR_DET_WEIGHT_W{1'b1}};
  end

  // Random initial state is ignored until the first reset has released
  logic released;
  initial released = 1'b0;
  always @(posedge clk) if (rst_n) released <= 1'b1;
  wire  live = released && rst_n;

  // First cycle of a reset
  logic was_live;
  always_ff @(posedge clk) was_live <= live;
  wire reset_edge = released && was_live && !rst_n;

  // Pages inside the block, and the mode of the page opened last
  logic [1:0] pages_inside;
  logic [`TSR_DET_JOB_BITS-1:0] last_job;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pages_inside <= 2'd0;
      last_job     <= '0;
    end else begin
      pages_inside <= pages_inside + page_open - page_done;
      if (job_pop) last_job <= job_data;
    end
  end
  wire behind_page = job_pop && pages_inside != 2'd0;
  wire [`TSR_DET_S_W-1:0] last_stages = last_job[`TSR_DET_MODE_S_LSB+:`TSR_DET_S_W];
  wire new_shape = width != last_job[`TSR_DET_MODE_W_LSB+:`TSR_DET_W_W]
                && height != last_job[`TSR_DET_MODE_H_LSB+:`TSR_DET_H_W];
  wire new_taps = job_data[`TSR_DET_MODE_EQ_LSB+:`TSR_DET_EQ_TAPS*`TSR_DET_EQ_TAP_W]
               != last_job[`TSR_DET_MODE_EQ_LSB+:`TSR_DET_EQ_TAPS*`TSR_DET_EQ_TAP_W];

  // Output page between its first and last beat
  logic output_open;
  always_ff @(posedge clk) begin
    if (!rst_n) output_open <= 1'b0;
    else if (m_axis_tvalid && m_axis_tready) output_open <= !m_axis_tlast;
  end

  // Where the last reset caught the block, kept up to the first cycle after it
  logic reset_in_page, reset_in_output;
  always_ff @(posedge clk) begin
    if (!released) begin
      reset_in_page   <= 1'b0;
      reset_in_output <= 1'b0;
    end else if (reset_edge) begin
      reset_in_page   <= input_state != INPUT_IDLE;
      reset_in_output <= output_open;
    end else if (live) begin
      reset_in_page   <= 1'b0;
      reset_in_output <= 1'b0;
    end
  end
  wire access_after_reset = live && !was_live && s_apb_psel && s_apb_penable;

  // Page buffer stall run length
  int  stall_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n || !m_axis_tvalid || m_axis_tready) stall_cycles <= 0;
    else stall_cycles <= stall_cycles + 1;
  end

  // Samples of an accepted beat
  wire accept = s_axis_tvalid && s_axis_tready;
  logic lane_max, lane_min;
  always_comb begin
    lane_max = 1'b0;
    lane_min = 1'b0;
    for (int k = 0; k < LANES; k++) begin
      lane_max |= s_axis_tdata[8*k+:8] == 8'h7f;
      lane_min |= s_axis_tdata[8*k+:8] == 8'h80;
    end
  end
  wire page_sample = accept && (input_state == INPUT_PAGE || (input_state == INPUT_IDLE && s_axis_tuser));

  // Page shapes
  cov_w32 :
  cover property (@(posedge clk) live && job_pop && width == 9'd32);
  cov_w33 :
  cover property (@(posedge clk) live && job_pop && width == 9'd33);
  cov_w378 :
  cover property (@(posedge clk) live && job_pop && width == 9'd378);
  cov_w384 :
  cover property (@(posedge clk) live && job_pop && width == 9'd384);
  cov_w_mod8_0 :
  cover property (@(posedge clk) live && job_pop && width[2:0] == 3'd0);
  cov_w_mod8_1 :
  cover property (@(posedge clk) live && job_pop && width[2:0] == 3'd1);
  cov_w_mod8_2 :
  cover property (@(posedge clk) live && job_pop && width[2:0] == 3'd2);
  cov_w_mod8_3 :
  cover property (@(posedge clk) live && job_pop && width[2:0] == 3'd3);
  cov_w_mod8_4 :
  cover property (@(posedge clk) live && job_pop && width[2:0] == 3'd4);
  cov_w_mod8_5 :
  cover property (@(posedge clk) live && job_pop && width[2:0] == 3'd5);
  cov_w_mod8_6 :
  cover property (@(posedge clk) live && job_pop && width[2:0] == 3'd6);
  cov_w_mod8_7 :
  cover property (@(posedge clk) live && job_pop && width[2:0] == 3'd7);
  cov_h4 :
  cover property (@(posedge clk) live && job_pop && height == 11'd4);
  cov_h63 :
  cover property (@(posedge clk) live && job_pop && height == 11'd63);
  cov_h1024 :
  cover property (@(posedge clk) live && job_pop && height == 11'd1024);
  cov_partial_stripe :
  cover property (@(posedge clk) live && job_pop && height[1:0] != 2'd0);

  // Stages
  cov_s1 :
  cover property (@(posedge clk) live && job_pop && stages == 2'd1);
  cov_s2 :
  cover property (@(posedge clk) live && job_pop && stages == 2'd2);
  cov_s3 :
  cover property (@(posedge clk) live && job_pop && stages == 2'd3);
  cov_s3_to_s1 :
  cover property (@(posedge clk) live && behind_page && last_stages == 2'd3 && stages == 2'd1);
  cov_s1_to_s3 :
  cover property (@(posedge clk) live && behind_page && last_stages == 2'd1 && stages == 2'd3);
  cov_s3_to_s1_new_mode :
  cover property (@(posedge clk)
    live && behind_page && last_stages == 2'd3 && stages == 2'd1 && new_shape && new_taps);
  cov_s1_to_s3_new_mode :
  cover property (@(posedge clk)
    live && behind_page && last_stages == 2'd1 && stages == 2'd3 && new_shape && new_taps);

  // Page ends on the input
  cov_tlast_early :
  cover property (@(posedge clk)
    live && input_state == INPUT_PAGE && accept && s_axis_tlast && !s_axis_tuser && close_error);
  cov_tlast_late :
  cover property (@(posedge clk)
    live && input_state == INPUT_LATE && accept && s_axis_tlast && !s_axis_tuser);
  cov_tlast_lost :
  cover property (@(posedge clk) live && input_state == INPUT_LATE && accept && s_axis_tuser);
  cov_tuser_mid_page :
  cover property (@(posedge clk) live && input_state == INPUT_PAGE && accept && s_axis_tuser);
  cov_cut_by_one_beat :
  cover property (@(posedge clk) live && open_from_held && held_last);
  cov_one_beat_page :
  cover property (@(posedge clk)
    live && input_state == INPUT_IDLE && accept && s_axis_tuser && s_axis_tlast);
  cov_beat_before_start :
  cover property (@(posedge clk) live && input_state == INPUT_IDLE && accept && !s_axis_tuser);
  cov_page_without_job :
  cover property (@(posedge clk)
    live && input_state == INPUT_IDLE && s_axis_tvalid && s_axis_tuser && !job_valid);

  // Queues
  cov_status_full :
  cover property (@(posedge clk) live && status_full);
  cov_status_full_pop :
  cover property (@(posedge clk) live && status_full && status_pop);
  cov_queue_full :
  cover property (@(posedge clk) live && submit_overflow);
  cov_mode_error :
  cover property (@(posedge clk) live && submit_mode_error);

  // Extreme values
  cov_sample_max :
  cover property (@(posedge clk) live && page_sample && lane_max);
  cov_sample_min :
  cover property (@(posedge clk) live && page_sample && lane_min);
  cov_sample_zero :
  cover property (@(posedge clk) live && page_sample && s_axis_tdata == '0);
  cov_eq_tap_max :
  cover property (@(posedge clk) live && job_pop && eq_max);
  cov_eq_tap_min :
  cover property (@(posedge clk) live && job_pop && eq_min);
  cov_tgt_tap_max :
  cover property (@(posedge clk) live && job_pop && tgt_max);
  cov_tgt_tap_min :
  cover property (@(posedge clk) live && job_pop && tgt_min);
  cov_weight_max :
  cover property (@(posedge clk) live && job_pop && weight_max);
  cov_gain_max :
  cover property (@(posedge clk) live && job_pop && gain == 8'hff);

  // Stalls and resets
  cov_long_stall :
  cover property (@(posedge clk) live && stall_cycles == STALL_LONG);
  cov_reset_mid_page :
  cover property (@(posedge clk) reset_edge && input_state != INPUT_IDLE);
  cov_reset_mid_output :
  cover property (@(posedge clk) reset_edge && output_open);
  cov_access_after_reset_mid_page :
  cover property (@(posedge clk) access_after_reset && reset_in_page);
  cov_access_after_reset_mid_output :
  cover property (@(posedge clk) access_after_reset && reset_in_output);

endmodule

bind tsr_det_top tsr_det_cover u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .job_pop(job_pop),
    .job_data(job_data),
    .page_open(page_open),
    .page_done(page_done),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .submit_overflow(u_apb_regs.submit_overflow),
    .submit_mode_error(u_apb_regs.submit_mode_error),
    .status_full(status_full),
    .status_pop(u_apb_regs.status_pop),
    .input_state(u_input.state_reg),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .s_axis_tdata(s_axis_tdata),
    .job_valid(job_valid),
    .close_error(u_input.close_error),
    .open_from_held(u_input.open_from_held),
    .held_last(u_input.held_last_reg),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast)
);
