// Checker of every retry engine FIFO, bound at the end of the file
module tsr_retry_fifo_sva #(
    parameter PTR_W = 2
) (
    input clk,
    input rst_n,

    input           push,
    input           full,
    input           pop,
    input           empty,
    input [PTR_W:0] count
);

  localparam [PTR_W:0] DEPTH = 1 << PTR_W;

  // The FIFO drops a push when full and a pop when empty, and no user may rely on that
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && push |-> !full)
  else $error("push into a full FIFO of %0d", DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pop |-> !empty)
  else $error("pop of an empty FIFO");

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> (count <= DEPTH) && (full == (count == DEPTH)) && (empty == (count == '0)))
  else
    $error("FIFO count %0d, full %b, empty %b", $sampled(count), $sampled(full), $sampled(empty));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> count == $past(
      count
  ) + (PTR_W + 1)'($past(
      push && !full
  )) - (PTR_W + 1)'($past(
      pop && !empty
  )))
  else $error("FIFO count %0d after push and pop", $sampled(count));

  // Reset empties the FIFO
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |=> empty && count == '0)
  else $error("FIFO not empty after a reset cycle");

endmodule

bind tsr_retry_fifo tsr_retry_fifo_sva #(
    .PTR_W(PTR_W)
) u_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
