// Read detector top-level testbench
module tb_det_top;
  import tb_pkg::*;
  import tb_det_pkg::*;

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

  // Pages and their per-stage LLRs: "page PHASE TAG H W S", then S x H x W bytes in hex
  task automatic read_llrs();
    int fd;
    int code;
    page_t page;
    int unsigned value;
    int unsigned count;

    fd = $fopen({case_dir, "/llr.txt"}, "r");
    if (fd == 0) begin
      fail({"cannot open ", case_dir, "/llr.txt"});
      return;
    end
    while ($fscanf(
        fd, "page %d %h %d %d %d\n", page.phase, page.tag, page.height, page.width, page.stages
    ) == 5) begin
      page.llr_base = llr_store.size();
      count = page.stages * page.height * page.width;
      for (int i = 0; i < count; i++) begin
        code = $fscanf(fd, "%h", value);
        if (code != 1) begin
          fail($sformatf("llr.txt: page %0d cut short", pages.size()));
          $fclose(fd);
          return;
        end
        llr_store.push_back(byte'(value));
      end
      code = $fscanf(fd, "\n");
      pages.push_back(page);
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

  // Stall rules of both streams. The input's raw slot handshake and the equalizer's
  // stripe starts and reads are taken from inside the block, because a full raw ring
  // shows at no port.
  tb_det_stall_monitor u_stall_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(apb_paddr),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .pready(apb_pready),
      .prdata(apb_prdata),
      .pslverr(apb_pslverr),
      .s_tvalid(in_tvalid),
      .s_tready(in_tready),
      .s_tlast(in_tlast),
      .s_tuser(in_tuser),
      .m_tvalid(out_tvalid),
      .m_tready(out_tready),
      .m_tlast(out_tlast),
      .stripe_done(u_dut.u_input.stripe_done),
      .raw_wr_ok(u_dut.u_input.raw_wr_ok),
      .eq_start(u_dut.u_equalizer.start),
      .eq_start_stripe(u_dut.u_equalizer.start_stripe),
      .eq_start_last(u_dut.u_equalizer.start_last),
      .eq_rd_done(u_dut.u_equalizer.rd_done)
  );

  // Ports in reset and unknown values
  int unsigned reset_age = 0;

  always @(posedge clk) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
    // Outputs come from registers, so they are checked from the second cycle of a reset.
    if (start && !rst_n && reset_age >= 1) begin
      if (in_tready !== 1'b0) fail("s_axis_tready is not low in reset");
      if (apb_pready !== 1'b0) fail("s_apb_pready is not low in reset");
      if (irq !== 1'b0) fail("irq is not low in reset");
    end
    if (rst_n) begin
      if ($isunknown(in_tready)) fail("s_axis_tready is X");
      if ($isunknown(irq)) fail("irq is X");
      if (apb_pready !== 1'b1) fail("s_apb_pready is not high outside reset");
    end
  end

  // Page open cycles at the input, for the latency figure
  int unsigned open_cycle[$];

  always @(posedge clk) begin
    if (rst_n && in_tvalid && in_tready && in_tuser) open_cycle.push_back(tb_pkg::cycle);
  end

  // Output beats to a file for the accuracy run (+capture_out)
  int capture_fd = 0;

  always @(posedge clk) begin
    if (capture_fd != 0 && rst_n && out_tvalid && out_tready)
      $fdisplay(capture_fd, "%0d %0d %016h", out_tuser, out_tlast, out_tdata);
  end

  // Steady-state cycles a page from the spacing of the last beats, past the first pages
  task automatic report_throughput();
    int unsigned count;
    int unsigned first;
    int unsigned last;
    real per_page;

    count = u_scoreboard.last_out_cycle.num();
    if (count < perf_skip + 2) begin
      fail($sformatf("throughput needs %0d pages out, saw %0d", perf_skip + 2, count));
      return;
    end
    first = u_scoreboard.last_out_cycle[perf_skip];
    last = u_scoreboard.last_out_cycle[count-1];
    per_page = real'(last - first) / (count - 1 - perf_skip);
    $display("throughput: %0.1f cycles a page in steady state over pages %0d to %0d", per_page,
             perf_skip, count - 1);
    if (open_cycle.size() > 0 && u_scoreboard.first_out_cycle.exists(0))
      $display(
          "latency: %0d cycles from the first input beat to the first output beat",
          u_scoreboard.first_out_cycle[0] - open_cycle[0]
      );
    if (per_page > page_cycles_max)
      fail($sformatf("%0.1f cycles a page, above the limit of %0d", per_page, page_cycles_max));
  endtask

  // Verdict
  task automatic finish_test();
    if (!u_scoreboard.complete())
      fail($sformatf("%0d expected output beats never came", u_scoreboard.missing()));
    if (stage_monitors == 0) fail("no stage LLR monitor was bound");
    if (u_read_channel.carried != carries)
      fail($sformatf("the read channel held %0d first beats through a reset, the case has %0d", u_read_channel.carried,
                     carries));
    ->finish_event;
    #1;
    if (page_cycles_max != 0 && error_count == 0) report_throughput();
    u_stall_monitor.report();
    $display(
        "checked %0d output beats, %0d pages out, %0d status words, %0d stage LLR writes, at cycle %0d",
        u_scoreboard.beats_checked, u_scoreboard.pages_done, u_host.statuses_read,
        llr_writes_checked, tb_pkg::cycle);
    if (capture_fd != 0) $fclose(capture_fd);
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $error("test %s failed with %0d errors", test_name, error_count);
    end
    $finish;
  endtask

  initial begin
    read_config();
    if (error_count == 0) read_llrs();
    if (error_count == 0) u_read_channel.load(case_dir);
    if (error_count == 0) u_scoreboard.load(case_dir);
    if (error_count == 0) u_host.load(case_dir);
    if (error_count == 0 && $test$plusargs("capture_out")) begin
      capture_fd = $fopen({case_dir, "/out_rtl.txt"}, "w");
      if (capture_fd == 0) fail({"cannot open ", case_dir, "/out_rtl.txt"});
    end
    $display("case %s: seed %0d, %0d pages, watchdog %0d cycles", test_name, seed, pages.size(),
             watchdog);
    if (error_count != 0) finish_test();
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
    finish_test();
  end

endmodule
