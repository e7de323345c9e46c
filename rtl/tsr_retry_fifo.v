// Flop FIFO of a power-of-two depth, with the head shown before the pop
module tsr_retry_fifo #(
    parameter WIDTH = 8,
    parameter PTR_W = 2
) (
    input clk,
    input rst_n,

    input              push,
    input  [WIDTH-1:0] push_data,
    output             full,

    input              pop,
    output             empty,
    output [WIDTH-1:0] head,
    output [  PTR_W:0] count
);

  localparam DEPTH = 1 << PTR_W;

  reg [WIDTH-1:0] entry_reg  [0:DEPTH-1];
  reg [  PTR_W:0] wr_ptr_reg;
  reg [  PTR_W:0] rd_ptr_reg;

  // One more pointer bit than the index tells full from empty
  assign count = wr_ptr_reg - rd_ptr_reg;
  assign empty = wr_ptr_reg == rd_ptr_reg;
  assign full  = count[PTR_W];
  assign head  = entry_reg[rd_ptr_reg[PTR_W-1:0]];

  wire push_do = push && !full;
  wire pop_do = pop && !empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {(PTR_W + 1) {1'b0}};
      rd_ptr_reg <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push_do) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (pop_do) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
    end
  end

  // Entries are written only on a push and need no reset
  always @(posedge clk) begin
    if (push_do) begin
      entry_reg[wr_ptr_reg[PTR_W-1:0]] <= push_data;
    end
  end

endmodule
