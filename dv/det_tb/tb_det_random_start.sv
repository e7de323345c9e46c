// Random start state of the read detector (+random_init)
module tb_det_random_start (
    input logic [3:0] state
);
  import tb_pkg::*;

  // With a random start state the block's registers are known before the first
  // clock edge. The ports are gated low by rst_n, so we look at handshake
  // pulses of the input and the equalizer instead. An X there means that the
  // simulator ignored the request and the case would run from X like any other.
  initial begin
    int unsigned init_seed;
    if ($value$plusargs("random_init=%d", init_seed)) begin
      #1;
      note($sformatf("block starts from random state, seed %0d", init_seed));
      if ($isunknown(state))
        fail($sformatf("random start state asked for, but the block's handshake pulses are %b before the first clock edge",
                       state));
    end
  end

endmodule

bind tb_det_top tb_det_random_start u_random_start (
    .state({u_dut.u_input.stripe_done, u_dut.u_input.raw_wr_ok, u_dut.u_equalizer.start, u_dut.u_equalizer.rd_done})
);
