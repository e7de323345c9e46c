// Read detector top-level testbench
module tb_det_top;
  import tb_pkg::*;
  import tb_det_pkg::*;

  `include "tb_det_bench.svh"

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
    print_verdict();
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
    run_case();
    finish_test();
  end

endmodule
