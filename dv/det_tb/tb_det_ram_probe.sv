// RAM chip enable counter bound into every single-port RAM wrapper
module tb_det_ram_probe (
    input logic clk,
    input logic ce
);
  import tb_det_pkg::*;

  string ring;

  initial begin
    tb_det_pkg::ram_instances++;
    ring = tb_det_pkg::ring_of($sformatf("%m"));
  end

  always @(posedge clk) begin
    if (tb_det_pkg::counting_enables && ce !== 1'b0) tb_det_pkg::ram_enables++;
    if (tb_det_pkg::design_out_of_reset && ce !== 1'b0) tb_det_pkg::ring_enables[ring]++;
  end

endmodule

bind tsr_ram_1rw tb_det_ram_probe u_tb_ram_probe (
    .clk(clk),
    .ce (ce)
);
