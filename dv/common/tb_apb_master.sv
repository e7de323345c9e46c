// APB4 master of the testbenches
module tb_apb_master #(
    parameter string NAME = "host",
    // Wait for the next falling edge even when called on one, so that transfers called back to
    // back leave the bus idle for a cycle
    parameter bit SPACED = 1'b0
) (
    input  logic        clk,
    output logic [11:0] paddr = '0,
    output logic        psel = 1'b0,
    output logic        penable = 1'b0,
    output logic        pwrite = 1'b0,
    output logic [31:0] pwdata = '0,
    output logic [ 3:0] pstrb = '0,
    output logic [ 2:0] pprot = '0,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);
  import tb_pkg::*;

  // The fields that the completer ignores (pwdata of a read, pprot) are drawn from this generator
  // when one is set and are zero otherwise.
  tb_rng filler;

  // We drive psel from a process of its own because Verilator keeps the first of two nonblocking
  // writes made in one time step by a waiting task, and back-to-back transfers then lost a setup
  // phase.
  logic select = 1'b0;
  always @(select) psel <= select;

  function automatic logic [31:0] fill();
    return filler == null ? 32'h0 : filler.next();
  endfunction

  // Setup phase, at the falling edge the caller is on, or else at the next one
  task automatic setup(input bit write, input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb);
    if (SPACED || clk !== 1'b0) @(negedge clk);
    paddr   <= addr;
    pwrite  <= write;
    pwdata  <= data;
    pstrb   <= strb;
    select  = 1'b1;
    penable <= 1'b0;
  endtask

  // Access phase from the next falling edge until pready. pready and the response are sampled one
  // time unit after a falling edge, once the completer has settled and before the rising edge
  // that ends the cycle, so the clock must stay low for longer than that. waits counts the
  // cycles with pready low.
  task automatic access(output logic [31:0] rdata, output logic slverr, output int unsigned waits);
    @(negedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      #1;
      if ($isunknown(pready)) fail($sformatf("%s: s_apb_pready is X", NAME));
      if (pready === 1'b1) break;
      waits++;
      @(negedge clk);
    end
    rdata  = prdata;
    slverr = pslverr;
    if ($isunknown(slverr) || (!pwrite && $isunknown(rdata)))
      fail($sformatf("%s: APB %s of %03h returned X", NAME, pwrite ? "write" : "read", paddr));
  endtask

  // Idle from the falling edge after the rising edge that completed the transfer
  task automatic finish();
    @(negedge clk);
    select = 1'b0;
    penable <= 1'b0;
  endtask

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    logic [31:0] driven;
    int unsigned waits;

    driven = write ? data : fill();
    if (filler != null) pprot <= 3'(filler.next());
    setup(write, addr, driven, write ? strb : 4'h0);
    access(rdata, slverr, waits);
    finish();
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic slverr);
    logic [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // Checked transfers: pslverr as given, and for a read the value under the mask
  task automatic check_write(input logic [11:0] addr, input logic [31:0] data, input string what,
                             input logic [3:0] strb = 4'hf, input logic error = 1'b0);
    logic slverr;
    write(addr, data, strb, slverr);
    if (slverr !== error)
      fail($sformatf(
           "%s %s: write of %h to %03h gave pslverr %b, expected %b", NAME, what, data, addr, slverr, error
           ));
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] value, input string what,
                            input logic [31:0] mask = '1, input logic error = 1'b0);
    logic [31:0] data;
    logic slverr;
    read(addr, data, slverr);
    if (slverr !== error || (data & mask) !== (value & mask))
      fail($sformatf(
           "%s %s: read of %03h gave %h with pslverr %b, expected %h under mask %h with pslverr %b",
           NAME,
           what,
           addr,
           data,
           slverr,
           value,
           mask,
           error
           ));
  endtask

endmodule
