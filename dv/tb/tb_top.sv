// Tsurugi-TPC top-level testbench
module tb_top;
  import tb_pkg::*;

  parameter int ENGINES = 4;

  logic               clk;
  logic               rst_n;
  logic               start = 1'b0;

  logic        [11:0] apb_paddr;
  logic               apb_psel;
  logic               apb_penable;
  logic               apb_pwrite;
  logic        [31:0] apb_pwdata;
  logic        [ 3:0] apb_pstrb;
  logic        [ 2:0] apb_pprot;
  logic               apb_pready;
  logic        [31:0] apb_prdata;
  logic               apb_pslverr;

  logic        [63:0] in_tdata;
  logic               in_tvalid;
  logic               in_tready;
  logic               in_tlast;
  logic               in_tuser;
  logic        [63:0] out_tdata;
  logic               out_tvalid;
  logic               out_tready;
  logic               out_tlast;
  logic               out_tuser;
  logic               irq;

  // Case settings
  string              case_dir;
  string              test_name = "unnamed";
  int unsigned        seed = 1;
  int unsigned        watchdog = 1000000;
  int unsigned        case_engines = ENGINES;
  int unsigned        reset_cycles = 8;
  int unsigned        source_stall = 0;
  int unsigned        source_gap = 0;
  int unsigned        source_gap_max = 1;
  int unsigned        sink_mode = 0;
  int unsigned        sink_hold = 100;
  int unsigned        sink_stall = 0;
  int unsigned        sink_long = 0;
  int unsigned        sink_long_min = 1000;
  int unsigned        sink_long_max = 4000;
  int unsigned        sink_start = 0;
  int unsigned        irq_mode = 1;
  int unsigned        poll_min = 20;
  int unsigned        poll_max = 400;
  int unsigned        status_wait_min = 0;

  task automatic read_config();
    int fd;
    string key;
    string value;
    int unsigned number;

    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR given");
      return;
    end
    void'($value$plusargs("seed=%d", seed));
    fd = $fopen({case_dir, "/config.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/config.txt"});
      return;
    end
    while ($fscanf(
        fd, "%s %s\n", key, value
    ) == 2) begin
      number = value.atoi();
      case (key)
        "name": test_name = value;
        "engines": case_engines = number;
        "watchdog": watchdog = number;
        "reset_cycles": reset_cycles = number;
        "source_stall": source_stall = number;
        "source_gap": source_gap = number;
        "source_gap_max": source_gap_max = number;
        "sink_mode": sink_mode = number;
        "sink_hold": sink_hold = number;
        "sink_stall": sink_stall = number;
        "sink_long": sink_long = number;
        "sink_long_min": sink_long_min = number;
        "sink_long_max": sink_long_max = number;
        "sink_start": sink_start = number;
        "irq_mode": irq_mode = number;
        "poll_min": poll_min = number;
        "poll_max": poll_max = number;
        "status_wait_min": status_wait_min = number;
        default: fail({"config.txt: unknown key ", key});
      endcase
    end
    $fclose(fd);
    if (case_engines != ENGINES) fail($sformatf("case wants %0d engines, the build has %0d", case_engines, ENGINES));
  endtask

  // Clock and reset
  logic reset_request;
  int unsigned por_count;
  logic expired;

  tb_clock_reset u_clock (
      .*,
      .hold(reset_request)
  );

  // Design
  tsr_top #(
      .ENGINES(ENGINES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(apb_paddr),
      .s_apb_psel(apb_psel),
      .s_apb_penable(apb_penable),
      .s_apb_pwrite(apb_pwrite),
      .s_apb_pwdata(apb_pwdata),
      .s_apb_pstrb(apb_pstrb),
      .s_apb_pprot(apb_pprot),
      .s_apb_pready(apb_pready),
      .s_apb_prdata(apb_prdata),
      .s_apb_pslverr(apb_pslverr),
      .s_axis_tdata(in_tdata),
      .s_axis_tvalid(in_tvalid),
      .s_axis_tready(in_tready),
      .s_axis_tlast(in_tlast),
      .s_axis_tuser(in_tuser),
      .m_axis_tdata(out_tdata),
      .m_axis_tvalid(out_tvalid),
      .m_axis_tready(out_tready),
      .m_axis_tlast(out_tlast),
      .m_axis_tuser(out_tuser),
      .irq(irq)
  );

  // Models
  int unsigned beats_sent;
  int unsigned frames_sent;
  logic source_done;

  tb_axis_source u_detector (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .stall_per_mille(source_stall),
      .gap_count(source_gap),
      .gap_max(source_gap_max),
      .m_tdata(in_tdata),
      .m_tvalid(in_tvalid),
      .m_tready(in_tready),
      .m_tlast(in_tlast),
      .m_tuser(in_tuser),
      .beats_sent(beats_sent),
      .frames_sent(frames_sent),
      .done(source_done)
  );

  tb_axis_sink u_page_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .mode(sink_mode),
      .stall_per_mille(sink_stall),
      .long_count(sink_long),
      .long_min(sink_long_min),
      .long_max(sink_long_max),
      .frame_hold(sink_hold),
      .start_cycle(sink_start),
      .s_tdata(out_tdata),
      .s_tvalid(out_tvalid),
      .s_tready(out_tready),
      .s_tlast(out_tlast),
      .s_tuser(out_tuser)
  );

  int unsigned status_seq;
  logic [31:0] status_word;
  int unsigned frames_out;
  int unsigned statuses_read;
  logic out_done;
  logic status_done;
  logic status_next;
  int unsigned status_waits;
  logic host_done;
  logic drained;

  assign drained = source_done && out_done && status_done;

  tb_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .irq_mode(irq_mode),
      .poll_min(poll_min),
      .poll_max(poll_max),
      .paddr(apb_paddr),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .pready(apb_pready),
      .prdata(apb_prdata),
      .pslverr(apb_pslverr),
      .irq(irq),
      .beats_sent(beats_sent),
      .frames_out(frames_out),
      .drained(drained),
      .reset_request(reset_request),
      .status_seq(status_seq),
      .status_word(status_word),
      .done(host_done)
  );

  tb_scoreboard u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .m_tdata(out_tdata),
      .m_tvalid(out_tvalid),
      .m_tready(out_tready),
      .m_tlast(out_tlast),
      .m_tuser(out_tuser),
      .status_seq(status_seq),
      .status_word(status_word),
      .frames_out(frames_out),
      .statuses_read(statuses_read),
      .out_done(out_done),
      .status_done(status_done),
      .status_next(status_next)
  );

  tb_status_wait u_status_wait (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(apb_paddr),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .pready(apb_pready),
      .prdata(apb_prdata),
      .m_tvalid(out_tvalid),
      .m_tready(out_tready),
      .m_tlast(out_tlast),
      .m_tuser(out_tuser),
      .status_next(status_next),
      .reads_checked(status_waits)
  );

  // The probes below and in the job tracker reach inside the RTL, so the
  // gate-level build leaves them out.
