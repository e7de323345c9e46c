// Read detector reset from unknown state: the ports in reset, when idle and on register reads
module tb_det_reset_x;

  `include "tb_reset_x_bench.svh"

  // Register map and reset values of the detector interface
  localparam read_t ResetReads[26] = '{
      '{12'h000, 32'h5453_4431, 1'b0},  // ID
      '{12'h004, 32'h0000_0100, 1'b0},  // VERSION
      '{12'h008, 32'h003f_017a, 1'b0},  // SHAPE
      '{12'h00c, 32'h0000_1003, 1'b0},  // CTRL
      '{12'h010, 32'h0000_0000, 1'b0},  // EQ0
      '{12'h014, 32'h0000_0000, 1'b0},
      '{12'h018, 32'h0000_0000, 1'b0},
      '{12'h01c, 32'h0000_0040, 1'b0},  // EQ3, centre tap
      '{12'h020, 32'h0000_0000, 1'b0},
      '{12'h024, 32'h0000_0000, 1'b0},
      '{12'h028, 32'h0000_0000, 1'b0},  // EQ6
      '{12'h030, 32'h0000_0000, 1'b0},  // TGT0
      '{12'h034, 32'h0000_0020, 1'b0},  // TGT1, centre tap
      '{12'h038, 32'h0000_0000, 1'b0},  // TGT2
      '{12'h040, 32'h0000_0400, 1'b0},  // WEIGHT1
      '{12'h044, 32'h0000_0400, 1'b0},
      '{12'h048, 32'h0000_0400, 1'b0},  // WEIGHT3
      '{12'h050, 32'h0000_0000, 1'b0},  // SUBMIT, write-only
      '{12'h054, 32'h0000_0000, 1'b0},  // STATUS of an empty FIFO
      '{12'h058, 32'h0000_0000, 1'b0},  // LEVEL
      '{12'h05c, 32'h0000_0000, 1'b0},  // IRQ_ST
      '{12'h060, 32'h0000_0000, 1'b0},  // IRQ_EN
      '{12'h02c, 32'h0000_0000, 1'b1},  // unmapped
      '{12'h03c, 32'h0000_0000, 1'b1},
      '{12'h04c, 32'h0000_0000, 1'b1},
      '{12'hffc, 32'h0000_0000, 1'b1}
  };

  tsr_det_top u_dut (.*);

  initial begin
    read_plusargs();
    $display("case det_reset_x: rst_n low for %0d cycles, then %0d idle cycles", reset_cycles, idle_cycles);
    run_reset_test("det_reset_x", ResetReads);
  end

endmodule
