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

  `include "tsr_fv_retry_seq_dut.svh"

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

  `include "tsr_fv_retry_job.svh"

  reg abort_prev_reg;
  always @(posedge clk) abort_prev_reg <= rst_n && abort_req;

  // An APB write takes two cycles, so two abort requests are never adjacent. The input issues
  // the last beat only in the beat phase and never after an abort, and ends the phase a cycle
  // or more after either.
  always @(*) begin
    if (rst_n) begin
      assume (!(abort_req && abort_prev_reg));
      assume (last_in_window);
      assume (done_in_window);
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
  always @(posedge clk) status_waited_reg <= u_seq.finishing && status_full;

  always @(posedge clk) begin
    if (rst_n) begin
      c_second_swap : cover (status_push && stat_committed && u_seq.spare_reg != SLOTS);
      c_start_empties :
      cover (status_push && stat_op == `TSR_RETRY_OP_START && stat_aborted && u_seq.job_k != 0);
      c_queued_mark : cover (job_pop && u_seq.head_marked);
      c_mode_owe : cover (owe_page && stat_mode_err);
      c_run_abort : cover (run_abort && run_op == `TSR_RETRY_OP_COMBINE);
      c_status_wait : cover (status_push && status_waited_reg);
    end
  end

endmodule
