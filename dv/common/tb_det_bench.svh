// Ports, case settings, clock, design and models of the read detector's case testbenches

  logic               clk;
  logic               rst_n;
  logic               start = 1'b0;
  logic               por_done;
  logic               block_rst_n;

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
  int unsigned        reset_cycles = 8;
  int unsigned        source_stall = 0;
  int unsigned        sink_mode = 0;
  int unsigned        sink_stall = 0;
  int unsigned        sink_long = 0;
  int unsigned        sink_long_min = 2000;
  int unsigned        sink_long_max = 5000;
  int unsigned        poll_min = 10;
  int unsigned        poll_max = 200;
  int unsigned        page_cycles_max = 0;
  int unsigned        perf_skip = 2;
  int unsigned        carries = 0;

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
        "page_cycles_max": page_cycles_max = number;
        "perf_skip": perf_skip = number;
        "carries": carries = number;
        default: fail({"config.txt: unknown key ", key});
      endcase
    end
    $fclose(fd);
  endtask

  // Clock and reset. The host's block reset joins rst_n here and not through hold, which would
  // act a cycle later.
  logic expired;

  tb_clock_reset u_clock (
      .*,
      .hold(1'b0),
      .rst_n(por_done),
      .por_count()
  );

  assign rst_n = por_done && block_rst_n;

  always @(rst_n) tb_det_pkg::design_out_of_reset = rst_n;

  // Design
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

  // Models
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

  // Power-on reset, then the host's script until it ends or the watchdog fires
  task automatic run_case();
    start = 1'b1;
    wait (por_done);
    fork
      wait (host_done);
      begin
        wait (expired);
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
  endtask

  // The verdict line that the runners read
  function automatic void print_verdict();
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $error("test %s failed with %0d errors", test_name, error_count);
    end
  endfunction
