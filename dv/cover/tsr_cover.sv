// Test plan cover points, bound into tsr_top
`include "tsr_defs.vh"

module tsr_cover #(
    parameter ENGINES = 4
) (
    input logic clk,
    input logic rst_n,

    // Frame start and end
    input logic frame_start,
    input logic [`TSR_MODE_W-1:0] head_mode,
    input logic frame_end,
    input logic [1:0] sched_state,
    input logic act_marked,
    input logic act_early_stop,
    input logic [`TSR_HI_W-1:0] hi,
    input logic [`TSR_HI_W-1:0] cap,
    input logic converged,

    // Aborts
    input logic abort_req,
    input logic abort_active,
    input logic abort_start,
    input logic any_unmarked,
    input logic mark_do,
    input logic [2:0] mark_age,
    input logic [2:0] loaded_count,

    // Host
    input logic submit_overflow,
    input logic submit_mode_error,
    input logic stat_full,
    input logic stat_push,
    input logic [31:0] stat_data,

    // Input and output
    input logic [1:0] input_state,
    input logic input_user_close,
    input logic input_held,
    input logic job_waiting,
    input logic len_err_event,
    input logic [2:0] output_state,
    input logic output_skid_valid,
    input logic m_axis_tvalid,
    input logic m_axis_tready,

    // Engines
    input logic [ENGINES-1:0] eng_done,
    input logic [ENGINES-1:0] eng_failed,
    input logic sel_valid,
    input logic sel_bypass,
    input logic min_valid,
    input logic min_last_half,
    input logic min_best_ok,
    input logic min_bypass,
    input logic [5:0] comp_none,
    input logic out_valid,
    input logic [5:0] out_dec,
    input logic [6*`TSR_SOFT_W-1:0] out_rin,
    input logic [6*`TSR_METRIC_W-1:0] out_reliability
);

  localparam [1:0] INPUT_IDLE = 2'd0;
  localparam [1:0] INPUT_FILL = 2'd2;
  localparam [1:0] INPUT_SKIP = 2'd3;
  localparam [1:0] SCHED_IDLE = 2'd0;
  localparam [1:0] SCHED_RUN = 2'd1;
  localparam [1:0] SCHED_SETTLE = 2'd2;
  localparam [2:0] OUTPUT_IDLE = 3'd0;
  localparam [2:0] OUTPUT_STATUS = 3'd2;
  localparam STALL_LONG = 1000;

  wire [5:0] start_n = head_mode[`TSR_MODE_N];
  wire [2:0] start_r = head_mode[`TSR_MODE_R];
  wire [2:0] start_p = head_mode[`TSR_MODE_P];
  wire normal_end = frame_end && !act_marked;

  // Abort target relative to the load side of the queue
  wire abort_loaded = mark_do && (mark_age < loaded_count);
  wire abort_loading = mark_do && (mark_age == loaded_count) && (input_state != INPUT_IDLE);
  wire abort_waiting = mark_do && !abort_loaded && !abort_loading;
  wire abort_no_target = abort_req && !abort_active && !abort_start && !any_unmarked;

  // Random initial state is ignored until the first reset has released
  logic released;
  initial released = 1'b0;
  always @(posedge clk) if (rst_n) released <= 1'b1;
  wire in_reset = released && !rst_n;
  wire live = released && rst_n;

  // Output backpressure run length
  int stall_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n || !(m_axis_tvalid && !m_axis_tready)) stall_cycles <= 0;
    else if (stall_cycles <= STALL_LONG) stall_cycles <= stall_cycles + 1;
  end

  // A beat left the output register while the skid entry held the next one
  logic skid_sent;
  always_ff @(posedge clk) skid_sent <= rst_n && output_skid_valid && m_axis_tvalid && m_axis_tready;

  // W before saturation in engine 0, one bit at a time
  logic [5:0] w_high;
  logic [5:0] w_low;
  always_comb begin
    for (int b = 0; b < 6; b++) begin
      int reliability;
      int soft_in;
      int sum;
      reliability = int'(out_reliability[b*`TSR_METRIC_W+:`TSR_METRIC_W]);
      soft_in = int'($signed(out_rin[b*`TSR_SOFT_W+:`TSR_SOFT_W]));
      sum = (out_dec[b] ? -reliability : reliability) - soft_in;
      w_high[b] = out_valid && (sum > `TSR_SOFT_MAX);
      w_low[b] = out_valid && (sum < -`TSR_SOFT_MAX);
    end
  end

  wire decided = min_valid && min_last_half && min_best_ok && !min_bypass;

  // Modes
  n_mod4_0: cover property (@(posedge clk) live && frame_start && start_n[1:0] == 2'd0);
  n_mod4_1: cover property (@(posedge clk) live && frame_start && start_n[1:0] == 2'd1);
  n_mod4_2: cover property (@(posedge clk) live && frame_start && start_n[1:0] == 2'd2);
  n_mod4_3: cover property (@(posedge clk) live && frame_start && start_n[1:0] == 2'd3);
  n_odd: cover property (@(posedge clk) live && frame_start && start_n[0]);
  n_min: cover property (@(posedge clk) live && frame_start && start_n == 6'd32);
  n_max: cover property (@(posedge clk) live && frame_start && start_n == 6'd63);
  r_3: cover property (@(posedge clk) live && frame_start && start_r == 3'd3);
  r_5: cover property (@(posedge clk) live && frame_start && start_r == 3'd5);
  r_7: cover property (@(posedge clk) live && frame_start && start_r == 3'd7);
  p_3: cover property (@(posedge clk) live && frame_start && start_p == 3'd3);
  p_4: cover property (@(posedge clk) live && frame_start && start_p == 3'd4);
  p_5: cover property (@(posedge clk) live && frame_start && start_p == 3'd5);

  // Stopping
  early_stop_taken: cover property (@(posedge clk) live && normal_end && act_early_stop && converged && hi < cap);
  cap_reached: cover property (@(posedge clk) live && normal_end && hi >= cap);
  cap_reached_unconverged: cover property (@(posedge clk) live && normal_end && hi >= cap && !converged);
  cap_one: cover property (@(posedge clk) live && normal_end && cap == 5'd1);
  cap_sixteen: cover property (@(posedge clk) live && normal_end && hi == 5'd16);

  // Words
  bypassed_word: cover property (@(posedge clk) live && sel_valid && sel_bypass);
  all_patterns_failed: cover property (@(posedge clk) live && |(eng_done & eng_failed));
  failed_word_reported: cover property (@(posedge clk) live && stat_push && stat_data[`TSR_STAT_FAIL] != 0);
  competitor_found: cover property (@(posedge clk) live && decided && !(&comp_none));
  beta_used: cover property (@(posedge clk) live && decided && |comp_none);
  w_saturated_high: cover property (@(posedge clk) live && |w_high);
  w_saturated_low: cover property (@(posedge clk) live && |w_low);

  // Aborts
  abort_waiting_job: cover property (@(posedge clk) live && abort_waiting);
  abort_loading_job: cover property (@(posedge clk) live && abort_loading);
  abort_loaded_job: cover property (@(posedge clk) live && abort_loaded);
  abort_in_run: cover property (@(posedge clk) live && abort_active && sched_state == SCHED_RUN);
  abort_in_settle: cover property (@(posedge clk) live && abort_active && sched_state == SCHED_SETTLE);
  abort_with_start: cover property (@(posedge clk) live && abort_start);
  abort_with_end: cover property (@(posedge clk) live && abort_req && frame_end);
  abort_no_job: cover property (@(posedge clk) live && abort_no_target);

  // Host
  status_fifo_full: cover property (@(posedge clk) live && stat_full);
  status_beat_held: cover property (@(posedge clk) live && stat_full && output_state == OUTPUT_STATUS);
  submit_refused_full: cover property (@(posedge clk) live && submit_overflow);
  submit_refused_mode: cover property (@(posedge clk) live && submit_mode_error);

  // Streams
  tlast_early: cover property (@(posedge clk) live && len_err_event && input_state == INPUT_FILL);
  tlast_late: cover property (@(posedge clk) live && len_err_event && input_state == INPUT_SKIP);
  tuser_closes_loading: cover property (@(posedge clk) live && input_user_close && input_state != INPUT_SKIP);
  tuser_closes_full: cover property (@(posedge clk) live && input_user_close && input_state == INPUT_SKIP);
  held_beat_waits: cover property (@(posedge clk) live && input_held && !job_waiting);
  load_decode_output_overlap: cover property (@(posedge clk)
      live && input_state != INPUT_IDLE && sched_state != SCHED_IDLE && output_state != OUTPUT_IDLE);
  output_stall_long: cover property (@(posedge clk) live && stall_cycles > STALL_LONG);
  output_slice_full: cover property (@(posedge clk) live && output_skid_valid && !m_axis_tready);
  output_slice_drains: cover property (@(posedge clk) live && skid_sent && m_axis_tvalid && m_axis_tready);

  // Reset
  reset_while_loading: cover property (@(posedge clk) in_reset && input_state != INPUT_IDLE);
  reset_while_decoding: cover property (@(posedge clk) in_reset && sched_state != SCHED_IDLE);
  reset_while_outputting: cover property (@(posedge clk) in_reset && output_state != OUTPUT_IDLE);

