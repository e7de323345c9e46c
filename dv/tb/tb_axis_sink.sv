// Page buffer model: output stream sink with backpressure and protocol checks
module tb_axis_sink (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    input  int unsigned        mode,
    input  int unsigned        stall_per_mille,
    input  int unsigned        long_count,
    input  int unsigned        long_min,
    input  int unsigned        long_max,
    input  int unsigned        frame_hold,
    input  int unsigned        start_cycle,
    input  logic        [63:0] s_tdata,
    input  logic               s_tvalid,
    output logic               s_tready,
    input  logic               s_tlast,
    input  logic               s_tuser
);
  import tb_pkg::*;

  localparam int SinkToggle = 1;
  localparam int SinkFrameHold = 2;
  // Fewest beats that must follow one a cycle once a long hold ends
  localparam int BeatsAfterHold = 4;

  typedef enum int {
    RunWait,
    RunCount,
    RunOver
  } run_state_t;

  tb_rng              rng;
  int unsigned        hold;
  logic               pending;
  logic        [65:0] pending_beat;
  bit                 in_frame;
  run_state_t         run_state;
  int unsigned        run;
  int unsigned        runs_checked;
  int unsigned        shortest_run;

  // Backpressure: random stalls with rare long ones, tready toggled every cycle, or
  // tready held low for the first cycles of every frame and high for the rest of it
  initial begin
    s_tready = 1'b0;
    hold = 0;
    in_frame = 1'b0;
    wait (start);
    rng = new(seed, 2);
    forever begin
      @(negedge clk);
      if (!rst_n) in_frame = 1'b0;
      if (tb_pkg::cycle < start_cycle) begin
        s_tready = 1'b0;
      end else if (mode == SinkToggle) begin
        s_tready = !s_tready;
      end else if (mode == SinkFrameHold) begin
        if (!in_frame && s_tvalid && rst_n) begin
          in_frame = 1'b1;
          hold = frame_hold;
        end
        s_tready = in_frame && hold == 0;
        if (hold > 0) hold--;
      end else if (hold > 0) begin
        hold--;
        s_tready = 1'b0;
      end else if (rng.rare(long_count)) begin
        hold = rng.range(long_min, long_max);
        note($sformatf("page buffer stalls for %0d cycles", hold));
        s_tready = 1'b0;
      end else begin
        s_tready = !rng.chance(stall_per_mille);
      end
    end
  end

  // After the hold at the start of a frame, the beats the output keeps ready must
  // transfer one a cycle
  initial begin
    run_state = RunWait;
    run = 0;
    runs_checked = 0;
    shortest_run = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      run_state = RunWait;
    end else if (mode == SinkFrameHold) begin
      case (run_state)
        RunWait:
        if (s_tvalid && s_tready) begin
          run = 1;
          run_state = RunCount;
        end
        RunCount:
        if (s_tvalid && s_tready) begin
          run++;
        end else begin
          run_state = RunOver;
          runs_checked++;
          if (shortest_run == 0 || run < shortest_run) shortest_run = run;
          if (run < BeatsAfterHold)
            fail($sformatf(
                 "after the hold the output sent %0d beats one a cycle, at least %0d expected", run, BeatsAfterHold));
        end
        default: ;
      endcase
      if (s_tvalid && s_tready && s_tlast) begin
        run_state = RunWait;
        in_frame  = 1'b0;
      end
    end
  end

  // A beat offered and not taken must stay as it is until it transfers.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      if (pending) begin
        if (!s_tvalid) fail("m_axis_tvalid dropped before its beat transferred");
        else if ({s_tuser, s_tlast, s_tdata} !== pending_beat)
          fail($sformatf("m_axis beat changed while stalled: %h -> %h", pending_beat, {s_tuser, s_tlast, s_tdata}));
      end
      pending <= s_tvalid && !s_tready;
      pending_beat <= {s_tuser, s_tlast, s_tdata};
      // Data is compared at the transfer, so only the controls are checked here.
      if ($isunknown(s_tvalid) || (s_tvalid && $isunknown({s_tuser, s_tlast}))) fail("m_axis control carries X");
    end
  end

endmodule
