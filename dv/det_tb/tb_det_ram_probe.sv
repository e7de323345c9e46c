// RAM chip enable counter bound into every single-port RAM wrapper
module tb_det_ram_probe (
    input logic clk,
    input logic ce
);
  import tb_det_pkg::*;

  initial tb_det_pkg::ram_instances++;

  always @(posedge clk) begin
    if (tb_det_pkg::counting_enables && ce !== 1'b0) tb_det_pkg::ram_enables++;
  end

endmodule

bind tsr_ram_1rw tb_det_ram_probe u_tb_ram_probe (
    .clk(clk),
    .ce (ce)
);
