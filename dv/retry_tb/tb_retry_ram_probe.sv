// RAM probes: the scope of every RAM wrapper, and the pins of every fakeram7_2048x39 macro
module tb_retry_wrapper_probe;
  import tb_retry_pkg::*;

  initial wrapper_scope.push_back(parent_scope($sformatf("%m")));

endmodule

module tb_retry_macro_probe (
    input logic        clk,
    input logic        ce,
    input logic        we,
    input logic [10:0] addr
);
  import tb_retry_pkg::*;

  int index;

  initial begin
    index = macro_scope.size();
    macro_scope.push_back(parent_scope($sformatf("%m")));
    macro_wrapper.push_back(-1);
  end

  // Sampled at the rising edge, judged by the bench at the falling edge
  always @(posedge clk) begin
    macro_ce[index]   = ce;
    macro_we[index]   = we;
    macro_addr[index] = addr;
    if (ce !== 1'b0) chip_enables++;
  end

endmodule

bind tsr_ram_1rw tb_retry_wrapper_probe u_tb_wrapper_probe ();

bind fakeram7_2048x39 tb_retry_macro_probe u_tb_macro_probe (
    .clk (clk),
    .ce  (ce_in),
    .we  (we_in),
    .addr(addr_in)
);
