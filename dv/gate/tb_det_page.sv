// Read detector case on the synthesized netlist, checked at the ports only
module tb_det_page;
  import tb_pkg::*;
  import tb_det_pkg::*;

  `include "tb_det_bench.svh"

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
    print_verdict();
    $finish;
  endtask

  // The case's config.txt is the RTL testbench's. The throughput is not measured here, so a case
  // that asks for it fails rather than pass without the figure.
  initial begin
    read_config();
    if (page_cycles_max != 0) fail("the netlist run measures no throughput");
    if (error_count == 0) u_read_channel.load(case_dir);
    if (error_count == 0) u_scoreboard.load(case_dir);
    if (error_count == 0) u_host.load(case_dir);
    $display("case %s on the netlist: seed %0d, watchdog %0d cycles", test_name, seed, watchdog);
    if (error_count != 0) finish_test();
    run_case();
    finish_test();
  end

endmodule
