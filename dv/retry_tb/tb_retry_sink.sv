// Page buffer: takes the output stream with backpressure and checks every beat against expect.hex
module tb_retry_sink (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    input  logic        [63:0] s_tdata,
    input  logic               s_tvalid,
    output logic               s_tready,
    input  logic               s_tlast,
    input  logic               s_tuser
);
  import tb_pkg::*;
  import tb_retry_pkg::*;

  // Expected beats, with the cut marks of the resets and the close marks of pages that an abort
  // may end early
  beat_t expected[$];
  bit is_cut[$];
  bit is_close[$];
  int unsigned next_expected = 0;
  int unsigned beats_checked = 0;
  int unsigned resets_seen = 0;

  tb_rng rng;
  int unsigned stall_per_mille;
  int unsigned hold = 0;

  task automatic load(input string dir);
    int fd;
    int line = 0;
    string text;
    string words[$];
    beat_t beat;

    fd = $fopen({dir, "/expect.hex"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/expect.hex"});
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      if (words.size() == 1 && (words[0] == "cut" || words[0] == "close")) begin
        expected.push_back('0);
        is_cut.push_back(words[0] == "cut");
        is_close.push_back(words[0] == "close");
        continue;
      end
      if (!parse_beat(words, beat)) begin
        fail($sformatf("expect.hex line %0d: not a beat: %s", line, text));
        break;
      end
      expected.push_back(beat);
      is_cut.push_back(1'b0);
      is_close.push_back(1'b0);
      expect_beats++;
      expect_beats_left++;
    end
    $fclose(fd);
  endtask

  // The rules at the end: every expected beat received and no cut left that no reset reached
  function automatic void check_end();
    for (int i = next_expected; i < expected.size(); i++) begin
      if (is_cut[i]) begin
        fail($sformatf("expect.hex has a cut after beat %0d that no reset reached", beats_checked));
        return;
      end
    end
    if (expect_beats_left > 0)
      fail($sformatf(
           "%0d expected output beats never came, the next is %s",
           expect_beats_left,
           beat_text(
               expected[next_expected]
           )
           ));
  endfunction

  // Backpressure: 0 held low, 1 always ready, 2 random with now and then a long stall
  initial begin
    s_tready = 1'b0;
    wait (start);
    rng = new(seed, 12);
    stall_per_mille = rng.range(100, 600);
    forever begin
      @(posedge clk);
      case (sink_mode)
        0: s_tready <= 1'b0;
        1: s_tready <= 1'b1;
        default: begin
          if (hold > 0) begin
            hold--;
            s_tready <= 1'b0;
          end else if (rng.rare(200)) begin
            hold = rng.range(20, 200);
            s_tready <= 1'b0;
          end else s_tready <= !rng.chance(stall_per_mille);
        end
      endcase
    end
  end

  bit          was_running = 1'b0;
  bit          closing = 1'b0;
  int unsigned closing_seen = 0;
  logic        pending = 1'b0;
  beat_t       pending_beat;
  bit          shown = 1'b0;
  int unsigned reset_age = 0;

  // A page under a close mark may end after any of its beats but the first with the close beat,
  // all zero with tlast. It stands for the page's expected beats that did not come.
  localparam beat_t CloseBeat = {1'b0, 1'b1, 64'h0};

  function automatic void close_page();
    int unsigned skipped = 0;
    while (!expected[next_expected][64]) begin
      next_expected++;
      expect_beats_left--;
      skipped++;
    end
    next_expected++;
    expect_beats_left--;
    beats_checked++;
    closing = 1'b0;
    $display("output page closed by the close beat after %0d of its beats, %0d not sent",
             closing_seen, skipped + 1);
  endfunction

  // A reset ends the output: the rest of the expected stretch up to its cut is dropped. What came
  // of it has been checked beat by beat, so it was a prefix.
  always @(posedge clk) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
    if (!rst_n) begin
      if (was_running) begin
        resets_seen++;
        while (next_expected < expected.size() && !is_cut[next_expected]) begin
          if (!is_close[next_expected]) expect_beats_left--;
          next_expected++;
        end
        if (next_expected >= expected.size())
          fail("a reset came but expect.hex has no cut left for it");
        else next_expected++;
      end
      was_running = 1'b0;
      closing = 1'b0;
      pending <= 1'b0;
      shown = 1'b0;
      if (reset_age >= 1 && s_tvalid !== 1'b0) fail("m_axis_tvalid is not low in reset");
    end else if (start) begin
      was_running = 1'b1;
      if ($isunknown(s_tvalid) || (s_tvalid && $isunknown({s_tuser, s_tlast, s_tdata})))
        fail("m_axis carries X");

      // A beat on offer must hold until it transfers
      if (pending) begin
        if (s_tvalid !== 1'b1) fail("m_axis_tvalid dropped before its beat transferred");
        else if ({s_tuser, s_tlast, s_tdata} !== pending_beat)
          fail($sformatf(
               "m_axis beat changed while stalled: %s -> %s",
               beat_text(
                   pending_beat
               ),
               beat_text(
                   {s_tuser, s_tlast, s_tdata}
               )
               ));
      end
      pending <= s_tvalid && !s_tready;
      pending_beat <= {s_tuser, s_tlast, s_tdata};

      // First cycle of each beat on offer, for the latency figure
      if (s_tvalid === 1'b1 && !shown) begin
        window_out.push_back(tb_pkg::cycle);
        shown = 1'b1;
      end

      if (s_tvalid === 1'b1 && s_tready) begin
        shown = 1'b0;
        beats_out++;
        if (next_expected < expected.size() && is_close[next_expected]) begin
          next_expected++;
          closing = 1'b1;
          closing_seen = 0;
        end
        if (closing && closing_seen > 0 && {s_tuser, s_tlast, s_tdata} === CloseBeat &&
            next_expected < expected.size() && expected[next_expected] !== CloseBeat) begin
          close_page();
        end else if (next_expected >= expected.size() || is_cut[next_expected])
          fail($sformatf(
               "output beat %0d past the expected ones: %s",
               beats_out - 1,
               beat_text(
                   {s_tuser, s_tlast, s_tdata}
               )
               ));
        else begin
          if ({s_tuser, s_tlast, s_tdata} !== expected[next_expected])
            fail($sformatf(
                 "output beat %0d: seen %s, expected %s",
                 beats_out - 1,
                 beat_text(
                     {s_tuser, s_tlast, s_tdata}
                 ),
                 beat_text(
                     expected[next_expected]
                 )
                 ));
          if (closing) begin
            closing_seen++;
            if (expected[next_expected][64]) closing = 1'b0;
          end
          next_expected++;
          expect_beats_left--;
          beats_checked++;
        end
      end
    end
  end

endmodule
