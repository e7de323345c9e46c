// Formal harness of the retry sequencer: buffer map, slot table, commits and job order
`include "tsr_retry_defs.vh"

// The sequencer runs behind the real job queue, with the input and the datapath left as free
// signals inside their contracts. The properties are those of its bound checker
// (tsr_retry_seq_sva), which the proof reads with the RTL, so this module adds only the
// assumptions and the cover points.
module tsr_fv_retry_seq #(
    parameter SLOTS = 2
) (
    input clk,

    input        push,
    input [ 7:0] push_tag,
    input [ 1:0] push_op,
    input [ 1:0] push_slot,
    input [ 5:0] push_weight,
    input [ 7:0] push_gain,
    input [14:0] push_cells,
    input        push_no_out,
    input        abort_req,
    input        status_full,

    input        last_issue,
    input        beats_done,
    input        page_len_err,
    input        dp_busy,
    input [14:0] flips_sum,
    input [18:0] mag_sum
);

  localparam JOB_BITS = `TSR_RETRY_JOB_BITS;
  localparam [14:0] CELLS_LOW = `TSR_RETRY_CELLS_MIN;
  localparam [14:0] CELLS_HIGH = 15'd40;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Job queue, as the host interface fills it with accepted submits
  wire job_valid;
  wire job_empty;
  wire job_full;
  wire job_pop;
  wire [JOB_BITS-1:0] job_data;
  wire [`TSR_RETRY_JOB_CNT_W-1:0] job_count;
  reg [JOB_BITS-1:0] push_job;

  always @(*) begin
    push_job = {JOB_BITS{1'b0}};
    push_job[`TSR_RETRY_JOB_TAG_LSB+:8] = push_tag;
    push_job[`TSR_RETRY_JOB_OP_LSB+:2] = push_op;
    push_job[`TSR_RETRY_JOB_SLOT_LSB+:2] = push_slot;
    push_job[`TSR_RETRY_JOB_WEIGHT_LSB+:6] = push_weight;
    push_job[`TSR_RETRY_JOB_GAIN_LSB+:8] = push_gain;
    push_job[`TSR_RETRY_JOB_CELLS_LSB+:15] = push_cells;
    push_job[`TSR_RETRY_JOB_NO_OUT_BIT] = push_no_out;
  end

  tsr_retry_fifo #(
      .WIDTH(JOB_BITS),
      .PTR_W(2)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push && !job_full),
      .push_data(push_job),
      .full(job_full),
      .pop(job_pop),
      .empty(job_empty),
      .head(job_data),
      .count(job_count)
  );

  assign job_valid = !job_empty;

  wire status_push;
  wire [`TSR_RETRY_STAT_BITS-1:0] status_data;
  wire [SLOTS*`TSR_RETRY_K_W-1:0] slot_k;
  wire [SLOTS*`TSR_RETRY_CELLS_W-1:0] slot_cells;
  wire run_start;
  wire [1:0] run_op;
  wire [14:0] run_cells;
  wire [5:0] run_weight;
  wire [7:0] run_gain;
  wire run_no_out;
  wire [2:0] run_rd_buf;
  wire [2:0] run_wr_buf;
  wire run_abort;
  wire owe_page;

  tsr_retry_seq #(
      .SLOTS(SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_data(job_data),
      .job_pop(job_pop),
      .job_count(job_count),
      .abort_req(abort_req),
      .status_push(status_push),
      .status_data(status_data),
      .status_full(status_full),
      .slot_k(slot_k),
      .slot_cells(slot_cells),
      .run_start(run_start),
      .run_op(run_op),
      .run_cells(run_cells),
      .run_weight(run_weight),
      .run_gain(run_gain),
      .run_no_out(run_no_out),
      .run_rd_buf(run_rd_buf),
      .run_wr_buf(run_wr_buf),
      .run_abort(run_abort),
      .owe_page(owe_page),
      .last_issue(last_issue),
      .beats_done(beats_done),
      .page_len_err(page_len_err),
      .dp_busy(dp_busy),
      .flips_sum(flips_sum),
      .mag_sum(mag_sum)
  );

  // Beat phase of the running job, as the input sees it
  reg running_reg;
  reg last_seen_reg;
  reg aborted_reg;
  reg abort_prev_reg;

  always @(posedge clk) begin
    abort_prev_reg <= rst_n && abort_req;
    if (!rst_n) begin
      running_reg <= 1'b0;
    end else if (run_start) begin
      running_reg   <= 1'b1;
      last_seen_reg <= 1'b0;
      aborted_reg   <= 1'b0;
    end else begin
      if (beats_done) running_reg <= 1'b0;
      if (last_issue) last_seen_reg <= 1'b1;
      if (run_abort) aborted_reg <= 1'b1;
    end
  end

  // Submits are checked by the host interface, and an APB write takes two cycles, so two abort
  // requests are never adjacent. The input issues the last beat only in the beat phase and
  // never after an abort, and ends the phase a cycle or more after either.
  always @(*) begin
    if (rst_n) begin
      assume (!push || (push_op != 2'd3 && push_slot < SLOTS && push_cells >= CELLS_LOW &&
          push_cells <= CELLS_HIGH));
      assume (!(abort_req && abort_prev_reg));
      assume (!last_issue || (running_reg && !run_start && !last_seen_reg && !aborted_reg));
      assume (!beats_done || (running_reg && !run_start && (last_seen_reg || aborted_reg)));
    end
  end

  // Reachability: a second commit moves the spare away from the identity map, a START that was
  // aborted empties a full slot, a queued job is marked, a COMBINE owes its page for a mode
  // error, a running COMBINE is aborted, and a finished job waits for room in the status FIFO
  wire stat_committed = status_data[`TSR_RETRY_STAT_COMMITTED_BIT];
  wire stat_aborted = status_data[`TSR_RETRY_STAT_ABORTED_BIT];
  wire stat_mode_err = status_data[`TSR_RETRY_STAT_MODE_ERR_BIT];
  wire [1:0] stat_op = status_data[`TSR_RETRY_STAT_OP_LSB+:2];

  reg status_waited_reg;
  always @(posedge clk) status_waited_reg <= dut.finishing && status_full;

  always @(posedge clk) begin
    if (rst_n) begin
      c_second_swap : cover (status_push && stat_committed && dut.spare_reg != SLOTS);
      c_start_empties :
      cover (status_push && stat_op == `TSR_RETRY_OP_START && stat_aborted && dut.job_k != 0);
      c_queued_mark : cover (job_pop && dut.head_marked);
      c_mode_owe : cover (owe_page && stat_mode_err);
      c_run_abort : cover (run_abort && run_op == `TSR_RETRY_OP_COMBINE);
      c_status_wait : cover (status_push && status_waited_reg);
    end
  end

endmodule
