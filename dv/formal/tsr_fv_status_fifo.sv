// Formal harness of the status FIFO: nothing lost or duplicated, words leave in order
`include "tsr_defs.vh"

// A shift-register model of the queue runs beside the FIFO. The FIFO treats every data bit
// alike, so two free data bits (the rest zero) are enough to tell any two words apart in order.
module tsr_fv_status_fifo (
    input clk,
    input push,
    input [1:0] push_value,
    input pop
);

  localparam DEPTH = `TSR_STATUS_DEPTH;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire full;
  wire empty;
  wire [31:0] head;
  wire [3:0] level;

  tsr_status_fifo dut (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data({30'd0, push_value}),
      .full(full),
      .pop(pop),
      .empty(empty),
      .head(head),
      .level(level)
  );

  // Model: entry 0 is the oldest
  reg [1:0] model_reg[0:DEPTH-1];
  reg [3:0] count_reg;

  wire push_do = push && (count_reg != DEPTH);
  wire pop_do = pop && (count_reg != 4'd0);
  wire [3:0] count_popped = count_reg - pop_do;

  integer i;
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 4'd0;
    end else begin
      for (i = 0; i < DEPTH - 1; i = i + 1) begin
        if (pop_do) model_reg[i] <= model_reg[i+1];
      end
      if (push_do) model_reg[count_popped[2:0]] <= push_value;
      count_reg <= count_popped + push_do;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_level : assert (level == count_reg);
      a_full : assert (full == (count_reg == DEPTH));
      a_empty : assert (empty == (count_reg == 4'd0));
      a_head : assert (empty || head == {30'd0, model_reg[0]});
    end
  end

  // Reachability: the queue fills, then drains with the pointers wrapped
  reg was_full_reg;
  always @(posedge clk) begin
    if (!rst_n) was_full_reg <= 1'b0;
    else if (full) was_full_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) c_full_then_empty : cover (was_full_reg && empty && dut.read_ptr_reg != 3'd0);
  end

endmodule
