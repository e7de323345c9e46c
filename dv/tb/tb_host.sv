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
  localparam int JobSlots = 4;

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
  tb_rng rng;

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

  // Signals are driven at the falling edge and the completer sampled just
  // after it, which keeps the handshake free of races in every simulator.
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
                         output logic [31:0] rdata, output logic slverr);
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? strb : 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      #1;
      if ($isunknown(pready)) fail("s_apb_pready is X");
      if (pready === 1'b1) break;
      @(negedge clk);
    end
    rdata  = prdata;
    slverr = pslverr;
    if ($isunknown(slverr) || (!write && $isunknown(rdata)))
      fail($sformatf("APB %s of %h returned X", write ? "write" : "read", addr));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic bus_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic slverr);
    logic [31:0] unused;
    acquire();
    access (1'b1, addr, data, strb, unused, slverr);
    release_bus();
  endtask

  task automatic bus_read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    acquire();
    access (1'b0, addr, 32'h0, 4'h0, data, slverr);
    release_bus();
  endtask

  // Block reset, with the bus held so that no transfer straddles it
  task automatic block_reset(input int unsigned length);
    acquire();
    phase++;
    note($sformatf("host resets the block for %0d cycles, phase %0d", length, phase));
    reset_request = 1'b1;
    repeat (length) @(negedge clk);
    reset_request = 1'b0;
    do @(negedge clk); while (!rst_n);
    release_bus();
  endtask

  // Status collection
  task automatic drain_status(input int unsigned seen_phase, input bit expect_word);
    logic [31:0] data;
    logic slverr;
    bit first;

    first = 1'b1;
    acquire();
    while (phase == seen_phase) begin
      access (1'b0, AddrStatus, 32'h0, 4'h0, data, slverr);
      if (slverr) fail("STATUS read returned pslverr");
      if (!data[31]) begin
        if (first && expect_word) fail("irq was high but STATUS read empty");
        break;
      end
      status_word = data;
      status_seq++;
      first = 1'b0;
    end
    release_bus();
  endtask

  task automatic status_thread();
    int unsigned seen_phase;
    forever begin
      if (irq_mode != 0) begin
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
        "SUBMITX": begin
          bus_write(AddrSubmit, command.arg[0], 4'hF, slverr);
          if (phase == script_phase && slverr !== 1'b1)
            fail($sformatf("%s: submit of tag %h accepted, expected a refusal", where, command.arg[0]));
        end
        "ABORT": begin
          bus_write(AddrAbort, 32'h1, 4'hF, slverr);
          if (slverr !== 1'b0) fail($sformatf("%s: abort write gave pslverr", where));
          note($sformatf("%s: abort written", name));
        end
        "WAIT": repeat (command.arg[0]) @(negedge clk);
        "WAITCYCLE": while (tb_pkg::cycle < command.arg[0]) @(negedge clk);
        "WAITBEAT": while (beats_sent < command.arg[0] && phase == script_phase) @(negedge clk);
        "WAITOUT": while (frames_out < command.arg[0] && phase == script_phase) @(negedge clk);
        "WAITDEC": begin
          do bus_read(AddrLevel, data, slverr); while (!data[16] && phase == script_phase);
        end
        "RESET": block_reset(command.arg[0]);
        "DRAIN": begin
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

  initial begin
    string dir;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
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
