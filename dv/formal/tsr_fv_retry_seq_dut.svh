// The sequencer under proof, fed from the harness's job queue, shared by the retry harnesses

  // Submitted job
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

  // The host interface refuses every other submit
  always @(*) begin
    if (rst_n) begin
      assume (!push || (push_op != 2'd3 && push_slot < SLOTS && push_cells >= CELLS_LOW &&
          push_cells <= CELLS_HIGH));
    end
  end

  // Sequencer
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
  ) u_seq (.*);
