`include "tsr_defs.vh"

// Completion status queue, eight words in flops
module tsr_status_fifo (
    input clk,
    input rst_n,

    input                    push,
    input  [`TSR_STAT_W-1:0] push_data,
    output                   full,

    input                          pop,
    output                         empty,
    output [      `TSR_STAT_W-1:0] head,
    output [`TSR_STAT_LEVEL_W-1:0] level
);

  localparam PTR_W = 3;
  localparam LEVEL_W = `TSR_STAT_LEVEL_W;
  localparam [LEVEL_W-1:0] DEPTH = `TSR_STATUS_DEPTH;

  reg [`TSR_STAT_W-1:0] data_reg[0:`TSR_STATUS_DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;

  wire push_do = push && (level_reg != DEPTH);
  wire pop_do = pop && (level_reg != {LEVEL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      level_reg <= {LEVEL_W{1'b0}};
    end else begin
      if (push_do) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (pop_do) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, push_do} - {{(LEVEL_W - 1) {1'b0}}, pop_do};
    end
  end

  always @(posedge clk) begin
    if (push_do) begin
      data_reg[write_ptr_reg] <= push_data;
    end
  end

  assign full  = level_reg == DEPTH;
  assign empty = level_reg == {LEVEL_W{1'b0}};
  assign head  = data_reg[read_ptr_reg];
  assign level = level_reg;

endmodule
