// Ports, clock, port checks and register reads of the reset-from-X testbenches

  localparam int unsigned TailCycles = 16;
  localparam int unsigned SpareCycles = 200;

  typedef struct {
    logic [11:0] address;
    logic [31:0] value;
    logic        error;
  } read_t;

  logic        clk = 1'b1;
  logic        rst_n = 1'b0;

  logic [11:0] s_apb_paddr = 12'h000;
  logic        s_apb_psel = 1'b0;
  logic        s_apb_penable = 1'b0;
  logic        s_apb_pwrite = 1'b0;
  logic [31:0] s_apb_pwdata = 32'h0;
  logic [ 3:0] s_apb_pstrb = 4'h0;
  logic [ 2:0] s_apb_pprot = 3'h0;
  wire         s_apb_pready;
  wire  [31:0] s_apb_prdata;
  wire         s_apb_pslverr;

  logic [63:0] s_axis_tdata = 64'h0123_4567_89ab_cdef;
  logic        s_axis_tvalid = 1'b0;
  wire         s_axis_tready;
  logic        s_axis_tlast = 1'b0;
  logic        s_axis_tuser = 1'b0;
  wire  [63:0] m_axis_tdata;
  wire         m_axis_tvalid;
  logic        m_axis_tready = 1'b1;
  wire         m_axis_tlast;
  wire         m_axis_tuser;
  wire         irq;

  // The interface sets no minimum length for rst_n, so the default is one cycle
  int unsigned reset_cycles = 1;
  int unsigned idle_cycles = 400;

  // A block that takes the first beat with tuser and holds it for the next job may raise
  // s_axis_tready after reset until it holds this many beats. The decoder and the read detector
  // take no beat without a job, so both bounds are 0 for them.
  int unsigned held_beats_min = 0;
  int unsigned held_beats_max = 0;
  int unsigned beats_held = 0;

  int unsigned cycle = 0;
  int unsigned reset_checked = 0;
  int unsigned run_checked = 0;
  int unsigned reads_checked = 0;
  int unsigned error_count = 0;
  string       first_error = "";

  function automatic void fail(string reason);
    if (error_count == 0) first_error = reason;
    error_count++;
    if (error_count <= 50) $display("ERROR cycle %0d: %s", cycle, reason);
  endfunction

  // The clock starts high, so the first check falls before any edge
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && s_axis_tvalid && s_axis_tready === 1'b1) beats_held++;
  end

  // Port checks, mid-cycle
  // No job is ever submitted, so tready stays low after reset once the block holds
  // its beats, and IRQ_EN resets to zero, so irq stays low too. tlast, tuser and
  // pslverr outside an access have no specified value and are only checked to be known.
  always @(negedge clk) begin
    if (!rst_n) begin
      if (s_axis_tready !== 1'b0 || m_axis_tvalid !== 1'b0 || s_apb_pready !== 1'b0 || irq !== 1'b0)
        fail($sformatf("in reset: s_axis_tready %b m_axis_tvalid %b s_apb_pready %b irq %b", s_axis_tready,
                       m_axis_tvalid, s_apb_pready, irq));
      reset_checked++;
    end else begin
      if ($isunknown({s_apb_pready, s_apb_pslverr, s_axis_tready, m_axis_tvalid, m_axis_tlast, m_axis_tuser, irq}))
        fail($sformatf(
             "unknown control output: s_apb_pready %b s_apb_pslverr %b s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b m_axis_tuser %b irq %b",
             s_apb_pready,
             s_apb_pslverr,
             s_axis_tready,
             m_axis_tvalid,
             m_axis_tlast,
             m_axis_tuser,
             irq
             ));
      else if (s_apb_pready !== 1'b1 || (s_axis_tready !== 1'b0 && beats_held >= held_beats_max) ||
               m_axis_tvalid !== 1'b0 || irq !== 1'b0)
        fail($sformatf(
             "idle: s_apb_pready %b s_axis_tready %b m_axis_tvalid %b irq %b with %0d beats held, expected 1 0 0 0",
             s_apb_pready,
             s_axis_tready,
             m_axis_tvalid,
             irq,
             beats_held
             ));
      run_checked++;
    end
  end

  // Access phase of a read whose setup is already on the bus
  task automatic finish_read(input read_t read);
    @(posedge clk);
    #1 s_apb_penable = 1'b1;
    do @(negedge clk); while (s_apb_pready !== 1'b1);
    if ($isunknown({s_apb_pslverr, s_apb_prdata}))
      fail($sformatf("read of %03h: s_apb_pslverr %b s_apb_prdata %h", read.address, s_apb_pslverr, s_apb_prdata));
    else if (s_apb_pslverr !== read.error || s_apb_prdata !== read.value)
      fail($sformatf(
           "read of %03h gave %h with pslverr %b, expected %h with pslverr %b",
           read.address,
           s_apb_prdata,
           s_apb_pslverr,
           read.value,
           read.error
           ));
    reads_checked++;
    @(posedge clk);
    #1 s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
  endtask

  task automatic read_register(input read_t read);
    s_apb_paddr  = read.address;
    s_apb_pwrite = 1'b0;
    s_apb_psel   = 1'b1;
    finish_read(read);
  endtask

  task automatic read_plusargs();
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    if (reset_cycles == 0) fail("reset_cycles must be at least 1");
  endtask

  // Reset, idle window and register reads, under a watchdog
  task automatic run_reset_test(input string name, input read_t reads[]);
    int unsigned release_cycle;
    int unsigned watchdog = reset_cycles + idle_cycles + reads.size() * 3 + SpareCycles;

    fork
      begin
        #1;
        wait (cycle >= watchdog);
        fail($sformatf("watchdog at cycle %0d", cycle));
        $display("TEST FAILED %s: %s", name, first_error);
        $error("test %s failed with %0d errors", name, error_count);
        $finish;
      end
    join_none

    // The block's stream source is not reset with it, so a beat with tuser is
    // on offer from the start, and an ID read is set up during reset.
    s_axis_tvalid = 1'b1;
    s_axis_tuser  = 1'b1;
    s_apb_paddr = reads[0].address;
    s_apb_psel  = 1'b1;

    // Unknown start state
    #2;
    if (!$isunknown({m_axis_tlast, m_axis_tdata}))
      fail("m_axis_tlast and m_axis_tdata are known before the first clock edge, so the run did not start from X");

    // Reset, then the read set up in it completes in the first cycle after
    fork
      begin
        repeat (reset_cycles) @(posedge clk);
        #1 rst_n = 1'b1;
        release_cycle = cycle;
      end
      finish_read(reads[0]);
    join
    if (cycle != release_cycle + 1)
      fail($sformatf(
           "the read set up in reset ended at cycle %0d, rst_n rose before cycle %0d", cycle - 1, release_cycle));

    // Idle
    repeat (idle_cycles) @(posedge clk);

    // Reset values at the register port
    foreach (reads[i]) read_register(reads[i]);

    repeat (TailCycles) @(posedge clk);
    @(negedge clk);

    if (beats_held < held_beats_min)
      fail($sformatf("the block took %0d beats after reset, at least %0d expected", beats_held, held_beats_min));

    // Verdict
    $display("checked %0d cycles in reset, %0d after it and %0d register reads, %0d beats held, at cycle %0d",
             reset_checked, run_checked, reads_checked, beats_held, cycle);
    if (error_count == 0) $display("TEST PASSED %s", name);
    else begin
      $display("TEST FAILED %s: %s", name, first_error);
      $error("test %s failed with %0d errors", name, error_count);
    end
    $finish;
  endtask