`ifndef TSR_GATE
  tb_w_monitor #(
      .ENGINES(ENGINES)
  ) u_w_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .wr_valid(u_dut.u_frame_store.eng_wr_valid),
      .wr_word(u_dut.u_frame_store.eng_wr_word),
      .wr_sym(u_dut.u_frame_store.eng_wr_sym),
      .wr_ext(u_dut.u_frame_store.eng_wr_ext),
      .wr_dec(u_dut.u_frame_store.eng_wr_dec),
      .wr_cols(u_dut.u_frame_store.wr_cols),
      .disp_valid(u_dut.u_frame_store.disp_valid),
      .disp_first(u_dut.u_frame_store.disp_first),
      .xs_start(u_dut.u_scheduler.xs_start),
      .decoding(u_dut.u_scheduler.decoding)
  );
`endif

  // Port rules around reset and the input stream. A tuser beat inside a frame
  // closes it and waits in the input, and its frame counts as open once
  // s_axis_tready rises for the next beat.
  bit frame_open = 1'b0;
  bit frame_waiting = 1'b0;

  always @(posedge clk) begin
    if (start && !rst_n && por_count > 1) begin
      if (in_tready !== 1'b0 || out_tvalid !== 1'b0 || apb_pready !== 1'b0 || irq !== 1'b0)
        fail(
            $sformatf(
            "in reset: s_axis_tready %b m_axis_tvalid %b s_apb_pready %b irq %b", in_tready, out_tvalid, apb_pready, irq
            ));
      frame_open = 1'b0;
      frame_waiting = 1'b0;
    end else if (rst_n) begin
      if ($isunknown({in_tready, out_tvalid, irq})) fail("s_axis_tready, m_axis_tvalid or irq is X");
      if (apb_pready !== 1'b1) fail("s_apb_pready low outside reset");
      // Once a frame has opened, the input takes every beat up to tlast.
      if (frame_waiting && in_tready) begin
        frame_waiting = 1'b0;
        frame_open = 1'b1;
      end
      if (frame_open && in_tvalid && !in_tready) fail("input stalled inside a frame");
      if (in_tvalid && in_tready) begin
        if (in_tuser && frame_open) begin
          frame_open = 1'b0;
          frame_waiting = !in_tlast;
        end else if (in_tlast) frame_open = 1'b0;
        else if (in_tuser) frame_open = 1'b1;
      end
    end
  end

  // Job tracker: follows every job from submit to decode end at the ports
  // and the scheduler's pop and decoding, resolves each abort as the
  // specification orders it and compares the result with the case.
  typedef struct {
    int phase;
    int job;
    int n;
  } job_ref_t;

  typedef struct {
    int phase;
    int target;
    int state;
  } abort_ref_t;

  localparam int MaxJobs = 256;
  localparam int TargetNone = -1;
  localparam int TargetAny = -2;
  localparam int StateAny = 9;
  localparam int StatusDepth = 8;
  localparam int IdleAfterFrame = 1;
  localparam int SampleBuffers = 2;

  typedef enum int {
    StallNoJob,
    StallBuffers,
    StallZeroFill,
    StallIdle,
    StallHeld,
    StallLate,
    StallReset,
    StallReasons
  } stall_reason_t;

  job_ref_t case_jobs[$];
  abort_ref_t case_aborts[$];
  int local_jobs[$];
  int abort_index = 0;
  int tracker_phase = 0;
  int submitted = 0;
  int opened = 0;
  int closed = 0;
  int popped = 0;
  int current_job = -1;
  bit in_frame = 1'b0;
  bit started[MaxJobs];
  bit ended[MaxJobs];
  bit marked[MaxJobs];
  bit dropped[MaxJobs];
  int resolve_edge = -1;
  bit decoding_seen = 1'b0;
  bit tracker_rst_seen = 1'b0;
  int status_level = 0;
  bit tracker_loaded = 1'b0;
  int frame_beats_seen = 0;
  int close_edge = -1;
  int fill_cycles = 0;
  bit held = 1'b0;
  int unsigned gap_offers = 0;
  bit status_beat_before = 1'b0;
  bit no_job_before = 1'b0;
  bit full_before = 1'b0;
  bit cause_before_last = 1'b0;
  int unsigned stall_count[StallReasons];

  function automatic string state_name(int state);
    case (state)
      AbortNone: return "none";
      AbortWait: return "wait";
      AbortLoad: return "load";
      AbortLoaded: return "loaded";
      AbortDecode: return "decode";
      default: return "any";
    endcase
  endfunction

  task automatic load_tracker();
    int fd;
    job_ref_t job;
    abort_ref_t abort;

    fd = $fopen({case_dir, "/jobs.txt"}, "r");
    if (fd == 0) fail({"cannot open ", case_dir, "/jobs.txt"});
    else begin
      while ($fscanf(fd, "%d %d %d\n", job.phase, job.job, job.n) == 3) case_jobs.push_back(job);
      $fclose(fd);
    end
    fd = $fopen({case_dir, "/aborts.txt"}, "r");
    if (fd == 0) fail({"cannot open ", case_dir, "/aborts.txt"});
    else begin
      while ($fscanf(fd, "%d %d %d\n", abort.phase, abort.target, abort.state) == 3) case_aborts.push_back(abort);
      $fclose(fd);
    end
  endtask

  function automatic void enter_phase(int phase);
    tracker_phase = phase;
    local_jobs.delete();
    foreach (case_jobs[index]) if (case_jobs[index].phase == phase) local_jobs.push_back(case_jobs[index].job);
    while (abort_index < case_aborts.size() && case_aborts[abort_index].phase < phase) abort_index++;
    submitted = 0;
    opened = 0;
    closed = 0;
    popped = 0;
    current_job = -1;
    in_frame = 1'b0;
    held = 1'b0;
    close_edge = -1;
    resolve_edge = -1;
    status_level = 0;
    foreach (started[k]) begin
      started[k] = 1'b0;
      ended[k] = 1'b0;
      marked[k] = 1'b0;
      dropped[k] = 1'b0;
    end
    tb_pkg::out_beats = 0;
    tb_pkg::status_pushes = 0;
  endfunction

  function automatic int global_job(int local_index);
    return local_index < local_jobs.size() ? local_jobs[local_index] : MaxJobs + local_index;
  endfunction

  function automatic int full_beats(int local_index);
    int n;
    n = local_index < local_jobs.size() ? case_jobs[local_jobs[local_index]].n : 63;
    return (n * n + 1) / 2;
  endfunction

  // Sample buffers held: a frame's from its tlast until its decode ends, or
  // until its job leaves the queue if the job was aborted before the decode.
  // The frame of a job aborted before it opened holds none.
  function automatic int buffers_held();
    int busy;
    busy = 0;
    for (int k = 0; k < closed; k++) if (!dropped[k] && !(ended[k] || (!started[k] && popped > k))) busy++;
    return busy;
  endfunction

  // Each stall outside a frame must have one of the causes the interface
  // chapter lists, and both buffers held stop only a job that is not aborted.
  // s_axis_tready comes from a register and follows its causes one cycle
  // later, so a stall that only the state of the cycle before explains is
  // allowed and counted apart as late. The zero fill after an early tlast is
  // followed by the idle cycle of every frame. A held tuser beat is taken when
  // s_axis_tready would have risen, and s_axis_tready rises a cycle later, so
  // its stalls may follow their causes by two cycles.
  function automatic void check_stall(int edge_cycle, bit stalled);
    int busy;
    int since;
    bit no_job;
    bit full;

    busy = buffers_held();
    no_job = opened >= submitted;
    full = !no_job && busy >= SampleBuffers && !marked[opened];
    since = edge_cycle - close_edge;
    if (stalled) begin
      if (no_job) stall_count[StallNoJob]++;
      else if (full) stall_count[StallBuffers]++;
      else if (close_edge >= 0 && fill_cycles > 0 && since <= fill_cycles + IdleAfterFrame) stall_count[StallZeroFill]++;
      else if (close_edge >= 0 && fill_cycles == 0 && since <= IdleAfterFrame) stall_count[StallIdle]++;
      else if (held && (since <= fill_cycles + IdleAfterFrame + 1 || cause_before_last)) stall_count[StallHeld]++;
      else if (no_job_before || full_before) stall_count[StallLate]++;
      else
        fail($sformatf(
             "input stalled between frames with job %0d waiting, %0d sample buffers busy, %0d cycles after the last tlast (zero fill %0d)",
             global_job(opened),
             busy,
             since,
             fill_cycles
             ));
    end
    cause_before_last = no_job_before || full_before;
    no_job_before = no_job;
    full_before = full;
  endfunction

  function automatic void resolve_abort(int edge_cycle);
    int target;
    int state;
    int want_target;
    int want_state;

    target = TargetNone;
    state  = AbortNone;
    for (int k = 0; k < submitted; k++) begin
      if (!marked[k] && !(started[k] && ended[k])) begin
        target = k;
        if (started[k]) state = AbortDecode;
        else if (closed > k) state = AbortLoaded;
        else if (opened > k) state = AbortLoad;
        else state = AbortWait;
        break;
      end
    end
    tb_pkg::last_abort_resolve = edge_cycle;
    if (target != TargetNone) begin
      marked[target] = 1'b1;
      tb_pkg::abort_state[global_job(target)] = state;
      note($sformatf("abort resolved at cycle %0d on job %0d, %s", edge_cycle, global_job(target), state_name(state)));
    end else note($sformatf("abort resolved at cycle %0d with no job to mark", edge_cycle));

    if (abort_index >= case_aborts.size() || case_aborts[abort_index].phase != tracker_phase) begin
      fail($sformatf("an abort resolved at cycle %0d that the case does not expect", edge_cycle));
      return;
    end
    want_target = case_aborts[abort_index].target;
    want_state  = case_aborts[abort_index].state;
    abort_index++;
    if (want_target == TargetAny) return;
    if (target == TargetNone ? want_target != TargetNone : (want_target != global_job(target)
        || (want_state != StateAny && want_state != state)))
      fail($sformatf(
           "abort at cycle %0d marked job %0d (%s), the case expects job %0d (%s)",
           edge_cycle,
           target == TargetNone ? -1 : global_job(target),
           state_name(state),
           want_target,
           state_name(want_state)
           ));
  endfunction

  logic apb_xfer;
  logic status_beat;

  assign apb_xfer = rst_n && apb_psel && apb_penable && apb_pready;
  assign status_beat = out_tvalid && out_tready && out_tlast && out_tuser;

`ifndef TSR_GATE
  always @(posedge clk) begin
    int unsigned edge_cycle;
    bit push;
    bit read_status;

    edge_cycle = tb_pkg::cycle;
    if (!tracker_loaded) begin
      if (start) begin
        load_tracker();
        enter_phase(0);
        tracker_loaded = 1'b1;
      end
    end else if (!rst_n) begin
      if (tracker_rst_seen) enter_phase(tracker_phase + 1);
      tracker_rst_seen = 1'b0;
      if (in_tvalid) stall_count[StallReset]++;
      status_beat_before = 1'b0;
      no_job_before = 1'b1;
      full_before = 1'b0;
      cause_before_last = 1'b1;
      decoding_seen = 1'b0;
    end else begin
      tracker_rst_seen = 1'b1;

      // Decode end of the previous edge, then the abort resolved there
      if (decoding_seen && !u_dut.u_scheduler.decoding) begin
        if (current_job < 0) fail("DECODING fell with no decode started");
        else begin
          ended[current_job] = 1'b1;
          tb_pkg::end_cycle[global_job(current_job)] = edge_cycle - 1;
        end
      end
      // A held tuser beat was taken in the cycle before s_axis_tready rose
      if (held && in_tready) begin
        held = 1'b0;
        if (opened >= submitted) fail("the input took a held beat while no job waited for a frame");
        else if (buffers_held() >= SampleBuffers && !marked[opened])
          fail($sformatf("the input took a held beat for job %0d with both sample buffers held", global_job(opened)));
        else begin
          tb_pkg::note($sformatf("frame of job %0d opens with the held beat", global_job(opened)));
          dropped[opened] = marked[opened];
          opened++;
          in_frame = 1'b1;
          frame_beats_seen = 1;
        end
      end
      if (resolve_edge >= 0 && edge_cycle > resolve_edge) begin
        resolve_abort(resolve_edge);
        resolve_edge = -1;
      end
      decoding_seen = u_dut.u_scheduler.decoding;
      tb_pkg::decoding_now = u_dut.u_scheduler.decoding;

      // Input stalls between frames
      if (in_tvalid && !in_frame) gap_offers++;
      check_stall(edge_cycle, in_tvalid && !in_frame && !in_tready);

      // Register reads against the queue counts before this edge
      if (apb_xfer && !apb_pwrite) begin
        case (apb_paddr[11:2])
          10'h00C:
          if (apb_prdata[31] !== (status_level > 0))
            fail($sformatf("STATUS read gave VALID %b with %0d words queued", apb_prdata[31], status_level));
          10'h00D:
          if (apb_prdata[11:8] !== status_level[3:0] || apb_prdata[2:0] !== 3'(submitted - popped)
              || apb_prdata[16] !== u_dut.u_scheduler.decoding)
            fail($sformatf(
                 "LEVEL read %h, expected JOBS %0d STATUS_LEVEL %0d DECODING %b",
                 apb_prdata,
                 submitted - popped,
                 status_level,
                 u_dut.u_scheduler.decoding
                 ));
          10'h00E:
          if (apb_prdata[0] !== (status_level > 0))
            fail($sformatf("IRQ_ST.STATUS_AVAIL read %b with %0d words queued", apb_prdata[0], status_level));
          default: ;
        endcase
      end

      // Submits and aborts
      if (apb_xfer && apb_pwrite && apb_paddr[11:2] == 10'h00A) begin
        if (apb_pslverr === 1'b0) begin
          if (submitted - popped >= 4) fail("SUBMIT accepted with four jobs queued");
          submitted++;
        end else if (apb_pslverr !== 1'b1) fail("SUBMIT pslverr is X");
      end
      if (apb_xfer && apb_pwrite && apb_paddr[11:2] == 10'h00B && apb_pwdata[0]) resolve_edge = edge_cycle + 1;

      // Input frames pair with jobs in submission order. A tuser beat inside a
      // frame closes it as an early tlast would and waits for the next job.
      if (in_tvalid && in_tready && in_frame && in_tuser) begin
        if (in_tlast) fail("a held beat with tlast is beyond what the tracker follows");
        fill_cycles = !dropped[closed] && full_beats(closed) > frame_beats_seen ? full_beats(closed) - frame_beats_seen : 0;
        close_edge = edge_cycle;
        closed++;
        in_frame = 1'b0;
        held = 1'b1;
      end else if (in_tvalid && in_tready) begin
        if (!in_frame) begin
          if (opened >= submitted) fail("input took a beat while no job waited for a frame");
          else if (buffers_held() >= SampleBuffers && !marked[opened])
            fail($sformatf("input took a beat for job %0d with both sample buffers held", global_job(opened)));
          else if (in_tuser) begin
            tb_pkg::note($sformatf("frame of job %0d opens", global_job(opened)));
            dropped[opened] = marked[opened];
            opened++;
            in_frame = 1'b1;
            frame_beats_seen = 0;
          end
        end
        if (in_frame) frame_beats_seen++;
        if (in_frame && in_tlast) begin
          fill_cycles = !dropped[closed] && full_beats(closed) > frame_beats_seen ? full_beats(closed) - frame_beats_seen : 0;
          close_edge = edge_cycle;
          closed++;
          in_frame = 1'b0;
        end
      end

      // Decode start, or an aborted job leaving the queue
      if (u_dut.u_scheduler.pop) begin
        if (popped >= submitted) fail("the scheduler popped an empty job queue");
        else if (!marked[popped]) begin
          if (current_job >= 0 && !ended[current_job])
            fail($sformatf("job %0d started decoding before job %0d ended", global_job(popped), global_job(current_job)));
          current_job = popped;
          started[popped] = 1'b1;
          tb_pkg::pop_cycle[global_job(popped)] = edge_cycle;
        end
        popped++;
      end

      // Status queue as the ports see it
      push = u_dut.u_status_fifo.push;
      read_status = apb_xfer && !apb_pwrite && apb_paddr[11:2] == 10'h00C;
      if (status_beat_before && !push) fail("a status word was not queued in the cycle after its status beat");
      status_beat_before = status_beat;
      if (status_beat && status_level >= StatusDepth)
        fail("a status beat transferred while the status queue was full");
      if (out_tvalid && out_tready) tb_pkg::out_beats++;
      if (push) tb_pkg::status_pushes++;
      status_level = status_level + push - (read_status && status_level > 0);
      if (status_level > StatusDepth) fail("status queue model went past eight words");
    end
  end
`endif

  task automatic check_aborts_done();
    if (abort_index < case_aborts.size() && case_aborts[abort_index].phase == tracker_phase)
      fail($sformatf("%0d expected aborts never resolved", case_aborts.size() - abort_index));
  endtask

  task automatic report_page_buffer();
    if (sink_mode != 2) return;
    $display("page buffer held %0d frames for %0d cycles, shortest run of beats one a cycle after a hold %0d",
             u_page_buffer.runs_checked, sink_hold, u_page_buffer.shortest_run);
    if (frames_out > 0 && u_page_buffer.runs_checked == 0) fail("no run of beats after a hold was checked");
  endtask

  task automatic report_stalls();
    $display(
        "input stalls between frames, %0d cycles with a beat offered: no job %0d, sample buffers %0d, zero fill %0d, idle after frame %0d, held beat %0d, one cycle late %0d, reset %0d",
        gap_offers, stall_count[StallNoJob], stall_count[StallBuffers], stall_count[StallZeroFill],
        stall_count[StallIdle], stall_count[StallHeld], stall_count[StallLate], stall_count[StallReset]);
    if (frames_sent > 0 && gap_offers == 0) fail("the stall check saw no beat offered outside a frame");
  endtask

  task automatic report_status_waits();
    $display("status beats timed after a STATUS read of a full queue: %0d", status_waits);
    if (status_waits < status_wait_min)
      fail($sformatf("%0d status beats timed after a read of a full queue, the case needs %0d", status_waits,
                     status_wait_min));
  endtask

  // Verdict
  task automatic finish_test();
    if (!u_host.events_done) fail("the event script did not run to its end");
    report_status_waits();
`ifdef TSR_GATE
    $display("checked %0d output beats and %0d status words, at cycle %0d", u_scoreboard.beats_checked, statuses_read,
             tb_pkg::cycle);
    report_page_buffer();
`else
    report_page_buffer();
    check_aborts_done();
    report_stalls();
    $display("checked %0d output beats, %0d status words, %0d decodes with %0d extrinsic writes, at cycle %0d",
             u_scoreboard.beats_checked, statuses_read, u_w_monitor.decodes_checked, u_w_monitor.writes_checked,
             tb_pkg::cycle);
`endif
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $error("test %s failed with %0d errors", test_name, error_count);
    end
    $finish;
  endtask

  initial begin
    read_config();
    $display("case %s: seed %0d, %0d engines, watchdog %0d cycles", test_name, seed, ENGINES, watchdog);
    if (error_count != 0) finish_test();
    start = 1'b1;
    @(negedge clk);
    fork
      begin
        wait (host_done);
`ifndef TSR_GATE
        u_w_monitor.finish();
`endif
      end
      begin
        wait (expired);
        fail($sformatf(
             "watchdog at cycle %0d: beats in %0d, frames in %0d, frames out %0d, statuses %0d, source done %b, output done %b, status done %b, host done %b",
             tb_pkg::cycle,
             beats_sent,
             frames_sent,
             frames_out,
             statuses_read,
             source_done,
             out_done,
             status_done,
             host_done
             ));
      end
    join_any
    finish_test();
  end

endmodule
