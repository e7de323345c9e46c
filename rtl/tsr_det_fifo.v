// Small queue in flops, used for the job queue and the status FIFO
module tsr_det_fifo #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter PTR_W   = 2,
    parameter COUNT_W = 3
) (
    input clk,
    input rst_n,

    input              push,
    input  [WIDTH-1:0] push_data,
    output             full,

    input                pop,
    output               empty,
    output [  WIDTH-1:0] head,
    output [COUNT_W-1:0] count
);

  localparam [COUNT_W-1:0] LAST_COUNT = DEPTH;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];

  reg [WIDTH-1:0] data_reg[0:DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [COUNT_W-1:0] count_reg;

  wire push_do = push && (count_reg != LAST_COUNT);
  wire pop_do = pop && (count_reg != {COUNT_W{1'b0}});

  // Pointers wrap at DEPTH, which need not be a power of two
  wire [PTR_W-1:0] write_ptr_inc =
      (write_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : write_ptr_reg + 1'b1;
  wire [PTR_W-1:0] read_ptr_inc = (read_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : read_ptr_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (push_do) begin
        write_ptr_reg <= write_ptr_inc;
      end
      if (pop_do) begin
        read_ptr_reg <= read_ptr_inc;
      end
      if (push_do && !pop_do) begin
        count_reg <= count_reg + 1'b1;
      end else if (pop_do && !push_do) begin
        count_reg <= count_reg - 1'b1;
      end
    end
  end

  // Entries are written only on a push and need no reset
  always @(posedge clk) begin
    if (push_do) begin
      data_reg[write_ptr_reg] <= push_data;
    end
  end

  assign full  = count_reg == LAST_COUNT;
  assign empty = count_reg == {COUNT_W{1'b0}};
  assign head  = data_reg[read_ptr_reg];
  assign count = count_reg;

endmodule
