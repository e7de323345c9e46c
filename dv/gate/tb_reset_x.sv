// Reset from unknown state: the ports in reset, when idle and on register reads
module tb_reset_x;

  parameter int ENGINES = 4;

  `include "tb_reset_x_bench.svh"

  // Reset values of the registers
  localparam read_t ResetReads[18] = '{
      '{12'h000, 32'h5453_5231, 1'b0},  // ID
      '{12'h004, 32'h0108_473f, 1'b0},  // MODE
      '{12'h008, 32'h0000_001f, 1'b0},  // BYPASS
      '{12'h00c, 32'h0000_0100, 1'b0},  // VERSION
      '{12'h010, 32'h0000_0000, 1'b0},
      '{12'h014, 32'h0000_0000, 1'b0},
      '{12'h018, 32'h0000_0000, 1'b0},
      '{12'h01c, 32'h0000_0000, 1'b0},
      '{12'h020, 32'h0000_0000, 1'b0},
      '{12'h024, 32'h0000_0000, 1'b0},
      '{12'h028, 32'h0000_0000, 1'b0},
      '{12'h02c, 32'h0000_0000, 1'b0},
      '{12'h030, 32'h0000_0000, 1'b0},
      '{12'h034, 32'h0000_0000, 1'b0},
      '{12'h038, 32'h0000_0000, 1'b0},
      '{12'h03c, 32'h0000_0000, 1'b0},
      '{12'h040, 32'h0000_0000, 1'b1},  // unmapped
      '{12'hffc, 32'h0000_0000, 1'b1}
  };

  tsr_top #(.ENGINES(ENGINES)) u_dut (.*);

  initial begin
    read_plusargs();
    $display("case reset_x: %0d engines, rst_n low for %0d cycles, then %0d idle cycles", ENGINES, reset_cycles,
             idle_cycles);
    run_reset_test("reset_x", ResetReads);
  end

endmodule
