// Register probes of the retry engine's units outside the host interface, for the idle check.
// A unit probe watches a unit's own registers. A macro probe watches the read register of a RAM
// macro, and counts only inside a unit's scope.
module tb_retry_register_probe #(
    parameter int WIDTH = 1,
    parameter bit UNIT  = 1'b1
) (
    input logic             clk,
    input logic [WIDTH-1:0] state
);
  import tb_retry_pkg::*;

  string scope;
  logic [WIDTH-1:0] previous;
  bit sampled = 1'b0;
  bit watched = UNIT;

  initial begin
    scope = parent_scope($sformatf("%m"));
    if (UNIT) unit_scope.push_back(scope);
  end

  // Registers load at the rising edge, so the falling edge sees each cycle's settled value
  always @(negedge clk) begin
    if (!sampled && !UNIT) begin
      watched = inside_unit(scope);
      if (watched) watched_macros++;
    end
    if (watched && sampled && state !== previous) register_changed(scope);
    previous = state;
    sampled  = 1'b1;
  end

endmodule

// FIFO entries and pointers, watched only inside a unit's scope. The host interface builds its job
// queue and status FIFO from the same module, and those are left out.
module tb_retry_fifo_probe #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1,
    parameter int POINTER_WIDTH = 1
) (
    input logic                     clk,
    input logic [        WIDTH-1:0] entries [DEPTH],
    input logic [POINTER_WIDTH-1:0] pointers
);
  import tb_retry_pkg::*;

  string scope;
  logic [WIDTH-1:0] previous_entries[DEPTH];
  logic [POINTER_WIDTH-1:0] previous_pointers;
  bit sampled = 1'b0;
  bit watched = 1'b0;

  initial scope = parent_scope($sformatf("%m"));

  always @(negedge clk) begin
    bit changed;

    // Every unit probe has registered by the first falling edge
    if (!sampled) begin
      watched = inside_unit(scope);
      if (watched) watched_fifos++;
    end
    changed = pointers !== previous_pointers;
    foreach (entries[i]) if (entries[i] !== previous_entries[i]) changed = 1'b1;
    if (watched && sampled && changed) register_changed(scope);
    previous_pointers = pointers;
    foreach (entries[i]) previous_entries[i] = entries[i];
    sampled = 1'b1;
  end

endmodule

// Registers of each unit, as its RTL declares them. The macro gives the list once for both the
// probe's width and its port.
// verilog_format: off
`define TB_RETRY_WATCH(UNIT, STATE) \
  bind UNIT tb_retry_register_probe #(.WIDTH($bits(STATE))) u_tb_idle_probe ( \
      .clk(clk), .state(STATE));
// verilog_format: on

`TB_RETRY_WATCH(tsr_retry_seq, {
                state_reg, run_start_reg, last_issued_reg, aborted_reg, len_err_reg, mode_err_reg,
                owe_reg, job_tag_reg, job_op_reg, job_slot_reg, run_op_reg, run_cells_reg,
                run_weight_reg, run_gain_reg, run_no_out_reg, run_rd_buf_reg, run_wr_buf_reg,
                slot_k_reg, slot_cells_reg, slot_buf_reg, spare_reg, abort_pend_reg, marked_reg})

`TB_RETRY_WATCH(tsr_retry_input, {skid_count_reg, skid_head_reg, skid_tail_reg, tready_reg,
                                  state_reg, beat_reg, cells_left_reg, len_err_reg, owed_reg,
                                  beats_done_reg, page_len_err_reg})

`TB_RETRY_WATCH(tsr_retry_reader, {reading_reg, in_flight_reg, addr_reg, cells_left_reg})

`TB_RETRY_WATCH(tsr_retry_datapath, {
                beat_valid_reg, beat_llr_reg, beat_old_reg, beat_weight_reg, beat_gain_reg,
                beat_addr_reg, beat_first_reg, beat_last_reg, beat_write_reg, beat_send_reg,
                acc_valid_reg, acc_reg, acc_gain_reg, acc_addr_reg, acc_first_reg, acc_last_reg,
                acc_write_reg, acc_send_reg, acc_flips_reg, acc_mag_reg, out_valid_reg,
                out_data_reg, out_first_reg, out_last_reg, flips_sum_reg, mag_sum_reg})

`TB_RETRY_WATCH(tsr_retry_store, rd_buf_reg)

`TB_RETRY_WATCH(tsr_retry_output, {out_valid_reg, out_data_reg, out_first_reg, out_last_reg,
                                   credit_count_reg, credit_reg})

`undef TB_RETRY_WATCH

// The reader's prefetch FIFO and the output FIFO, and the read register of each buffer macro
bind tsr_retry_fifo tb_retry_fifo_probe #(
    .WIDTH(WIDTH),
    .DEPTH(1 << PTR_W),
    .POINTER_WIDTH(2 * (PTR_W + 1))
) u_tb_idle_probe (
    .clk     (clk),
    .entries (entry_reg),
    .pointers({wr_ptr_reg, rd_ptr_reg})
);

bind fakeram7_2048x39 tb_retry_register_probe #(
    .WIDTH($bits(rd_out)),
    .UNIT (1'b0)
) u_tb_idle_probe (
    .clk  (clk),
    .state(rd_out)
);
