`include "tsr_det_defs.vh"

// Checker of every detector FIFO, bound at the end of the file
module tsr_det_fifo_sva #(
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input clk,
    input rst_n,

    input               push,
    input               full,
    input               pop,
    input               empty,
    input [COUNT_W-1:0] count
);

  localparam [COUNT_W-1:0] LAST = DEPTH;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("push into a full queue of %0d", DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("pop of an empty queue");

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count <= LAST) && (full == (count == LAST)) && (empty == (count == '0)))
  else $error("queue count %0d, full %b, empty %b", count, full, empty);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count == $past(
      count
  ) + COUNT_W'($past(
      push && !full
  )) - COUNT_W'($past(
      pop && !empty
  )))
  else $error("queue count %0d after push and pop", count);

endmodule

bind tsr_det_fifo tsr_det_fifo_sva #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);

/* verilator lint_on DECLFILENAME */
