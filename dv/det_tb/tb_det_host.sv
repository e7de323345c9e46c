// Host model: APB master running the case's script, reading and checking status words
module tb_det_host (
    input  logic               clk,
    input  logic               start,
    input  int unsigned        seed,
    input  int unsigned        poll_min,
    input  int unsigned        poll_max,
    output logic               block_rst_n,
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
    output logic               done
);
  import tb_pkg::*;
  import tb_det_pkg::*;

  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrShape = 12'h008;
  localparam logic [11:0] AddrSubmit = 12'h050;
  localparam logic [11:0] AddrStatus = 12'h054;
  localparam logic [11:0] AddrLevel = 12'h058;
  localparam logic [31:0] IdValue = 32'h5453_4431;
  localparam int StatusValidBit = 31;

  typedef struct {
    string       op;
    logic [31:0] arg[3];
    int          line;
  } command_t;

  typedef struct {
    int unsigned phase;
    logic [31:0] word;
    int unsigned page;
  } status_t;

  command_t script[$];
  status_t statuses[$];
  int unsigned next_status = 0;
  int unsigned statuses_read = 0;
  int unsigned submits = 0;
  int unsigned refused = 0;
  bit hold_status = 1'b0;
  int current_line = 0;
  tb_rng rng;

  tb_apb_master #(
      .NAME("detector")
  ) u_apb (.*);

  // Files: "host.txt" one command a line with up to three numbers, "status.txt" PHASE WORD PAGE
  task automatic load(input string dir);
    int fd;
    int code;
    string text;
    string words[$];
    command_t command;
    status_t status;
    int line = 0;

    fd = $fopen({dir, "/host.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/host.txt"});
      return;
    end
    while ($fgets(
        text, fd
    ) > 0) begin
      line++;
      words.delete();
      split(text, words);
      if (words.size() == 0) continue;
      command.op   = words[0];
      command.line = line;
      // Counts of cycles and beats are decimal, addresses and data hexadecimal.
      for (int i = 0; i < 3; i++) begin
        if (i + 1 >= words.size()) command.arg[i] = '0;
        else if (is_count(command.op, i)) command.arg[i] = words[i+1].atoi();
        else command.arg[i] = words[i+1].atohex();
      end
      script.push_back(command);
    end
    $fclose(fd);

    fd = $fopen({dir, "/status.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", dir, "/status.txt"});
      return;
    end
    while ($fscanf(
        fd, "%d %h %d\n", status.phase, status.word, status.page
    ) == 3) begin
      statuses.push_back(status);
    end
    $fclose(fd);
  endtask

  function automatic bit is_count(string op, int index);
    case (op)
      "wait", "go", "hold", "waitout", "waitin", "outcount", "idle", "enables": return 1'b1;
      "reset": return index < 2;
      default: return 1'b0;
    endcase
  endfunction

  function automatic void split(string text, ref string words[$]);
    string word = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\n" || text[i] == "\t") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else word = {word, string'(text[i])};
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic void script_error(string text);
    fail($sformatf("host.txt line %0d: %s", current_line, text));
  endfunction

  function automatic string script_line();
    return $sformatf("host.txt line %0d", current_line);
  endfunction

  // Transfers start at the falling edge after the command's rising edge.
  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    u_apb.read(addr, data, err);
    if (err !== 1'b0) script_error($sformatf("read of %03h: pslverr %b", addr, err));
  endtask

  // Pop one status word and check it against the next expected one of the phase
  task automatic pop_status();
    logic [31:0] word;
    read_reg(AddrStatus, word);
    if (!word[StatusValidBit]) begin
      script_error("STATUS read while LEVEL showed a word returned no VALID");
      return;
    end
    while (next_status < statuses.size() && statuses[next_status].phase < tb_det_pkg::phase)
      next_status++;
    if (next_status >= statuses.size() || statuses[next_status].phase != tb_det_pkg::phase) begin
      script_error($sformatf("status word %08h past the last expected one", word));
      return;
    end
    if (word !== statuses[next_status].word)
      fail($sformatf(
           "status of page %0d: seen %08h, expected %08h",
           statuses[next_status].page,
           word,
           statuses[next_status].word
           ));
    page_finished[statuses[next_status].page] = 1'b1;
    next_status++;
    statuses_read++;
  endtask

  // Read LEVEL and drain the status FIFO unless the script holds it; returns LEVEL
  task automatic poll(output logic [31:0] level);
    read_reg(AddrLevel, level);
    if (level[1:0] > 2 || level[10:8] > 4)
      script_error($sformatf("LEVEL %08h out of range", level));
    if (level & ~32'h0000_0703)
      script_error($sformatf("LEVEL %08h has bits that read as zero", level));
    if (!hold_status && level[10:8] != 0) begin
      repeat (level[10:8]) pop_status();
    end
  endtask

  task automatic idle_gap();
    repeat (rng.range(poll_min, poll_max)) @(posedge clk);
  endtask

  // RAM chip enables by ring since the last count, for one page of the given stages. Rings of the
  // stages past it must see none, and a page with more stages must cost more than the one before.
  int unsigned enables_seen[string];
  int unsigned last_enables = 0;
  int unsigned last_stages = 0;

  task automatic count_enables(input int unsigned stages);
    string rings[6] = '{"raw", "z", "llr1", "llr2", "llr3", "output"};
    string line = "";
    int unsigned count;
    int unsigned total = 0;

    foreach (tb_det_pkg::ring_enables[name]) begin
      if (name == "unknown") script_error("a RAM outside the known rings was enabled");
    end
    foreach (rings[i]) begin
      count = 0;
      if (!enables_seen.exists(rings[i])) enables_seen[rings[i]] = 0;
      if (tb_det_pkg::ring_enables.exists(rings[i])) begin
        count = tb_det_pkg::ring_enables[rings[i]] - enables_seen[rings[i]];
        enables_seen[rings[i]] = tb_det_pkg::ring_enables[rings[i]];
      end
      line = {line, $sformatf(" %s %0d", rings[i], count)};
      total += count;
      if (i >= 2 && i <= 4 && i - 1 > stages && count != 0)
        script_error($sformatf(
                     "%0d chip enables in ring %s on a page of %0d stages", count, rings[i], stages
                     ));
    end
    $display("enables: S %0d,%s, total %0d", stages, line, total);
    // A count for no page marks a window that must be quiet
    if (stages == 0) begin
      if (total != 0) script_error($sformatf("%0d chip enables with no page", total));
      return;
    end
    if (total == 0) script_error("no RAM chip enable counted for the page");
    if (last_stages != 0 && stages > last_stages && total <= last_enables)
      script_error($sformatf(
                   "%0d chip enables at S = %0d, not above the %0d at S = %0d",
                   total,
                   stages,
                   last_enables,
                   last_stages
                   ));
    last_enables = total;
    last_stages  = stages;
  endtask

  function automatic int unsigned phase_statuses_left();
    int unsigned left = 0;
    foreach (statuses[i]) if (statuses[i].phase == tb_det_pkg::phase && i >= next_status) left++;
    return left;
  endfunction

  // Block reset of the given length; an APB access may wait through it to go in the first cycle after.
  task automatic block_reset(input int unsigned cycles, input int unsigned first,
                             input logic [31:0] value);
    logic [31:0] rdata;
    logic err;
    int unsigned waits;

    block_rst_n <= 1'b0;
    @(posedge clk);
    tb_det_pkg::phase++;
    note($sformatf("block reset for %0d cycles, phase %0d", cycles, tb_det_pkg::phase));
    repeat (cycles > 3 ? cycles - 3 : 0) @(posedge clk);
    if (first == 0) begin
      repeat (2) @(posedge clk);
      block_rst_n <= 1'b1;
      @(posedge clk);
      return;
    end

    // Setup and access phase inside reset; pready is low until the reset ends.
    u_apb.setup(first == 2, first == 1 ? AddrId : AddrShape, value, first == 2 ? 4'hf : 4'h0);
    fork
      begin
        repeat (2) @(posedge clk);
        if (pready !== 1'b0) script_error("pready high in reset");
        block_rst_n <= 1'b1;
      end
      u_apb.access(rdata, err, waits);
    join
    u_apb.finish();
    if (waits != 1)
      script_error($sformatf("access after reset took %0d cycles, expected one", waits));
    if (err !== 1'b0) script_error("access after reset: pslverr");
    if (first == 1 && rdata !== IdValue)
      script_error($sformatf("ID read after reset: %08h", rdata));
    if (first == 2) begin
      read_reg(AddrShape, rdata);
      if (rdata !== (value & 32'h07ff_01ff))
        script_error($sformatf(
                     "SHAPE after a write in the first cycle: %08h, expected %08h",
                     rdata,
                     value & 32'h07ff_01ff
                     ));
    end
  endtask

  task automatic run_command(command_t command);
    logic [31:0] level;
    int unsigned limit;

    current_line = command.line;
    case (command.op)
      // wr ADDR DATA [STRB]: write that must succeed; wrerr: must be refused
      "wr":
      u_apb.check_write(command.arg[0][11:0], command.arg[1], script_line(),
                        command.arg[2] == 0 ? 4'hf : command.arg[2][3:0]);
      "wrerr": u_apb.check_write(command.arg[0][11:0], command.arg[1], script_line(), 4'hf, 1'b1);
      // rd ADDR EXPECTED MASK; rderr: refused, reading zero
      "rd":
      u_apb.check_read(command.arg[0][11:0], command.arg[1], script_line(), command.arg[2]);
      "rderr": u_apb.check_read(command.arg[0][11:0], 32'h0, script_line(), '1, 1'b1);
      // submit TAG: wait for room in the job queue, draining statuses meanwhile
      "submit": begin
        poll(level);
        while (level[1:0] >= 2) begin
          idle_gap();
          poll(level);
        end
        u_apb.check_write(AddrSubmit, command.arg[0], script_line());
        submits++;
      end
      // submitnow TAG ERR: submit at once, expecting pslverr ERR
      "submitnow": begin
        u_apb.check_write(AddrSubmit, command.arg[0], script_line(), 4'h0, command.arg[1][0]);
        if (command.arg[1][0]) refused++;
        else submits++;
      end
      "wait": repeat (command.arg[0]) @(posedge clk);
      "go": tb_det_pkg::gate = command.arg[0];
      "hold": hold_status = command.arg[0][0];
      "pop": pop_status();
      // waitout N / waitin N: wait for that many beats at the port since time zero
      "waitout": wait (tb_det_pkg::out_beats >= command.arg[0]);
      "waitin": wait (tb_det_pkg::in_beats >= command.arg[0]);
      "outcount": begin
        if (tb_det_pkg::out_beats != command.arg[0])
          script_error($sformatf(
                       "%0d output beats, expected %0d", tb_det_pkg::out_beats, command.arg[0]));
      end
      // level MASK VALUE: poll LEVEL until it matches, without draining statuses
      "level": begin
        limit = 0;
        do begin
          read_reg(AddrLevel, level);
          limit++;
          if ((level & command.arg[0]) != command.arg[1]) idle_gap();
        end while ((level & command.arg[0]) != command.arg[1] && limit < 100000);
        if (limit >= 100000) script_error("LEVEL never reached the value");
      end
      "irq":
      if (irq !== command.arg[0][0])
        script_error($sformatf("irq %b, expected %b", irq, command.arg[0][0]));
      // reset CYCLES FIRST VALUE: FIRST 0 none, 1 read ID, 2 write SHAPE, in the first cycle after
      "reset": block_reset(command.arg[0], command.arg[1], command.arg[2]);
      // drain: read statuses until every word of the phase has come
      "drain": begin
        while (phase_statuses_left() > 0) begin
          poll(level);
          if (phase_statuses_left() > 0) idle_gap();
        end
      end
      // idle N: no RAM chip enable in N cycles
      "idle": begin
        if (tb_det_pkg::ram_instances == 0) script_error("no RAM wrapper was found to watch");
        tb_det_pkg::ram_enables = 0;
        tb_det_pkg::counting_enables = 1'b1;
        repeat (command.arg[0]) @(posedge clk);
        tb_det_pkg::counting_enables = 1'b0;
        if (tb_det_pkg::ram_enables != 0)
          script_error(
              $sformatf(
              "%0d RAM chip enables in %0d idle cycles", tb_det_pkg::ram_enables, command.arg[0]));
        else
          note($sformatf(
               "no RAM chip enable in %0d idle cycles over %0d RAMs",
               command.arg[0],
               tb_det_pkg::ram_instances
               ));
      end
      // enables S: RAM chip enables by ring since the last count, for a page of S stages
      "enables": count_enables(command.arg[0]);
      default: script_error({"unknown command ", command.op});
    endcase
  endtask

  initial begin
    block_rst_n = 1'b1;
    done = 1'b0;
    wait (start);
    rng = new(seed, 3);
    u_apb.filler = rng;
    foreach (script[i]) begin
      @(posedge clk);
      run_command(script[i]);
    end
    current_line = 0;
    if (phase_statuses_left() > 0)
      fail($sformatf("%0d status words never read", phase_statuses_left()));
    done = 1'b1;
  end

endmodule
