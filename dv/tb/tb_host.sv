// Host model: APB master running the case's register scripts
module tb_host (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    input  int unsigned        irq_mode,
    input  int unsigned        poll_min,
    input  int unsigned        poll_max,
    output logic        [11:0] paddr,
    output logic               psel,
    output logic               penable,
    output logic               pwrite,
    output logic        [31:0] pwdata,
    output logic        [ 3:0] pstrb,
    output logic        [ 2:0] pprot,
    input  logic               pready,
    input  logic        [31:0] prdata,
    input  logic               pslverr,
    input  logic               irq,
    input  int unsigned        beats_sent,
    input  int unsigned        frames_out,
    input  logic               drained,
    output logic               reset_request,
    output int unsigned        status_seq,
    output logic        [31:0] status_word,
    output logic               done
);
  import tb_pkg::*;

  localparam logic [11:0] AddrStatus = 12'h030;
  localparam logic [11:0] AddrLevel = 12'h034;
  localparam logic [11:0] AddrSubmit = 12'h028;
  localparam logic [11:0] AddrAbort = 12'h02C;
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrMode = 12'h004;
  localparam logic [11:0] AddrBypass = 12'h008;
  localparam logic [11:0] AddrAlpha1 = 12'h014;
  localparam logic [11:0] AddrIrqStatus = 12'h038;
  localparam logic [11:0] AddrIrqEnable = 12'h03C;
  localparam logic [31:0] IdValue = 32'h5453_5231;
  localparam logic [31:0] IrqSubmitOvf = 32'h2;
  localparam logic [31:0] ModeReset = 32'h0108_473F;
  localparam int JobSlots = 4;
  localparam int IrqHost = 2;
  // The abort write is set up at one falling edge, sampled two rising edges
  // later and resolved at the edge after that.
  localparam int AbortLatency = 2;

  typedef struct {
    string       op;
    logic [31:0] arg[3];
    int          line;
  } command_t;

  command_t main_script[$];
  command_t event_script[$];
  int unsigned phase = 0;
  bit bus_busy = 1'b0;
  bit events_done = 1'b0;
  bit status_done = 1'b0;
  bit draining = 1'b0;
  int unsigned phase_statuses = 0;
  int unsigned phase_first_beat = 0;
  int cal_latency = -1;
  int cal_duration = -1;
  tb_rng rng;

  tb_apb_master #(
      .NAME("decoder")
  ) u_apb (.*);

  // Submits without a LEVEL read
  int unsigned nowait_submits = 0;
  int unsigned refused = 0;
  int unsigned refused_at_pop = 0;

  // Scripts
  task automatic load(input string file_name, ref command_t script[$]);
    int fd;
    int line_number;
    string line;
    command_t command;

    fd = $fopen(file_name, "r");
    if (fd == 0) begin
      fail({"cannot open ", file_name});
      return;
    end
    line_number = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      line_number++;
      command.op = "";
      command.arg[0] = 0;
      command.arg[1] = 0;
      command.arg[2] = 0;
      command.line = line_number;
      // Some simulators return -1 from $sscanf when fewer fields are
      // present than asked for, so the opcode decides whether a line counts.
      void'($sscanf(line, "%s %h %h %h", command.op, command.arg[0], command.arg[1], command.arg[2]));
      if (command.op != "" && command.op != "#") script.push_back(command);
    end
    $fclose(fd);
  endtask

  // APB transfers, one at a time among the threads
  task automatic acquire();
    while (bus_busy) @(negedge clk);
    bus_busy = 1'b1;
  endtask

  task automatic release_bus();
    bus_busy = 1'b0;
  endtask

  task automatic bus_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic slverr);
    acquire();
    u_apb.write(addr, data, strb, slverr);
    release_bus();
  endtask

  task automatic bus_read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    acquire();
    u_apb.read(addr, data, slverr);
    release_bus();
  endtask

  // Block reset, with the bus held so that no transfer straddles it unless
  // the case asks for one. Mode bit 0 reads ID in the first cycle after
  // reset, bit 1 writes ALPHA1 with an access phase that waits through the
  // last reset cycles and completes in that first cycle.
  task automatic block_reset(input int unsigned length, input int unsigned mode);
    logic [31:0] data;
    logic slverr;

    acquire();
    phase++;
    phase_statuses = 0;
    phase_first_beat = beats_sent;
    note($sformatf("host resets the block for %0d cycles, phase %0d", length, phase));
    reset_request = 1'b1;
    if (mode[1]) begin
      repeat (length > 2 ? length - 2 : 1) @(negedge clk);
      fork
        begin
          repeat (2) @(negedge clk);
          reset_request = 1'b0;
        end
        u_apb.write(AddrAlpha1, 32'h9abc_def1, 4'hF, slverr);
      join
      if (slverr !== 1'b0) fail("ALPHA1 write across the end of reset gave pslverr");
    end else begin
      repeat (length) @(negedge clk);
      reset_request = 1'b0;
      if (mode[0]) begin
        u_apb.read(AddrId, data, slverr);
        if (slverr !== 1'b0 || data !== IdValue)
          fail($sformatf("ID read in the first cycle after reset gave %h pslverr %b", data, slverr));
      end
    end
    do @(negedge clk); while (!rst_n);

    if (mode != 0) begin
      u_apb.check_read(AddrAlpha1, mode[1] ? 32'h9abc_def1 : 32'h0, "ALPHA1 after reset");
      u_apb.check_read(AddrMode, ModeReset, "MODE after reset");
      u_apb.check_read(AddrBypass, 32'h1F, "BYPASS after reset");
      u_apb.check_read(AddrLevel, 32'h0, "LEVEL after reset");
      u_apb.check_read(AddrIrqStatus, 32'h0, "IRQ_ST after reset");
      u_apb.check_read(AddrIrqEnable, 32'h0, "IRQ_EN after reset");
      u_apb.check_read(AddrStatus, 32'h0, "STATUS after reset");
      if (irq !== 1'b0) fail("irq high after reset");
    end
    release_bus();
  endtask

  // Submit without reading LEVEL first. The tracker's queue count decides
  // whether the block must refuse it. A refused job is offered again in
  // bursts of back-to-back writes, which catch some of the cycles in which a
  // job leaves the queue, until it is taken, so every job of the case still runs
  // exactly once and in order. After each burst SUBMIT_OVF must be set
  // exactly when a write was refused, and it is cleared again to keep the
  // final interrupt check of the case valid.
  task automatic submit_nowait(input logic [7:0] tag, input int unsigned script_phase, input string where);
    logic [31:0] unused;
    logic slverr;
    int jobs_held;
    int unsigned pops_before;
    int unsigned waits;
    bit full;
    bit refusal;
    bit accepted;
    int unsigned burst;

`ifdef TSR_GATE
    fail("submits without a LEVEL read need the job tracker, which the gate-level build leaves out");
    return;
`endif
    accepted = 1'b0;
    while (!accepted) begin
      acquire();
      if (phase != script_phase) begin
        release_bus();
        return;
      end

      // Between decodes the next decode start, and with it a free entry, is
      // near, so the bursts are longer there.
      refusal = 1'b0;
      burst   = tb_pkg::decoding_now ? rng.range(1, 12) : rng.range(12, 48);
      for (int attempt = 0; attempt < burst && !accepted; attempt++) begin
        // The tracker's queue count is taken with the response, which is
        // its count before the edge that completes the write.
        u_apb.setup(1'b1, AddrSubmit, {24'h0, tag}, 4'hF);
        u_apb.access(unused, slverr, waits);
        jobs_held = tb_top.submitted - tb_top.popped;
        pops_before = tb_top.popped;
        u_apb.finish();
        full = jobs_held >= JobSlots;
        nowait_submits++;
        if (slverr !== full)
          fail($sformatf("%s: submit of tag %h with %0d jobs queued gave pslverr %b", where, tag, jobs_held, slverr));
        if (slverr === 1'b1) begin
          refused++;
          refusal = 1'b1;
          if (tb_top.popped != pops_before) refused_at_pop++;
        end else accepted = 1'b1;
      end

      u_apb.check_read(AddrIrqStatus, refusal ? IrqSubmitOvf : 32'h0, {where, ": SUBMIT_OVF after submit"},
                       IrqSubmitOvf);
      if (refusal) begin
        // The tracker checks this read against its own count, which a decode
        // start may have lowered since the refusal.
        u_apb.read(AddrLevel, unused, slverr);
        u_apb.write(AddrIrqStatus, IrqSubmitOvf, 4'hF, slverr);
        u_apb.check_read(AddrIrqStatus, 32'h0, {where, ": SUBMIT_OVF after its clear"}, IrqSubmitOvf);
      end
      release_bus();
      if (!accepted) repeat (rng.range(1, 24)) @(negedge clk);
    end
  endtask

  // One STATUS read; a valid word goes to the scoreboard
  task automatic pop_status(output bit valid);
    logic [31:0] data;
    logic slverr;
    u_apb.read(AddrStatus, data, slverr);
    if (slverr) fail("STATUS read returned pslverr");
    valid = data[31];
    if (valid) begin
      status_word = data;
      status_seq++;
      phase_statuses++;
    end
  endtask

  // Status collection
  task automatic drain_status(input int unsigned seen_phase, input bit expect_word);
    bit valid;
    bit first;

    first = 1'b1;
    acquire();
    while (phase == seen_phase) begin
      pop_status(valid);
      if (!valid) begin
        if (first && expect_word) fail("irq was high but STATUS read empty");
        break;
      end
      first = 1'b0;
    end
    release_bus();
  endtask

  task automatic status_thread();
    int unsigned seen_phase;
    forever begin
      if (irq_mode == IrqHost) begin
        // The main script reads STATUS itself until it reaches DRAIN.
        @(negedge clk);
        if (drained) break;
        if (draining && rst_n) drain_status(phase, 1'b0);
      end else if (irq_mode != 0) begin
        @(negedge clk);
        while (!(irq === 1'b1 && rst_n) && !drained) @(negedge clk);
        if (drained) break;
        seen_phase = phase;
        drain_status(seen_phase, 1'b1);
        // Leave the interrupt time to fall after the queue emptied.
        repeat (4) @(negedge clk);
      end else begin
        repeat (rng.range(poll_min, poll_max)) @(negedge clk);
        if (drained) break;
        if (rst_n) drain_status(phase, 1'b0);
      end
    end
    status_done = 1'b1;
  endtask

  // Timed aborts. The job's frame is held before its last beat until the
  // block has finished every earlier job, so its decode starts a fixed time
  // after that beat, as measured on a calibration job of the same mode.
  task automatic wait_idle(input int job, input int prior, input int unsigned run_phase);
    while (phase == run_phase && !(tb_pkg::held_job == job && tb_pkg::status_pushes >= prior && !tb_pkg::decoding_now))
      @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  task automatic abort_write(output int setup_cycle);
    logic slverr;
    setup_cycle = tb_pkg::cycle;
    tb_pkg::last_abort_write = setup_cycle;
    u_apb.write(AddrAbort, 32'h1, 4'hF, slverr);
    if (slverr !== 1'b0) fail("abort write gave pslverr");
  endtask

  task automatic calibrate(input int job, input int prior, input int unsigned run_phase);
    wait_idle(job, prior, run_phase);
    tb_pkg::release_cycle[job] = tb_pkg::cycle + 1;
    while (phase == run_phase && !tb_pkg::end_cycle.exists(job)) @(negedge clk);
    if (phase != run_phase) return;
    cal_latency  = tb_pkg::pop_cycle[job] - tb_pkg::drive_cycle[job];
    cal_duration = tb_pkg::end_cycle[job] - tb_pkg::pop_cycle[job];
    note($sformatf("job %0d: decode starts %0d cycles after the last beat and lasts %0d cycles", job, cal_latency,
                   cal_duration));
  endtask

  task automatic abort_at_start(input int job, input int prior, input int offset, input int unsigned run_phase);
    int now;
    int setup_cycle;
    int write_cycle;
    int unsigned wait_cycles;

    if (cal_latency < 0) begin
      fail("timed abort at a decode start without a calibration job");
      return;
    end
    wait_idle(job, prior, run_phase);
    acquire();
    now = tb_pkg::cycle;
    wait_cycles = cal_latency + offset > AbortLatency ? cal_latency + offset - AbortLatency : 0;
    write_cycle = now + 1 + wait_cycles;
    tb_pkg::release_cycle[job] = write_cycle + AbortLatency - cal_latency - offset;
    while (tb_pkg::cycle < write_cycle) @(negedge clk);
    abort_write(setup_cycle);
    release_bus();
    repeat (4) @(negedge clk);
    if (tb_pkg::last_abort_resolve != setup_cycle + AbortLatency)
      fail($sformatf("abort set up at cycle %0d resolved at %0d", setup_cycle, tb_pkg::last_abort_resolve));
    if (offset >= 0) begin
      while (phase == run_phase && !tb_pkg::pop_cycle.exists(job)) @(negedge clk);
      if (phase == run_phase && tb_pkg::last_abort_resolve - tb_pkg::pop_cycle[job] != offset)
        fail($sformatf(
             "abort meant for %0d cycles after the decode start of job %0d resolved at cycle %0d, the start was at %0d",
             offset,
             job,
             tb_pkg::last_abort_resolve,
             tb_pkg::pop_cycle[job]
             ));
    end
    note($sformatf("abort timed at decode start of job %0d %0d", job, offset));
  endtask

  task automatic abort_at_end(input int job, input int prior, input int offset, input int unsigned run_phase);
    int setup_cycle;
    int write_cycle;

    if (cal_duration < 0) begin
      fail("timed abort at a decode end without a calibration job");
      return;
    end
    wait_idle(job, prior, run_phase);
    tb_pkg::release_cycle[job] = tb_pkg::cycle + 1;
    while (phase == run_phase && !tb_pkg::pop_cycle.exists(job)) @(negedge clk);
    if (phase != run_phase) return;
    write_cycle = tb_pkg::pop_cycle[job] + cal_duration + offset - AbortLatency;
    if (write_cycle <= tb_pkg::cycle + 1) begin
      fail("decode too short to time an abort at its end");
      return;
    end
    while (tb_pkg::cycle < write_cycle - 1) @(negedge clk);
    acquire();
    while (tb_pkg::cycle < write_cycle) @(negedge clk);
    abort_write(setup_cycle);
    release_bus();
    repeat (4) @(negedge clk);
    if (setup_cycle != write_cycle || tb_pkg::last_abort_resolve != setup_cycle + AbortLatency)
      fail($sformatf("abort meant for cycle %0d set up at %0d resolved at %0d", write_cycle + AbortLatency, setup_cycle,
                     tb_pkg::last_abort_resolve));
    if (offset >= 0) begin
      while (phase == run_phase && !tb_pkg::end_cycle.exists(job)) @(negedge clk);
      if (phase == run_phase && tb_pkg::last_abort_resolve - tb_pkg::end_cycle[job] != offset)
        fail($sformatf(
             "abort meant for %0d cycles after the decode end of job %0d resolved at cycle %0d, the end was at %0d",
             offset,
             job,
             tb_pkg::last_abort_resolve,
             tb_pkg::end_cycle[job]
             ));
    end
    note($sformatf("abort timed at decode end of job %0d %0d", job, offset));
  endtask

  // Script commands
  task automatic run(ref command_t script[$], input string name);
    int unsigned script_phase;
    logic [31:0] data;
    logic slverr;
    string where;

    script_phase = 0;
    foreach (script[index]) begin
      command_t command;
      command = script[index];
      where   = $sformatf("%s line %0d (%s)", name, command.line, command.op);

      if (command.op == "PHASE") begin
        script_phase = command.arg[0];
        while (phase < script_phase) @(negedge clk);
        continue;
      end
      if (command.op == "END") break;
      // Commands of a phase that a reset has ended are dropped with it.
      if (phase != script_phase) continue;

      case (command.op)
        "W", "WS", "WE": begin
          bus_write(command.arg[0][11:0], command.arg[1], command.op == "WS" ? command.arg[2][3:0] : 4'hF, slverr);
          if (phase == script_phase && slverr !== (command.op == "WE"))
            fail($sformatf("%s: write %h to %h gave pslverr %b", where, command.arg[1], command.arg[0], slverr));
        end
        "R": begin
          bus_read(command.arg[0][11:0], data, slverr);
          if (phase == script_phase && (slverr !== 1'b0 || (data & command.arg[2]) !== (command.arg[1] & command.arg[2])))
            fail($sformatf(
                 "%s: read of %h gave %h pslverr %b, expected %h mask %h",
                 where,
                 command.arg[0],
                 data,
                 slverr,
                 command.arg[1],
                 command.arg[2]
                 ));
        end
        "RE": begin
          bus_read(command.arg[0][11:0], data, slverr);
          if (phase == script_phase && (slverr !== 1'b1 || data !== 32'h0))
            fail($sformatf(
                 "%s: read of %h gave %h pslverr %b, expected zero with pslverr", where, command.arg[0], data, slverr));
        end
        "SUBMIT": begin
          do begin
            bus_read(AddrLevel, data, slverr);
            if (data[2:0] >= JobSlots) repeat (rng.range(4, 40)) @(negedge clk);
          end while (phase == script_phase && data[2:0] >= JobSlots);
          if (phase == script_phase) begin
            bus_write(AddrSubmit, command.arg[0], 4'hF, slverr);
            if (slverr !== 1'b0) fail($sformatf("%s: submit of tag %h refused", where, command.arg[0]));
          end
        end
        "SUBMITN": submit_nowait(command.arg[0][7:0], script_phase, where);
        "REFUSED": begin
          note($sformatf(
               "%0d submits without a LEVEL read, %0d refused, %0d of those as a job left the queue",
               nowait_submits,
               refused,
               refused_at_pop
               ));
          if (refused < command.arg[0])
            fail($sformatf("%s: %0d submits refused, the case needs at least %0d", where, refused, command.arg[0]));
        end
        "SUBMITX": begin
          bus_write(AddrSubmit, command.arg[0], 4'hF, slverr);
          if (phase == script_phase && slverr !== 1'b1)
            fail($sformatf("%s: submit of tag %h accepted, expected a refusal", where, command.arg[0]));
        end
        "ABORT": begin
          int setup_cycle;
          acquire();
          abort_write(setup_cycle);
          release_bus();
          note($sformatf("%s: abort written", name));
        end
        "POP": begin
          bit valid;
          acquire();
          pop_status(valid);
          release_bus();
          if (command.arg[0] != 2 && valid !== command.arg[0][0])
            fail($sformatf("%s: STATUS read gave VALID %b, expected %0d", where, valid, command.arg[0]));
        end
        "RD": begin
          if (command.arg[0][11:0] == AddrStatus) begin
            bit valid;
            acquire();
            pop_status(valid);
            release_bus();
          end else bus_read(command.arg[0][11:0], data, slverr);
        end
        "WAITSTAT": while (phase_statuses < command.arg[0] && phase == script_phase) @(negedge clk);
        "WAITPUSH": while (tb_pkg::status_pushes < command.arg[0] && phase == script_phase) @(negedge clk);
        "WAITOBEAT": while (tb_pkg::out_beats < command.arg[0] && phase == script_phase) @(negedge clk);
        "RELEASE": tb_pkg::release_cycle[command.arg[0]] = tb_pkg::cycle;
        "CALIBRATE": calibrate(command.arg[0], command.arg[1], script_phase);
        "SYNCSTART": abort_at_start(command.arg[0], command.arg[1], $signed(command.arg[2]), script_phase);
        "SYNCEND": abort_at_end(command.arg[0], command.arg[1], $signed(command.arg[2]), script_phase);
        "WAIT": repeat (command.arg[0]) @(negedge clk);
        "WAITCYCLE": while (tb_pkg::cycle < command.arg[0]) @(negedge clk);
        "WAITBEAT": while (beats_sent < command.arg[0] && phase == script_phase) @(negedge clk);
        "WAITPBEAT": while (beats_sent - phase_first_beat < command.arg[0] && phase == script_phase) @(negedge clk);
        "WAITOUT": while (frames_out < command.arg[0] && phase == script_phase) @(negedge clk);
        "WAITDEC": begin
          do bus_read(AddrLevel, data, slverr); while (!data[16] && phase == script_phase);
        end
        "RESET": block_reset(command.arg[0], command.arg[1]);
        "DRAIN": begin
          draining = 1'b1;
          while (!events_done) @(negedge clk);
          while (!drained) @(negedge clk);
          while (!status_done) @(negedge clk);
        end
        "IRQPIN": begin
          repeat (4) @(negedge clk);
          if (irq !== command.arg[0][0]) fail($sformatf("%s: irq is %b, expected %0d", where, irq, command.arg[0]));
        end
        default: fail($sformatf("%s: unknown command", where));
      endcase
    end
  endtask

  // With a random start state irq, which comes from a register, is known
  // before the first clock edge. An X there means the simulator ignored the
  // request and the case would run from X like any other.
  initial begin
    int unsigned init_seed;
    logic [1:0] state;
    if ($value$plusargs("random_init=%d", init_seed)) begin
      #1;
      note($sformatf("block starts from random state, seed %0d", init_seed));
      state = {irq, 1'b0};
`ifndef TSR_GATE
      state[0] = tb_top.u_dut.u_scheduler.decoding;
`endif
      if ($isunknown(state)) fail("random start state asked for, but the block's registers are X before reset");
    end
  end

  initial begin
    string dir;

    reset_request = 1'b0;
    status_seq = 0;
    status_word = '0;
    done = 1'b0;
    wait (start);
    rng = new(seed, 3);
    if (!$value$plusargs("case=%s", dir)) dir = ".";
    load({dir, "/host.txt"}, main_script);
    load({dir, "/events.txt"}, event_script);
    do @(negedge clk); while (!rst_n);

    fork
      status_thread();
      begin
        run(event_script, "events");
        events_done = 1'b1;
      end
    join_none
    run(main_script, "host");
    done = 1'b1;
  end

endmodule
