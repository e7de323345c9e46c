// Checkers of the retry sequencer: buffer map, slot table, job order, commits and aborts
`include "tsr_retry_defs.vh"

// We keep our own copy of the slot table and the buffer map, updated from the outcome each job
// should have, and a scoreboard of the popped jobs. Every property is a single expression under
// one clock so that the formal tools can read it as it is. Each also asks for the sampled rst_n,
// because disable iff already sees rst_n high at the edge that ends the last reset cycle.
module tsr_retry_seq_sva #(
    parameter SLOTS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    input logic [`TSR_RETRY_JOB_BITS-1:0] job_data,
    input logic job_pop,
    input logic [`TSR_RETRY_JOB_CNT_W-1:0] job_count,
    input logic abort_req,

    input logic status_push,
    input logic [`TSR_RETRY_STAT_BITS-1:0] status_data,
    input logic status_full,
    input logic [SLOTS*`TSR_RETRY_K_W-1:0] slot_k,
    input logic [SLOTS*`TSR_RETRY_CELLS_W-1:0] slot_cells,

    input logic run_start,
    input logic [`TSR_RETRY_OP_W-1:0] run_op,
    input logic [`TSR_RETRY_CELLS_W-1:0] run_cells,
    input logic [`TSR_RETRY_WEIGHT_W-1:0] run_weight,
    input logic [`TSR_RETRY_GAIN_W-1:0] run_gain,
    input logic run_no_out,
    input logic [`TSR_RETRY_BUF_W-1:0] run_rd_buf,
    input logic [`TSR_RETRY_BUF_W-1:0] run_wr_buf,
    input logic run_abort,
    input logic owe_page,

    input logic last_issue,
    input logic beats_done,
    input logic page_len_err,
    input logic dp_busy,
    input logic [`TSR_RETRY_FLIPS_W-1:0] flips_sum,
    input logic [`TSR_RETRY_MAG_W-1:0] mag_sum,

    input logic [SLOTS*`TSR_RETRY_BUF_W-1:0] slot_buf,
    input logic [`TSR_RETRY_BUF_W-1:0] spare,
    input logic [SLOTS*`TSR_RETRY_K_W-1:0] slot_k_next,
    input logic [SLOTS*`TSR_RETRY_CELLS_W-1:0] slot_cells_next,
    input logic [`TSR_RETRY_BUF_W-1:0] spare_next,
    input logic [`TSR_RETRY_JOB_CNT_W-1:0] marked
);

  localparam BUFS = SLOTS + 1;
  localparam TW = `TSR_RETRY_TAG_W;
  localparam OW = `TSR_RETRY_OP_W;
  localparam SW = `TSR_RETRY_SLOT_W;
  localparam KW = `TSR_RETRY_K_W;
  localparam CW = `TSR_RETRY_CELLS_W;
  localparam BW = `TSR_RETRY_BUF_W;
  localparam NW = `TSR_RETRY_JOB_CNT_W;
  localparam FW = `TSR_RETRY_FLIPS_W;
  localparam MW = `TSR_RETRY_MAG_W;
  localparam [OW-1:0] START = `TSR_RETRY_OP_START;
  localparam [OW-1:0] COMBINE = `TSR_RETRY_OP_COMBINE;
  localparam [OW-1:0] READOUT = `TSR_RETRY_OP_READOUT;
  localparam [KW-1:0] K_MAX = `TSR_RETRY_K_MAX;
  localparam [CW-1:0] CELLS_MIN = `TSR_RETRY_CELLS_MIN;
  localparam [CW-1:0] CELLS_MAX = `TSR_RETRY_CELLS_MAX;
  localparam SB_DEPTH = 4;

  // Head job and status fields
  wire [TW-1:0] head_tag = job_data[`TSR_RETRY_JOB_TAG_LSB+:TW];
  wire [OW-1:0] head_op = job_data[`TSR_RETRY_JOB_OP_LSB+:OW];
  wire [SW-1:0] head_slot = job_data[`TSR_RETRY_JOB_SLOT_LSB+:SW];
  wire [CW-1:0] head_cells = job_data[`TSR_RETRY_JOB_CELLS_LSB+:CW];

  wire [TW-1:0] stat_tag = status_data[`TSR_RETRY_STAT_TAG_LSB+:TW];
  wire [OW-1:0] stat_op = status_data[`TSR_RETRY_STAT_OP_LSB+:OW];
  wire [SW-1:0] stat_slot = status_data[`TSR_RETRY_STAT_SLOT_LSB+:SW];
  wire [KW-1:0] stat_k = status_data[`TSR_RETRY_STAT_K_LSB+:KW];
  wire stat_committed = status_data[`TSR_RETRY_STAT_COMMITTED_BIT];
  wire stat_len_err = status_data[`TSR_RETRY_STAT_LEN_ERR_BIT];
  wire stat_mode_err = status_data[`TSR_RETRY_STAT_MODE_ERR_BIT];
  wire stat_aborted = status_data[`TSR_RETRY_STAT_ABORTED_BIT];
  wire [FW-1:0] stat_flips = status_data[`TSR_RETRY_STAT_FLIPS_LSB+:FW];
  wire [MW-1:0] stat_mag = status_data[`TSR_RETRY_STAT_MAG_LSB+:MW];

  // Job in progress, from its pop to its status push
  logic open_reg;
  logic ran_reg;
  logic done_reg;
  logic last_seen_reg;
  logic abort_seen_reg;
  logic len_err_reg;
  logic marked_pop_reg;
  logic mode_err_reg;
  logic [OW-1:0] op_reg;
  logic [SW-1:0] slot_reg;
  logic [CW-1:0] job_cells_reg;
  logic [`TSR_RETRY_WEIGHT_W-1:0] job_weight_reg;
  logic [`TSR_RETRY_GAIN_W-1:0] job_gain_reg;
  logic job_no_out_reg;

  // Our slot table and map
  logic [SLOTS*KW-1:0] k_reg;
  logic [SLOTS*CW-1:0] cells_reg;
  logic [SLOTS*BW-1:0] buf_reg;
  logic [BW-1:0] spare_reg;

  // Abort model: pending request and marked queued jobs
  logic pend_reg;
  logic [NW-1:0] marked_reg;

  // Scoreboard of popped jobs, oldest at rd_ptr_reg
  logic [TW-1:0] sb_tag[SB_DEPTH];
  logic [OW-1:0] sb_op[SB_DEPTH];
  logic [SW-1:0] sb_slot[SB_DEPTH];
  logic [1:0] sb_wr_ptr_reg;
  logic [1:0] sb_rd_ptr_reg;
  logic [2:0] sb_count_reg;

  wire [TW-1:0] sb_head_tag = sb_tag[sb_rd_ptr_reg];
  wire [OW-1:0] sb_head_op = sb_op[sb_rd_ptr_reg];
  wire [SW-1:0] sb_head_slot = sb_slot[sb_rd_ptr_reg];

  // Run fields of the cycle before
  logic [OW-1:0] held_op_reg;
  logic [CW-1:0] held_cells_reg;
  logic [`TSR_RETRY_WEIGHT_W-1:0] held_weight_reg;
  logic [`TSR_RETRY_GAIN_W-1:0] held_gain_reg;
  logic held_no_out_reg;
  logic [BW-1:0] held_rd_buf_reg;
  logic [BW-1:0] held_wr_buf_reg;

  logic first_reg;

  // Slot of the job in hand, in our table
  logic [KW-1:0] table_k;
  logic [CW-1:0] table_cells;
  logic [BW-1:0] table_buf;

  always_comb begin
    table_k = '0;
    table_cells = '0;
    table_buf = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_reg == SW'(s)) begin
        table_k = k_reg[s*KW+:KW];
        table_cells = cells_reg[s*CW+:CW];
        table_buf = buf_reg[s*BW+:BW];
      end
    end
  end

  // Outcome the job in hand must have
  wire runnable = !marked_pop_reg && !mode_err_reg;
  wire want_commit = ran_reg && !len_err_reg && !abort_seen_reg && op_reg != READOUT;
  wire want_aborted = marked_pop_reg || abort_seen_reg;
  wire want_len_err = ran_reg && len_err_reg && !abort_seen_reg;
  wire want_owe = (marked_pop_reg && op_reg != READOUT) || (mode_err_reg && op_reg == COMBINE);
  wire [KW-1:0] want_k = want_commit ? (op_reg == START ? KW'(1) : (table_k == K_MAX ? K_MAX :
      table_k + KW'(1))) : (op_reg == START ? '0 : table_k);
  wire [CW-1:0] want_cells = (want_commit && op_reg == START) ? job_cells_reg :
      (op_reg == START ? '0 : table_cells);

  // Our table after this cycle's push
  logic [SLOTS*KW-1:0] k_next;
  logic [SLOTS*CW-1:0] cells_next;
  logic [SLOTS*BW-1:0] buf_next;
  logic [BW-1:0] spare_after;

  always_comb begin
    k_next = k_reg;
    cells_next = cells_reg;
    buf_next = buf_reg;
    spare_after = spare_reg;
    if (status_push) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_reg == SW'(s)) begin
          k_next[s*KW+:KW] = want_k;
          cells_next[s*CW+:CW] = want_cells;
          if (want_commit) begin
            buf_next[s*BW+:BW] = spare_reg;
            spare_after = table_buf;
          end
        end
      end
    end
  end

  logic [KW-1:0] head_k;
  logic [CW-1:0] head_slot_cells;

  always_comb begin
    head_k = '0;
    head_slot_cells = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (head_slot == SW'(s)) begin
        head_k = k_next[s*KW+:KW];
        head_slot_cells = cells_next[s*CW+:CW];
      end
    end
  end

  // Abort resolution, one cycle after the request or two when the first is a run_start cycle
  wire defer = pend_reg && run_start;
  wire target_run = pend_reg && ran_reg && !done_reg && !last_seen_reg && !abort_seen_reg &&
      !last_issue;
  wire target_queue = pend_reg && !run_start && !target_run && marked_reg != job_count;
  wire head_marked = marked_reg != '0 || target_queue;
  wire head_mode_err = !head_marked && head_op != START &&
      (head_k == '0 || head_cells != head_slot_cells);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      ran_reg <= 1'b0;
      done_reg <= 1'b0;
      last_seen_reg <= 1'b0;
      abort_seen_reg <= 1'b0;
      len_err_reg <= 1'b0;
      marked_pop_reg <= 1'b0;
      mode_err_reg <= 1'b0;
      pend_reg <= 1'b0;
      marked_reg <= '0;
    end else begin
      pend_reg   <= abort_req || defer;
      marked_reg <= marked_reg + NW'(target_queue) - NW'(job_pop && head_marked);
      if (job_pop) begin
        open_reg <= 1'b1;
        ran_reg <= 1'b0;
        done_reg <= 1'b0;
        last_seen_reg <= 1'b0;
        abort_seen_reg <= 1'b0;
        len_err_reg <= 1'b0;
        marked_pop_reg <= head_marked;
        mode_err_reg <= head_mode_err;
      end else begin
        if (status_push) open_reg <= 1'b0;
        if (run_start) ran_reg <= 1'b1;
        if (beats_done) begin
          done_reg <= 1'b1;
          len_err_reg <= page_len_err;
        end
        if (last_issue) last_seen_reg <= 1'b1;
        if (run_abort) abort_seen_reg <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      op_reg <= head_op;
      slot_reg <= head_slot;
      job_cells_reg <= head_cells;
      job_weight_reg <= job_data[`TSR_RETRY_JOB_WEIGHT_LSB+:`TSR_RETRY_WEIGHT_W];
      job_gain_reg <= job_data[`TSR_RETRY_JOB_GAIN_LSB+:`TSR_RETRY_GAIN_W];
      job_no_out_reg <= job_data[`TSR_RETRY_JOB_NO_OUT_BIT];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k_reg <= '0;
      cells_reg <= '0;
      for (int s = 0; s < SLOTS; s++) buf_reg[s*BW+:BW] <= BW'(s);
      spare_reg <= BW'(SLOTS);
    end else begin
      k_reg <= k_next;
      cells_reg <= cells_next;
      buf_reg <= buf_next;
      spare_reg <= spare_after;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb_wr_ptr_reg <= '0;
      sb_rd_ptr_reg <= '0;
      sb_count_reg  <= '0;
    end else begin
      if (job_pop) begin
        sb_tag[sb_wr_ptr_reg] <= head_tag;
        sb_op[sb_wr_ptr_reg] <= head_op;
        sb_slot[sb_wr_ptr_reg] <= head_slot;
        sb_wr_ptr_reg <= sb_wr_ptr_reg + 2'd1;
      end
      if (status_push && sb_count_reg != '0) sb_rd_ptr_reg <= sb_rd_ptr_reg + 2'd1;
      sb_count_reg <= sb_count_reg + 3'(job_pop) - 3'(status_push && sb_count_reg != '0);
    end
  end

  always_ff @(posedge clk) begin
    first_reg <= !rst_n;
    held_op_reg <= run_op;
    held_cells_reg <= run_cells;
    held_weight_reg <= run_weight;
    held_gain_reg <= run_gain;
    held_no_out_reg <= run_no_out;
    held_rd_buf_reg <= run_rd_buf;
    held_wr_buf_reg <= run_wr_buf;
  end

  // Buffer map and slot table
  logic map_perm;

  always_comb begin
    map_perm = spare < BW'(BUFS);
    for (int a = 0; a < SLOTS; a++) begin
      if (slot_buf[a*BW+:BW] >= BW'(BUFS) || slot_buf[a*BW+:BW] == spare) map_perm = 1'b0;
      for (int b = a + 1; b < SLOTS; b++) begin
        if (slot_buf[a*BW+:BW] == slot_buf[b*BW+:BW]) map_perm = 1'b0;
      end
    end
  end

  logic table_ok;

  always_comb begin
    table_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_k[s*KW+:KW] > K_MAX) table_ok = 1'b0;
      if ((slot_k[s*KW+:KW] == '0) != (slot_cells[s*CW+:CW] == '0)) table_ok = 1'b0;
    end
  end

  a_map_perm :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || map_perm)
  else $error("buffer map is not a permutation of the %0d buffers", BUFS);

  a_map_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !first_reg || (slot_buf == buf_reg && spare == BW'(SLOTS) && slot_k == '0))
  else $error("slot table is not empty with the identity map after reset");

  a_map_swaps :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || slot_buf == buf_reg && spare == spare_reg)
  else $error("buffer map changed other than by the commit of a pass");

  a_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || slot_k == k_reg && slot_cells == cells_reg)
  else $error("slot table differs from the outcomes of the jobs retired so far");

  a_k_range :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || table_ok)
  else $error("a slot holds k above 16, or k and CELLS disagree on whether it is empty");

  // Commits and discards, on the sequencer's own next state
  a_commit_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || spare_next == spare || (status_push && ran_reg && done_reg && !dp_busy))
  else $error("buffers swapped before the pass's beats were done and the datapath drained");

  a_commit_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !status_push || !stat_committed || (ran_reg && !len_err_reg && !abort_seen_reg &&
      op_reg != READOUT && spare_next != spare))
  else $error("committed a pass with a length error, an abort, or no pass at all");

  a_start_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !status_push || stat_op != START || stat_committed ||
      (slot_k_next[stat_slot*KW+:KW] == '0 && slot_cells_next[stat_slot*CW+:CW] == '0))
  else $error("START of tag %0h did not commit and left its slot full", $sampled(stat_tag));

  // Running job
  a_bufs_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(run_start || (ran_reg && open_reg)) || run_rd_buf != run_wr_buf)
  else $error("running job reads and writes buffer %0d", $sampled(run_rd_buf));

  a_run_bufs :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !run_start || (run_rd_buf == table_buf && run_wr_buf == spare_reg))
  else $error("job started on buffers other than its slot's and the spare");

  a_run_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !run_start || (run_op == op_reg && run_cells == job_cells_reg &&
      run_weight == job_weight_reg && run_gain == job_gain_reg && run_no_out == job_no_out_reg))
  else $error("run fields differ from the popped job");

  a_run_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || first_reg || run_start || (run_op == held_op_reg && run_cells == held_cells_reg &&
      run_weight == held_weight_reg && run_gain == held_gain_reg &&
      run_no_out == held_no_out_reg && run_rd_buf == held_rd_buf_reg &&
      run_wr_buf == held_wr_buf_reg))
  else $error("run fields changed between two run_start pulses");

  a_run_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(open_reg && !ran_reg) || run_start == runnable)
  else $error("run_start %0d in the cycle after a pop", $sampled(run_start));

  a_run_start_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !run_start || (open_reg && !ran_reg))
  else $error("run_start with no popped job, or a second one for the same job");

  // Abort resolution
  a_run_abort_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !run_abort ||
      (ran_reg && !done_reg && !run_start && !last_issue && !last_seen_reg &&
      !abort_seen_reg))
  else $error("run_abort outside the job's beats, with last_issue, or twice");

  a_run_abort_target :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || run_abort == target_run)
  else $error("run_abort %0d against the pending request", $sampled(run_abort));

  a_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || marked == marked_reg && marked <= job_count)
  else $error("%0d queued jobs marked, expected %0d", $sampled(marked), $sampled(marked_reg));

  a_abort_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !(abort_req && defer))
  else $error("abort request while the one before still waits");

  // Pop and status order
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !job_pop || job_valid)
  else $error("pop of an empty queue");

  a_pop_one_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !job_pop || !open_reg || status_push)
  else $error("pop while a job is in progress");

  a_pop_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(job_valid && (!open_reg || status_push)) || job_pop)
  else $error("a job waits in the queue while the sequencer is free");

  a_sb_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !job_pop || sb_count_reg < 3'(SB_DEPTH) || status_push)
  else $error("more popped jobs without a status than the scoreboard holds");

  a_status_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !status_push ||
      (sb_count_reg != '0 && stat_tag == sb_head_tag && stat_op == sb_head_op &&
      stat_slot == sb_head_slot))
  else $error("status of tag %0h out of pop order", $sampled(stat_tag));

  a_status_full :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !status_push || !status_full)
  else $error("status pushed into a full FIFO");

  a_status_ran :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !status_push ||
      (open_reg && (!ran_reg || (done_reg && !dp_busy)) && (ran_reg || !runnable)))
  else $error("status pushed before the job's beats were done and the datapath drained");

  a_status_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(open_reg && !status_full && ((ran_reg && done_reg && !dp_busy) || !runnable)) ||
      status_push)
  else $error("finished job held back with room in the status FIFO");

  a_status_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !status_push || (stat_committed == want_commit && stat_len_err == want_len_err &&
      stat_mode_err == mode_err_reg && stat_aborted == want_aborted && stat_k == want_k))
  else $error("status of tag %0h has the wrong flags or k", $sampled(stat_tag));

  a_status_sums :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !status_push || (ran_reg && !abort_seen_reg ? (stat_flips == flips_sum &&
      stat_mag == mag_sum) : (stat_flips == '0 && stat_mag == '0)))
  else $error("status of tag %0h has the wrong FLIPS or MAG", $sampled(stat_tag));

  a_owe_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || owe_page == (status_push && want_owe))
  else $error("owe_page %0d at the status of tag %0h", $sampled(owe_page), $sampled(stat_tag));

  // What the sequencer expects of the queue and the input
  a_job_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !job_pop ||
      (head_op != 2'd3 && int'(head_slot) < SLOTS && head_cells >= CELLS_MIN &&
      head_cells <= CELLS_MAX))
  else $error("popped job with an op, slot or CELLS out of range");

  a_last_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !last_issue || (ran_reg && !done_reg && !last_seen_reg && !abort_seen_reg))
  else $error("last_issue outside a running job, twice, or after its abort");

  a_beats_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !beats_done || (ran_reg && !done_reg && (last_seen_reg || abort_seen_reg)))
  else $error("beats_done without a run_start, twice, or before the last beat or an abort");

endmodule

bind tsr_retry_seq tsr_retry_seq_sva #(
    .SLOTS(SLOTS)
) u_seq_sva (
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
    .mag_sum(mag_sum),
    .slot_buf(slot_buf_reg),
    .spare(spare_reg),
    .slot_k_next(slot_k_next),
    .slot_cells_next(slot_cells_next),
    .spare_next(spare_next),
    .marked(marked_reg)
);
