// APB master of one block in the chained test
module tb_det_chain_host #(
    parameter string NAME = "host"
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  int errors = 0;

  initial begin
    paddr   = 12'h0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = 32'h0;
    pstrb   = 4'h0;
    pprot   = 3'h0;
  end

  // Signals change at the falling edge and the completer is sampled at the
  // rising edge that ends the access, before the design's registers update.
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output logic slverr);
    wait (rst_n === 1'b1);
    @(negedge clk);
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? 4'hF : 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      if (pready === 1'b1) break;
      if (pready !== 1'b0) begin
        errors++;
        $display("ERROR: %0s s_apb_pready is %b at time %0t", NAME, pready, $time);
      end
    end
    rdata  = prdata;
    slverr = pslverr;
    if ($isunknown(slverr) || (!write && $isunknown(rdata))) begin
      errors++;
      $display("ERROR: %0s APB %0s of %h returned X", NAME, write ? "write" : "read", addr);
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic slverr;
    access (1'b1, addr, data, unused, slverr);
    if (slverr !== 1'b0) begin
      errors++;
      $display("ERROR: %0s write of %h to %h refused (pslverr %b)", NAME, data, addr, slverr);
    end
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    access (1'b0, addr, 32'h0, data, slverr);
    if (slverr !== 1'b0) begin
      errors++;
      $display("ERROR: %0s read of %h refused (pslverr %b)", NAME, addr, slverr);
    end
  endtask

  task automatic check(input logic [11:0] addr, input logic [31:0] expected, input string what);
    logic [31:0] seen;
    read(addr, seen);
    if (seen !== expected) begin
      errors++;
      $display("MISMATCH %0s %0s: expected %h, seen %h, time %0t", NAME, what, expected, seen,
               $time);
    end
  endtask

endmodule
