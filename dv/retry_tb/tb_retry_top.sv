// Retry engine top-level testbench
module tb_retry_top #(
    parameter int SLOTS = 2
);
  import tb_pkg::*;
  import tb_retry_pkg::*;

  logic               clk;
  logic               rst_n;
  logic               start = 1'b0;
  logic               por_done;
  logic               block_rst_n;
  logic               expired;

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

  string              case_dir;
  string              test_name = "unnamed";
  int unsigned        seed = 1;
  int unsigned        watchdog = 1000000;

  // Clock, power-on reset and the script's resets
  tb_clock_reset u_clock (
      .clk(clk),
      .start(start),
      .reset_cycles(8),
      .hold(1'b0),
      .watchdog(watchdog),
      .rst_n(por_done),
      .por_count(),
      .expired(expired)
  );

  assign rst_n = por_done && block_rst_n;

  tsr_retry_top #(
      .SLOTS(SLOTS)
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

  tb_retry_source u_source (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .m_tdata(in_tdata),
      .m_tvalid(in_tvalid),
      .m_tready(in_tready),
      .m_tlast(in_tlast),
      .m_tuser(in_tuser)
  );

  tb_retry_sink u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .s_tdata(out_tdata),
      .s_tvalid(out_tvalid),
      .s_tready(out_tready),
      .s_tlast(out_tlast),
      .s_tuser(out_tuser)
  );

  tb_retry_host #(
      .SLOTS(SLOTS)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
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
      .irq(irq)
  );

  tb_retry_ram_monitor #(
      .SLOTS(SLOTS)
  ) u_ram_monitor (
      .clk  (clk),
      .rst_n(rst_n),
      .start(start)
  );

  tb_retry_random_start u_random_start (
      .outputs({
        in_tready,
        apb_pready,
        apb_prdata,
        apb_pslverr,
        out_tdata,
        out_tvalid,
        out_tlast,
        out_tuser,
        irq
      })
  );

  // Ports in reset and outside it. The outputs come from registers, so reset values are checked
  // from the second cycle of a reset.
  int unsigned reset_age = 0;

  always @(posedge clk) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
    if (start && !rst_n && reset_age >= 1) begin
      if (in_tready !== 1'b0) fail("s_axis_tready is not low in reset");
      if (apb_pready !== 1'b0) fail("s_apb_pready is not low in reset");
      if (irq !== 1'b0) fail("irq is not low in reset");
    end
    if (start && rst_n) begin
      if ($isunknown(in_tready)) fail("s_axis_tready is X");
      if ($isunknown(irq)) fail("irq is X");
      if (apb_pready !== 1'b1) fail("s_apb_pready is not high outside reset");
    end
  end

  // Transfers at the streams
  wire in_transfer = rst_n && in_tvalid && in_tready === 1'b1;
  wire out_transfer = rst_n && out_tvalid === 1'b1 && out_tready;

  // The input after a reset: the beat that the source offers in the first cycle after an
  // overlapped reset, and the first cycle in which s_axis_tready is high, which the interface
  // specification leaves to the design
  bit ready_watch = 1'b0;
  int unsigned ready_cycles = 0;

  always @(posedge clk) begin
    if (start && !rst_n) begin
      ready_watch  = 1'b1;
      ready_cycles = 0;
    end else if (start && ready_watch) begin
      ready_cycles++;
      if (reset_overlap && tb_pkg::cycle == reset_first_cycle) begin
        if (in_tvalid !== 1'b1) fail("no input beat on offer in the first cycle after the reset");
        else
          $display(
              "reset: input beat on offer in the first cycle after it, s_axis_tready %b", in_tready
          );
      end
      if (in_tready === 1'b1) begin
        $display("reset: s_axis_tready first high in cycle %0d after it", ready_cycles);
        ready_watch = 1'b0;
      end
    end
  end

  // Output beats to a file (+capture_out=FILE, or +capture_out for out_rtl.txt in the case folder),
  // with a cut line at every reset as in expect.hex
  int capture_fd = 0;
  bit capture_running = 1'b0;

  always @(posedge clk) begin
    if (capture_fd != 0 && start) begin
      if (!rst_n && capture_running) $fdisplay(capture_fd, "cut");
      if (out_transfer) $fdisplay(capture_fd, "%0d %0d %016h", out_tuser, out_tlast, out_tdata);
      capture_running = rst_n;
    end
  end

  task automatic open_capture();
    string path;
    if ($value$plusargs("capture_out=%s", path)) begin
      if (path.len() == 0) path = {case_dir, "/out_rtl.txt"};
    end else if ($test$plusargs("capture_out")) path = {case_dir, "/out_rtl.txt"};
    else return;
    capture_fd = $fopen(path, "w");
    if (capture_fd == 0) fail({"cannot open ", path});
  endtask

  // Page starts, the latency window and quiescence. A cycle is quiet when nothing moves at the
  // ports or the RAM macros and neither stream model holds back a beat of its own. The macros
  // count because a zero fill or a READOUT without output shows nowhere else.
  bit ports_busy = 1'b1;
  longint unsigned enables_seen = 0;

  always @(posedge clk) begin
    bit source_waits;
    bit sink_waits;

    source_waits = send_list.size() > 0 && !in_tvalid;
    sink_waits   = sink_mode != 0 && out_tvalid === 1'b1 && !out_tready;
    if (start && in_transfer) begin
      window_in.push_back(tb_pkg::cycle);
      if (in_tuser) begin
        page_start_cycle.push_back(tb_pkg::cycle);
        page_beats.push_back(0);
      end
      if (page_beats.size() > 0) page_beats[page_beats.size()-1]++;
    end
    if (start && out_transfer) begin
      if (out_tuser) begin
        out_page_start_cycle.push_back(tb_pkg::cycle);
        out_page_beats.push_back(0);
      end
      if (out_page_beats.size() > 0) out_page_beats[out_page_beats.size()-1]++;
    end
    ports_busy = !start || !rst_n || in_transfer || out_transfer || apb_psel || source_waits ||
        sink_waits;
  end

  always @(negedge clk) begin
    if (ports_busy || chip_enables != enables_seen) quiet_cycles = 0;
    else quiet_cycles++;
    enables_seen = chip_enables;
  end

  task automatic read_settings();
    int slash;

    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR given");
      return;
    end
    while (case_dir.len() > 1 && case_dir[case_dir.len()-1] == "/")
      case_dir = case_dir.substr(0, case_dir.len() - 2);
    slash = -1;
    for (int i = 0; i < case_dir.len(); i++) if (case_dir[i] == "/") slash = i;
    test_name = case_dir.substr(slash + 1, case_dir.len() - 1);
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
  endtask

  // The verdict line that the runner reads
  task automatic finish_test();
    if (error_count == 0) u_sink.check_end();
    $display(
        "checked %0d output beats and %0d statuses; %0d input beats, %0d abandoned at resets; cycle %0d",
        u_sink.beats_checked, u_host.statuses_read, beats_in, beats_abandoned, tb_pkg::cycle);
    if (error_count == 0) begin
      $display("PASS");
      $display("TEST PASSED %s", test_name);
    end else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $error("test %s failed with %0d errors", test_name, error_count);
    end
    if (capture_fd != 0) $fclose(capture_fd);
    $finish;
  endtask

  initial begin
    read_settings();
    if (error_count == 0) u_source.load(case_dir);
    if (error_count == 0) u_sink.load(case_dir);
    if (error_count == 0) u_host.load(case_dir);
    if (error_count == 0) open_capture();
    $display(
        "case %s: SLOTS %0d, seed %0d, %0d stream beats, %0d expected beats, watchdog %0d cycles",
        test_name, SLOTS, seed, stream.size(), expect_beats_left, watchdog);
    if (error_count != 0) finish_test();
    start = 1'b1;
    fork
      wait (script_done);
      wait (error_count != 0);
      begin
        wait (expired);
        fail($sformatf(
             "watchdog at cycle %0d: script line %0d, %0d beats sent, %0d output beats, %0d expected still to come",
             tb_pkg::cycle,
             u_host.current_line,
             beats_in,
             beats_out,
             expect_beats_left
             ));
      end
    join_any
    // A few cycles more so that the first failure's neighbours show in the log
    if (error_count != 0) repeat (8) @(posedge clk);
    finish_test();
  end

endmodule
