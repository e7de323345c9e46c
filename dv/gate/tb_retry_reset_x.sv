// Retry engine reset from unknown state: the ports in reset, when idle and on register reads
module tb_retry_reset_x;

  `include "tb_reset_x_bench.svh"

  // Reset values of the retry engine's registers. The netlist has two slots, so SLOT2 and SLOT3
  // read 0 like empty slots.
  localparam read_t ResetReads[22] = '{
      '{12'h000, 32'h5453_4331, 1'b0},  // ID
      '{12'h004, 32'h0000_0100, 1'b0},  // VERSION
      '{12'h008, 32'h0000_0000, 1'b0},  // JOB_CTRL
      '{12'h00c, 32'h0000_8010, 1'b0},  // JOB_SCALE, weight 16 and gain 128
      '{12'h010, 32'h0000_5d06, 1'b0},  // JOB_CELLS, 23,814
      '{12'h014, 32'h0000_0000, 1'b0},  // SUBMIT, write-only
      '{12'h018, 32'h0000_0000, 1'b0},  // STATUS of an empty FIFO
      '{12'h01c, 32'h0000_0000, 1'b0},  // FLIPS
      '{12'h020, 32'h0000_0000, 1'b0},  // MAG
      '{12'h024, 32'h0000_0000, 1'b0},  // LEVEL
      '{12'h028, 32'h0000_0000, 1'b0},  // IRQ_ST
      '{12'h02c, 32'h0000_0000, 1'b0},  // IRQ_EN
      '{12'h030, 32'h0000_0000, 1'b0},  // ABORT, write-only
      '{12'h034, 32'h0000_0000, 1'b0},  // FORGIVE, write-only
      '{12'h040, 32'h0000_0000, 1'b0},  // SLOT0
      '{12'h044, 32'h0000_0000, 1'b0},
      '{12'h048, 32'h0000_0000, 1'b0},
      '{12'h04c, 32'h0000_0000, 1'b0},  // SLOT3
      '{12'h038, 32'h0000_0000, 1'b1},  // unmapped
      '{12'h03c, 32'h0000_0000, 1'b1},
      '{12'h050, 32'h0000_0000, 1'b1},
      '{12'hffc, 32'h0000_0000, 1'b1}
  };

  tsr_retry_top #(.SLOTS(2)) u_dut (.*);

  // The input takes the beat with tuser on offer, and at most one beat behind it, before
  // s_axis_tready falls to wait for a job
  initial begin
    held_beats_min = 1;
    held_beats_max = 2;
  end

  initial begin
    read_plusargs();
    $display("case retry_reset_x: rst_n low for %0d cycles, then %0d idle cycles", reset_cycles, idle_cycles);
    run_reset_test("retry_reset_x", ResetReads);
  end

endmodule
