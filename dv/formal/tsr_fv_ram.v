// Port-only RAM wrappers for the frame store proofs

// The bank proofs look only at the enables and addresses, so these stand in for the RAM
// wrappers and keep the 1024-entry memories out of the model. Reads return zero.
module tsr_ram_1rw #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 30,
    parameter ADDR_W = 10
) (
    input clk,
    input ce,
    input we,
    input [ADDR_W-1:0] addr,
    input [WIDTH-1:0] wr_data,
    output [WIDTH-1:0] rd_data
);

  assign rd_data = {WIDTH{1'b0}};

endmodule

module tsr_ram_1r1w #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 36,
    parameter ADDR_W = 10
) (
    input clk,
    input rd_en,
    input [ADDR_W-1:0] rd_addr,
    output [WIDTH-1:0] rd_data,
    input wr_en,
    input [ADDR_W-1:0] wr_addr,
    input [WIDTH-1:0] wr_data
);

  assign rd_data = {WIDTH{1'b0}};

endmodule
