// Formal harness of the job queue: jobs retire in push order with their own tag, mode and mark
`include "tsr_defs.vh"

// We keep only counts of the whole queue (jobs held, frames consumed, jobs marked) and follow
// one watched job, chosen freely at its push, through the queue. Frames pair with jobs in
// submission order and an abort marks the oldest unmarked job, so the consumed and the marked
// jobs are each a run from the oldest, and the watched job's position decides which events are
// its own.
module tsr_fv_job_queue #(
    parameter LEMMAS = 1
) (
    input clk,
    input push,
    input [`TSR_TAG_W-1:0] push_tag,
    input [`TSR_MODE_W-1:0] push_mode,
    input load_done,
    input load_len_err,
    input load_dropped,
    input load_half,
    input pop,
    input mark_oldest,
    input watch
);

  localparam [2:0] DEPTH = `TSR_JOBS;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire full;
  wire [2:0] count;
  wire load_valid;
  wire [5:0] load_n;
  wire load_marked;
  wire head_valid;
  wire head_loaded;
  wire head_marked;
  wire head_len_err;
  wire head_dropped;
  wire head_half;
  wire [`TSR_TAG_W-1:0] head_tag;
  wire [`TSR_MODE_W-1:0] head_mode;
  wire any_unmarked;

  tsr_job_queue dut (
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

  // Queue counts
  reg [2:0] jobs_reg;
  reg [2:0] consumed_reg;
  reg [2:0] marked_reg;

  // Contract: no push to a full queue, no pop of an empty one, and a load_done only while a job
  // waits for its frame. A pop may take a head whose frame is not consumed, and a head whose frame
  // ends in the same cycle, although the scheduler never does either.
  always @(*) begin
    if (rst_n) begin
      assume (!push || jobs_reg != DEPTH);
      assume (!pop || jobs_reg != 3'd0);
      assume (!load_done || consumed_reg < jobs_reg);
    end
  end

  // The mark goes to the oldest unmarked job left after this cycle's pop, if there is one
  wire [2:0] jobs_popped = jobs_reg - pop;
  wire [2:0] marked_popped = (pop && marked_reg != 3'd0) ? marked_reg - 3'd1 : marked_reg;
  wire mark_taken = mark_oldest && (marked_popped < jobs_popped);

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_reg <= 3'd0;
      consumed_reg <= 3'd0;
      marked_reg <= 3'd0;
    end else begin
      jobs_reg <= jobs_popped + push;
      consumed_reg <= consumed_reg + load_done - (pop && (consumed_reg != 3'd0 || load_done));
      marked_reg <= marked_popped + mark_taken;
    end
  end

  // Watched job
  reg watched_reg;
  reg [1:0] ahead_reg;
  reg [`TSR_TAG_W-1:0] watched_tag_reg;
  reg [`TSR_MODE_W-1:0] watched_mode_reg;
  reg watched_loaded_reg;
  reg watched_marked_reg;
  reg watched_len_err_reg;
  reg watched_dropped_reg;
  reg watched_half_reg;

  wire at_head = watched_reg && (ahead_reg == 2'd0);
  wire at_load = watched_reg && !watched_loaded_reg && (consumed_reg == {1'b0, ahead_reg});
  wire [1:0] ahead_popped = (pop && ahead_reg != 2'd0) ? ahead_reg - 2'd1 : ahead_reg;
  wire watched_mark = watched_reg && !watched_marked_reg && mark_taken &&
      (marked_popped == {1'b0, ahead_popped});

  always @(posedge clk) begin
    if (!rst_n) begin
      watched_reg <= 1'b0;
    end else if (!watched_reg) begin
      if (push && watch) begin
        watched_reg <= 1'b1;
        ahead_reg <= jobs_popped[1:0];
        watched_tag_reg <= push_tag;
        watched_mode_reg <= push_mode;
        watched_loaded_reg <= 1'b0;
        watched_marked_reg <= 1'b0;
      end
    end else if (pop && at_head) begin
      watched_reg <= 1'b0;
    end else begin
      ahead_reg <= ahead_popped;
      if (watched_mark) watched_marked_reg <= 1'b1;
      if (load_done && at_load) begin
        watched_loaded_reg <= 1'b1;
        watched_len_err_reg <= load_len_err;
        watched_dropped_reg <= load_dropped;
        watched_half_reg <= load_half;
      end
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      a_count : assert (count == jobs_reg);
      a_full : assert (full == (jobs_reg == DEPTH));
      a_head_valid : assert (head_valid == (jobs_reg != 3'd0));
      a_load_valid : assert (load_valid == (consumed_reg < jobs_reg));
      a_any_unmarked : assert (any_unmarked == (marked_reg < jobs_reg));
      a_head_loaded : assert (head_loaded == (consumed_reg != 3'd0));
      a_head_marked : assert (head_marked == (marked_reg != 3'd0));
      a_load_marked : assert (!load_valid || load_marked == (marked_reg > consumed_reg));

      a_head_tag : assert (!at_head || head_tag == watched_tag_reg);
      a_head_mode : assert (!at_head || head_mode == watched_mode_reg);
      a_head_mark : assert (!at_head || head_marked == watched_marked_reg);
      a_head_outcome :
      assert (!at_head || !watched_loaded_reg || (head_len_err == watched_len_err_reg &&
          head_dropped == watched_dropped_reg && head_half == watched_half_reg));
      a_load_job :
      assert (!at_load || (load_n == watched_mode_reg[`TSR_MODE_N] &&
          load_marked == watched_marked_reg));
    end
  end

  // Lemmas: the counts are the queue's own, the watched job sits ahead_reg places behind the head
  // with its tag, mode and outcome, and its flags follow from the two runs
  wire [1:0] watched_ptr = dut.head_ptr_reg + ahead_reg;

  always @(posedge clk) begin
    if (rst_n && LEMMAS) begin
      l_runs : assert (jobs_reg <= DEPTH && consumed_reg <= jobs_reg && marked_reg <= jobs_reg);
      l_count :
      assert (dut.count_reg == jobs_reg && dut.loaded_count_reg == consumed_reg &&
          dut.marked_count_reg == marked_reg);
      l_position : assert (!watched_reg || {1'b0, ahead_reg} < jobs_reg);
      l_loaded : assert (!watched_reg || watched_loaded_reg == (consumed_reg > {1'b0, ahead_reg}));
      l_marked : assert (!watched_reg || watched_marked_reg == (marked_reg > {1'b0, ahead_reg}));
      l_tag : assert (!watched_reg || dut.tag_reg[watched_ptr] == watched_tag_reg);
      l_mode : assert (!watched_reg || dut.mode_reg[watched_ptr] == watched_mode_reg);
      l_outcome :
      assert (!watched_reg || !watched_loaded_reg ||
          (dut.len_err_reg[watched_ptr] == watched_len_err_reg &&
          dut.dropped_reg[watched_ptr] == watched_dropped_reg &&
          dut.half_reg[watched_ptr] == watched_half_reg));
    end
  end

  // Reachability: the watched job retires marked from a wrapped queue, unmarked from a full one,
  // takes a mark that skips a popped head, and waits for its frame while an older job is popped
  // in the cycle its frame ends
  always @(posedge clk) begin
    if (rst_n) begin
      c_retire_marked : cover (pop && at_head && watched_marked_reg && dut.head_ptr_reg == 2'd3);
      c_retire_last :
      cover (pop && at_head && watched_loaded_reg && !watched_marked_reg &&
          jobs_reg == DEPTH && load_done);
      c_mark_skip : cover (watched_mark && pop && marked_reg == 3'd0);
      c_pop_loading :
      cover (pop && load_done && consumed_reg == 3'd0 && watched_reg && ahead_reg == 2'd1);
    end
  end

endmodule
