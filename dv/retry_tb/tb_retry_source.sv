// Read pass source: plays the beats of stream.hex that the script hands over, with random stalls
module tb_retry_source (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    output logic        [63:0] m_tdata,
    output logic               m_tvalid,
    input  logic               m_tready,
    output logic               m_tlast,
    output logic               m_tuser
);
  import tb_pkg::*;
  import tb_retry_pkg::*;

  tb_rng rng;

  // Stall pattern of this seed: short random gaps, and now and then a longer one
  int unsigned stall_per_mille;
  int unsigned gap = 0;

  task automatic load(input string dir);
    int fd;
    int line = 0;
    string text;
    string words[$];
    beat_t beat;

    fd = $fopen({dir, "/stream.hex"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/stream.hex"});
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      line++;
      split_words(text, words);
      if (words.size() == 0) continue;
      if (!parse_beat(words, beat)) begin
        fail($sformatf("stream.hex line %0d: not a beat: %s", line, text));
        break;
      end
      stream.push_back(beat);
    end
    $fclose(fd);
  endtask

  initial begin
    m_tvalid = 1'b0;
    m_tdata  = '0;
    m_tlast  = 1'b0;
    m_tuser  = 1'b0;
    wait (start);
    rng = new(seed, 11);
    stall_per_mille = rng.range(50, 400);
  end

  function automatic bit stalls();
    if (stall_mode == 0) return 1'b0;
    if (gap > 0) begin
      gap--;
      return 1'b1;
    end
    if (rng.rare(300)) begin
      gap = rng.range(10, 120);
      return 1'b1;
    end
    return rng.chance(stall_per_mille);
  endfunction

  // A reset abandons the beat on offer. The beat was not taken, and the source goes on with the
  // next beat of its list once the reset is over. After a reset that the next APB transfer
  // overlaps, that beat is on offer from the first cycle after the reset, with no stall. Such a
  // reset begins at the edge at which the script runs on, so no beat is loaded there: one that
  // the script hands over in that time step belongs after the reset.
  always @(posedge clk) begin
    if (start) begin
      if (!rst_n) begin
        if (m_tvalid) begin
          beats_abandoned++;
          note($sformatf("source abandons a beat at the reset, after %0d transferred", beats_in));
        end
        m_tvalid <= 1'b0;
        if (reset_overlap && tb_pkg::cycle == reset_release_edge && send_list.size() > 0) begin
          {m_tuser, m_tlast, m_tdata} <= stream[send_list.pop_front()];
          m_tvalid <= 1'b1;
        end
      end else if (!m_tvalid || m_tready) begin
        if (m_tvalid) beats_in++;
        m_tvalid <= 1'b0;
        if (send_list.size() > 0 && !(reset_overlap && tb_pkg::cycle == reset_start_edge) &&
            !stalls()) begin
          {m_tuser, m_tlast, m_tdata} <= stream[send_list.pop_front()];
          m_tvalid <= 1'b1;
        end
      end
    end
  end

endmodule
