// Formal harness of the scheduler: a started frame ends within its cycle budget at every cap
`include "tsr_defs.vh"

// Engines answer each word in order, no sooner than n and no later than L cycles after its
// dispatch. A half-iteration then ends within H = 1 + (G - 1) S + L + 4 cycles and a frame within
// cap H, whatever the aborts, early stop and cross syndromes do. HALF proves H with engines that
// keep the ages of their words. FRAME takes H as proven, leaves the engines free and proves the
// frame bound and the cap.
module tsr_fv_sched_progress #(
    parameter ENGINES = 4,
    parameter NMIN = `TSR_NMIN,
    parameter FRAME = 0,
    // L = 2n + LATENCY_ADD, or 3n + LATENCY_ADD_LONG at p = 5. Smaller offsets give short failing
    // traces on broken copies of the scheduler.
    parameter LATENCY_ADD = 100,
    parameter LATENCY_ADD_LONG = 163,
    parameter LEMMAS = 1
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
  localparam SHIFT = $clog2(E);
  localparam SLOTS = 4;
  localparam AGE_W = 9;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam HALF_W = 14;
  localparam FRAME_W = 18;

  `include "tsr_fv_sched_dut.svh"

  // Legal modes and environment
  always @(*) begin
    assume (head_n >= NMIN && head_n <= `TSR_NMAX);
    assume (head_p >= 3'd3 && head_p <= 3'd5);
    assume (head_cap >= 5'd1 && head_cap <= `TSR_HI_MAX);
    if (rec_release) assume (rec_valid[rec_release_half]);
    if (load_done && !load_dropped) assume (fill_free && (load_half == fill_half));
  end

  // Budget of the active mode. Products are written as shifts and adds of the narrow operand,
  // because a multiplier makes the induction step stall in the solver.
  function [HALF_W-1:0] times_spacing(input long, input [HALF_W-1:0] count);
    times_spacing = long ? (count << 7) - (count << 1) : (count << 6) - count;
  endfunction

  function [FRAME_W-1:0] times_halves(input [`TSR_HI_W-1:0] halves, input [HALF_W-1:0] cycles);
    integer bit_index;
    begin
      times_halves = {FRAME_W{1'b0}};
      for (bit_index = 0; bit_index < `TSR_HI_W; bit_index = bit_index + 1) begin
        if (halves[bit_index]) times_halves = times_halves + ({4'd0, cycles} << bit_index);
      end
    end
  endfunction

  wire long_spacing = (act_p == 3'd5);
  wire [AGE_W-1:0] n_age = {3'd0, act_n};
  wire [AGE_W-1:0] spacing = long_spacing ? 9'd126 : 9'd63;
  wire [AGE_W-1:0] latency = long_spacing ? (n_age << 1) + n_age + LATENCY_ADD_LONG :
      (n_age << 1) + LATENCY_ADD;
  wire [HALF_W-1:0] groups = ({8'd0, act_n} + E - 1) >> SHIFT;
  wire [HALF_W-1:0] half_bound = 14'd5 + times_spacing(
      long_spacing, groups - 14'd1
  ) + {5'd0, latency};
  wire [FRAME_W-1:0] frame_bound = times_halves(dut.act_cap_reg, half_bound);
  wire [FRAME_W-1:0] frame_before = times_halves(dut.hi_reg - 5'd1, half_bound);

  // Stream of the last dispatch, busy for n - 1 cycles after it
  reg [5:0] stream_left_reg;
  reg [5:0] stream_n_reg;
  assign disp_busy = (stream_left_reg != 6'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_left_reg <= 6'd0;
      stream_n_reg <= 6'd0;
    end else if (disp_valid) begin
      stream_left_reg <= disp_n - 6'd1;
      stream_n_reg <= disp_n;
    end else if (disp_busy) begin
      stream_left_reg <= stream_left_reg - 6'd1;
    end
  end

  // Cycle counts
  reg [  AGE_W-1:0] since_dispatch_reg;
  reg [ HALF_W-1:0] half_age_reg;
  reg [FRAME_W-1:0] frame_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_dispatch_reg <= AGE_MAX;
      half_age_reg <= {HALF_W{1'b0}};
      frame_age_reg <= {FRAME_W{1'b0}};
    end else begin
      if (disp_valid) since_dispatch_reg <= 9'd1;
      else if (since_dispatch_reg != AGE_MAX) since_dispatch_reg <= since_dispatch_reg + 9'd1;

      if (dut.half_start) half_age_reg <= 14'd1;
      else if (decoding && half_age_reg != {HALF_W{1'b1}}) half_age_reg <= half_age_reg + 14'd1;

      if (dut.frame_start) frame_age_reg <= 18'd1;
      else if (decoding && frame_age_reg != {FRAME_W{1'b1}}) frame_age_reg <= frame_age_reg + 18'd1;
    end
  end

  reg [E*3-1:0] flight_reg;
  reg [7:0] in_flight;
  integer engine;

  always @(*) begin
    in_flight = 8'd0;
    for (engine = 0; engine < E; engine = engine + 1) begin
      in_flight = in_flight + flight_reg[engine*3+:3];
    end
  end

  wire state_run = (dut.state_reg == 2'd1);
  wire state_settle = (dut.state_reg == 2'd2);
  wire marked = dut.act_marked_reg;

  genvar e;
  genvar j;
  generate
    if (FRAME) begin : g_frame
      // Free engines: a done pulse retires one word in flight at any time
      for (e = 0; e < E; e = e + 1) begin : g_engine
        wire [2:0] flight = flight_reg[e*3+:3];

        assign eng_busy[e] = (flight != 3'd0);
        assign eng_done[e] = done_req[e] && eng_busy[e];

        always @(posedge clk) begin
          if (!rst_n) flight_reg[e*3+:3] <= 3'd0;
          else flight_reg[e*3+:3] <= flight - eng_done[e] + (disp_valid && disp_mask[e]);
        end
      end

      // Proven by the HALF task
      always @(*) begin
        if (rst_n && decoding) assume (half_age_reg <= half_bound);
      end

      always @(posedge clk) begin
        if (rst_n) begin
          a_frame_bound : assert (!decoding || frame_age_reg <= frame_bound);
          a_cap : assert (!decoding || (dut.hi_reg >= 5'd1 && dut.hi_reg <= dut.act_cap_reg));
          if (LEMMAS) begin
            l_frame : assert (!decoding || frame_age_reg <= frame_before + {4'd0, half_age_reg});
          end
        end
      end

    end else begin : g_half
      // Engines: ages of the words in flight, oldest in slot 0
      reg [E*SLOTS*AGE_W-1:0] ages_reg;
      reg [E*AGE_W-1:0] since_issue_reg;

      for (e = 0; e < E; e = e + 1) begin : g_engine
        wire [2:0] flight = flight_reg[e*3+:3];
        wire [AGE_W-1:0] since_issue = since_issue_reg[e*AGE_W+:AGE_W];
        wire [AGE_W-1:0] oldest = ages_reg[e*SLOTS*AGE_W+:AGE_W];
        wire issue = disp_valid && disp_mask[e];
        wire [2:0] flight_kept = flight - eng_done[e];

        assign eng_busy[e] = (flight != 3'd0);
        assign eng_done[e] = done_req[e] && eng_busy[e] && (oldest >= n_age);

        // The oldest word must be done by its deadline
        always @(*) begin
          if (rst_n && eng_busy[e] && oldest >= latency) assume (done_req[e]);
        end

        always @(posedge clk) begin
          if (!rst_n) flight_reg[e*3+:3] <= 3'd0;
          else flight_reg[e*3+:3] <= flight_kept + issue;
        end

        always @(posedge clk) begin
          if (!rst_n) since_issue_reg[e*AGE_W+:AGE_W] <= AGE_MAX;
          else if (issue) since_issue_reg[e*AGE_W+:AGE_W] <= 9'd1;
          else if (since_issue != AGE_MAX) since_issue_reg[e*AGE_W+:AGE_W] <= since_issue + 9'd1;
        end

        for (j = 0; j < SLOTS; j = j + 1) begin : g_slot
          wire [AGE_W-1:0] age = ages_reg[(e*SLOTS+j)*AGE_W+:AGE_W];
          wire [AGE_W-1:0] behind;
          wire [AGE_W-1:0] shifted = eng_done[e] ? behind : age;

          if (j + 1 < SLOTS) begin : g_behind
            assign behind = ages_reg[(e*SLOTS+j+1)*AGE_W+:AGE_W];

            always @(posedge clk) begin
              if (rst_n && LEMMAS) begin
                l_age_spacing : assert (j + 1 >= flight || age >= behind + spacing);
              end
            end
          end else begin : g_last
            assign behind = AGE_MAX;
          end

          always @(posedge clk) begin
            if (issue && flight_kept == j) ages_reg[(e*SLOTS+j)*AGE_W+:AGE_W] <= 9'd1;
            else if (shifted != AGE_MAX) ages_reg[(e*SLOTS+j)*AGE_W+:AGE_W] <= shifted + 9'd1;
            else ages_reg[(e*SLOTS+j)*AGE_W+:AGE_W] <= AGE_MAX;
          end

          always @(posedge clk) begin
            if (rst_n && LEMMAS) begin
              l_age_bound : assert (j >= flight || age <= latency);
              l_age_newest : assert (j + 1 != flight || age == since_issue);
            end
          end
        end

        always @(posedge clk) begin
          if (rst_n) begin
            a_engine_room : assert (!issue || flight_kept < SLOTS);
            if (LEMMAS) begin
              l_engine_flight : assert (flight <= SLOTS);
              l_engine_idle : assert (eng_busy[e] || since_issue >= {3'd0, stream_n_reg});
              l_engine_since : assert (since_issue >= since_dispatch_reg);
              l_engine_frame : assert (decoding || !eng_busy[e]);
              if (e == 0) l_engine_first : assert (since_issue == since_dispatch_reg);
            end
          end
        end
      end

      // Cycles left in the running half-iteration, at most
      wire [HALF_W-1:0] timer_wide = {7'd0, dut.timer_reg};
      wire [HALF_W-1:0] since_wide = {5'd0, since_dispatch_reg};
      wire [HALF_W-1:0] latency_wide = {5'd0, latency};
      wire [HALF_W-1:0] groups_sent = {7'd0, dut.word_base_reg} >> SHIFT;
      reg  [HALF_W-1:0] half_left;

      always @(*) begin
        if (state_settle) half_left = 14'd3 - {12'd0, dut.settle_reg};
        else if (marked) half_left = (in_flight == 8'd0) ? 14'd0 : latency_wide - since_wide;
        else if (dut.words_left)
          half_left = timer_wide + latency_wide + 14'd4 + times_spacing(
            long_spacing, groups - groups_sent - 14'd1
          );
        else half_left = latency_wide - since_wide + 14'd4;
      end

      always @(posedge clk) begin
        if (rst_n) begin
          a_half_bound : assert (!decoding || half_age_reg <= half_bound);
        end
      end

      // Lemmas: the ranking of the running half-iteration, the words in flight and the dispatch
      // timing
      always @(posedge clk) begin
        if (rst_n && LEMMAS) begin
          l_rank : assert (!decoding || half_age_reg + half_left <= half_bound);
          l_base : assert (dut.word_base_reg % E == 0 && dut.word_base_reg < act_n + E);
          l_in_flight :
          assert (decoding ? (in_flight == dut.words_dispatched - dut.done_count_reg) :
              (in_flight == 8'd0));
          l_done_count : assert (!decoding || dut.done_count_reg <= dut.words_dispatched);
          l_first :
          assert (!state_run || dut.word_base_reg != 7'd0 ||
              (dut.timer_reg == 7'd0 && in_flight == 8'd0 && !disp_busy));
          l_timer :
          assert (!state_run || dut.word_base_reg == 7'd0 || (dut.timer_reg == 7'd0 ?
              since_dispatch_reg >= spacing :
              {3'd0, dut.timer_reg} + {1'b0, since_dispatch_reg} == {1'b0, spacing}));
          l_stream :
          assert (stream_left_reg == ((since_dispatch_reg < {3'd0, stream_n_reg}) ?
              stream_n_reg - since_dispatch_reg[5:0] : 6'd0));
          l_stream_n : assert (!decoding || dut.word_base_reg == 7'd0 || stream_n_reg == act_n);
          l_settle : assert (!state_settle || in_flight == 8'd0);
          l_open : assert (!state_run || marked || dut.words_left || in_flight != 8'd0);
          l_since : assert (!state_run || in_flight == 8'd0 || since_dispatch_reg <= latency);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n && LEMMAS) begin
      l_mode :
      assert (!decoding || (act_n >= NMIN && act_n <= `TSR_NMAX && act_p >= 3'd3 &&
          act_p <= 3'd5 && dut.act_cap_reg >= 5'd1 && dut.act_cap_reg <= `TSR_HI_MAX));
      l_state : assert (dut.state_reg != 2'd3);
    end
  end

  // Reachability: a frame that ends at its cap after two half-iterations, and an abort drain
  always @(posedge clk) begin
    if (rst_n) begin
      c_cap_end : cover (dut.frame_end && !marked && dut.hi_reg == 5'd2 && dut.act_cap_reg == 5'd2);
      c_drain : cover (dut.drain_done && in_flight != 8'd0);
    end
  end

endmodule
