// Clock, cycle count, power-on reset and watchdog of the top-level testbenches
module tb_clock_reset (
    input  logic        start,
    input  int unsigned reset_cycles,
    input  logic        hold,
    input  int unsigned watchdog,
    output logic        clk = 1'b0,
    output logic        rst_n = 1'b0,
    output int unsigned por_count = 0,
    output logic        expired = 1'b0
);

  always #5 clk = ~clk;

  // rst_n rises reset_cycles cycles after start and is low again from the first edge that sees hold
  always @(posedge clk) begin
    tb_pkg::cycle <= tb_pkg::cycle + 1;
    if (start && por_count < reset_cycles) por_count <= por_count + 1;
    rst_n <= start && por_count >= reset_cycles && !hold;
  end

  // Watchdog, at the edge after the count reaches its limit
  always @(posedge clk) expired <= start && tb_pkg::cycle >= watchdog;

endmodule
