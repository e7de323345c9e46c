// Checker of the single-port RAM wrapper
`include "tsr_defs.vh"

module tsr_ram_1rw_sva #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 30,
    parameter ADDR_W = 10
) (
    input clk,
    input ce,
    input we,
    input [ADDR_W-1:0] addr,
    input [WIDTH-1:0] wr_data,
    input [WIDTH-1:0] rd_data
);

  // Port rules
  a_write_in_access :
  assert property (@(posedge clk) we |-> ce)
  else $error("write enable without chip enable drops the write");

  a_access_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}))
  else $error("access with an unknown write enable or address");

  a_addr_range :
  assert property (@(posedge clk) ce |-> addr < DEPTH)
  else $error("address %0d outside the %0d entries", $sampled(addr), DEPTH);

  // Reference memory
  // The RAM is never reset, so neither is the reference, and only entries written since time
  // zero are compared.
  logic [WIDTH-1:0] memory[DEPTH];
  logic [DEPTH-1:0] written;
  logic [WIDTH-1:0] read_value;
  logic read_known;

  initial begin
    written = '0;
    read_known = 1'b0;
  end

  always @(posedge clk) begin
    if (ce === 1'b1 && !$isunknown({we, addr}) && addr < DEPTH) begin
      if (we) begin
        memory[addr]  <= wr_data;
        written[addr] <= 1'b1;
      end else begin
        read_value <= memory[addr];
        read_known <= written[addr];
      end
    end
  end

  // Read data appears the cycle after the read and holds until the next one
  a_read_data :
  assert property (@(posedge clk) read_known |-> rd_data === read_value)
  else
    $error("read data %h, the reference memory holds %h", $sampled(rd_data), $sampled(read_value));

endmodule

bind tsr_ram_1rw tsr_ram_1rw_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_ram_1rw_sva (
    .clk(clk),
    .ce(ce),
    .we(we),
    .addr(addr),
    .wr_data(wr_data),
    .rd_data(rd_data)
);
