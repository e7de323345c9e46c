// Formal harness of the scheduler: dispatch once and the barrier
`include "tsr_defs.vh"

// The specification's frame sizes start at 32 (TSR_NMIN). The scheduler's word counters and
// compares do not depend on the size, so we let n range from NMIN = 5 up. Short frames keep the
// cover traces short, and sizes that are not a multiple of the engine count leave a partial
// last group. The proof is by induction, so its cost does not grow with the frame.
module tsr_fv_sched #(
    parameter ENGINES = 4,
    parameter NMIN = 5,
    parameter NMAX = 63,
    parameter CHECK_INTERVAL = 0
) (
    input clk,
    input head_valid,
    input head_loaded,
    input head_marked,
    input head_len_err,
    input head_dropped,
    input head_half,
    input [5:0] head_n,
    input [2:0] head_r,
    input [2:0] head_p,
    input [`TSR_HI_W-1:0] head_cap,
    input head_early_stop,
    input any_unmarked,
    input abort_req,
    input load_done,
    input load_dropped,
    input load_half,
    input [ENGINES-1:0] done_req,
    input [ENGINES-1:0] eng_failed,
    input xs_zero,
    input rec_release,
    input rec_release_half
);

  localparam E = ENGINES;
  localparam WORDS = 64;
  localparam FLIGHT_W = 7;
  localparam [6:0] MIN_LATENCY = 7'd126;

  `include "tsr_fv_sched_dut.svh"

  // Frame store: busy for n - 1 cycles after a dispatch, free again in the last stream cycle
  reg [5:0] stream_left_reg;
  assign disp_busy = (stream_left_reg != 6'd0);

  always @(posedge clk) begin
    if (!rst_n) stream_left_reg <= 6'd0;
    else if (disp_valid) stream_left_reg <= disp_n - 6'd1;
    else if (disp_busy) stream_left_reg <= stream_left_reg - 6'd1;
  end

  // Engines: a done pulse retires one word in flight, any number of cycles after its dispatch.
  // For the interval check an engine's last word takes at least 126 cycles, which real engines
  // exceed at n >= 32 (stream, one sweep and write-back alone take 147). Older words of a busy
  // engine may finish at any time, which covers every real order.
  reg [E*FLIGHT_W-1:0] flight_reg;
  reg [E*7-1:0] since_issue_reg;
  reg [E*6-1:0] done_reg;

  genvar e;
  generate
    for (e = 0; e < E; e = e + 1) begin : g_engine
      wire [FLIGHT_W-1:0] flight = flight_reg[e*FLIGHT_W+:FLIGHT_W];
      wire issue = disp_valid && disp_mask[e];

      wire [6:0] since_issue = since_issue_reg[e*7+:7];
      wire swept = !CHECK_INTERVAL || (flight > {{(FLIGHT_W - 1) {1'b0}}, 1'b1}) ||
          (since_issue >= MIN_LATENCY);

      assign eng_busy[e] = (flight != {FLIGHT_W{1'b0}});
      assign eng_done[e] = done_req[e] && eng_busy[e] && swept;

      always @(posedge clk) begin
        if (!rst_n) flight_reg[e*FLIGHT_W+:FLIGHT_W] <= {FLIGHT_W{1'b0}};
        else flight_reg[e*FLIGHT_W+:FLIGHT_W] <= flight + issue - eng_done[e];
      end

      always @(posedge clk) begin
        if (!rst_n) since_issue_reg[e*7+:7] <= 7'd127;
        else if (issue) since_issue_reg[e*7+:7] <= 7'd1;
        else if (since_issue != 7'd127) since_issue_reg[e*7+:7] <= since_issue + 7'd1;
      end

      // Words of this engine dispatched and done in the running half-iteration
      wire [5:0] done = done_reg[e*6+:6];
      wire [6:0] issued = (dut.words_dispatched + E - 1 - e) / E;

      always @(posedge clk) begin
        if (!rst_n || dut.half_start) done_reg[e*6+:6] <= 6'd0;
        else done_reg[e*6+:6] <= done + eng_done[e];
      end

      always @(posedge clk) begin
        if (rst_n) begin
          l_engine_done : assert (!decoding || done <= issued);
          l_engine_flight : assert (decoding ? (flight == issued - done) : (flight == 7'd0));
        end
      end
    end
  endgenerate

  // Legal environment
  always @(*) begin
    assume (head_n >= NMIN && head_n <= NMAX);
    if (rec_release) assume (rec_valid[rec_release_half]);
    if (load_done && !load_dropped) assume (fill_free && (load_half == fill_half));
  end

  // Words of this cycle's dispatch
  reg [WORDS-1:0] words_now;
  reg words_outside;
  reg [4:0] done_now_count;
  reg [7:0] in_flight;
  reg [7:0] done_sum;
  reg [8:0] word;
  integer engine;

  always @(*) begin
    words_now = {WORDS{1'b0}};
    words_outside = 1'b0;
    done_now_count = 5'd0;
    in_flight = 8'd0;
    done_sum = 8'd0;
    word = 9'd0;
    for (engine = 0; engine < E; engine = engine + 1) begin
      if (disp_valid && disp_mask[engine]) begin
        word = disp_group * E + engine;
        if (word >= disp_n) words_outside = 1'b1;
        else words_now[word[5:0]] = 1'b1;
      end
      done_now_count = done_now_count + eng_done[engine];
      in_flight = in_flight + flight_reg[engine*FLIGHT_W+:FLIGHT_W];
      done_sum = done_sum + done_reg[engine*6+:6];
    end
  end

  wire [WORDS-1:0] words_expected = ({{(WORDS - 1) {1'b0}}, 1'b1} << act_n) - 1'b1;
  wire [WORDS-1:0] words_so_far = ({{(WORDS - 1) {1'b0}}, 1'b1} << dut.words_dispatched) - 1'b1;

  // Words dispatched in the running half-iteration
  reg [WORDS-1:0] dispatched_reg;
  wire [WORDS-1:0] dispatched_before = xs_start ? {WORDS{1'b0}} : dispatched_reg;

  always @(posedge clk) begin
    if (!rst_n) dispatched_reg <= {WORDS{1'b0}};
    else dispatched_reg <= dispatched_before | words_now;
  end

  // Cycles since the last dispatch, saturating
  reg [7:0] since_dispatch_reg;

  always @(posedge clk) begin
    if (!rst_n) since_dispatch_reg <= 8'd255;
    else if (disp_valid) since_dispatch_reg <= 8'd1;
    else if (since_dispatch_reg != 8'd255) since_dispatch_reg <= since_dispatch_reg + 8'd1;
  end

  wire [7:0] group_interval = (act_p == 3'd5) ? 8'd126 : 8'd63;

  // Properties, named as in the scheduler's bound checker
  always @(posedge clk) begin
    if (rst_n) begin
      a_dispatch_once : assert ((dispatched_before & words_now) == {WORDS{1'b0}});
      a_dispatch_in_frame : assert (!words_outside);
      a_dispatch_size : assert (!disp_valid || (disp_n == act_n));
      a_dispatch_complete : assert (!dut.settle_last || (dispatched_reg == words_expected));
      a_dispatch_decoding : assert (!disp_valid || decoding);
      a_barrier_in_flight : assert (!dut.settle_last || (in_flight == 8'd0));
      a_start_in_flight : assert (!xs_start || ((in_flight == 8'd0) && (eng_busy == {E{1'b0}})));
      a_end_in_flight : assert (!dut.frame_end || (in_flight == done_now_count));
      if (CHECK_INTERVAL) begin
        a_dispatch_interval : assert (!disp_valid || (since_dispatch_reg >= group_interval));
      end
    end
  end

  // Reachability of the checked events
  always @(posedge clk) begin
    if (rst_n) begin
      c_partial_group : cover (disp_valid && !disp_mask[E-1]);
      c_barrier : cover (dut.settle_last);
      c_next_half : cover (xs_start && dut.hi_reg == 2);
      c_drain : cover (dut.drain_done && in_flight != 8'd0);
    end
  end

  // Lemmas that make the proof inductive: the dispatched words are a prefix, and every one of
  // them not yet done is in flight
  always @(posedge clk) begin
    if (rst_n) begin
      l_size : assert (!decoding || (act_n >= NMIN && act_n <= NMAX));
      l_prefix : assert (!decoding || xs_start || (dispatched_reg == words_so_far));
      l_base : assert (dut.word_base_reg % E == 0 && dut.word_base_reg < act_n + E);
      l_in_flight : assert (decoding ? (in_flight == dut.words_dispatched - dut.done_count_reg) :
          (in_flight == 8'd0));
      l_done_sum : assert (!decoding || done_sum == dut.done_count_reg);
      l_done_count : assert (!decoding || dut.done_count_reg <= dut.words_dispatched);
      l_stream : assert (stream_left_reg <= act_n);
      if (CHECK_INTERVAL) begin
        l_timer_zero : assert (dut.timer_reg != 7'd0 || since_dispatch_reg >= group_interval);
        l_timer_range : assert (dut.timer_reg < group_interval);
        l_timer : assert (dut.timer_reg == 7'd0 || since_dispatch_reg + dut.timer_reg == group_interval);
        l_since : assert (since_issue_reg[6:0] == ((since_dispatch_reg > 8'd127) ? 7'd127 : since_dispatch_reg));
        l_idle : assert (flight_reg[FLIGHT_W-1:0] != {FLIGHT_W{1'b0}} || since_issue_reg[6:0] >= MIN_LATENCY);
      end
    end
  end

endmodule
