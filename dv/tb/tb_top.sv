// Tsurugi-TPC top-level testbench
module tb_top;
  import tb_pkg::*;

  parameter int ENGINES = 4;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               start = 1'b0;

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
  int unsigned        case_engines = ENGINES;
  int unsigned        reset_cycles = 8;
  int unsigned        source_stall = 0;
  int unsigned        source_gap = 0;
  int unsigned        source_gap_max = 1;
  int unsigned        sink_stall = 0;
  int unsigned        sink_long = 0;
  int unsigned        sink_long_min = 1000;
  int unsigned        sink_long_max = 4000;
  int unsigned        sink_start = 0;
  int unsigned        irq_mode = 1;
  int unsigned        poll_min = 20;
  int unsigned        poll_max = 400;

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
        "engines": case_engines = number;
        "watchdog": watchdog = number;
        "reset_cycles": reset_cycles = number;
        "source_stall": source_stall = number;
        "source_gap": source_gap = number;
        "source_gap_max": source_gap_max = number;
        "sink_stall": sink_stall = number;
        "sink_long": sink_long = number;
        "sink_long_min": sink_long_min = number;
        "sink_long_max": sink_long_max = number;
        "sink_start": sink_start = number;
        "irq_mode": irq_mode = number;
        "poll_min": poll_min = number;
        "poll_max": poll_max = number;
        default: fail({"config.txt: unknown key ", key});
      endcase
    end
    $fclose(fd);
    if (case_engines != ENGINES) fail($sformatf("case wants %0d engines, the build has %0d", case_engines, ENGINES));
  endtask

  // Clock and reset
  always #5 clk = ~clk;

  logic reset_request;
  int unsigned por_count = 0;

  always @(posedge clk) begin
    tb_pkg::cycle <= tb_pkg::cycle + 1;
    if (start && por_count < reset_cycles) por_count <= por_count + 1;
    rst_n <= start && por_count >= reset_cycles && !reset_request;
  end

  // Design
  tsr_top #(
      .ENGINES(ENGINES)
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

  // Models
  int unsigned beats_sent;
  int unsigned frames_sent;
  logic source_done;

  tb_axis_source u_detector (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .stall_per_mille(source_stall),
      .gap_count(source_gap),
      .gap_max(source_gap_max),
      .m_tdata(in_tdata),
      .m_tvalid(in_tvalid),
      .m_tready(in_tready),
      .m_tlast(in_tlast),
      .m_tuser(in_tuser),
      .beats_sent(beats_sent),
      .frames_sent(frames_sent),
      .done(source_done)
  );

  tb_axis_sink u_page_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .stall_per_mille(sink_stall),
      .long_count(sink_long),
      .long_min(sink_long_min),
      .long_max(sink_long_max),
      .start_cycle(sink_start),
      .s_tdata(out_tdata),
      .s_tvalid(out_tvalid),
      .s_tready(out_tready),
      .s_tlast(out_tlast),
      .s_tuser(out_tuser)
  );

  int unsigned status_seq;
  logic [31:0] status_word;
  int unsigned frames_out;
  int unsigned statuses_read;
  logic out_done;
  logic status_done;
  logic host_done;
  logic drained;

  assign drained = source_done && out_done && status_done;

  tb_host u_host (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .seed(seed),
      .irq_mode(irq_mode),
      .poll_min(poll_min),
      .poll_max(poll_max),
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
      .beats_sent(beats_sent),
      .frames_out(frames_out),
      .drained(drained),
      .reset_request(reset_request),
      .status_seq(status_seq),
      .status_word(status_word),
      .done(host_done)
  );

  tb_scoreboard u_scoreboard (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .m_tdata(out_tdata),
      .m_tvalid(out_tvalid),
      .m_tready(out_tready),
      .m_tlast(out_tlast),
      .m_tuser(out_tuser),
      .status_seq(status_seq),
      .status_word(status_word),
      .frames_out(frames_out),
      .statuses_read(statuses_read),
      .out_done(out_done),
      .status_done(status_done)
  );

  tb_w_monitor #(
      .ENGINES(ENGINES)
  ) u_w_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .wr_valid(u_dut.u_frame_store.eng_wr_valid),
      .wr_word(u_dut.u_frame_store.eng_wr_word),
      .wr_sym(u_dut.u_frame_store.eng_wr_sym),
      .wr_ext(u_dut.u_frame_store.eng_wr_ext),
      .wr_dec(u_dut.u_frame_store.eng_wr_dec),
      .wr_cols(u_dut.u_frame_store.wr_cols),
      .disp_valid(u_dut.u_frame_store.disp_valid),
      .disp_first(u_dut.u_frame_store.disp_first),
      .xs_start(u_dut.u_scheduler.xs_start),
      .decoding(u_dut.u_scheduler.decoding)
  );

  // Port rules around reset and the input stream
  logic frame_open = 1'b0;

  always @(posedge clk) begin
    if (start && !rst_n && por_count > 1) begin
      if (in_tready !== 1'b0 || out_tvalid !== 1'b0 || apb_pready !== 1'b0 || irq !== 1'b0)
        fail(
            $sformatf(
            "in reset: s_axis_tready %b m_axis_tvalid %b s_apb_pready %b irq %b", in_tready, out_tvalid, apb_pready, irq
            ));
      frame_open <= 1'b0;
    end else if (rst_n) begin
      if ($isunknown({in_tready, out_tvalid, irq})) fail("s_axis_tready, m_axis_tvalid or irq is X");
      if (apb_pready !== 1'b1) fail("s_apb_pready low outside reset");
      // Once a frame has opened, the input takes every beat up to tlast.
      if (frame_open && in_tvalid && !in_tready) fail("input stalled inside a frame");
      if (in_tvalid && in_tready) begin
        if (in_tlast) frame_open <= 1'b0;
        else if (in_tuser) frame_open <= 1'b1;
      end
    end
  end

  // Verdict
  task automatic finish_test();
    if (!u_host.events_done) fail("the event script did not run to its end");
    $display("checked %0d output beats, %0d status words, %0d decodes with %0d extrinsic writes, at cycle %0d",
             u_scoreboard.beats_checked, statuses_read, u_w_monitor.decodes_checked, u_w_monitor.writes_checked,
             tb_pkg::cycle);
    if (error_count == 0) $display("TEST PASSED %s", test_name);
    else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $error("test %s failed with %0d errors", test_name, error_count);
    end
    $finish;
  endtask

  initial begin
    read_config();
    $display("case %s: seed %0d, %0d engines, watchdog %0d cycles", test_name, seed, ENGINES, watchdog);
    if (error_count != 0) finish_test();
    start = 1'b1;
    @(negedge clk);
    fork
      begin
        wait (host_done);
        u_w_monitor.finish();
      end
      begin
        while (tb_pkg::cycle < watchdog) @(posedge clk);
        fail($sformatf(
             "watchdog at cycle %0d: beats in %0d, frames in %0d, frames out %0d, statuses %0d, source done %b, output done %b, status done %b, host done %b",
             tb_pkg::cycle,
             beats_sent,
             frames_sent,
             frames_out,
             statuses_read,
             source_done,
             out_done,
             status_done,
             host_done
             ));
      end
    join_any
    finish_test();
  end

endmodule
