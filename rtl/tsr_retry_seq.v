`include "tsr_retry_defs.vh"

// Sequencer of the retry engine. It owns the slot table and the buffer map, runs the jobs one
// at a time in queue order and resolves aborts. A job is popped and checked in one cycle and
// starts in the next. It retires once its beats are done and the datapath has drained, and in
// that cycle we swap the slot's buffer with the spare on a commit, push the status and pop the
// next job against the table as the retire leaves it.
module tsr_retry_seq #(
    parameter SLOTS = 2
) (
    input clk,
    input rst_n,

    // Job queue and abort
    input                             job_valid,
    input  [ `TSR_RETRY_JOB_BITS-1:0] job_data,
    output                            job_pop,
    input  [`TSR_RETRY_JOB_CNT_W-1:0] job_count,
    input                             abort_req,

    // Status FIFO and slot registers
    output                                    status_push,
    output reg [    `TSR_RETRY_STAT_BITS-1:0] status_data,
    input                                     status_full,
    output     [    SLOTS*`TSR_RETRY_K_W-1:0] slot_k,
    output     [SLOTS*`TSR_RETRY_CELLS_W-1:0] slot_cells,

    // Running job
    output                           run_start,
    output [    `TSR_RETRY_OP_W-1:0] run_op,
    output [ `TSR_RETRY_CELLS_W-1:0] run_cells,
    output [`TSR_RETRY_WEIGHT_W-1:0] run_weight,
    output [  `TSR_RETRY_GAIN_W-1:0] run_gain,
    output                           run_no_out,
    output [   `TSR_RETRY_BUF_W-1:0] run_rd_buf,
    output [   `TSR_RETRY_BUF_W-1:0] run_wr_buf,
    output                           run_abort,
    output                           owe_page,

    // Input and datapath
    input                          last_issue,
    input                          beats_done,
    input                          page_len_err,
    input                          dp_busy,
    input [`TSR_RETRY_FLIPS_W-1:0] flips_sum,
    input [  `TSR_RETRY_MAG_W-1:0] mag_sum
);

  localparam TAG_W = `TSR_RETRY_TAG_W;
  localparam OP_W = `TSR_RETRY_OP_W;
  localparam SLOT_W = `TSR_RETRY_SLOT_W;
  localparam K_W = `TSR_RETRY_K_W;
  localparam CELLS_W = `TSR_RETRY_CELLS_W;
  localparam BUF_W = `TSR_RETRY_BUF_W;
  localparam WEIGHT_W = `TSR_RETRY_WEIGHT_W;
  localparam GAIN_W = `TSR_RETRY_GAIN_W;
  localparam FLIPS_W = `TSR_RETRY_FLIPS_W;
  localparam MAG_W = `TSR_RETRY_MAG_W;
  localparam CNT_W = `TSR_RETRY_JOB_CNT_W;
  localparam STAT_BITS = `TSR_RETRY_STAT_BITS;

  localparam [K_W-1:0] K_ONE = 1;
  localparam [K_W-1:0] K_MAX = `TSR_RETRY_K_MAX;
  localparam integer SPARE_INDEX = SLOTS;
  localparam [BUF_W-1:0] SPARE_RESET = SPARE_INDEX[BUF_W-1:0];

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_DRAIN = 2'd2;
  localparam [1:0] ST_POST = 2'd3;

  integer j;
  genvar s;

  // Job being run or retired

  reg [1:0] state_reg;
  reg run_start_reg;
  reg last_issued_reg;
  reg aborted_reg;
  reg len_err_reg;
  reg mode_err_reg;
  reg owe_reg;
  reg [TAG_W-1:0] job_tag_reg;
  reg [OP_W-1:0] job_op_reg;
  reg [SLOT_W-1:0] job_slot_reg;

  reg [OP_W-1:0] run_op_reg;
  reg [CELLS_W-1:0] run_cells_reg;
  reg [WEIGHT_W-1:0] run_weight_reg;
  reg [GAIN_W-1:0] run_gain_reg;
  reg run_no_out_reg;
  reg [BUF_W-1:0] run_rd_buf_reg;
  reg [BUF_W-1:0] run_wr_buf_reg;

  // Slot table and buffer map

  reg [SLOTS*K_W-1:0] slot_k_reg;
  reg [SLOTS*CELLS_W-1:0] slot_cells_reg;
  reg [SLOTS*BUF_W-1:0] slot_buf_reg;
  reg [BUF_W-1:0] spare_reg;

  // Abort requests and jobs marked in the queue

  reg abort_pend_reg;
  reg [CNT_W-1:0] marked_reg;

  // Outcome of the job in hand, fixed once its beats are done

  wire finishing = state_reg == ST_DRAIN || state_reg == ST_POST;
  wire retire = finishing && !status_full && (state_reg == ST_POST || !dp_busy);
  wire commit = state_reg == ST_DRAIN && job_op_reg != `TSR_RETRY_OP_READOUT && !len_err_reg &&
      !aborted_reg;
  wire empty_slot = finishing && job_op_reg == `TSR_RETRY_OP_START && !commit;

  reg [K_W-1:0] job_k;
  reg [BUF_W-1:0] job_buf;

  always @(*) begin
    job_k   = {K_W{1'b0}};
    job_buf = {BUF_W{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (job_slot_reg == j[SLOT_W-1:0]) begin
        job_k   = slot_k_reg[j*K_W+:K_W];
        job_buf = slot_buf_reg[j*BUF_W+:BUF_W];
      end
    end
  end

  wire [K_W-1:0] k_commit = job_op_reg == `TSR_RETRY_OP_START ? K_ONE :
      (job_k == K_MAX ? K_MAX : job_k + K_ONE);
  wire [K_W-1:0] k_after = commit ? k_commit : (empty_slot ? {K_W{1'b0}} : job_k);

  // Table as the job in hand leaves it. A pop checks against this, and it depends on registers
  // only, so the retire conditions stay off the path of the check.

  wire [SLOTS*K_W-1:0] slot_k_after;
  wire [SLOTS*CELLS_W-1:0] slot_cells_after;
  wire [SLOTS*BUF_W-1:0] slot_buf_after;
  wire [BUF_W-1:0] spare_after = commit ? job_buf : spare_reg;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      localparam [SLOT_W-1:0] INDEX = s;
      wire hit = finishing && job_slot_reg == INDEX;
      wire [K_W-1:0] k = slot_k_reg[s*K_W+:K_W];
      wire [CELLS_W-1:0] cells = slot_cells_reg[s*CELLS_W+:CELLS_W];
      wire [BUF_W-1:0] buffer = slot_buf_reg[s*BUF_W+:BUF_W];

      assign slot_k_after[s*K_W+:K_W] = hit ? k_after : k;
      assign slot_cells_after[s*CELLS_W+:CELLS_W] = !hit ? cells :
          (commit && job_op_reg == `TSR_RETRY_OP_START) ? run_cells_reg :
          (empty_slot ? {CELLS_W{1'b0}} : cells);
      assign slot_buf_after[s*BUF_W+:BUF_W] = (hit && commit) ? spare_reg : buffer;
    end
  endgenerate

  wire [SLOTS*K_W-1:0] slot_k_next = retire ? slot_k_after : slot_k_reg;
  wire [SLOTS*CELLS_W-1:0] slot_cells_next = retire ? slot_cells_after : slot_cells_reg;
  wire [SLOTS*BUF_W-1:0] slot_buf_next = retire ? slot_buf_after : slot_buf_reg;
  wire [BUF_W-1:0] spare_next = retire ? spare_after : spare_reg;

  // Head of the queue

  wire [TAG_W-1:0] head_tag = job_data[`TSR_RETRY_JOB_TAG_LSB+:TAG_W];
  wire [OP_W-1:0] head_op = job_data[`TSR_RETRY_JOB_OP_LSB+:OP_W];
  wire [SLOT_W-1:0] head_slot = job_data[`TSR_RETRY_JOB_SLOT_LSB+:SLOT_W];
  wire [WEIGHT_W-1:0] head_weight = job_data[`TSR_RETRY_JOB_WEIGHT_LSB+:WEIGHT_W];
  wire [GAIN_W-1:0] head_gain = job_data[`TSR_RETRY_JOB_GAIN_LSB+:GAIN_W];
  wire [CELLS_W-1:0] head_cells = job_data[`TSR_RETRY_JOB_CELLS_LSB+:CELLS_W];
  wire head_no_out = job_data[`TSR_RETRY_JOB_NO_OUT_BIT];

  reg [K_W-1:0] head_k;
  reg [CELLS_W-1:0] head_slot_cells;
  reg [BUF_W-1:0] head_buf;

  always @(*) begin
    head_k = {K_W{1'b0}};
    head_slot_cells = {CELLS_W{1'b0}};
    head_buf = {BUF_W{1'b0}};
    for (j = 0; j < SLOTS; j = j + 1) begin
      if (head_slot == j[SLOT_W-1:0]) begin
        head_k = slot_k_after[j*K_W+:K_W];
        head_slot_cells = slot_cells_after[j*CELLS_W+:CELLS_W];
        head_buf = slot_buf_after[j*BUF_W+:BUF_W];
      end
    end
  end

  // Mode check
  wire head_mode_err = head_op != `TSR_RETRY_OP_START &&
      (head_k == {K_W{1'b0}} || head_cells != head_slot_cells);

  // Abort resolution, in the cycle after abort_req. The running job is the target while it has
  // beats to issue and is not aborted yet, else the oldest unmarked queued job. We never abort
  // in the run_start cycle, so a request that meets it waits one more cycle. run_abort looks at
  // last_issue of the same cycle, so the input must not derive last_issue from run_abort.
  wire run_target = state_reg == ST_RUN && !run_start_reg && !last_issued_reg && !aborted_reg &&
      !last_issue;
  wire abort_defer = abort_pend_reg && state_reg == ST_RUN && run_start_reg;
  wire mark_queued = abort_pend_reg && !run_target && !abort_defer && marked_reg != job_count;

  assign run_abort = abort_pend_reg && run_target;

  // Pop. The marked jobs are the oldest in the queue, so the head is marked while the count is
  // not zero, and a mark resolved in the pop cycle with none marked lands on the popped job.
  assign job_pop   = job_valid && (state_reg == ST_IDLE || retire);

  wire head_marked = marked_reg != {CNT_W{1'b0}} || mark_queued;
  wire head_runs = !head_marked && !head_mode_err;
  wire head_owes = head_marked ? head_op != `TSR_RETRY_OP_READOUT :
      (head_mode_err && head_op == `TSR_RETRY_OP_COMBINE);

  wire [CNT_W-1:0] marked_next = marked_reg + {{(CNT_W - 1) {1'b0}}, mark_queued} -
      {{(CNT_W - 1) {1'b0}}, job_pop && head_marked};

  // Job state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      run_start_reg <= 1'b0;
      last_issued_reg <= 1'b0;
      aborted_reg <= 1'b0;
      len_err_reg <= 1'b0;
      mode_err_reg <= 1'b0;
      owe_reg <= 1'b0;
      abort_pend_reg <= 1'b0;
      marked_reg <= {CNT_W{1'b0}};
    end else begin
      run_start_reg  <= job_pop && head_runs;
      abort_pend_reg <= abort_req || abort_defer;
      marked_reg     <= marked_next;

      if (job_pop) begin
        state_reg <= head_runs ? ST_RUN : ST_POST;
        last_issued_reg <= 1'b0;
        aborted_reg <= head_marked;
        len_err_reg <= 1'b0;
        mode_err_reg <= !head_marked && head_mode_err;
        owe_reg <= head_owes;
      end else if (retire) begin
        state_reg <= ST_IDLE;
      end else if (state_reg == ST_RUN) begin
        if (last_issue) begin
          last_issued_reg <= 1'b1;
        end
        if (run_abort) begin
          aborted_reg <= 1'b1;
        end
        if (beats_done) begin
          state_reg   <= ST_DRAIN;
          len_err_reg <= page_len_err;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (job_pop) begin
      job_tag_reg  <= head_tag;
      job_op_reg   <= head_op;
      job_slot_reg <= head_slot;
    end
  end

  // The run fields go to every other unit, so they load only when a job starts and are reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      run_op_reg <= `TSR_RETRY_OP_START;
      run_cells_reg <= {CELLS_W{1'b0}};
      run_weight_reg <= {WEIGHT_W{1'b0}};
      run_gain_reg <= {GAIN_W{1'b0}};
      run_no_out_reg <= 1'b0;
      run_rd_buf_reg <= {BUF_W{1'b0}};
      run_wr_buf_reg <= {BUF_W{1'b0}};
    end else if (job_pop && head_runs) begin
      run_op_reg <= head_op;
      run_cells_reg <= head_cells;
      run_weight_reg <= head_weight;
      run_gain_reg <= head_gain;
      run_no_out_reg <= head_no_out;
      run_rd_buf_reg <= head_buf;
      run_wr_buf_reg <= spare_after;
    end
  end

  // Slot table, empty with the identity map after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_k_reg <= {SLOTS * K_W{1'b0}};
      slot_cells_reg <= {SLOTS * CELLS_W{1'b0}};
      for (j = 0; j < SLOTS; j = j + 1) begin
        slot_buf_reg[j*BUF_W+:BUF_W] <= j[BUF_W-1:0];
      end
      spare_reg <= SPARE_RESET;
    end else begin
      slot_k_reg <= slot_k_next;
      slot_cells_reg <= slot_cells_next;
      slot_buf_reg <= slot_buf_next;
      spare_reg <= spare_next;
    end
  end

  // Status entry of the retiring job
  wire ran_clean = state_reg == ST_DRAIN && !aborted_reg;

  always @(*) begin
    status_data = {STAT_BITS{1'b0}};
    status_data[`TSR_RETRY_STAT_TAG_LSB+:TAG_W] = job_tag_reg;
    status_data[`TSR_RETRY_STAT_OP_LSB+:OP_W] = job_op_reg;
    status_data[`TSR_RETRY_STAT_SLOT_LSB+:SLOT_W] = job_slot_reg;
    status_data[`TSR_RETRY_STAT_K_LSB+:K_W] = k_after;
    status_data[`TSR_RETRY_STAT_COMMITTED_BIT] = commit;
    status_data[`TSR_RETRY_STAT_LEN_ERR_BIT] = ran_clean && len_err_reg;
    status_data[`TSR_RETRY_STAT_MODE_ERR_BIT] = mode_err_reg;
    status_data[`TSR_RETRY_STAT_ABORTED_BIT] = aborted_reg;
    status_data[`TSR_RETRY_STAT_FLIPS_LSB+:FLIPS_W] = ran_clean ? flips_sum : {FLIPS_W{1'b0}};
    status_data[`TSR_RETRY_STAT_MAG_LSB+:MAG_W] = ran_clean ? mag_sum : {MAG_W{1'b0}};
  end

  assign status_push = retire;
  assign owe_page = retire && owe_reg;

  assign slot_k = slot_k_reg;
  assign slot_cells = slot_cells_reg;

  assign run_start = run_start_reg;
  assign run_op = run_op_reg;
  assign run_cells = run_cells_reg;
  assign run_weight = run_weight_reg;
  assign run_gain = run_gain_reg;
  assign run_no_out = run_no_out_reg;
  assign run_rd_buf = run_rd_buf_reg;
  assign run_wr_buf = run_wr_buf_reg;

endmodule