endmodule

bind tsr_top tsr_cover #(.ENGINES(ENGINES)) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .frame_start(u_scheduler.frame_start),
    .head_mode(head_mode),
    .frame_end(u_scheduler.frame_end),
    .sched_state(u_scheduler.state_reg),
    .act_marked(u_scheduler.act_marked_reg),
    .act_early_stop(u_scheduler.act_early_stop_reg),
    .hi(u_scheduler.hi_reg),
    .cap(u_scheduler.act_cap_reg),
    .converged(u_scheduler.converged),
    .abort_req(abort_req),
    .abort_active(u_scheduler.abort_active),
    .abort_start(u_scheduler.abort_start),
    .any_unmarked(any_unmarked),
    .mark_do(u_job_queue.mark_do),
    .mark_age(u_job_queue.mark_age),
    .loaded_count(u_job_queue.loaded_count_reg),
    .submit_overflow(u_apb_regs.submit_overflow),
    .submit_mode_error(u_apb_regs.submit_mode_error),
    .stat_full(stat_full),
    .stat_push(stat_push),
    .stat_data(stat_data),
    .input_state(u_input.state_reg),
    .input_user_close(u_input.close_user),
    .input_held(u_input.held_reg),
    .job_waiting(load_valid),
    .len_err_event(len_err_event),
    .output_state(u_output.state_reg),
    .output_skid_valid(u_output.skid_valid_reg),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .eng_done(eng_done),
    .eng_failed(eng_failed),
    .sel_valid(g_engine[0].u_engine.sel_valid),
    .sel_bypass(g_engine[0].u_engine.sel_bypass),
    .min_valid(g_engine[0].u_engine.u_soft_out.min_valid_reg),
    .min_last_half(g_engine[0].u_engine.u_soft_out.min_last_half_reg),
    .min_best_ok(g_engine[0].u_engine.u_soft_out.min_tag_reg[2]),
    .min_bypass(g_engine[0].u_engine.u_soft_out.min_tag_reg[3+`TSR_METRIC_W]),
    .comp_none({
      g_engine[0].u_engine.u_soft_out.comp_key[5][`TSR_METRIC_W],
      g_engine[0].u_engine.u_soft_out.comp_key[4][`TSR_METRIC_W],
      g_engine[0].u_engine.u_soft_out.comp_key[3][`TSR_METRIC_W],
      g_engine[0].u_engine.u_soft_out.comp_key[2][`TSR_METRIC_W],
      g_engine[0].u_engine.u_soft_out.comp_key[1][`TSR_METRIC_W],
      g_engine[0].u_engine.u_soft_out.comp_key[0][`TSR_METRIC_W]
    }),
    .out_valid(g_engine[0].u_engine.u_soft_out.out_valid_reg),
    .out_dec(g_engine[0].u_engine.u_soft_out.out_dec_reg),
    .out_rin(g_engine[0].u_engine.u_soft_out.out_rin_reg),
    .out_reliability({
      g_engine[0].u_engine.u_soft_out.out_reliability_reg[5],
      g_engine[0].u_engine.u_soft_out.out_reliability_reg[4],
      g_engine[0].u_engine.u_soft_out.out_reliability_reg[3],
      g_engine[0].u_engine.u_soft_out.out_reliability_reg[2],
      g_engine[0].u_engine.u_soft_out.out_reliability_reg[1],
      g_engine[0].u_engine.u_soft_out.out_reliability_reg[0]
    })
);
