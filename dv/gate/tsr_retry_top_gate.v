// Synthesized retry engine under the RTL's name and parameter, for the gate-level testbenches
module tsr_retry_top #(
    parameter SLOTS = 2
) (
    input clk,
    input rst_n,

    input [11:0] s_apb_paddr,
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pwrite,
    input [31:0] s_apb_pwdata,
    input [3:0] s_apb_pstrb,
    input [2:0] s_apb_pprot,
    output s_apb_pready,
    output [31:0] s_apb_prdata,
    output s_apb_pslverr,

    input [63:0] s_axis_tdata,
    input s_axis_tvalid,
    output s_axis_tready,
    input s_axis_tlast,
    input s_axis_tuser,

    output [63:0] m_axis_tdata,
    output m_axis_tvalid,
    input m_axis_tready,
    output m_axis_tlast,
    output m_axis_tuser,

    output irq
);

  // The netlist is synthesized with two slots and takes no parameter
  localparam NETLIST_SLOTS = 2;

  initial begin
    if (SLOTS != NETLIST_SLOTS)
      $fatal(1, "the testbench asks for %0d slots, the netlist has %0d", SLOTS, NETLIST_SLOTS);
  end

  tsr_retry_top_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .irq(irq)
  );

endmodule
