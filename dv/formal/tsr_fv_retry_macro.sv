// Port-only stand-in for the buffer macro in the retry engine's top-level proofs

// The proofs look at the macro pins only, so the 2048-word memory stays out of the model and a
// read returns zero.
module fakeram7_2048x39 (
    input clk,
    input ce_in,
    input we_in,
    input [10:0] addr_in,
    input [38:0] wd_in,
    output [38:0] rd_out
);

  assign rd_out = 39'd0;

endmodule
