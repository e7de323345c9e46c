// Unit testbench of the scheduler with behavioral queue, input, frame store, engines and output
`include "tsr_defs.vh"

module tb_sched;

  parameter ENGINES = 4;
  localparam MAX_JOBS = 64;
  localparam XS_LAT = 4;
  localparam TURNAROUND = 10;
  localparam WATCHDOG = 200_000;
  localparam REC_W = `TSR_REC_W;
  localparam NEVER = 99;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT ports
  wire head_valid;
  wire head_loaded;
  wire head_marked;
  wire head_len_err;
  wire head_dropped;
  wire head_half;
  wire [`TSR_TAG_W-1:0] head_tag;
  wire [`TSR_MODE_W-1:0] head_mode;
  wire pop;
  wire mark_oldest;
  wire any_unmarked;
  wire abort_req;
  wire fill_free;
  wire fill_half;
  logic load_done = 1'b0;
  logic load_dropped = 1'b0;
  logic load_half = 1'b0;
  wire disp_valid;
  wire [3:0] disp_group;
  wire [ENGINES-1:0] disp_mask;
  wire disp_cols;
  wire disp_first;
  wire disp_half;
  wire [5:0] disp_n;
  wire [`TSR_ALPHA_W-1:0] disp_alpha;
  wire disp_busy;
  wire [5:0] act_n;
  wire [2:0] act_r;
  wire [2:0] act_p;
  wire act_bypass_en;
  wire [`TSR_THR_W-1:0] act_thr;
  wire [`TSR_BETA_W-1:0] act_beta;
  wire act_cols;
  wire act_dec_half;
  logic [ENGINES-1:0] eng_done = '0;
  logic [ENGINES-1:0] eng_failed = '0;
  logic [ENGINES-1:0] eng_busy = '0;
  wire xs_start;
  wire xs_zero;
  wire [1:0] rec_valid;
  wire [2*REC_W-1:0] rec;
  logic rec_release = 1'b0;
  logic rec_release_half = 1'b0;
  wire decoding;

  tsr_scheduler #(
      .ENGINES(ENGINES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_loaded(head_loaded),
      .head_marked(head_marked),
      .head_len_err(head_len_err),
      .head_dropped(head_dropped),
      .head_half(head_half),
      .head_tag(head_tag),
      .head_mode(head_mode),
      .pop(pop),
      .mark_oldest(mark_oldest),
      .any_unmarked(any_unmarked),
      .abort_req(abort_req),
      .fill_free(fill_free),
      .fill_half(fill_half),
      .load_done(load_done),
      .load_dropped(load_dropped),
      .load_half(load_half),
      .disp_valid(disp_valid),
      .disp_group(disp_group),
      .disp_mask(disp_mask),
      .disp_cols(disp_cols),
      .disp_first(disp_first),
      .disp_half(disp_half),
      .disp_n(disp_n),
      .disp_alpha(disp_alpha),
      .disp_busy(disp_busy),
      .act_n(act_n),
      .act_r(act_r),
      .act_p(act_p),
      .act_bypass_en(act_bypass_en),
      .act_thr(act_thr),
      .act_beta(act_beta),
      .act_cols(act_cols),
      .act_dec_half(act_dec_half),
      .eng_done(eng_done),
      .eng_failed(eng_failed),
      .eng_busy(eng_busy),
      .xs_start(xs_start),
      .xs_zero(xs_zero),
      .rec_valid(rec_valid),
      .rec(rec),
      .rec_release(rec_release),
      .rec_release_half(rec_release_half),
      .decoding(decoding)
  );

  int cycle = 0;
  int errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Job table, indexed by submission order
  int job_n[MAX_JOBS];
  int job_r[MAX_JOBS];
  int job_p[MAX_JOBS];
  int job_cap[MAX_JOBS];
  bit job_early_stop[MAX_JOBS];
  int job_zero_from[MAX_JOBS];
  int job_fail_until[MAX_JOBS];
  int job_fail_words[MAX_JOBS];
  bit job_len_err[MAX_JOBS];
  int job_open_delay[MAX_JOBS];
  bit job_expect_abort[MAX_JOBS];
  int job_expect_hi[MAX_JOBS];
  int job_release_delay[MAX_JOBS];

  // Job progress
  bit job_marked[MAX_JOBS];
  bit job_loaded[MAX_JOBS];
  bit job_dropped[MAX_JOBS];
  bit job_half[MAX_JOBS];
  bit job_opened[MAX_JOBS];
  bit job_started[MAX_JOBS];
  int job_abort_cycle[MAX_JOBS];
  int job_halves_started[MAX_JOBS];
  int job_halves_complete[MAX_JOBS];

  int jobs_defined = 0;
  int jobs_submitted = 0;
  int jobs_recorded = 0;

  function automatic logic [3:0] alpha_entry(int j, int h);
    return 4'((j * 5 + h * 3) % 16);
  endfunction

  function automatic logic [4:0] beta_entry(int j, int h);
    return 5'((j * 7 + h * 11 + 1) % 32);
  endfunction

  function automatic logic [`TSR_MODE_W-1:0] job_mode(int j);
    logic [`TSR_MODE_W-1:0] mode = '0;
    mode[`TSR_MODE_N]   = 6'(job_n[j]);
    mode[`TSR_MODE_R]   = 3'(job_r[j]);
    mode[`TSR_MODE_P]   = 3'(job_p[j]);
    mode[`TSR_MODE_CAP] = 5'(job_cap[j]);
    mode[`TSR_MODE_ES]  = job_early_stop[j];
    mode[`TSR_MODE_BYP] = j[0];
    mode[`TSR_MODE_THR] = 5'(j + 3);
    for (int h = 0; h < 16; h++) begin
      mode[`TSR_MODE_ALPHA_LSB+4*h+:4] = alpha_entry(j, h);
      mode[`TSR_MODE_BETA_LSB+5*h+:5]  = beta_entry(j, h);
    end
    return mode;
  endfunction

  function automatic bit half_converged(int j, int h);
    return (h >= job_fail_until[j] || job_fail_words[j] == 0) && h >= job_zero_from[j];
  endfunction

  function automatic int half_failed(int j, int h);
    return (h < job_fail_until[j]) ? job_fail_words[j] : 0;
  endfunction

  task automatic define_job(int n, int r, int p, int cap, bit early_stop, int zero_from,
                            int fail_until = 0, int fail_words = 0, int open_delay = 0,
                            bit expect_abort = 1'b0, int expect_hi = -1, int release_delay = -1);
    int j = jobs_defined;
    job_n[j] = n;
    job_r[j] = r;
    job_p[j] = p;
    job_cap[j] = cap;
    job_early_stop[j] = early_stop;
    job_zero_from[j] = zero_from;
    job_fail_until[j] = fail_until;
    job_fail_words[j] = fail_words;
    job_len_err[j] = (j % 5 == 2);
    job_open_delay[j] = open_delay;
    job_expect_abort[j] = expect_abort;
    job_expect_hi[j] = expect_hi;
    job_release_delay[j] = release_delay;
    job_abort_cycle[j] = -1;
    jobs_defined++;
  endtask

  // Job queue: four entries of job indices, oldest first
  int queue_id[4];
  int queue_count = 0;

  assign head_valid = queue_count > 0;
  assign head_loaded = head_valid && job_loaded[queue_id[0]];
  assign head_marked = head_valid && job_marked[queue_id[0]];
  assign head_len_err = head_valid && job_len_err[queue_id[0]];
  assign head_dropped = head_valid && job_dropped[queue_id[0]];
  assign head_half = head_valid && job_half[queue_id[0]];
  assign head_tag = head_valid ? 8'(queue_id[0]) : 8'd0;
  assign head_mode = head_valid ? job_mode(queue_id[0]) : '0;

  logic any_unmarked_value;
  always_comb begin
    any_unmarked_value = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (k < queue_count && !job_marked[queue_id[k]]) any_unmarked_value = 1'b1;
    end
  end
  assign any_unmarked = any_unmarked_value;

  always @(posedge clk) begin
    int ids[4];
    int count;
    int first;
    bit marked_one;
    count = queue_count;
    for (int k = 0; k < 4; k++) ids[k] = queue_id[k];
    first = 0;
    if (pop) begin
      if (count == 0) begin
        errors++;
        $error("pop of an empty queue");
      end
      first = 1;
    end

    // mark the oldest unmarked entry that is not popped now
    if (mark_oldest) begin
      marked_one = 1'b0;
      for (int k = first; k < count; k++) begin
        if (!marked_one && !job_marked[ids[k]]) begin
          job_marked[ids[k]] <= 1'b1;
          marked_one = 1'b1;
          if (!job_expect_abort[ids[k]]) begin
            errors++;
            $error("job %0d was marked in the queue but is not expected to abort", ids[k]);
          end
        end
      end
    end

    if (pop) begin
      for (int k = 0; k < 3; k++) ids[k] = ids[k+1];
      count--;
    end
    if (queue_count < 4 && jobs_submitted < jobs_defined && rst_n) begin
      ids[count] = jobs_submitted;
      count++;
      jobs_submitted <= jobs_submitted + 1;
    end
    for (int k = 0; k < 4; k++) queue_id[k] <= ids[k];
    queue_count <= count;
  end

  // Input: frames load in submission order into the half the scheduler offers
  int load_next = 0;
  int half_owner[2] = '{-1, -1};

  initial begin
    int j;
    bit half;
    forever begin
      @(posedge clk);
      if (rst_n && load_next < jobs_submitted) begin
        j = load_next;
        repeat (job_open_delay[j]) @(posedge clk);
        while (!(fill_free || job_marked[j])) @(posedge clk);
        if (job_marked[j]) begin
          repeat (12) @(posedge clk);
          load_done <= 1'b1;
          load_dropped <= 1'b1;
          load_half <= 1'b0;
          @(posedge clk);
          job_dropped[j] <= 1'b1;
        end else begin
          half = fill_half;
          if (half_owner[half] != -1) begin
            errors++;
            $error("job %0d opened sample half %0d, which job %0d still holds", j, half,
                   half_owner[half]);
          end
          half_owner[half] <= j;
          job_opened[j] <= 1'b1;
          repeat (100 + $urandom_range(0, 40)) @(posedge clk);
          load_done <= 1'b1;
          load_dropped <= 1'b0;
          load_half <= half;
          @(posedge clk);
          job_half[j] <= half;
        end
        job_loaded[j] <= 1'b1;
        load_done <= 1'b0;
        load_next++;
      end
    end
  end

  // Frame store and engines
  int engine_latency = 150;
  int store_busy_count = 0;
  assign disp_busy = store_busy_count > 0;

  int event_cycle[$];
  int event_engine[$];
  bit event_failed[$];

  int active_job = -1;
  int active_hi = 0;
  bit [63:0] half_dispatched;
  int half_done_count = 0;
  int last_done_cycle = 0;
  int last_dispatch_cycle = -1000;
  int settle_count = 0;

  // xs_zero holds the wrong value until XS_LAT cycles after the last done pulse
  wire zero_value = (active_job >= 0) && (active_hi >= job_zero_from[active_job]);
  assign xs_zero = (settle_count >= XS_LAT) ? zero_value : !zero_value;

  // Other processes and the xs_zero and abort_at_end wires read the model state, so the block
  // works on local copies and writes the state back with nonblocking assignments at its end.
  // Every reader then sees the same values at an edge in any process order.
  int records_written = 0;

  always @(posedge clk) begin
    logic [ENGINES-1:0] done_next;
    logic [ENGINES-1:0] failed_next;
    logic [ENGINES-1:0] busy_next;
    int done_now;
    int job;
    int hi;
    bit [63:0] dispatched;
    int done_count;
    int settle;
    job = active_job;
    hi = active_hi;
    dispatched = half_dispatched;
    done_count = half_done_count;
    settle = settle_count;

    // done pulses seen in this cycle
    done_now = 0;
    for (int e = 0; e < ENGINES; e++) if (eng_done[e]) done_now++;
    if (done_now > 0) begin
      if (!decoding) begin
        errors++;
        $error("done pulse without an active frame");
      end
      done_count = done_count + done_now;
      last_done_cycle = cycle;
      if (job < 0 || done_count > job_n[job]) begin
        errors++;
        $error("job %0d: %0d done pulses in half-iteration %0d", job, done_count, hi);
      end
    end
    if (done_now > 0 && job >= 0 && done_count == job_n[job]) settle = 1;
    else if (settle > 0 && settle < 20) settle = settle + 1;

    // frame start and retire
    if (pop) begin
      if (!head_marked) begin
        if (!head_loaded || head_dropped) begin
          errors++;
          $error("job %0d started before its frame was loaded", queue_id[0]);
        end
        if (event_cycle.size() != 0 || eng_busy != '0) begin
          errors++;
          $error("job %0d started with engines busy", queue_id[0]);
        end
        job = queue_id[0];
        hi = 0;
        job_started[queue_id[0]] <= 1'b1;
      end else if (!head_loaded) begin
        errors++;
        $error("job %0d retired before its frame was consumed", queue_id[0]);
      end
    end

    // half-iteration start
    if (xs_start) begin
      if (hi > 0 && (dispatched != (64'd1 << job_n[job]) - 1 || done_count != job_n[job])) begin
        errors++;
        $error("job %0d: half-iteration %0d closed with %0d words done", job, hi, done_count);
      end
      if (hi > 0 && settle_count < XS_LAT) begin
        errors++;
        $error("job %0d: barrier opened %0d cycles after the last done", job, settle_count);
      end
      hi = hi + 1;
      job_halves_started[job] <= hi;
      dispatched = '0;
      done_count = 0;
      settle = 0;
    end

    // group dispatch
    if (disp_valid) begin
      int interval;
      interval = (job >= 0 && job_p[job] == 5) ? 126 : 63;
      if (!decoding || job < 0) begin
        errors++;
        $error("dispatch without an active frame");
      end
      if (job_abort_cycle[job] >= 0 && cycle > job_abort_cycle[job]) begin
        errors++;
        $error("job %0d: dispatch after its abort", job);
      end
      if (cycle - last_dispatch_cycle < interval) begin
        errors++;
        $error("job %0d: groups %0d cycles apart", job, cycle - last_dispatch_cycle);
      end
      if (dispatched == '0 && hi > 1 && cycle - last_done_cycle > TURNAROUND) begin
        errors++;
        $error("job %0d: barrier turnaround of %0d cycles", job, cycle - last_done_cycle);
      end
      if (disp_first != (hi == 1) || disp_cols != (hi % 2 == 0) || act_cols != disp_cols ||
          disp_n != 6'(job_n[job]) || disp_half != job_half[job] ||
          disp_alpha != alpha_entry(job, hi - 1) || act_beta != beta_entry(job, hi - 1) ||
          act_n != 6'(job_n[job]) || act_r != 3'(job_r[job]) || act_p != 3'(job_p[job]) ||
          act_bypass_en != job[0] || act_thr != 5'(job + 3)) begin
        errors++;
        $error("job %0d: dispatch fields or active mode wrong in half-iteration %0d", job, hi);
      end
      for (int e = 0; e < ENGINES; e++) begin
        int w;
        w = disp_group * ENGINES + e;
        if (disp_mask[e] != (w < job_n[job])) begin
          errors++;
          $error("job %0d: group %0d has mask %b", job, disp_group, disp_mask);
        end
        if (disp_mask[e]) begin
          if (dispatched[w]) begin
            errors++;
            $error("job %0d: word %0d dispatched twice in half-iteration %0d", job, w, hi);
          end
          dispatched[w] = 1'b1;
          event_cycle.push_back(cycle + engine_latency + e % 2);
          event_engine.push_back(e);
          event_failed.push_back(w < half_failed(job, hi));
        end
      end
      if (dispatched == (64'd1 << job_n[job]) - 1) job_halves_complete[job] <= hi;
      last_dispatch_cycle = cycle;
      store_busy_count <= job_n[job];
    end else if (store_busy_count > 0) begin
      store_busy_count <= store_busy_count - 1;
    end

    // Record writes come in submission order, and a frame end also frees the frame's sample half.
    // The last done pulse of a drained frame comes in the cycle of its record write, so the
    // check sees this cycle's pulses.
    if (rst_n && dut.rec_write) begin
      int j;
      j = records_written;
      if (job_loaded[j] && !job_dropped[j]) half_owner[job_half[j]] <= -1;
      if (j == job) begin
        if (!job_expect_abort[j] && (dispatched != (64'd1 << job_n[j]) - 1 || done_count != job_n[j])) begin
          errors++;
          $error("job %0d: last half-iteration ended with %0d words done", j, done_count);
        end
        if (done_count != $countones(dispatched)) begin
          errors++;
          $error("job %0d: frame ended with words in flight", j);
        end
        job = -1;
      end else if (job_started[j]) begin
        errors++;
        $error("job %0d: record written while another frame is active", j);
      end
      records_written++;
    end

    // done pulses of the next cycle
    // failed means nothing without done, so it carries noise then
    done_next   = '0;
    failed_next = ENGINES'($urandom);
    busy_next   = '0;
    for (int k = event_cycle.size() - 1; k >= 0; k--) begin
      if (event_cycle[k] == cycle + 1) begin
        done_next[event_engine[k]]   = 1'b1;
        failed_next[event_engine[k]] = event_failed[k];
        busy_next[event_engine[k]]   = 1'b1;
        event_cycle.delete(k);
        event_engine.delete(k);
        event_failed.delete(k);
      end else begin
        busy_next[event_engine[k]] = 1'b1;
      end
    end
    eng_done   <= done_next;
    eng_failed <= failed_next;
    eng_busy   <= busy_next;

    active_job <= job;
    active_hi <= hi;
    half_dispatched <= dispatched;
    half_done_count <= done_count;
    settle_count <= settle;
  end

  // Output: consume the frame records in submission order, alternating halves from half 0
  bit out_half = 1'b0;
  int record_seen = 0;

  function automatic logic [REC_W-1:0] expected_record(int j);
    logic [REC_W-1:0] expected = '0;
    int hi;
    expected[`TSR_REC_TAG] = 8'(j);
    expected[`TSR_REC_N] = 6'(job_n[j]);
    expected[`TSR_REC_K] = 6'(job_n[j] - job_r[j]);
    expected[`TSR_REC_LENERR] = job_len_err[j];
    expected[`TSR_REC_ABORT] = job_expect_abort[j];
    if (job_expect_abort[j]) begin
      hi = job_halves_complete[j];
      expected[`TSR_REC_HI] = 5'(hi);
      expected[`TSR_REC_FAIL] = (hi > 0) ? 6'(half_failed(j, hi)) : 6'd0;
    end else begin
      hi = job_cap[j];
      for (int h = job_cap[j]; h >= 1; h--) begin
        if (job_early_stop[j] && half_converged(j, h)) hi = h;
      end
      expected[`TSR_REC_HI]   = 5'(hi);
      expected[`TSR_REC_CONV] = half_converged(j, hi);
      expected[`TSR_REC_FAIL] = 6'(half_failed(j, hi));
    end
    return expected;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rec_valid[!out_half] && !rec_valid[out_half] && !rec_release) begin
      errors++;
      $error("frame record written out of alternation");
    end
  end

  initial begin
    int j;
    logic [REC_W-1:0] got;
    logic [REC_W-1:0] expected;
    forever begin
      @(posedge clk);
      if (rst_n && rec_valid[out_half]) begin
        j   = record_seen;
        got = rec[out_half*REC_W+:REC_W];
        if (!job_expect_abort[j] && job_halves_started[j] != got[`TSR_REC_HI]) begin
          errors++;
          $error("job %0d: %0d half-iterations started, record says %0d", j, job_halves_started[j],
                 got[`TSR_REC_HI]);
        end
        expected = expected_record(j);
        if (job_expect_hi[j] >= 0 && expected[`TSR_REC_HI] != 5'(job_expect_hi[j])) begin
          errors++;
          $error("job %0d: aborted after %0d half-iterations, scenario expects %0d", j,
                 expected[`TSR_REC_HI], job_expect_hi[j]);
        end
        if (got !== expected) begin
          errors++;
          $error(
              "job %0d: record tag %0d n %0d k %0d lenerr %0d abort %0d hi %0d conv %0d fail %0d, expected abort %0d hi %0d conv %0d fail %0d",
              j, got[`TSR_REC_TAG], got[`TSR_REC_N], got[`TSR_REC_K], got[`TSR_REC_LENERR],
              got[`TSR_REC_ABORT], got[`TSR_REC_HI], got[`TSR_REC_CONV], got[`TSR_REC_FAIL],
              expected[`TSR_REC_ABORT], expected[`TSR_REC_HI], expected[`TSR_REC_CONV],
              expected[`TSR_REC_FAIL]);
        end else begin
          $display("%0d: job %0d record abort %0d hi %0d conv %0d fail %0d", cycle, j,
                   got[`TSR_REC_ABORT], got[`TSR_REC_HI], got[`TSR_REC_CONV], got[`TSR_REC_FAIL]);
        end
        repeat ((job_release_delay[j] >= 0) ? job_release_delay[j] : $urandom_range(
            0, 30
        ))
        @(posedge clk);
        if (rec[out_half*REC_W+:REC_W] !== got) begin
          errors++;
          $error("job %0d: record changed while valid", j);
        end
        rec_release <= 1'b1;
        rec_release_half <= out_half;
        @(posedge clk);
        rec_release <= 1'b0;
        out_half <= !out_half;
        record_seen++;
        jobs_recorded <= jobs_recorded + 1;
      end
    end
  end

  // Abort requests: a pulse from the scenario, or one that meets a decode start or a decode end
  logic abort_pulse = 1'b0;
  int   abort_pulse_job = -1;
  int   abort_at_start_job = -1;
  int   abort_at_end_job = -1;
  wire  abort_at_start = head_valid && pop && !head_marked && queue_id[0] == abort_at_start_job;
  wire  abort_at_end = dut.frame_end && active_job >= 0 && active_job == abort_at_end_job;
  assign abort_req = abort_pulse || abort_at_start || abort_at_end;

  always @(posedge clk) begin
    if (abort_at_start) begin
      job_abort_cycle[queue_id[0]] <= cycle;
      abort_at_start_job <= -1;
    end
    if (abort_pulse && abort_pulse_job >= 0) job_abort_cycle[abort_pulse_job] <= cycle;
    if (abort_at_end) abort_at_end_job <= -1;
  end

  task automatic abort_now(int active_target);
    abort_pulse <= 1'b1;
    abort_pulse_job <= active_target;
    @(posedge clk);
    abort_pulse <= 1'b0;
  endtask

  task automatic wait_records(string name);
    int limit = cycle + WATCHDOG;
    while (jobs_recorded < jobs_defined && cycle < limit) @(posedge clk);
    if (jobs_recorded < jobs_defined) begin
      errors++;
      $error("TEST FAILED tb_sched, %s: %0d of %0d records after the watchdog", name,
             jobs_recorded, jobs_defined);
      $finish;
    end
    repeat (20) @(posedge clk);
    if (decoding || rec_valid != 2'b00 || queue_count != 0) begin
      errors++;
      $error("%s: not idle after the last record", name);
    end
    $display("%0d: %s done", cycle, name);

    // The next scenario defines its jobs away from the edge at which the queue samples them
    @(negedge clk);
  endtask

  task automatic wait_half(int j, int h, int groups);
    while (!(active_job == j && active_hi == h && $countones(
        half_dispatched
    ) >= groups * ENGINES))
      @(posedge clk);
  endtask

  initial begin
    int first;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Early stop at the first converged barrier
    define_job(63, 7, 4, 8, 1'b1, 3);
    define_job(63, 5, 4, 8, 1'b1, 1, 4, 2);
    define_job(48, 3, 4, 8, 1'b1, 1);
    wait_records("early stop");

    // Cap with early stop off, converged or not
    define_job(63, 7, 4, 4, 1'b0, 2);
    define_job(40, 5, 3, 3, 1'b0, NEVER, NEVER, 5);
    define_job(32, 3, 4, 1, 1'b0, 1);
    define_job(35, 7, 4, 16, 1'b1, NEVER, 6, 1);
    wait_records("cap");

    // p = 5 and partial last groups
    define_job(33, 5, 5, 2, 1'b0, 1);
    define_job(37, 3, 3, 3, 1'b1, 3);
    define_job(62, 7, 5, 2, 1'b1, 2, 2, 3);
    wait_records("p and n classes");

    // Two aborts a few cycles apart: the decoding job, then the loaded job behind it
    first = jobs_defined;
    define_job(63, 7, 4, 6, 1'b0, NEVER, 0, 0, 0, 1'b1, 1);
    define_job(50, 5, 4, 6, 1'b0, NEVER, 0, 0, 0, 1'b1, 0);
    define_job(45, 5, 4, 3, 1'b1, 2);
    wait_half(first, 2, 6);
    abort_now(first);
    repeat (3) @(posedge clk);
    abort_now(-1);
    wait_records("two aborts");

    // Aborts in the barrier's settling cycles and of a job not yet loaded
    first = jobs_defined;
    define_job(32, 3, 4, 4, 1'b0, NEVER, 0, 0, 0, 1'b1, 1);
    define_job(40, 5, 4, 4, 1'b0, NEVER, 0, 0, 3000, 1'b1, 0);
    define_job(36, 5, 4, 2, 1'b0, 1);
    while (!(active_job == first && active_hi == 1 && half_done_count == job_n[first]))
    @(posedge clk);
    abort_now(first);
    abort_now(-1);
    wait_records("abort at the barrier, abort before loading");
    if (!job_dropped[first+1] || job_opened[first+1]) begin
      errors++;
      $error("job %0d was marked before its frame opened but was not dropped", first + 1);
    end

    // Abort of a job whose frame is loading: loaded normally, then retired
    first = jobs_defined;
    define_job(63, 7, 4, 3, 1'b0, NEVER, 0, 0, 0, 1'b1, 0);
    define_job(52, 5, 4, 2, 1'b0, 1, 0, 0, 0, 1'b1, 0);
    define_job(34, 3, 3, 2, 1'b0, 2);
    wait (job_opened[first+1]);
    abort_now(first);
    abort_now(-1);
    wait_records("abort while loading");
    if (job_dropped[first+1]) begin
      errors++;
      $error("job %0d was marked after its frame opened but was dropped", first + 1);
    end

    // Abort in the cycle of decode start
    first = jobs_defined;
    abort_at_start_job = first;
    define_job(60, 5, 4, 4, 1'b1, 2, 0, 0, 0, 1'b1, 0);
    define_job(60, 5, 4, 4, 1'b1, 2);
    wait_records("abort at decode start");
    if (job_started[first] != 1'b1) begin
      errors++;
      $error("abort at decode start was not exercised");
    end

    // Abort in the cycle of decode end: the frame finishes, the next job is marked
    first = jobs_defined;
    abort_at_end_job = first;
    define_job(41, 3, 4, 2, 1'b1, 2);
    define_job(44, 5, 4, 3, 1'b1, 1, 0, 0, 0, 1'b1, 0);
    define_job(39, 7, 4, 2, 1'b0, 1);
    wait_records("abort at decode end");
    if (abort_at_end_job != -1) begin
      errors++;
      $error("abort at decode end was not exercised");
    end

    // Abort with nothing to mark
    repeat (10) @(posedge clk);
    abort_pulse <= 1'b1;
    abort_pulse_job <= -1;
    @(negedge clk);
    if (mark_oldest || decoding) begin
      errors++;
      $error("an abort without a target had an effect");
    end
    @(posedge clk);
    abort_pulse <= 1'b0;
    @(negedge clk);
    define_job(63, 3, 4, 2, 1'b1, 1);
    wait_records("abort without target");

    // Output held back: both decision halves fill and the next frame waits
    define_job(32, 3, 4, 1, 1'b1, 1, 0, 0, 0, 1'b0, -1, 3000);
    define_job(33, 3, 4, 1, 1'b1, 1, 0, 0, 0, 1'b0, -1, 3000);
    define_job(34, 3, 4, 1, 1'b1, 1, 0, 0, 0, 1'b0, -1, 0);
    define_job(35, 3, 4, 2, 1'b1, 1);
    define_job(36, 3, 4, 2, 1'b1, 1);
    wait_records("output backpressure");

    if (jobs_recorded != jobs_defined || jobs_defined != 30) begin
      errors++;
      $error("%0d records of %0d jobs, expected 30", jobs_recorded, jobs_defined);
    end
    if (errors == 0) $display("TEST PASSED tb_sched: %0d jobs", jobs_recorded);
    else $error("TEST FAILED tb_sched: %0d errors", errors);
    $finish;
  end

endmodule
