// Random start state of the retry engine (+random_init)
module tb_retry_random_start (
    input logic [102:0] outputs
);
  import tb_pkg::*;

  // With a random start state every register of the block holds 0 or 1 before the first clock
  // edge, so its outputs are known too. An X there means that the simulator ignored the request.
  initial begin
    int unsigned init_seed;
    if ($value$plusargs("random_init=%d", init_seed)) begin
      #1;
      note($sformatf("block starts from random state, seed %0d", init_seed));
      if ($isunknown(outputs))
        fail($sformatf(
             "random start state asked for, but the block's outputs are %h before the first clock edge",
             outputs
             ));
    end
  end

endmodule
