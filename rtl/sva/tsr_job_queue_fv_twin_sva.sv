// Job queue checker: jobs retire in push order with their own tag, mode, frame outcome and mark
`include "tsr_defs.vh"

module tsr_job_queue_fv_twin_sva (
    input logic clk,
    input logic rst_n,

    input logic push,
    input logic [`TSR_TAG_W-1:0] push_tag,
    input logic [`TSR_MODE_W-1:0] push_mode,
    input logic full,
    input logic [2:0] count,

    input logic load_valid,
    input logic [5:0] load_n,
    input logic load_marked,
    input logic load_done,
    input logic load_len_err,
    input logic load_dropped,
    input logic load_half,

    input logic head_valid,
    input logic head_loaded,
    input logic head_marked,
    input logic head_len_err,
    input logic head_dropped,
    input logic head_half,
    input logic [`TSR_TAG_W-1:0] head_tag,
    input logic [`TSR_MODE_W-1:0] head_mode,
    input logic pop,

    input logic mark_oldest,
    input logic any_unmarked
);

  localparam int DEPTH = `TSR_JOBS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reference queue, entry 0 the oldest
  logic [`TSR_TAG_W-1:0] tag_q[DEPTH];
  logic [`TSR_MODE_W-1:0] mode_q[DEPTH];
  logic [DEPTH-1:0] loaded_q;
  logic [DEPTH-1:0] marked_q;
  logic [DEPTH-1:0] len_err_q;
  logic [DEPTH-1:0] dropped_q;
  logic [DEPTH-1:0] half_q;
  int jobs_q;

  // Oldest job waiting for its frame, oldest unmarked job left after this cycle's pop
  int load_index;
  int mark_index;
  int popped;
  logic unmarked_any;

  always_comb begin
    load_index = DEPTH;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (i < jobs_q && !loaded_q[i]) load_index = i;
    end
    unmarked_any = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < jobs_q && !marked_q[i]) unmarked_any = 1'b1;
    end
    popped = (pop && jobs_q != 0) ? 1 : 0;
    mark_index = DEPTH;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (i >= popped && i < jobs_q && !marked_q[i]) mark_index = i;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_q   <= 0;
      loaded_q <= '0;
      marked_q <= '0;
    end else begin
      logic [`TSR_TAG_W-1:0] tags[DEPTH];
      logic [`TSR_MODE_W-1:0] modes[DEPTH];
      logic [DEPTH-1:0] loaded;
      logic [DEPTH-1:0] marked;
      logic [DEPTH-1:0] len_err;
      logic [DEPTH-1:0] dropped;
      logic [DEPTH-1:0] half;
      int jobs;

      tags = tag_q;
      modes = mode_q;
      loaded = loaded_q;
      marked = marked_q;
      len_err = len_err_q;
      dropped = dropped_q;
      half = half_q;
      jobs = jobs_q;

      if (load_done && load_index < DEPTH) begin
        loaded[load_index] = 1'b1;
        len_err[load_index] = load_len_err;
        dropped[load_index] = load_dropped;
        half[load_index] = load_half;
      end
      if (mark_oldest && mark_index < DEPTH) marked[mark_index] = 1'b1;

      if (popped != 0) begin
        for (int i = 0; i < DEPTH - 1; i++) begin
          tags[i] = tags[i+1];
          modes[i] = modes[i+1];
          loaded[i] = loaded[i+1];
          marked[i] = marked[i+1];
          len_err[i] = len_err[i+1];
          dropped[i] = dropped[i+1];
          half[i] = half[i+1];
        end
        loaded[DEPTH-1] = 1'b0;
        marked[DEPTH-1] = 1'b0;
        jobs = jobs - 1;
      end

      if (push && jobs_q != DEPTH) begin
        tags[jobs] = push_tag;
        modes[jobs] = push_mode;
        loaded[jobs] = 1'b0;
        marked[jobs] = 1'b0;
        jobs = jobs + 1;
      end

      tag_q <= tags;
      mode_q <= modes;
      loaded_q <= loaded;
      marked_q <= marked;
      len_err_q <= len_err;
      dropped_q <= dropped;
      half_q <= half;
      jobs_q <= jobs;
    end
  end

  // Contract of the callers
  a_load_waiting :
  assert property (load_done |-> load_index < DEPTH)
  else $error("load_done with no job waiting for its frame");

  // Counts and flags
  a_count :
  assert property (1'b1 |-> int'(count) == jobs_q && full == (jobs_q == DEPTH) &&
                   head_valid == (jobs_q != 0))
  else $error("job count %0d, reference queue holds %0d", $sampled(count), $sampled(jobs_q));

  a_any_unmarked :
  assert property (1'b1 |-> any_unmarked == unmarked_any)
  else $error("any_unmarked differs from the reference queue");

  a_load_valid :
  assert property (1'b1 |-> load_valid == (load_index < DEPTH))
  else $error("load_valid differs from the reference queue");

  // Each job in its own place
  a_head_job :
  assert property (head_valid |-> head_tag == tag_q[0] && head_mode == mode_q[0])
  else $error("head tag %0h, the oldest job has tag %0h", $sampled(head_tag), $sampled(tag_q[0]));

  a_head_flags :
  assert property (head_valid |-> head_loaded == loaded_q[0] && head_marked == marked_q[0])
  else $error("head loaded or marked flag differs from the oldest job");

  a_head_outcome :
  assert property (head_valid && loaded_q[0] |-> head_len_err == len_err_q[0] &&
                   head_dropped == dropped_q[0] && head_half == half_q[0])
  else $error("head frame outcome differs from the one its load reported");

  a_load_job :
  assert property (load_valid && load_index < DEPTH |->
                   load_n == mode_q[load_index][`TSR_MODE_N] && load_marked == marked_q[load_index])
  else $error("load side shows n %0d, the job waiting for its frame differs", $sampled(load_n));

endmodule

bind tsr_job_queue tsr_job_queue_fv_twin_sva u_job_queue_fv_twin_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_tag(push_tag),
    .push_mode(push_mode),
    .full(full),
    .count(count),
    .load_valid(load_valid),
    .load_n(load_n),
    .load_marked(load_marked),
    .load_done(load_done),
    .load_len_err(load_len_err),
    .load_dropped(load_dropped),
    .load_half(load_half),
    .head_valid(head_valid),
    .head_loaded(head_loaded),
    .head_marked(head_marked),
    .head_len_err(head_len_err),
    .head_dropped(head_dropped),
    .head_half(head_half),
    .head_tag(head_tag),
    .head_mode(head_mode),
    .pop(pop),
    .mark_oldest(mark_oldest),
    .any_unmarked(any_unmarked)
);
