// Bound checkers of the scheduler and the cross-syndrome accumulator
`include "tsr_defs.vh"

module tsr_sched_sva #(
    parameter ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic abort_req,
    input logic head_valid,
    input logic head_half,
    input logic pop,
    input logic load_half,
    input logic disp_valid,
    input logic [`TSR_IDX_W-1:0] disp_group,
    input logic [ENGINES-1:0] disp_mask,
    input logic [5:0] disp_n,
    input logic [2:0] act_p,
    input logic [ENGINES-1:0] eng_done,
    input logic [ENGINES-1:0] eng_busy,
    input logic xs_start,
    input logic rec_release,
    input logic rec_release_half,
    input logic decoding,
    input logic frame_start,
    input logic half_done,
    input logic settle_last,
    input logic frame_end,
    input logic rec_write,
    input logic dec_half_reg,
    input logic [1:0] rec_valid_reg,
    input logic [`TSR_REC_W-1:0] rec_data,
    input logic any_unmarked,
    input logic mark_oldest,
    input logic act_marked_reg,
    input logic smp_load,
    input logic smp_release,
    input logic smp_release_half,
    input logic [1:0] smp_full_reg
);

  localparam WORDS = 64;

  // Words of this cycle's dispatch
  logic [WORDS-1:0] words_now;
  logic [WORDS-1:0] words_expected;
  logic [7:0] words_now_count;
  logic [7:0] done_now_count;
  always_comb begin
    words_now = '0;
    words_now_count = '0;
    done_now_count = '0;
    for (int e = 0; e < ENGINES; e++) begin
      if (disp_valid && disp_mask[e]) begin
        words_now[disp_group*ENGINES+e] = 1'b1;
        words_now_count++;
      end
      if (eng_done[e]) done_now_count++;
    end
    words_expected = (WORDS'(1) << disp_n) - 1'b1;
  end

  // Dispatched words of the running half-iteration
  logic [WORDS-1:0] dispatched_q;
  logic [WORDS-1:0] dispatched_before;
  assign dispatched_before = xs_start ? '0 : dispatched_q;

  always_ff @(posedge clk) begin
    if (!rst_n) dispatched_q <= '0;
    else dispatched_q <= dispatched_before | words_now;
  end

  // Words in flight
  logic [7:0] in_flight_q;
  always_ff @(posedge clk) begin
    if (!rst_n) in_flight_q <= '0;
    else in_flight_q <= in_flight_q + words_now_count - done_now_count;
  end

  // Cycles since the last dispatch, saturating
  logic [7:0] since_dispatch_q;
  always_ff @(posedge clk) begin
    if (!rst_n) since_dispatch_q <= 8'd255;
    else if (disp_valid) since_dispatch_q <= 8'd1;
    else if (since_dispatch_q != 8'd255) since_dispatch_q <= since_dispatch_q + 8'd1;
  end

  wire [7:0] group_interval = (act_p == 3'd5) ? 8'd126 : 8'd63;

  // Dispatch exactly once per half-iteration
  a_dispatch_once :
  assert property (@(posedge clk) disable iff (!rst_n) (dispatched_before & words_now) == '0)
  else $error("a word was dispatched twice in one half-iteration");

  a_dispatch_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (words_now & ~words_expected) == '0)
  else $error("a dispatch holds a word index at or above n");

  // An empty group would read a bank row for no engine
  a_dispatch_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) !disp_valid || disp_mask != '0)
  else $error("a group was dispatched with no word");

  a_dispatch_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !settle_last || dispatched_q == words_expected)
  else $error("the barrier opened before every word was dispatched");

  a_dispatch_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      !disp_valid || since_dispatch_q >= group_interval)
  else $error("two groups dispatched closer than II");

  a_dispatch_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) !disp_valid || decoding)
  else $error("dispatch without an active frame");

  // Barrier
  a_done_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n) done_now_count <= in_flight_q)
  else $error("a done pulse for a word that is not in flight");

  a_barrier_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !settle_last || in_flight_q == '0)
  else $error("the barrier opened with words in flight");

  a_start_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      !xs_start || (in_flight_q == '0 && eng_busy == '0))
  else $error("a half-iteration started with words in flight");

  a_end_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_end || in_flight_q == done_now_count)
  else $error("a frame ended with words in flight");

  a_barrier_turnaround :
  assert property (@(posedge clk) disable iff (!rst_n)
      half_done |-> ##[1:10] (xs_start || !decoding))
  else $error("barrier turnaround above 10 cycles");

  // Records
  a_record_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rec_write || !rec_valid_reg[dec_half_reg])
  else $error("a frame record was written into a half in use");

  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rec_release || rec_valid_reg[rec_release_half])
  else $error("release of a frame record that is not valid");

  // Decoding job and its abort mark
  // A start or an end in the cycle of an abort takes effect first, so the target is chosen on
  // the state after them. Anything else goes to the oldest unmarked job of the queue.
  logic active_q;
  logic active_marked_q;
  wire  active_after = frame_start || (active_q && !frame_end);
  wire  active_marked_after = !frame_start && active_marked_q;
  wire  abort_to_active = abort_req && active_after && !active_marked_after;
  wire  abort_to_queue = abort_req && !abort_to_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      active_marked_q <= 1'b0;
    end else begin
      active_q <= active_after;
      active_marked_q <= active_after && (active_marked_after || abort_to_active);
    end
  end

  a_decoding_span :
  assert property (@(posedge clk) disable iff (!rst_n) decoding == active_q)
  else $error("DECODING does not span the frame from its start to its end");

  a_abort_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> act_marked_reg == active_marked_q)
  else
    $error(
        "decoding job marked %b, expected %b from the aborts seen",
        $sampled(
            act_marked_reg
        ),
        $sampled(
            active_marked_q
        )
    );

  a_abort_queue_only :
  assert property (@(posedge clk) disable iff (!rst_n) mark_oldest |-> abort_to_queue)
  else $error("a queued job was marked while the decoding job was the target");

  a_abort_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_to_queue && any_unmarked |-> mark_oldest)
  else $error("an abort with no decoding target left the oldest unmarked queued job alone");

  a_abort_stops_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> !active_marked_q)
  else $error("a group was dispatched for an aborted frame");

  a_abort_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end |-> rec_data[`TSR_REC_ABORT] == active_marked_q)
  else
    $error(
        "frame record ABORTED %b, expected %b",
        $sampled(
            rec_data[`TSR_REC_ABORT]
        ),
        $sampled(
            active_marked_q
        )
    );

  // Queue and sample halves
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !pop || head_valid)
  else $error("pop of an empty queue");

  a_start_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) !frame_start || smp_full_reg[head_half])
  else $error("a frame started on a sample half that is not loaded");

  a_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) !smp_load || !smp_full_reg[load_half])
  else $error("a frame was loaded into a full sample half");

  a_release_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !smp_release || smp_full_reg[smp_release_half])
  else $error("release of a sample half that is not full");

endmodule

module tsr_xsyn_sva #(
    parameter ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] act_n,
    input logic start,
    input logic [ENGINES-1:0] wr_valid,
    input logic [ENGINES*6-1:0] wr_sym
);

  logic lockstep;
  always_comb begin
    lockstep = 1'b1;
    for (int e = 1; e < ENGINES; e++) begin
      if (wr_valid[e] && wr_sym[e*6+:6] != wr_sym[5:0]) lockstep = 1'b0;
    end
  end

  a_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_valid & (wr_valid + 1'b1)) == '0)
  else $error("write-back engines are not the lowest of the group");

  a_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) lockstep)
  else $error("engines of a group wrote different stream indices");

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) !wr_valid[0] || wr_sym[5:0] < act_n)
  else $error("write-back stream index at or above n");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && wr_valid[0]))
  else $error("a write meets the clear of the accumulator");

endmodule

// Extrinsic hazard at the top level: a half-iteration other than a frame's first reads an element
// only after the previous half-iteration wrote it. We shadow the elements written in the running
// and the previous half-iteration at the frame store's write-back port and check every read of its
// engine stream against them.
module tsr_top_sched_sva #(
    parameter ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic disp_valid,
    input logic disp_first,
    input logic act_cols,
    input logic xs_start,
    input logic [ENGINES-1:0] eng_valid,
    input logic eng_first,
    input logic [ENGINES*6-1:0] eng_word,
    input logic [ENGINES-1:0] eng_wr_valid,
    input logic [ENGINES*6-1:0] eng_wr_word,
    input logic [ENGINES*6-1:0] eng_wr_sym
);

  localparam ELEMENTS = 64 * 64;

  function automatic int element(logic cols, logic [5:0] word, logic [5:0] sym);
    return cols ? {20'd0, sym, word} : {20'd0, word, sym};
  endfunction

  logic [ELEMENTS-1:0] written_q;
  logic [ELEMENTS-1:0] previous_q;
  logic stream_first_q;
  logic [5:0] stream_index_q;
  logic [5:0] stream_index;
  logic read_early;
  logic written_twice;
  logic [ELEMENTS-1:0] written_now;

  assign stream_index = eng_first ? 6'd0 : stream_index_q;

  always_comb begin
    read_early = 1'b0;
    written_twice = 1'b0;
    written_now = '0;
    for (int e = 0; e < ENGINES; e++) begin
      if (eng_valid[e] && !stream_first_q && !previous_q[element(
              act_cols, eng_word[e*6+:6], stream_index
          )]) begin
        read_early = 1'b1;
      end
      if (eng_wr_valid[e]) begin
        if (written_q[element(act_cols, eng_wr_word[e*6+:6], eng_wr_sym[e*6+:6])])
          written_twice = 1'b1;
        written_now[element(act_cols, eng_wr_word[e*6+:6], eng_wr_sym[e*6+:6])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
      previous_q <= '0;
      stream_first_q <= 1'b1;
      stream_index_q <= '0;
    end else begin
      if (xs_start) begin
        previous_q <= written_q | written_now;
        written_q  <= '0;
      end else begin
        written_q <= written_q | written_now;
      end
      if (disp_valid) stream_first_q <= disp_first;
      if (|eng_valid) stream_index_q <= stream_index + 6'd1;
    end
  end

  a_extrinsic_written :
  assert property (@(posedge clk) disable iff (!rst_n) !read_early)
  else $error("an extrinsic element was read before the previous half-iteration wrote it");

  a_extrinsic_once :
  assert property (@(posedge clk) disable iff (!rst_n) !written_twice)
  else $error("an element was written twice in one half-iteration");

endmodule

// Abort targets at the top level. We keep our own list of the jobs that have not finished
// decoding, the decoding one and those holding a queue entry, each with its mark, and compare
// the marks with the scheduler and the job queue in the cycle after every change.
module tsr_top_abort_sva (
    input logic clk,
    input logic rst_n,
    input logic job_push,
    input logic pop,
    input logic abort_req,
    input logic [2:0] job_count,
    input logic frame_start,
    input logic frame_end,
    input logic active_marked,
    input logic [2:0] queue_marked
);

  localparam int JOBS = `TSR_JOBS;

  logic [2:0] count_q;
  logic [JOBS-1:0] marked_q;
  logic active_q;
  logic active_marked_q;

  logic [2:0] count_next;
  logic [JOBS-1:0] marked_next;
  logic active_next;
  logic active_marked_next;
  logic target_found;

  always_comb begin
    count_next = count_q;
    marked_next = marked_q;
    active_next = active_q && !frame_end;
    active_marked_next = active_marked_q && active_next;
    target_found = 1'b0;

    // starts, ends and retirements first
    if (pop && count_next != 3'd0) begin
      marked_next = marked_next >> 1;
      count_next  = count_next - 3'd1;
    end
    if (frame_start) begin
      active_next = 1'b1;
      active_marked_next = 1'b0;
    end

    // then the abort
    if (abort_req) begin
      if (active_next && !active_marked_next) begin
        active_marked_next = 1'b1;
      end else begin
        for (int k = 0; k < JOBS; k++) begin
          if (!target_found && k < int'(count_next) && !marked_next[k]) begin
            marked_next[k] = 1'b1;
            target_found   = 1'b1;
          end
        end
      end
    end

    // a submit of this cycle is not yet a target
    if (job_push && count_next < 3'(JOBS)) begin
      marked_next[count_next[1:0]] = 1'b0;
      count_next = count_next + 3'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= 3'd0;
      marked_q <= '0;
      active_q <= 1'b0;
      active_marked_q <= 1'b0;
    end else begin
      count_q <= count_next;
      marked_q <= marked_next;
      active_q <= active_next;
      active_marked_q <= active_marked_next;
    end
  end

  // The queue marks oldest first, so its marked jobs are a run from the head
  logic queue_marks_match;
  always_comb begin
    queue_marks_match = 1'b1;
    for (int k = 0; k < JOBS; k++) begin
      if (k < int'(count_q) && marked_q[k] != (k < int'(queue_marked))) queue_marks_match = 1'b0;
    end
  end

  // Entering and leaving the queue
  a_submit_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> count_q < 3'(JOBS))
  else $error("a submit was taken while four jobs held the queue");

  a_start_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n) frame_start |-> !marked_q[0])
  else $error("an aborted job started decoding");

  a_retire_marked :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !frame_start |-> marked_q[0])
  else $error("a job that was not aborted left the queue without decoding");

  a_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) job_count == count_q)
  else $error("LEVEL.JOBS is %0d, %0d jobs expected", $sampled(job_count), $sampled(count_q));

  // Marks
  a_abort_decoding_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> active_marked == active_marked_q)
  else
    $error(
        "decoding job marked %b, expected %b", $sampled(active_marked), $sampled(active_marked_q)
    );

  a_abort_queued_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) queue_marks_match)
  else
    $error(
        "%0d of %0d queued jobs marked, expected marks %b, bit 0 the oldest",
        $sampled(
            queue_marked
        ),
        $sampled(
            count_q
        ),
        $sampled(
            marked_q
        )
    );

endmodule

bind tsr_scheduler tsr_sched_sva #(.ENGINES(ENGINES)) u_sched_sva (.*);
bind tsr_xsyn_acc tsr_xsyn_sva #(.ENGINES(ENGINES)) u_xsyn_sva (.*);
bind tsr_top tsr_top_sched_sva #(.ENGINES(ENGINES)) u_top_sched_sva (.*);
bind tsr_top tsr_top_abort_sva u_top_abort_sva (
    .clk(clk),
    .rst_n(rst_n),
    .job_push(job_push),
    .pop(pop),
    .abort_req(abort_req),
    .job_count(job_count),
    .frame_start(u_scheduler.frame_start),
    .frame_end(u_scheduler.frame_end),
    .active_marked(u_scheduler.act_marked_reg),
    .queue_marked(u_job_queue.marked_count_reg)
);
