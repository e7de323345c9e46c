// Miter of the retry engine's sequencer against a mutated copy on the same inputs
`include "tsr_retry_defs.vh"

module tsr_fv_retry_seq_equiv #(
    parameter SLOTS = 2
) (
    input clk,
    input rst_n,

    input                             job_valid,
    input [ `TSR_RETRY_JOB_BITS-1:0] job_data,
    input [`TSR_RETRY_JOB_CNT_W-1:0] job_count,
    input                             abort_req,
    input                             status_full,

    input                          last_issue,
    input                          beats_done,
    input                          page_len_err,
    input                          dp_busy,
    input [`TSR_RETRY_FLIPS_W-1:0] flips_sum,
    input [  `TSR_RETRY_MAG_W-1:0] mag_sum
);

  localparam STAT_BITS = `TSR_RETRY_STAT_BITS;
  localparam K_BITS = SLOTS * `TSR_RETRY_K_W;
  localparam CELLS_BITS = SLOTS * `TSR_RETRY_CELLS_W;
  localparam RUN_BITS = `TSR_RETRY_OP_W + `TSR_RETRY_CELLS_W + `TSR_RETRY_WEIGHT_W + `TSR_RETRY_GAIN_W + 1 +
      2 * `TSR_RETRY_BUF_W;
  localparam [1:0] ST_IDLE = 2'd0;

  // Original
  wire gold_job_pop;
  wire gold_status_push;
  wire [STAT_BITS-1:0] gold_status_data;
  wire [K_BITS-1:0] gold_slot_k;
  wire [CELLS_BITS-1:0] gold_slot_cells;
  wire gold_run_start;
  wire [RUN_BITS-1:0] gold_run_fields;
  wire gold_run_abort;
  wire gold_owe_page;

  tsr_retry_seq #(
      .SLOTS(SLOTS)
  ) gold (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_data(job_data),
      .job_pop(gold_job_pop),
      .job_count(job_count),
      .abort_req(abort_req),
      .status_push(gold_status_push),
      .status_data(gold_status_data),
      .status_full(status_full),
      .slot_k(gold_slot_k),
      .slot_cells(gold_slot_cells),
      .run_start(gold_run_start),
      .run_op(gold_run_fields[1:0]),
      .run_cells(gold_run_fields[16:2]),
      .run_weight(gold_run_fields[22:17]),
      .run_gain(gold_run_fields[30:23]),
      .run_no_out(gold_run_fields[31]),
      .run_rd_buf(gold_run_fields[34:32]),
      .run_wr_buf(gold_run_fields[37:35]),
      .run_abort(gold_run_abort),
      .owe_page(gold_owe_page),
      .last_issue(last_issue),
      .beats_done(beats_done),
      .page_len_err(page_len_err),
      .dp_busy(dp_busy),
      .flips_sum(flips_sum),
      .mag_sum(mag_sum)
  );

  // Mutant
  wire mutant_job_pop;
  wire mutant_status_push;
  wire [STAT_BITS-1:0] mutant_status_data;
  wire [K_BITS-1:0] mutant_slot_k;
  wire [CELLS_BITS-1:0] mutant_slot_cells;
  wire mutant_run_start;
  wire [RUN_BITS-1:0] mutant_run_fields;
  wire mutant_run_abort;
  wire mutant_owe_page;

  tsr_retry_seq_mutant #(
      .SLOTS(SLOTS)
  ) mutant (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_data(job_data),
      .job_pop(mutant_job_pop),
      .job_count(job_count),
      .abort_req(abort_req),
      .status_push(mutant_status_push),
      .status_data(mutant_status_data),
      .status_full(status_full),
      .slot_k(mutant_slot_k),
      .slot_cells(mutant_slot_cells),
      .run_start(mutant_run_start),
      .run_op(mutant_run_fields[1:0]),
      .run_cells(mutant_run_fields[16:2]),
      .run_weight(mutant_run_fields[22:17]),
      .run_gain(mutant_run_fields[30:23]),
      .run_no_out(mutant_run_fields[31]),
      .run_rd_buf(mutant_run_fields[34:32]),
      .run_wr_buf(mutant_run_fields[37:35]),
      .run_abort(mutant_run_abort),
      .owe_page(mutant_owe_page),
      .last_issue(last_issue),
      .beats_done(beats_done),
      .page_len_err(page_len_err),
      .dp_busy(dp_busy),
      .flips_sum(flips_sum),
      .mag_sum(mag_sum)
  );

  // The first cycle is a reset cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // Ports agree from the cycle after the first reset cycle. The job's tag, op and slot are not
  // reset, so the status word is compared only when it is pushed, the only cycle in which the
  // status FIFO takes it.
  always @(*) begin
    if (started) begin
      a_job_pop: assert (mutant_job_pop == gold_job_pop);
      a_status_push: assert (mutant_status_push == gold_status_push);
      a_status_data: assert (!gold_status_push || mutant_status_data == gold_status_data);
      a_slot_k: assert (mutant_slot_k == gold_slot_k);
      a_slot_cells: assert (mutant_slot_cells == gold_slot_cells);
      a_run_start: assert (mutant_run_start == gold_run_start);
      a_run_fields: assert (mutant_run_fields == gold_run_fields);
      a_run_abort: assert (mutant_run_abort == gold_run_abort);
      a_owe_page: assert (mutant_owe_page == gold_owe_page);
    end
  end

  // Lemmas for the induction: the two copies hold the same state, except the job in hand while
  // none is, because every pop loads it
  wire holding = gold.state_reg != ST_IDLE;

  always @(*) begin
    if (started) begin
      l_state: assert (mutant.state_reg == gold.state_reg);
      l_flags: assert (mutant.run_start_reg == gold.run_start_reg &&
                       mutant.last_issued_reg == gold.last_issued_reg &&
                       mutant.aborted_reg == gold.aborted_reg && mutant.len_err_reg == gold.len_err_reg &&
                       mutant.mode_err_reg == gold.mode_err_reg);
      l_job: assert (!holding || (mutant.owe_reg == gold.owe_reg && mutant.job_tag_reg == gold.job_tag_reg &&
                                  mutant.job_op_reg == gold.job_op_reg &&
                                  mutant.job_slot_reg == gold.job_slot_reg));
      l_slots: assert (mutant.slot_k_reg == gold.slot_k_reg && mutant.slot_cells_reg == gold.slot_cells_reg &&
                       mutant.slot_buf_reg == gold.slot_buf_reg && mutant.spare_reg == gold.spare_reg);
      l_abort: assert (mutant.abort_pend_reg == gold.abort_pend_reg && mutant.marked_reg == gold.marked_reg);
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (started && rst_n) begin
      c_owe: cover (gold_owe_page);
      c_commit: cover (gold_status_push && gold_status_data[`TSR_RETRY_STAT_COMMITTED_BIT]);
      c_back_to_back: cover (gold_status_push && gold_job_pop);
      c_abort: cover (gold_run_abort);
    end
  end

endmodule
