// Test plan cover points of the retry engine, bound into tsr_retry_top
`include "tsr_retry_defs.vh"

module tsr_retry_cover #(
    parameter SLOTS = 2
) (
    input logic clk,
    input logic rst_n,

    // Jobs and statuses
    input logic job_pop,
    input logic [`TSR_RETRY_OP_W-1:0] job_op_in,
    input logic status_push,
    input logic [`TSR_RETRY_STAT_BITS-1:0] status_data,
    input logic status_full,
    input logic [SLOTS*`TSR_RETRY_K_W-1:0] slot_k,

    // Running job
    input logic run_start,
    input logic run_abort,
    input logic beats_done,
    input logic issue_valid,
    input logic issue_zero,
    input logic [`TSR_RETRY_ADDR_W-1:0] issue_addr,
    input logic page_open,

    // Owed pages
    input logic forgive_req,
    input logic [`TSR_RETRY_OWED_W-1:0] owed_count
);

  localparam OP_W = `TSR_RETRY_OP_W;
  localparam K_W = `TSR_RETRY_K_W;
  localparam SLOT_W = `TSR_RETRY_SLOT_W;
  localparam [1:0] ABORT_NONE = 2'd0;
  localparam [1:0] ABORT_BEFORE = 2'd1;
  localparam [1:0] ABORT_INSIDE = 2'd2;
  localparam [1:0] ABORT_FILL = 2'd3;

  // Random initial state is ignored until the first reset has released
  logic released;
  initial released = 1'b0;
  always @(posedge clk) if (rst_n) released <= 1'b1;
  wire live = released && rst_n;

  // Status word fields
  wire [OP_W-1:0] status_op = status_data[`TSR_RETRY_STAT_OP_LSB+:OP_W];
  wire [SLOT_W-1:0] status_slot = status_data[`TSR_RETRY_STAT_SLOT_LSB+:SLOT_W];
  wire [K_W-1:0] status_k = status_data[`TSR_RETRY_STAT_K_LSB+:K_W];
  wire committed = status_data[`TSR_RETRY_STAT_COMMITTED_BIT];
  wire len_err = status_data[`TSR_RETRY_STAT_LEN_ERR_BIT];
  wire mode_err = status_data[`TSR_RETRY_STAT_MODE_ERR_BIT];
  wire aborted = status_data[`TSR_RETRY_STAT_ABORTED_BIT];
  wire clean = !len_err && !mode_err && !aborted;

  // The job between its pop and its status. Jobs run one at a time, and the next pop comes at
  // the earliest in the cycle of the status push, so one record is enough.
  logic job_open;
  logic job_ran;
  logic job_issued;
  logic job_filled;
  logic job_done;
  logic [1:0] job_abort;
  logic [OP_W-1:0] job_op;

  wire job_takes_page = job_op != `TSR_RETRY_OP_READOUT;
  wire data_issue = issue_valid && !issue_zero;

  // A beat after the first that issues with no page open is zero fill after an early end
  wire fill_issue = data_issue && job_takes_page && !page_open && issue_addr != '0;

  // Where an abort finds the running job. A READOUT counts its beats as inside.
  logic [1:0] abort_where;
  always_comb begin
    if (job_takes_page && page_open) abort_where = ABORT_INSIDE;
    else if (job_issued) abort_where = job_takes_page ? ABORT_FILL : ABORT_INSIDE;
    else abort_where = ABORT_BEFORE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      job_ran <= 1'b0;
      job_issued <= 1'b0;
      job_filled <= 1'b0;
      job_done <= 1'b0;
      job_abort <= ABORT_NONE;
      job_op <= '0;
    end else if (job_pop) begin
      job_open <= 1'b1;
      job_ran <= 1'b0;
      job_issued <= 1'b0;
      job_filled <= 1'b0;
      job_done <= 1'b0;
      job_abort <= ABORT_NONE;
      job_op <= job_op_in;
    end else begin
      if (status_push) job_open <= 1'b0;
      if (run_start) job_ran <= 1'b1;
      if (data_issue) job_issued <= 1'b1;
      if (fill_issue) job_filled <= 1'b1;
      if (beats_done) job_done <= 1'b1;
      if (run_abort) job_abort <= abort_where;
    end
  end

  // The record above would mix two jobs otherwise
  a_one_job :
  assert property (@(posedge clk) disable iff (!rst_n) !job_pop || !job_open || status_push)
  else $error("job popped before the previous job's status was pushed");

  // A job aborted in the queue never runs, so it lost its page before it opened
  wire [1:0] lost = job_ran ? job_abort : ABORT_BEFORE;

  // Outcome of the status pushed this cycle
  wire push = live && status_push;
  wire is_start = status_op == `TSR_RETRY_OP_START;
  wire is_combine = status_op == `TSR_RETRY_OP_COMBINE;
  wire is_readout = status_op == `TSR_RETRY_OP_READOUT;
  wire done_ok = push && committed && clean;
  wire readout_ok = push && is_readout && clean && !committed && job_ran;
  wire early = push && len_err && job_filled;
  wire late = push && len_err && !job_filled;
  wire abort_before = push && aborted && lost == ABORT_BEFORE;
  wire abort_inside = push && aborted && lost == ABORT_INSIDE;
  wire abort_fill = push && aborted && lost == ABORT_FILL;

  // Each slot's k as its last status gave it
  logic [K_W-1:0] k_seen[`TSR_RETRY_SLOTS_MAX];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < `TSR_RETRY_SLOTS_MAX; s++) k_seen[s] <= '0;
    end else if (status_push) begin
      k_seen[status_slot] <= status_k;
    end
  end
  wire [K_W-1:0] k_before = k_seen[status_slot];

  logic every_slot_held;
  always_comb begin
    every_slot_held = 1'b1;
    for (int s = 0; s < SLOTS; s++) every_slot_held &= slot_k[s*K_W+:K_W] != '0;
  end

  // START outcomes
  cov_start_committed :
  cover property (@(posedge clk) done_ok && is_start);
  cov_start_len_early :
  cover property (@(posedge clk) early && is_start);
  cov_start_len_late :
  cover property (@(posedge clk) late && is_start);
  cov_start_abort_before_page :
  cover property (@(posedge clk) abort_before && is_start);
  cov_start_abort_in_page :
  cover property (@(posedge clk) abort_inside && is_start);
  cov_start_abort_in_fill :
  cover property (@(posedge clk) abort_fill && is_start);

  // COMBINE outcomes
  cov_combine_committed :
  cover property (@(posedge clk) done_ok && is_combine);
  cov_combine_len_early :
  cover property (@(posedge clk) early && is_combine);
  cov_combine_len_late :
  cover property (@(posedge clk) late && is_combine);
  cov_combine_mode_error :
  cover property (@(posedge clk) push && mode_err && is_combine);
  cov_combine_abort_before_page :
  cover property (@(posedge clk) abort_before && is_combine);
  cov_combine_abort_in_page :
  cover property (@(posedge clk) abort_inside && is_combine);
  cov_combine_abort_in_fill :
  cover property (@(posedge clk) abort_fill && is_combine);

  // READOUT outcomes, which take no page
  cov_readout_done :
  cover property (@(posedge clk) readout_ok);
  cov_readout_mode_error :
  cover property (@(posedge clk) push && mode_err && is_readout);
  cov_readout_abort_before_beats :
  cover property (@(posedge clk) abort_before && is_readout);
  cov_readout_abort_in_beats :
  cover property (@(posedge clk) abort_inside && is_readout);

  // Owed pages, pass count and status FIFO
  cov_owed_forgiven :
  cover property (@(posedge clk) live && forgive_req && owed_count != '0);
  cov_forgive_meets_abort :
  cover property (@(posedge clk) live && forgive_req && run_abort);
  cov_owed_at_max :
  cover property (@(posedge clk) live && owed_count == '1);
  cov_k_reaches_16 :
  cover property (@(posedge clk)
    done_ok && is_combine && status_k == K_W'(`TSR_RETRY_K_MAX) && k_before == K_W'(`TSR_RETRY_K_MAX - 1));
  cov_k_stays_16 :
  cover property (@(posedge clk)
    done_ok && is_combine && status_k == K_W'(`TSR_RETRY_K_MAX) && k_before == K_W'(`TSR_RETRY_K_MAX));
  cov_status_full :
  cover property (@(posedge clk) live && status_full);
  cov_status_full_job_waits :
  cover property (@(posedge clk) live && status_full && job_done && !status_push);

  // Builds, each point in the build of its SLOTS only
  wire top_slot_commit = done_ok && int'(status_slot) == SLOTS - 1;
  wire all_held = live && every_slot_held;

  if (SLOTS == 1) begin : g_slots_1
    cov_slots_1_commit :
    cover property (@(posedge clk) top_slot_commit);
  end
  if (SLOTS == 2) begin : g_slots_2
    cov_slots_2_top_slot_commit :
    cover property (@(posedge clk) top_slot_commit);
    cov_slots_2_all_held :
    cover property (@(posedge clk) all_held);
  end
  if (SLOTS == 3) begin : g_slots_3
    cov_slots_3_top_slot_commit :
    cover property (@(posedge clk) top_slot_commit);
    cov_slots_3_all_held :
    cover property (@(posedge clk) all_held);
  end
  if (SLOTS == 4) begin : g_slots_4
    cov_slots_4_top_slot_commit :
    cover property (@(posedge clk) top_slot_commit);
    cov_slots_4_all_held :
    cover property (@(posedge clk) all_held);
  end

endmodule

bind tsr_retry_top tsr_retry_cover #(
    .SLOTS(SLOTS)
) u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .job_pop(job_pop),
    .job_op_in(job_data[`TSR_RETRY_JOB_OP_LSB+:`TSR_RETRY_OP_W]),
    .status_push(status_push),
    .status_data(status_data),
    .status_full(status_full),
    .slot_k(slot_k),
    .run_start(run_start),
    .run_abort(run_abort),
    .beats_done(beats_done),
    .issue_valid(issue_valid),
    .issue_zero(issue_zero),
    .issue_addr(issue_addr),
    .page_open(u_input.page_open),
    .forgive_req(forgive_req),
    .owed_count(owed_count)
);
