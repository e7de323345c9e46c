// Read detector reset from unknown state: the ports in reset, when idle and on register reads
module tb_det_reset_x;

  localparam string TestName = "det_reset_x";
  localparam logic [31:0] AllBits = 32'hffff_ffff;
  localparam int unsigned TailCycles = 16;
  localparam int unsigned SpareCycles = 200;

  // Register map and reset values of the detector interface
  typedef struct {
    logic [11:0] address;
    logic [31:0] value;
    logic        error;
  } read_t;

  localparam int unsigned Reads = 26;
  localparam read_t ResetReads[Reads] = '{
      '{12'h000, 32'h5453_4431, 1'b0},  // ID
      '{12'h004, 32'h0000_0100, 1'b0},  // VERSION
      '{12'h008, 32'h003f_017a, 1'b0},  // SHAPE
      '{12'h00c, 32'h0000_1003, 1'b0},  // CTRL
      '{12'h010, 32'h0000_0000, 1'b0},  // EQ0
      '{12'h014, 32'h0000_0000, 1'b0},
      '{12'h018, 32'h0000_0000, 1'b0},
      '{12'h01c, 32'h0000_0040, 1'b0},  // EQ3, centre tap
      '{12'h020, 32'h0000_0000, 1'b0},
      '{12'h024, 32'h0000_0000, 1'b0},
      '{12'h028, 32'h0000_0000, 1'b0},  // EQ6
      '{12'h030, 32'h0000_0000, 1'b0},  // TGT0
      '{12'h034, 32'h0000_0020, 1'b0},  // TGT1, centre tap
      '{12'h038, 32'h0000_0000, 1'b0},  // TGT2
      '{12'h040, 32'h0000_0400, 1'b0},  // WEIGHT1
      '{12'h044, 32'h0000_0400, 1'b0},
      '{12'h048, 32'h0000_0400, 1'b0},  // WEIGHT3
      '{12'h050, 32'h0000_0000, 1'b0},  // SUBMIT, write-only
      '{12'h054, 32'h0000_0000, 1'b0},  // STATUS of an empty FIFO
      '{12'h058, 32'h0000_0000, 1'b0},  // LEVEL
      '{12'h05c, 32'h0000_0000, 1'b0},  // IRQ_ST
      '{12'h060, 32'h0000_0000, 1'b0},  // IRQ_EN
      '{12'h02c, 32'h0000_0000, 1'b1},  // unmapped
      '{12'h03c, 32'h0000_0000, 1'b1},
      '{12'h04c, 32'h0000_0000, 1'b1},
      '{12'hffc, 32'h0000_0000, 1'b1}
  };

  logic        clk = 1'b1;
  logic        rst_n = 1'b0;

  logic [11:0] apb_paddr = 12'h000;
  logic        apb_psel = 1'b0;
  logic        apb_penable = 1'b0;
  logic        apb_pwrite = 1'b0;
  logic [31:0] apb_pwdata = 32'h0;
  logic [ 3:0] apb_pstrb = 4'h0;
  logic [ 2:0] apb_pprot = 3'h0;
  wire         apb_pready;
  wire  [31:0] apb_prdata;
  wire         apb_pslverr;

  logic [63:0] in_tdata = 64'h0123_4567_89ab_cdef;
  logic        in_tvalid = 1'b0;
  wire         in_tready;
  logic        in_tlast = 1'b0;
  logic        in_tuser = 1'b0;
  wire  [63:0] out_tdata;
  wire         out_tvalid;
  logic        out_tready = 1'b1;
  wire         out_tlast;
  wire         out_tuser;
  wire         irq;

  // The interface sets no minimum length for rst_n, so the default is one cycle
  int unsigned reset_cycles = 1;
  int unsigned idle_cycles = 400;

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

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog, for a read that never ends
  initial begin
    #1;
    wait (cycle >= reset_cycles + idle_cycles + Reads * 3 + SpareCycles);
    fail($sformatf("watchdog at cycle %0d", cycle));
    $display("TEST FAILED %s: %s", TestName, first_error);
    $error("test %s failed with %0d errors", TestName, error_count);
    $finish;
  end

  tsr_det_top u_dut (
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

  // Port checks, mid-cycle
  // No job is ever submitted, so tready stays low after reset, and IRQ_EN resets
  // to zero, so irq stays low too. tlast, tuser and pslverr outside an access
  // have no specified value and are only checked to be known.
  always @(negedge clk) begin
    if (!rst_n) begin
      if (in_tready !== 1'b0 || out_tvalid !== 1'b0 || apb_pready !== 1'b0 || irq !== 1'b0)
        fail($sformatf("in reset: s_axis_tready %b m_axis_tvalid %b s_apb_pready %b irq %b", in_tready,
                       out_tvalid, apb_pready, irq));
      reset_checked++;
    end else begin
      if ($isunknown({apb_pready, apb_pslverr, in_tready, out_tvalid, out_tlast, out_tuser, irq}))
        fail($sformatf(
             "unknown control output: s_apb_pready %b s_apb_pslverr %b s_axis_tready %b m_axis_tvalid %b m_axis_tlast %b m_axis_tuser %b irq %b",
             apb_pready,
             apb_pslverr,
             in_tready,
             out_tvalid,
             out_tlast,
             out_tuser,
             irq
             ));
      else if (apb_pready !== 1'b1 || in_tready !== 1'b0 || out_tvalid !== 1'b0 || irq !== 1'b0)
        fail($sformatf(
             "idle: s_apb_pready %b s_axis_tready %b m_axis_tvalid %b irq %b, expected 1 0 0 0",
             apb_pready,
             in_tready,
             out_tvalid,
             irq
             ));
      run_checked++;
    end
  end

  // Access phase of a read whose setup is already on the bus
  task automatic finish_read(input read_t read);
    @(posedge clk);
    #1 apb_penable = 1'b1;
    do @(negedge clk); while (apb_pready !== 1'b1);
    if ($isunknown({apb_pslverr, apb_prdata}))
      fail($sformatf("read of %03h: s_apb_pslverr %b s_apb_prdata %h", read.address, apb_pslverr, apb_prdata));
    else if (apb_pslverr !== read.error || apb_prdata !== read.value)
      fail($sformatf(
           "read of %03h gave %h with pslverr %b, expected %h with pslverr %b",
           read.address,
           apb_prdata,
           apb_pslverr,
           read.value,
           read.error
           ));
    reads_checked++;
    @(posedge clk);
    #1 apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic read_register(input read_t read);
    apb_paddr  = read.address;
    apb_pwrite = 1'b0;
    apb_psel   = 1'b1;
    finish_read(read);
  endtask

  initial begin
    int unsigned release_cycle;

    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("idle_cycles=%d", idle_cycles));
    if (reset_cycles == 0) fail("reset_cycles must be at least 1");
    $display("case %s: rst_n low for %0d cycles, then %0d idle cycles", TestName, reset_cycles, idle_cycles);

    // The read channel is not reset with the block, so a beat with tuser is on
    // offer from the start, and an ID read is set up during reset.
    in_tvalid = 1'b1;
    in_tuser  = 1'b1;
    apb_paddr = ResetReads[0].address;
    apb_psel  = 1'b1;

    // Unknown start state
    #2;
    if (!$isunknown({out_tlast, out_tdata}))
      fail("m_axis_tlast and m_axis_tdata are known before the first clock edge, so the run did not start from X");

    // Reset, then the read set up in it completes in the first cycle after
    fork
      begin
        repeat (reset_cycles) @(posedge clk);
        #1 rst_n = 1'b1;
        release_cycle = cycle;
      end
      finish_read(ResetReads[0]);
    join
    if (cycle != release_cycle + 1)
      fail($sformatf(
           "the read set up in reset ended at cycle %0d, rst_n rose before cycle %0d", cycle - 1, release_cycle));

    // Idle
    repeat (idle_cycles) @(posedge clk);

    // Reset values at the register port
    foreach (ResetReads[i]) read_register(ResetReads[i]);

    repeat (TailCycles) @(posedge clk);
    @(negedge clk);

    // Verdict
    $display("checked %0d cycles in reset, %0d after it and %0d register reads, at cycle %0d", reset_checked,
             run_checked, reads_checked, cycle);
    if (error_count == 0) $display("TEST PASSED %s", TestName);
    else begin
      $display("TEST FAILED %s: %s", TestName, first_error);
      $error("test %s failed with %0d errors", TestName, error_count);
    end
    $finish;
  end

endmodule
