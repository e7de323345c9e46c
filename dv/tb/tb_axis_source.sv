// Detector model: sends the case's frames on the input stream
module tb_axis_source (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    input  int unsigned        stall_per_mille,
    input  int unsigned        gap_count,
    input  int unsigned        gap_max,
    output logic        [63:0] m_tdata,
    output logic               m_tvalid,
    input  logic               m_tready,
    output logic               m_tlast,
    output logic               m_tuser,
    output int unsigned        beats_sent,
    output int unsigned        frames_sent,
    output logic               done
);
  import tb_pkg::*;

  typedef struct {
    int unsigned phase;
    int unsigned first;
    int unsigned count;
    int unsigned start_cycle;
    int          job;
    int unsigned hold;
  } frame_t;

  localparam int HoldFirst = 1;
  localparam int HoldLast = 2;

  frame_t frames[$];
  logic [65:0] beats[$];
  int unsigned phase = 0;
  tb_rng rng;

  // Stimulus file
  task automatic load(input string dir);
    int fd;
    int code;
    int unsigned frame_count;
    int unsigned user;
    int unsigned last;
    logic [63:0] data;
    frame_t frame;

    fd = $fopen({dir, "/input.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/input.txt"});
      return;
    end
    code = $fscanf(fd, "frames %d\n", frame_count);
    for (int f = 0; f < frame_count; f++) begin
      code = $fscanf(fd, "frame %d %d %d %d %d\n", frame.phase, frame.count, frame.start_cycle, frame.job, frame.hold);
      if (code != 5) begin
        fail($sformatf("input.txt: bad header of frame %0d", f));
        break;
      end
      frame.first = beats.size();
      for (int b = 0; b < frame.count; b++) begin
        code = $fscanf(fd, "%d %d %h\n", user, last, data);
        if (code != 3) begin
          fail($sformatf("input.txt: bad beat %0d of frame %0d", b, f));
          break;
        end
        beats.push_back({user[0], last[0], data});
      end
      frames.push_back(frame);
    end
    $fclose(fd);
  endtask

  // Reset phases: the detector is not reset, only counts the block's resets
  bit rst_seen_high = 1'b0;
  always @(posedge clk) begin
    if (rst_n) rst_seen_high <= 1'b1;
    else if (rst_seen_high) begin
      rst_seen_high <= 1'b0;
      phase <= phase + 1;
    end
  end

  // A held beat waits for the host to name the cycle it goes out in.
  task automatic wait_release(input int job);
    tb_pkg::held_job = job;
    while (!tb_pkg::release_cycle.exists(job) || tb_pkg::cycle < tb_pkg::release_cycle[job]) @(negedge clk);
    tb_pkg::held_job = -1;
    tb_pkg::drive_cycle[job] = tb_pkg::cycle;
  endtask

  // One frame; returns 0 when a reset came before its tuser beat went out.
  // Beats are driven at the falling edge and tready is sampled just after
  // it, so the handshake seen here is the one the block sees at the next
  // rising edge.
  task automatic send_frame(input int unsigned f, output bit sent);
    bit transferred;
    bit begun;

    sent  = 1'b1;
    begun = 1'b0;
    for (int unsigned beat = 0; beat < frames[f].count; beat++) begin
      if (beat == 0 && frames[f].hold == HoldFirst) wait_release(frames[f].job);
      else if (beat == frames[f].count - 1 && frames[f].hold == HoldLast) wait_release(frames[f].job);
      else begin
        while (rng.chance(stall_per_mille)) @(negedge clk);
        if (beat == 0 && rng.rare(gap_count)) repeat (rng.range(1, gap_max)) @(negedge clk);
      end
      if (beat == 0 && frames[f].phase < phase) return;

      {m_tuser, m_tlast, m_tdata} = beats[frames[f].first+beat];
      m_tvalid = 1'b1;
      transferred = 1'b0;
      while (!transferred) begin
        #1;
        if (m_tready === 1'b1 && rst_n) transferred = 1'b1;
        // A reset withdraws a frame that has not begun, junk ahead of it
        // included, because the job is gone and its tuser beat would
        // otherwise open the frame of a job submitted after the reset.
        else if (!rst_n && !begun) begin
          @(negedge clk);
          m_tvalid = 1'b0;
          sent = 1'b0;
          return;
        end
        @(negedge clk);
      end
      beats_sent++;
      begun |= m_tuser;
      m_tvalid = 1'b0;
    end
  endtask

  initial begin
    string dir;
    bit sent;

    m_tvalid = 1'b0;
    m_tdata = '0;
    m_tlast = 1'b0;
    m_tuser = 1'b0;
    beats_sent = 0;
    frames_sent = 0;
    done = 1'b0;
    wait (start);
    rng = new(seed, 1);
    if (!$value$plusargs("case=%s", dir)) dir = ".";
    load(dir);
    @(negedge clk);

    foreach (frames[f]) begin
      sent = 1'b0;
      while (!sent) begin
        while (!rst_n || phase < frames[f].phase || tb_pkg::cycle < frames[f].start_cycle) @(negedge clk);
        if (frames[f].phase < phase) break;
        send_frame(f, sent);
      end
      frames_sent++;
    end
    done = 1'b1;
  end

endmodule
