// RAM probes of the retry engine's netlist, in place of the RTL testbench's own
module tb_retry_macro_probe (
    input logic        clk,
    input logic        ce,
    input logic        we,
    input logic [10:0] addr
);
  import tb_retry_pkg::*;

  // Synthesis flattens the RAM wrapper, so its scope survives only in the macro's name
  // (u_store.g_buffer[b].u_ram.g_ram2048x39.g_part[p].u_macro). We register that prefix as the
  // wrapper, so that the monitor groups the macros by buffer as it does at RTL.
  localparam int WrapperDepth = 3;

  int index;

  initial begin
    string scope;

    index = macro_scope.size();
    scope = parent_scope($sformatf("%m"));
    macro_scope.push_back(scope);
    macro_wrapper.push_back(-1);
    repeat (WrapperDepth) scope = parent_scope(scope);
    if (!(scope inside {wrapper_scope})) wrapper_scope.push_back(scope);
  end

  // Sampled at the rising edge, judged by the bench at the falling edge
  always @(posedge clk) begin
    macro_ce[index]   = ce;
    macro_we[index]   = we;
    macro_addr[index] = addr;
    if (ce !== 1'b0) chip_enables++;
  end

endmodule

bind fakeram7_2048x39 tb_retry_macro_probe u_tb_macro_probe (
    .clk (clk),
    .ce  (ce_in),
    .we  (we_in),
    .addr(addr_in)
);
