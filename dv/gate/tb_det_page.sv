// Read detector case on the synthesized netlist, checked at the ports only
module tb_det_page;
  import tb_pkg::*;
  import tb_det_pkg::*;

  logic        clk = 1'b0;
  logic        rst_n;
  logic        start = 1'b0;
  logic        por_done = 1'b0;
  logic        block_rst_n;

  logic [11:0] apb_paddr;
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [31:0] apb_pwdata;
  logic [ 3:0] apb_pstrb;
  logic [ 2:0] apb_pprot;
  logic        apb_pready;
  logic [31:0] apb_prdata;
  logic        apb_pslverr;

  logic [63:0] in_tdata;
  logic        in_tvalid;
  logic        in_tready;
  logic        in_tlast;
  logic        in_tuser;
  logic [63:0] out_tdata;
  logic        out_tvalid;
  logic        out_tready;
  logic        out_tlast;
  logic        out_tuser;
  logic        irq;

  // Case settings
  string       case_dir;
  string       test_name = "unnamed";
  int unsigned seed = 1;
  int unsigned watchdog = 1000000;
  int unsigned reset_cycles = 8;
  int unsigned source_stall = 0;
  int unsigned sink_mode = 0;
  int unsigned sink_stall = 0;
  int unsigned sink_long = 0;
  int unsigned sink_long_min = 2000;
  int unsigned sink_long_max = 5000;
  int unsigned poll_min = 10;
  int unsigned poll_max = 200;
  int unsigned carries = 0;

  // The keys of the RTL testbench's config.txt; throughput is not measured here, so a case
  // that asks for it fails rather than pass without the figure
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
        "watchdog": watchdog = number;
        "reset_cycles": reset_cycles = number;
        "source_stall": source_stall = number;
        "sink_mode": sink_mode = number;
        "sink_stall": sink_stall = number;
        "sink_long": sink_long = number;
        "sink_long_min": sink_long_min = number;
        "sink_long_max": sink_long_max = number;
        "poll_min": poll_min = number;
        "poll_max": poll_max = number;
        "page_cycles_max": if (number != 0) fail("the netlist run measures no throughput");
        "perf_skip": ;
        "carries": carries = number;
        default: fail({"config.txt: unknown key ", key});
      endcase
    end
    $fclose(fd);
  endtask

  // Clock and reset
  always #5 clk = ~clk;

  int unsigned por_count = 0;

  always @(posedge clk) begin
    tb_pkg::cycle <= tb_pkg::cycle + 1;
    if (start && por_count < reset_cycles) por_count <= por_count + 1;
    por_done <= start && por_count >= reset_cycles;
  end

  assign rst_n = por_done && block_rst_n;

  always @(rst_n) tb_det_pkg::design_out_of_reset = rst_n;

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

  // Models of the RTL testbench
  logic source_done;
  logic host_done;

  tb_det_source u_read_channel (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .stall_per_mille(source_stall),
      .m_tdata(in_tdata),
      .m_tvalid(in_tvalid),
      .m_tready(in_tready),
      .m_tlast(in_tlast),
      .m_tuser(in_tuser),
      .done(source_done)
  );

  tb_det_sink u_page_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .mode(sink_mode),
      .stall_per_mille(sink_stall),
      .long_count(sink_long),
      .long_min(sink_long_min),
      .long_max(sink_long_max),
      .s_tdata(out_tdata),
      .s_tvalid(out_tvalid),
      .s_tready(out_tready),
      .s_tlast(out_tlast),
      .s_tuser(out_tuser)
  );

  tb_det_host u_host (
      .clk(clk),
      .start(start),
      .seed(seed),
      .poll_min(poll_min),
      .poll_max(poll_max),
      .block_rst_n(block_rst_n),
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
      .done(host_done)
  );

  tb_det_scoreboard u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(out_tdata),
      .tvalid(out_tvalid),
      .tready(out_tready),
      .tlast(out_tlast),
      .tuser(out_tuser)
  );

  // Ports in reset and unknown values, from the first cycle of a reset on
  always @(posedge clk) begin
    if (start && !rst_n) begin
      if (in_tready !== 1'b0) fail("s_axis_tready is not low in reset");
      if (out_tvalid !== 1'b0) fail("m_axis_tvalid is not low in reset");
      if (apb_pready !== 1'b0) fail("s_apb_pready is not low in reset");
      if (irq !== 1'b0) fail("irq is not low in reset");
    end
    if (rst_n) begin
      if ($isunknown({in_tready, out_tvalid, irq, apb_pslverr}))
        fail($sformatf("unknown control output: s_axis_tready %b m_axis_tvalid %b irq %b s_apb_pslverr %b",
                       in_tready, out_tvalid, irq, apb_pslverr));
      if (out_tvalid === 1'b1 && $isunknown({out_tdata, out_tlast, out_tuser}))
        fail($sformatf("unknown output beat: tuser %b tlast %b %h", out_tuser, out_tlast, out_tdata));
      if (apb_pready !== 1'b1) fail("s_apb_pready is not high outside reset");
    end
  end

  // Verdict
  task automatic finish_test();
    if (!u_scoreboard.complete())
      fail($sformatf("%0d expected output beats never came", u_scoreboard.missing()));
    if (u_read_channel.carried != carries)
      fail($sformatf("the read channel held %0d first beats through a reset, the case has %0d", u_read_channel.carried,
                     carries));
    if (error_count == 0 && u_scoreboard.beats_checked == 0) fail("no output beat was checked");
    $display("checked %0d output beats, %0d pages out, %0d status words, at cycle %0d",
             u_scoreboard.beats_checked, u_scoreboard.pages_done, u_host.statuses_read, tb_pkg::cycle);
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $error("test %s failed with %0d errors", test_name, error_count);
    end
    $finish;
  endtask

  initial begin
    read_config();
    if (error_count == 0) u_read_channel.load(case_dir);
    if (error_count == 0) u_scoreboard.load(case_dir);
    if (error_count == 0) u_host.load(case_dir);
    $display("case %s on the netlist: seed %0d, watchdog %0d cycles", test_name, seed, watchdog);
    if (error_count != 0) finish_test();
    start = 1'b1;
    wait (por_done);
    fork
      wait (host_done);
      begin
        while (tb_pkg::cycle < watchdog) @(posedge clk);
        fail($sformatf(
             "watchdog at cycle %0d: beats in %0d, beats out %0d, statuses %0d, source done %b, host at line %0d",
             tb_pkg::cycle,
             tb_det_pkg::in_beats,
             tb_det_pkg::out_beats,
             u_host.statuses_read,
             source_done,
             u_host.current_line
             ));
      end
    join_any
    // A few cycles for beats in flight after the last status word
    repeat (20) @(posedge clk);
    finish_test();
  end

endmodule
