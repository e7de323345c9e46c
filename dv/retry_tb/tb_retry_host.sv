// Host: runs script.txt line by line, with the APB master, the streams' modes and the resets
module tb_retry_host #(
    parameter int SLOTS = 2
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    output logic               block_rst_n = 1'b1,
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
    input  logic               irq
);
  import tb_pkg::*;
  import tb_retry_pkg::*;

  localparam logic [11:0] AddrJobCtrl = 12'h008;
  localparam logic [11:0] AddrJobScale = 12'h00C;
  localparam logic [11:0] AddrJobCells = 12'h010;
  localparam logic [11:0] AddrSubmit = 12'h014;
  localparam logic [11:0] AddrStatus = 12'h018;
  localparam logic [11:0] AddrFlips = 12'h01C;
  localparam logic [11:0] AddrMag = 12'h020;
  localparam logic [11:0] AddrIrqStatus = 12'h028;
  localparam logic [11:0] AddrIrqEnable = 12'h02C;
  localparam logic [11:0] AddrAbort = 12'h030;
  localparam logic [11:0] AddrForgive = 12'h034;
  localparam int StatusValidBit = 31;
  localparam int LatencyBudget = 6;
  localparam int PageOverheadBudget = 16;
  localparam int IdleUnits = 6;
  localparam int IdleFifos = 2;

  typedef struct {
    string words[$];
    int    line;
  } command_t;

  command_t script[$];
  int current_line = 0;
  int unsigned handed = 0;
  int unsigned statuses_read = 0;
  longint unsigned reads_seen = 0;
  longint unsigned writes_seen = 0;
  logic [3:0] irq_enable = 4'h0;
  tb_rng rng;

  // The next APB transfer after a reset that it overlaps: the cycle of its setup phase, and the
  // cycles that its access phase waits in reset
  bit overlap_pending = 1'b0;
  int unsigned overlap_setup_cycle = 0;
  int unsigned overlap_waits = 0;

  // A gap command times the next register access from the access before it: its access phase
  // comes exactly that many cycles after the other's
  int unsigned gap_cycles = 0;
  int unsigned last_access_cycle = 0;
  bit last_was_access = 1'b0;

  tb_apb_master #(.NAME("host")) u_apb (.*);

  task automatic load(input string dir);
    int fd;
    string text;
    command_t command;
    int line = 0;

    fd = $fopen({dir, "/script.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/script.txt"});
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      line++;
      split_words(text, command.words);
      if (command.words.size() == 0 || command.words[0][0] == "#") continue;
      command.line = line;
      script.push_back(command);
    end
    $fclose(fd);
    if (script.size() == 0) fail("script.txt holds no command");
    else if (script[0].words[0] != "slots") fail("script.txt does not begin with a slots line");
  endtask

  function automatic void script_error(string text);
    fail($sformatf("script.txt line %0d: %s", current_line, text));
  endfunction

  // Arguments: decimal counts and hex fields, as each command's columns say
  function automatic bit arguments(command_t command, string kinds,
                                   output longint unsigned values[$]);
    values.delete();
    if (command.words.size() != kinds.len() + 1) begin
      script_error(
          $sformatf(
          "%s takes %0d arguments, has %0d", command.words[0], kinds.len(), command.words.size() - 1
          ));
      return 1'b0;
    end
    for (int i = 0; i < kinds.len(); i++) begin
      if (kinds[i] == "h" ? !is_hex(command.words[i+1]) : !is_decimal(command.words[i+1])) begin
        script_error($sformatf("%s: bad argument %s", command.words[0], command.words[i+1]));
        return 1'b0;
      end
      values.push_back(kinds[i] == "h" ? hex_value(command.words[i+1]) : command.words[i+1].atoi());
    end
    return 1'b1;
  endfunction

  // Setup phase of the transfer that overlaps a reset, in its given cycle. The cycle count is read
  // at a falling edge, where it no longer changes.
  task automatic align_setup(output bit aligned);
    aligned = overlap_pending;
    if (!overlap_pending) return;
    overlap_pending = 1'b0;
    if (clk !== 1'b0) @(negedge clk);
    if (tb_pkg::cycle > overlap_setup_cycle) begin
      script_error($sformatf(
                   "the transfer after the reset starts in cycle %0d, after its setup cycle %0d",
                   tb_pkg::cycle,
                   overlap_setup_cycle
                   ));
      return;
    end
    while (tb_pkg::cycle < overlap_setup_cycle) @(negedge clk);
  endtask

  // The overlapping transfer waits in reset and completes in the first cycle after it
  function automatic void check_overlap(string what, int unsigned waits);
    if (tb_pkg::cycle != reset_first_cycle || waits != overlap_waits)
      script_error($sformatf(
                   "%s set up in reset completed in cycle %0d after %0d wait cycles, expected cycle %0d after %0d",
                   what,
                   tb_pkg::cycle,
                   waits,
                   reset_first_cycle,
                   overlap_waits
                   ));
    else
      $display(
          "reset: %s waited %0d cycles in reset and was taken in the first cycle after it",
          what,
          overlap_waits
      );
  endfunction

  // Setup phase of a timed access, one cycle before its access phase. The host loop leaves out its
  // idle cycle before such an access, so a gap of 2 runs the two transfers back to back.
  task automatic align_gap(output bit gapped);
    gapped = gap_cycles != 0;
    if (!gapped) return;
    if (clk !== 1'b0) @(negedge clk);
    if (tb_pkg::cycle + 1 > last_access_cycle + gap_cycles) begin
      script_error($sformatf(
                   "gap %0d: the access after cycle %0d can set up only in cycle %0d",
                   gap_cycles,
                   last_access_cycle,
                   tb_pkg::cycle
                   ));
      return;
    end
    while (tb_pkg::cycle + 1 < last_access_cycle + gap_cycles) @(negedge clk);
  endtask

  function automatic void check_gap(string what, bit gapped);
    if (gapped) begin
      if (tb_pkg::cycle - last_access_cycle != gap_cycles)
        script_error($sformatf(
                     "%s had its access phase in cycle %0d, %0d cycles after the one before, expected %0d",
                     what,
                     tb_pkg::cycle,
                     tb_pkg::cycle - last_access_cycle,
                     gap_cycles
                     ));
      else
        note($sformatf(
             "%s: access phase %0d cycles after the access in cycle %0d",
             what,
             gap_cycles,
             last_access_cycle
             ));
    end
    gap_cycles = 0;
    last_access_cycle = tb_pkg::cycle;
  endfunction

  function automatic bit single_access(string op);
    return op == "write" || op == "read" || op == "abort" || op == "forgive";
  endfunction

  // Register access with its pslverr checked
  task automatic write_register(input logic [11:0] addr, input logic [31:0] data,
                                input logic error = 1'b0, input logic [3:0] strobe = 4'hf);
    logic slverr;
    logic [31:0] unused;
    int unsigned waits;
    bit aligned;
    bit gapped;

    align_setup(aligned);
    align_gap(gapped);
    if (u_apb.filler != null) u_apb.pprot <= 3'(u_apb.filler.next());
    u_apb.setup(1'b1, addr, data, strobe);
    u_apb.access(unused, slverr, waits);
    if (aligned) check_overlap($sformatf("write of %03h", addr), waits);
    check_gap($sformatf("write of %03h", addr), gapped);
    u_apb.finish();
    if (slverr !== error)
      script_error($sformatf(
                   "write of %08h to %03h gave pslverr %b, expected %b", data, addr, slverr, error
                   ));
    if ({addr[11:2], 2'b00} == AddrIrqEnable && slverr === 1'b0 && strobe[0])
      irq_enable = data[3:0];
  endtask

  // A read of IRQ_ST also checks irq, which follows IRQ_ST and IRQ_EN in the same cycle
  task automatic read_register(input logic [11:0] addr, output logic [31:0] data,
                               input logic error = 1'b0);
    logic slverr;
    logic irq_seen;
    int unsigned waits;
    bit aligned;
    bit gapped;

    align_setup(aligned);
    align_gap(gapped);
    u_apb.setup(1'b0, addr, u_apb.fill(), 4'h0);
    u_apb.access(data, slverr, waits);
    if (aligned) check_overlap($sformatf("read of %03h", addr), waits);
    check_gap($sformatf("read of %03h", addr), gapped);
    irq_seen = irq;
    u_apb.finish();
    if (slverr !== error)
      script_error($sformatf("read of %03h gave pslverr %b, expected %b", addr, slverr, error));
    if ({addr[11:2], 2'b00} == AddrIrqStatus && slverr === 1'b0 && irq_seen !== |(data[3:0] & irq_enable))
      script_error($sformatf("irq %b with IRQ_ST %h and IRQ_EN %h", irq_seen, data[3:0], irq_enable
                   ));
  endtask

  task automatic submit(input longint unsigned values[$]);
    logic [31:0] control;
    logic [31:0] scale;

    if (values[0] > 3 || values[1] > 3 || values[2] > 63 || values[3] > 255 || values[4] > 32767 ||
        values[5] > 1 || values[6] > 255 || values[7] > 1) begin
      script_error("submit: a field does not fit its register");
      return;
    end
    control = 32'(values[0]) | (32'(values[1]) << 4) | (32'(values[5]) << 8);
    scale   = 32'(values[2]) | (32'(values[3]) << 8);
    write_register(AddrJobCtrl, control);
    write_register(AddrJobScale, scale);
    write_register(AddrJobCells, 32'(values[4]));
    write_register(AddrSubmit, 32'(values[6]), values[7][0]);
  endtask

  // Poll STATUS until it shows a word, then the statistics that its pop latched
  task automatic check_status(input longint unsigned values[$]);
    logic [31:0] word;
    logic [31:0] flips;
    logic [31:0] magnitude;

    forever begin
      read_register(AddrStatus, word);
      if (word[StatusValidBit] === 1'b1) break;
      if (word !== 32'h0) script_error($sformatf("STATUS without VALID reads %08h, not 0", word));
      repeat (rng.range(1, 24)) @(posedge clk);
    end
    statuses_read++;
    if (word !== 32'(values[0]))
      script_error($sformatf(
                   "status %0d: seen %08h, expected %08h", statuses_read - 1, word, 32'(values[0])
                   ));
    read_register(AddrFlips, flips);
    read_register(AddrMag, magnitude);
    if (flips !== 32'(values[1]) || magnitude !== 32'(values[2]))
      script_error($sformatf(
                   "status %0d (%08h): FLIPS %0d and MAG %0d, expected %0d and %0d",
                   statuses_read - 1,
                   word,
                   flips,
                   magnitude,
                   values[1],
                   values[2]
                   ));
  endtask

  // rst_n low for the given cycles; the source and the sink see it on their own
  task automatic block_reset(input int unsigned cycles);
    @(posedge clk);
    block_rst_n <= 1'b0;
    irq_enable = 4'h0;
    mode_change_cycle = tb_pkg::cycle;
    note($sformatf("reset for %0d cycles", cycles));
    repeat (cycles) @(posedge clk);
    block_rst_n <= 1'b1;
    @(posedge clk);
    mode_change_cycle = tb_pkg::cycle;
  endtask

  // A reset that the script runs on through: the next APB transfer has its setup phase the given
  // number of cycles before rst_n rises (1 is the last cycle of reset). The cycle count is read at
  // a falling edge, and rst_n falls at the rising edge after it.
  task automatic overlapped_reset(input int unsigned cycles, input int unsigned setup);
    @(negedge clk);
    reset_start_edge = tb_pkg::cycle;
    reset_release_edge = tb_pkg::cycle + cycles;
    reset_first_cycle = reset_release_edge + 1;
    reset_overlap = 1'b1;
    overlap_pending = 1'b1;
    overlap_setup_cycle = reset_first_cycle - setup;
    overlap_waits = setup - 1;
    irq_enable = 4'h0;
    fork
      begin
        @(posedge clk);
        block_rst_n <= 1'b0;
        mode_change_cycle = tb_pkg::cycle;
        note($sformatf(
             "reset for %0d cycles, the next transfer set up %0d before its end", cycles, setup));
        repeat (cycles) @(posedge clk);
        block_rst_n <= 1'b1;
        @(posedge clk);
        mode_change_cycle = tb_pkg::cycle;
      end
    join_none
  endtask

  // Counts of the RAM probes, read after the falling edge at which the monitor judges the cycle
  task automatic settle();
    @(negedge clk);
    #2;
  endtask

  // Chip enables and register changes outside the host interface over one window. We first check
  // that the probes found every unit, both FIFOs and every macro, because a bind that matched
  // nothing would count no change.
  task automatic idle_check(input int unsigned cycles);
    longint unsigned start_enables;
    longint unsigned start_changes;
    longint unsigned enables;
    longint unsigned changes;

    if (macro_scope.size() == 0) begin
      script_error("idle_check: no fakeram7_2048x39 macro to watch");
      return;
    end
    settle();
    if (unit_scope.size() != IdleUnits || watched_fifos != IdleFifos ||
        watched_macros != macro_scope.size()) begin
      script_error($sformatf(
                   "idle_check: probes in %0d units, %0d FIFOs and %0d of %0d macros, expected %0d and %0d",
                   unit_scope.size(),
                   watched_fifos,
                   watched_macros,
                   macro_scope.size(),
                   IdleUnits,
                   IdleFifos
                   ));
      return;
    end
    start_enables = chip_enables;
    start_changes = register_change_cycles;
    repeat (cycles) @(negedge clk);
    #2;
    enables = chip_enables - start_enables;
    changes = register_change_cycles - start_changes;
    $display("idle: %0d chip enables in %0d cycles", enables, cycles);
    $display("idle: %0d register changes in %0d cycles", changes, cycles);
    if (enables != 0)
      script_error($sformatf("%0d chip enables in %0d idle cycles", enables, cycles));
    if (changes != 0)
      script_error($sformatf(
                   "registers changed in %0d of %0d idle cycles, the last in %s in cycle %0d",
                   changes,
                   cycles,
                   last_change_scope,
                   last_change_cycle
                   ));
  endtask

  task automatic access_check(input longint unsigned reads, input longint unsigned writes);
    longint unsigned new_reads;
    longint unsigned new_writes;

    if (macro_scope.size() == 0) begin
      script_error("access_check: no fakeram7_2048x39 macro to watch");
      return;
    end
    settle();
    new_reads   = buffer_reads - reads_seen;
    new_writes  = buffer_writes - writes_seen;
    reads_seen  = buffer_reads;
    writes_seen = buffer_writes;
    $display("accesses: %0d reads, %0d writes", new_reads, new_writes);
    if (new_reads != reads || new_writes != writes)
      script_error($sformatf(
                   "%0d buffer reads and %0d writes, expected %0d and %0d",
                   new_reads,
                   new_writes,
                   reads,
                   writes
                   ));
  endtask

  function automatic void restart_window();
    window_in.delete();
    window_out.delete();
    window_start = tb_pkg::cycle;
  endfunction

  // Cycles between page starts over the last pages, at the input or at the output, held to the
  // budget of 16 cycles a page above the page's beats while the streams run free. The label names
  // the op of the pages in the printed figure.
  function automatic void measure_throughput(input int unsigned pages, input string label,
                                             input bit at_output);
    int unsigned count = at_output ? out_page_start_cycle.size() : page_start_cycle.size();
    int unsigned first;
    longint unsigned cycles;
    longint unsigned beats = 0;
    real per_page;
    real budget;
    string figure;
    string command = at_output ? "measure_out_throughput" : "measure_throughput";
    bit steady;

    if (pages < 2 || count < pages) begin
      script_error($sformatf("%s %0d: %0d page starts seen", command, pages, count));
      return;
    end
    first = count - pages;
    if (at_output) begin
      cycles = out_page_start_cycle[count-1] - out_page_start_cycle[first];
      for (int p = first; p < count - 1; p++) beats += out_page_beats[p];
      steady = sink_mode == 1 && mode_change_cycle <= out_page_start_cycle[first];
    end else begin
      cycles = page_start_cycle[count-1] - page_start_cycle[first];
      for (int p = first; p < count - 1; p++) beats += page_beats[p];
      steady = stall_mode == 0 && sink_mode == 1 && mode_change_cycle <= page_start_cycle[first];
    end
    per_page = real'(cycles) / (pages - 1);
    budget = real'(beats) / (pages - 1) + PageOverheadBudget;
    figure = cycles % (pages - 1) == 0 ? $sformatf("%0d", cycles / (pages - 1)) :
        $sformatf("%0.1f", per_page);
    $display("throughput%s: %s cycles a page", label == "" ? "" : {" ", label}, figure);
    if (steady && per_page > budget)
      script_error($sformatf(
                   "%s cycles a page for pages of %0.1f beats, above the budget of %0.1f",
                   figure,
                   real'(beats) / (pages - 1),
                   budget
                   ));
    restart_window();
  endfunction

  // Input beats and output beats since the last measure command, paired in order
  function automatic void measure_latency();
    int latency;
    int largest = 0;

    if (window_in.size() == 0 || window_in.size() != window_out.size()) begin
      script_error($sformatf(
                   "measure_latency: %0d input beats and %0d output beats since cycle %0d",
                   window_in.size(),
                   window_out.size(),
                   window_start
                   ));
      restart_window();
      return;
    end
    foreach (window_in[i]) begin
      latency = int'(window_out[i]) - int'(window_in[i]);
      if (latency < 0)
        script_error($sformatf("measure_latency: output beat %0d shows before its input beat", i));
      if (latency > largest) largest = latency;
    end
    $display("latency: %0d cycles", largest);
    if (sink_mode == 1 && mode_change_cycle <= window_start && largest > LatencyBudget)
      script_error($sformatf(
                   "latency of %0d cycles, above the budget of %0d", largest, LatencyBudget));
    restart_window();
  endfunction

  task automatic run_command(command_t command);
    longint unsigned values[$];
    logic [31:0] data;
    string op = command.words[0];

    current_line = command.line;
    if (gap_cycles != 0 && !single_access(op)) begin
      script_error({"gap: ", op, " is no single register access"});
      return;
    end
    case (op)
      "slots": begin
        if (arguments(command, "d", values) && values[0] != SLOTS)
          script_error($sformatf(
                       "the case is for SLOTS = %0d, the testbench has %0d", values[0], SLOTS));
      end
      "submit": if (arguments(command, "dddddddd", values)) submit(values);
      "write": begin
        // An optional fourth field gives pstrb in hex
        if (arguments(command, command.words.size() == 5 ? "hhdh" : "hhd", values)) begin
          if (values.size() == 3) values.push_back(4'hf);
          if (values[0] > 12'hfff || values[1] > 32'hffff_ffff || values[2] > 1 || values[3] > 4'hf)
            script_error("write: a field is out of range");
          else write_register(12'(values[0]), 32'(values[1]), values[2][0], 4'(values[3]));
        end
      end
      "read": begin
        if (arguments(command, "hhhd", values)) begin
          if (values[0] > 12'hfff || values[1] > 32'hffff_ffff || values[2] > 32'hffff_ffff ||
              values[3] > 1)
            script_error("read: a field is out of range");
          else begin
            read_register(12'(values[0]), data, values[3][0]);
            if ((data & 32'(values[2])) !== (32'(values[1]) & 32'(values[2])))
              script_error($sformatf(
                           "read of %03h: %08h, expected %08h under mask %08h",
                           values[0],
                           data,
                           values[1],
                           values[2]
                           ));
          end
        end
      end
      "send": begin
        if (arguments(command, "dd", values)) begin
          if (values[0] + values[1] > stream.size())
            script_error(
                $sformatf(
                "send %0d %0d: stream.hex has %0d beats", values[0], values[1], stream.size()));
          else begin
            for (longint unsigned i = values[0]; i < values[0] + values[1]; i++)
            send_list.push_back(int'(i));
            handed += values[1];
          end
        end
      end
      // Beats that have left the source, taken or abandoned at a reset
      "wait_sent": begin
        if (arguments(command, "d", values)) begin
          if (values[0] > handed)
            script_error($sformatf(
                         "wait_sent %0d: only %0d beats handed to the source", values[0], handed));
          else wait (beats_in + beats_abandoned >= values[0]);
        end
      end
      "quiet": begin
        if (arguments(command, "d", values)) begin
          quiet_cycles = 0;
          wait (quiet_cycles >= values[0]);
        end
      end
      "status": if (arguments(command, "hdd", values)) check_status(values);
      "abort": if (arguments(command, "", values)) write_register(AddrAbort, 32'h1);
      "gap": begin
        if (arguments(command, "d", values)) begin
          if (values[0] < 2) script_error("gap: two register accesses are 2 cycles apart or more");
          else if (!last_was_access) script_error("gap: the command before is no register access");
          else gap_cycles = int'(values[0]);
        end
      end
      "forgive": if (arguments(command, "", values)) write_register(AddrForgive, 32'h1);
      "sink", "stall": begin
        if (arguments(command, "d", values)) begin
          if (values[0] > (op == "sink" ? 2 : 1)) script_error({op, ": unknown mode"});
          else if (op == "sink") sink_mode = int'(values[0]);
          else stall_mode = int'(values[0]);
          mode_change_cycle = tb_pkg::cycle;
        end
      end
      "reset": begin
        // An optional second field overlaps the next APB transfer with the reset
        if (arguments(command, command.words.size() == 3 ? "dd" : "d", values)) begin
          if (values.size() == 1) values.push_back(0);
          if (values[0] < 1 || values[1] > values[0])
            script_error(
                "reset: the reset lasts a cycle or more, and the transfer sets up inside it");
          else if (overlap_pending)
            script_error("reset: the transfer of the previous reset has not come");
          else if (values[1] == 0) block_reset(int'(values[0]));
          else overlapped_reset(int'(values[0]), int'(values[1]));
        end
      end
      // Expected beats received, or dropped at a reset or by a close beat
      "expect_out": begin
        if (arguments(command, "d", values)) begin
          if (values[0] > expect_beats)
            script_error($sformatf(
                         "expect_out %0d: expect.hex has %0d beats", values[0], expect_beats));
          else wait (expect_beats - expect_beats_left >= values[0]);
        end
      end
      "idle_check": if (arguments(command, "d", values)) idle_check(int'(values[0]));
      "access_check": if (arguments(command, "dd", values)) access_check(values[0], values[1]);
      // An optional second field names the op of the measured pages
      "measure_throughput", "measure_out_throughput": begin
        command_t counted = command;
        string label = "";

        if (command.words.size() == 3) begin
          label = command.words[2];
          void'(counted.words.pop_back());
        end
        if (label != "" && !(label inside {"START", "COMBINE", "READOUT"}))
          script_error($sformatf("%s: unknown op %s", op, label));
        else if (arguments(counted, "d", values))
          measure_throughput(int'(values[0]), label, op == "measure_out_throughput");
      end
      "measure_latency": if (arguments(command, "", values)) measure_latency();
      "end": begin
        if (overlap_pending) script_error("no APB transfer followed the last reset");
        else if (arguments(command, "", values)) begin
          wait (expect_beats_left == 0);
          // Room for a stray beat after the last expected one
          repeat (64) @(posedge clk);
        end
      end
      default: script_error({"unknown command ", op});
    endcase
    last_was_access = single_access(op) || op == "submit" || op == "status";
  endtask

  initial begin
    wait (start);
    rng = new(seed, 13);
    u_apb.filler = rng;
    wait (rst_n);
    foreach (script[i]) begin
      if (script[i].words[0] != "gap" && gap_cycles == 0) @(posedge clk);
      run_command(script[i]);
      if (error_count != 0) break;
      if (script[i].words[0] == "end") begin
        if (i + 1 < script.size()) begin
          current_line = script[i+1].line;
          script_error("a command after end");
        end
        script_done = 1'b1;
        break;
      end
    end
    if (error_count == 0 && !script_done) script_error("the script has no end line");
    script_done = 1'b1;
  end

endmodule
