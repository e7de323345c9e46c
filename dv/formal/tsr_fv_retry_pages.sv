// Formal harness of the retry sequencer and input together: their handshake and the owed pages
`include "tsr_retry_defs.vh"

// The sequencer runs behind a job queue model and the input behind a free stream source, with
// the reader, the datapath and the output left as free signals. We check the handshake that
// each unit's own proof assumes of the other, and who takes each page: a START or COMBINE takes
// one page while no page is owed, and every page owed by the sequencer or by an abort before
// the page opened is dropped before the next job's page. Which page each take gets is the input
// proof's part (tsr_fv_retry_input).
module tsr_fv_retry_pages #(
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
    input        forgive_req,
    input        status_full,

    input [63:0] s_axis_tdata,
    input        s_axis_tvalid,
    input        s_axis_tlast,
    input        s_axis_tuser,

    input        rd_head_valid,
    input        out_credit,
    input        dp_busy,
    input [14:0] flips_sum,
    input [18:0] mag_sum
);

  localparam JOB_BITS = `TSR_RETRY_JOB_BITS;
  localparam OWED_W = `TSR_RETRY_OWED_W;
  localparam [14:0] CELLS_LOW = `TSR_RETRY_CELLS_MIN;
  localparam [14:0] CELLS_HIGH = 15'd40;
  localparam [1:0] READOUT = `TSR_RETRY_OP_READOUT;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // Job queue, as the host interface fills it with accepted submits. Its entries reset to a
  // legal job, so that every entry holds one and the proof need not tie them to the pointers.
  localparam [JOB_BITS-1:0] JOB_RESET = CELLS_LOW << `TSR_RETRY_JOB_CELLS_LSB;

  reg [4*JOB_BITS-1:0] queue_reg;
  reg [1:0] queue_head_reg;
  reg [2:0] job_count_reg;
  wire job_pop;
  wire job_valid = job_count_reg != 3'd0;
  wire [`TSR_RETRY_JOB_CNT_W-1:0] job_count = job_count_reg;
  wire [JOB_BITS-1:0] job_data = queue_reg[queue_head_reg*JOB_BITS+:JOB_BITS];
  wire queue_push = push && job_count_reg != 3'd4;
  wire [1:0] queue_tail = queue_head_reg + job_count_reg[1:0];

  wire last_issue;
  wire beats_done;
  wire page_len_err;

  `include "tsr_fv_retry_seq_dut.svh"

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_reg <= {4{JOB_RESET}};
      queue_head_reg <= 2'd0;
      job_count_reg <= 3'd0;
    end else begin
      if (queue_push) queue_reg[queue_tail*JOB_BITS+:JOB_BITS] <= push_job;
      if (job_pop) queue_head_reg <= queue_head_reg + 2'd1;
      job_count_reg <= job_count_reg + {2'b00, queue_push} - {2'b00, job_pop};
    end
  end

  `include "tsr_fv_retry_input_dut.svh"

  // ABORT and FORGIVE are APB writes two cycles or more apart. abort_req comes a cycle after its
  // write and forgive_req with its own, so a FORGIVE written right after an ABORT gives
  // forgive_req in the cycle after abort_req, and every other pair is two cycles or more apart.
  reg abort_prev_reg;
  reg forgive_prev_reg;

  always @(posedge clk) begin
    abort_prev_reg   <= rst_n && abort_req;
    forgive_prev_reg <= rst_n && forgive_req;
  end

  always @(*) begin
    if (rst_n) begin
      assume (!(abort_req && forgive_req));
      assume (!(abort_req && (abort_prev_reg || forgive_prev_reg)));
      assume (!(forgive_req && forgive_prev_reg));
    end
  end

  // Pages taken at the head of the skid, by the waiting job or by an owed drop
  wire job_takes = u_input.page_opens;
  wire owed_takes = u_input.owed_open;

  `include "tsr_fv_retry_job.svh"

  // Whether the running job took its page, and the pages owed
  reg taken_reg;
  reg [OWED_W-1:0] owed_reg;

  wire job_input = job_reg && job_op_reg != READOUT;
  wire taken = taken_reg || job_takes;

  // A START or COMBINE aborted before its page opened owes the page, and so does every job the
  // sequencer retires with owe_page
  wire abort_owes = run_abort && job_input && !taken;
  wire [1:0] owes = {1'b0, owe_page} + {1'b0, abort_owes};
  wire [OWED_W+1:0] owed_sum = {2'b00, owed_reg} + {{OWED_W{1'b0}}, owes} -
      {{(OWED_W + 1) {1'b0}}, owed_takes};

  always @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= 1'b0;
      owed_reg  <= {OWED_W{1'b0}};
    end else begin
      if (run_start) taken_reg <= 1'b0;
      else if (job_takes) taken_reg <= 1'b1;
      if (forgive_req) owed_reg <= {{(OWED_W - 2) {1'b0}}, owes};
      else if (owed_sum[OWED_W+1:OWED_W] != 2'b00) owed_reg <= {OWED_W{1'b1}};
      else owed_reg <= owed_sum[OWED_W-1:0];
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      a_page_job : assert (!job_takes || (job_input && !taken_reg && owed_reg == {OWED_W{1'b0}}));
      a_page_owed : assert (!owed_takes || owed_reg != {OWED_W{1'b0}});
      a_owed_count : assert (owed_count == owed_reg);
      a_beat_taken : assert (!(issue_valid && !issue_zero && job_input) || taken);
      a_job_page : assert (!(beats_done && job_input && !job_aborted_reg) || taken_reg);

      // Handshake: what each unit's own proof assumes of the other
      a_start_idle : assert (!run_start || !job_reg);
      a_start_fields : assert (start_fields);
      a_run_held : assert (run_held);
      a_abort_window : assert (abort_in_window);
      a_last_window : assert (last_in_window);
      a_done_window : assert (done_in_window);
    end
  end

  // Reachability: a job aborted before its page owes it, an owed page dropped while a job waits,
  // a COMBINE owing its page for a mode error, a job taking a page after a forgive, a forgive
  // right after an abort that owes a page, and an abort resolved in the queue
  reg forgiven_reg;

  always @(posedge clk) begin
    forgiven_reg <= rst_n && (forgiven_reg || (forgive_req && owed_reg != {OWED_W{1'b0}}));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_abort_owes : cover (abort_owes);
      c_owed_drop : cover (owed_takes && job_input && !taken_reg);
      c_mode_owe : cover (owe_page && status_data[`TSR_RETRY_STAT_MODE_ERR_BIT]);
      c_forgive : cover (forgiven_reg && job_takes);
      c_forgive_abort : cover (forgive_req && abort_prev_reg && abort_owes);
      c_queued_abort : cover (owe_page && status_data[`TSR_RETRY_STAT_ABORTED_BIT]);
    end
  end

endmodule
