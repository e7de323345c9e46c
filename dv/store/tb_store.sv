// Unit testbench of the input, frame store and output path
`include "tsr_defs.vh"

module tb_store;

  parameter ENGINES = 4;

  localparam E = ENGINES;
  localparam REC_W = `TSR_REC_W;
  localparam MAX_GROUPS = 16;

  // Clock, reset and ports

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  reg [63:0] s_tdata = '0;
  reg s_tvalid = 1'b0;
  wire s_tready;
  reg s_tlast = 1'b0;
  reg s_tuser = 1'b0;

  reg job_valid = 1'b0;
  reg [5:0] job_n = 6'd32;
  reg job_marked = 1'b0;
  wire load_done;
  wire load_len_err;
  wire load_dropped;
  wire load_half;
  reg fill_free = 1'b1;
  reg fill_half = 1'b0;
  wire [1:0] smp_wr_en;
  wire smp_wr_half;
  wire [3:0] smp_wr_bank;
  wire [19:0] smp_wr_addr;
  wire [59:0] smp_wr_data;
  wire len_err_event;

  reg disp_valid = 1'b0;
  reg [3:0] disp_group = '0;
  reg [E-1:0] disp_mask = '0;
  reg disp_cols = 1'b0;
  reg disp_first = 1'b0;
  reg disp_half = 1'b0;
  reg [5:0] disp_n = 6'd32;
  reg [3:0] disp_alpha = '0;
  wire disp_busy;
  wire [E-1:0] eng_valid;
  wire eng_first;
  wire eng_last;
  wire [E*6-1:0] eng_word;
  wire [E*36-1:0] eng_rin;
  reg [E-1:0] eng_wr_valid = '0;
  reg [E*6-1:0] eng_wr_word = '0;
  reg [E*6-1:0] eng_wr_sym = '0;
  reg [E*36-1:0] eng_wr_ext = '0;
  reg [E*6-1:0] eng_wr_dec = '0;
  reg wr_cols = 1'b0;
  reg wr_dec_half = 1'b0;

  wire out_rd_en;
  wire out_rd_half;
  wire [5:0] out_rd_row;
  wire [3:0] out_rd_colgrp;
  wire out_rd_valid;
  wire [23:0] out_rd_data;

  reg [1:0] rec_valid = 2'b00;
  reg [2*REC_W-1:0] rec = '0;
  wire rec_release;
  wire rec_release_half;
  wire stat_push;
  wire [31:0] stat_data;
  reg stat_full = 1'b0;
  wire [63:0] m_tdata;
  wire m_tvalid;
  reg m_tready = 1'b1;
  wire m_tlast;
  wire m_tuser;

  tsr_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_tdata),
      .s_axis_tvalid(s_tvalid),
      .s_axis_tready(s_tready),
      .s_axis_tlast(s_tlast),
      .s_axis_tuser(s_tuser),
      .job_valid(job_valid),
      .job_n(job_n),
      .job_marked(job_marked),
      .load_done(load_done),
      .load_len_err(load_len_err),
      .load_dropped(load_dropped),
      .load_half(load_half),
      .fill_free(fill_free),
      .fill_half(fill_half),
      .smp_wr_en(smp_wr_en),
      .smp_wr_half(smp_wr_half),
      .smp_wr_bank(smp_wr_bank),
      .smp_wr_addr(smp_wr_addr),
      .smp_wr_data(smp_wr_data),
      .len_err_event(len_err_event)
  );

  tsr_frame_store #(
      .ENGINES(E)
  ) u_frame_store (
      .clk(clk),
      .rst_n(rst_n),
      .smp_wr_en(smp_wr_en),
      .smp_wr_half(smp_wr_half),
      .smp_wr_bank(smp_wr_bank),
      .smp_wr_addr(smp_wr_addr),
      .smp_wr_data(smp_wr_data),
      .disp_valid(disp_valid),
      .disp_group(disp_group),
      .disp_mask(disp_mask),
      .disp_cols(disp_cols),
      .disp_first(disp_first),
      .disp_half(disp_half),
      .disp_n(disp_n),
      .disp_alpha(disp_alpha),
      .disp_busy(disp_busy),
      .eng_valid(eng_valid),
      .eng_first(eng_first),
      .eng_last(eng_last),
      .eng_word(eng_word),
      .eng_rin(eng_rin),
      .eng_wr_valid(eng_wr_valid),
      .eng_wr_word(eng_wr_word),
      .eng_wr_sym(eng_wr_sym),
      .eng_wr_ext(eng_wr_ext),
      .eng_wr_dec(eng_wr_dec),
      .wr_cols(wr_cols),
      .wr_dec_half(wr_dec_half),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .out_rd_row(out_rd_row),
      .out_rd_colgrp(out_rd_colgrp),
      .out_rd_valid(out_rd_valid),
      .out_rd_data(out_rd_data)
  );

  tsr_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .rec_valid(rec_valid),
      .rec(rec),
      .rec_release(rec_release),
      .rec_release_half(rec_release_half),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .out_rd_row(out_rd_row),
      .out_rd_colgrp(out_rd_colgrp),
      .out_rd_valid(out_rd_valid),
      .out_rd_data(out_rd_data),
      .stat_push(stat_push),
      .stat_data(stat_data),
      .stat_full(stat_full),
      .m_axis_tdata(m_tdata),
      .m_axis_tvalid(m_tvalid),
      .m_axis_tready(m_tready),
      .m_axis_tlast(m_tlast),
      .m_axis_tuser(m_tuser)
  );

  // Models of the buffers

  reg [29:0] smp_model[0:1][0:63][0:63];
  reg [35:0] ext_model[0:63][0:63];
  reg [5:0] dec_model[0:1][0:63][0:63];

  int errors = 0;
  int checks = 0;

  task automatic fail(input string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  function automatic logic [5:0] soft_input(input logic [4:0] r, input logic [5:0] w,
                                            input logic [3:0] a);
    int product;
    int rounded;
    int sum;
    product = int'(a) * $signed(w);
    // floor division by 16
    rounded = (product + 8) >= 0 ? (product + 8) / 16 : -((-(product + 8) + 15) / 16);
    sum = $signed(r) + rounded;
    if (sum > 31) sum = 31;
    if (sum < -31) sum = -31;
    return sum[5:0];
  endfunction

  function automatic logic [35:0] random_ext();
    logic [35:0] value;
    for (int b = 0; b < 6; b++) begin
      int w;
      w = $urandom_range(62) - 31;
      value[b*6+:6] = w[5:0];
    end
    return value;
  endfunction

  // Job queue and scheduler stand-in at the load side

  typedef struct {
    int n;
    bit marked;
    bit len_err;
  } job_t;

  job_t jobs[$];
  int loads = 0;
  int len_err_events = 0;

  task automatic update_job();
    job_valid <= (jobs.size() != 0);
    if (jobs.size() != 0) begin
      job_n <= jobs[0].n[5:0];
      job_marked <= jobs[0].marked;
    end
  endtask

  task automatic push_job(input int n, input bit marked, input bit len_err);
    job_t job;
    job.n = n;
    job.marked = marked;
    job.len_err = len_err;
    jobs.push_back(job);
    update_job();
  endtask

  always @(posedge clk) begin
    if (rst_n && len_err_event) len_err_events++;
    if (rst_n && load_done) begin
      loads++;
      if (jobs.size() == 0) begin
        fail("load_done with no job");
      end else begin
        if (load_dropped !== jobs[0].marked) fail("load_dropped differs from the job mark");
        if (load_len_err !== jobs[0].len_err) fail("load_len_err wrong");
        if (len_err_event !== jobs[0].len_err) fail("len_err_event wrong");
        if (!load_dropped && load_half !== fill_half) fail("load_half wrong");
        if (!load_dropped) fill_half <= !fill_half;
        void'(jobs.pop_front());
      end
      update_job();
    end
  end

  // Writes during a dropped frame or outside a frame are errors
  bit writes_allowed = 1'b0;

  always @(posedge clk) begin
    if (rst_n && (|smp_wr_en) && !writes_allowed) fail("sample write outside a loading frame");
  end

  // Input stream driver

  int idle_limit_pct = 0;

  task automatic send_beat(input logic [63:0] data, input bit user, input bit last);
    while ($urandom_range(
        99
    ) < idle_limit_pct) begin
      @(negedge clk);
      s_tvalid = 1'b0;
    end
    @(negedge clk);
    s_tvalid = 1'b1;
    s_tdata  = data;
    s_tuser  = user;
    s_tlast  = last;
    @(posedge clk);
    while (!s_tready) @(posedge clk);
  endtask

  task automatic end_stream();
    @(negedge clk);
    s_tvalid = 1'b0;
    s_tuser  = 1'b0;
    s_tlast  = 1'b0;
  endtask

  // Sends a frame of n x n random symbols with delta beats more or fewer than it needs.
  // The model gets the symbols written into half (zeros past an early tlast).
  task automatic send_frame(input int n, input int delta, input bit marked, input int half,
                            input bit keep_valid = 1'b0, input bit with_last = 1'b1);
    logic [29:0] sym[0:63][0:63];
    int beats;
    int total;
    beats = (n * n + 1) / 2;
    total = beats + delta;
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        sym[i][j] = {$urandom, $urandom};
      end
    end
    writes_allowed = !marked;
    for (int t = 0; t < total; t++) begin
      logic [63:0] data;
      data = {$urandom, $urandom};
      for (int u = 0; u < 2; u++) begin
        int q;
        q = 2 * t + u;
        if (q < n * n) data[u*30+:30] = sym[q/n][q%n];
      end
      send_beat(data, t == 0, with_last && t == total - 1);
    end
    if (!keep_valid) end_stream();
    if (!marked) begin
      for (int q = 0; q < n * n; q++) begin
        smp_model[half][q/n][q%n] = (q < 2 * total) ? sym[q/n][q%n] : 30'd0;
      end
    end
  endtask

  task automatic wait_loads(input int count);
    int guard;
    guard = 0;
    while (loads < count && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (loads < count) fail("frame never finished loading");
    @(negedge clk);
    writes_allowed = 1'b0;
  endtask

  // Group streams and engine write-back

  int cur_n;
  int cur_group;
  bit cur_cols;
  bit cur_first;
  int cur_half;
  logic [3:0] cur_alpha;
  int stream_sym = 0;
  int stream_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && (|eng_valid)) begin
      int s;
      s = eng_first ? 0 : stream_sym + 1;
      stream_sym <= s;
      stream_cycles++;
      if (eng_last !== (s == cur_n - 1)) fail("eng_last misplaced");
      for (int e = 0; e < E; e++) begin
        int w;
        int i;
        int j;
        w = cur_group * E + e;
        if (eng_valid[e] !== (w < cur_n)) fail("eng_valid does not follow the mask");
        if (eng_valid[e]) begin
          if (eng_word[e*6+:6] !== w[5:0]) fail("eng_word wrong");
          i = cur_cols ? s : w;
          j = cur_cols ? w : s;
          for (int b = 0; b < 6; b++) begin
            logic [5:0] expected;
            logic [5:0] wv;
            wv = cur_first ? 6'd0 : ext_model[i][j][b*6+:6];
            expected = soft_input(smp_model[cur_half][i][j][b*5+:5], wv, cur_alpha);
            checks++;
            if (eng_rin[e*36+b*6+:6] !== expected) begin
              fail($sformatf(
                   "R_in of (%0d,%0d) bit %0d: got %0d expected %0d",
                   i,
                   j,
                   b,
                   $signed(
                       eng_rin[e*36+b*6+:6]
                   ),
                   $signed(
                       expected
                   )
                   ));
            end
          end
        end
      end
    end
  end

  task automatic write_back(input int n, input int group, input bit cols, input int dec_half);
    logic [E-1:0] mask;
    for (int e = 0; e < E; e++) mask[e] = (group * E + e < n);
    for (int s = 0; s < n; s++) begin
      @(negedge clk);
      eng_wr_valid = mask;
      wr_cols = cols;
      wr_dec_half = dec_half[0];
      for (int e = 0; e < E; e++) begin
        int w;
        int i;
        int j;
        w = group * E + e;
        i = cols ? s : w;
        j = cols ? w : s;
        eng_wr_word[e*6+:6] = w[5:0];
        eng_wr_sym[e*6+:6] = s[5:0];
        eng_wr_ext[e*36+:36] = random_ext();
        eng_wr_dec[e*6+:6] = $urandom;
        if (mask[e]) begin
          ext_model[i][j] = eng_wr_ext[e*36+:36];
          dec_model[dec_half][i][j] = eng_wr_dec[e*6+:6];
        end
      end
    end
    @(negedge clk);
    eng_wr_valid = '0;
  endtask

  // One half-iteration. Write-back of a group runs during the next group's stream, as the
  // engines do. With fewer than four engines the group field reaches only the first
  // 16 groups, so only those are streamed, while every word is written back.
  task automatic run_pass(input int n, input int half, input bit cols, input bit first,
                          input logic [3:0] alpha, input bit write, input int dec_half);
    int groups;
    int streamed;
    groups = (n + E - 1) / E;
    streamed = (groups > MAX_GROUPS) ? MAX_GROUPS : groups;
    cur_n = n;
    cur_cols = cols;
    cur_first = first;
    cur_half = half;
    cur_alpha = alpha;
    for (int g = 0; g <= groups; g++) begin
      fork
        begin
          if (g < streamed) begin
            int start_cycles;
            @(negedge clk);
            cur_group = g;
            start_cycles = stream_cycles;
            disp_valid = 1'b1;
            disp_group = g[3:0];
            for (int e = 0; e < E; e++) disp_mask[e] = (g * E + e < n);
            disp_cols = cols;
            disp_first = first;
            disp_half = half[0];
            disp_n = n[5:0];
            disp_alpha = alpha;
            @(negedge clk);
            disp_valid = 1'b0;
            disp_group = 'x;
            disp_mask  = 'x;
            disp_alpha = 'x;
            while (disp_busy) @(negedge clk);
            repeat (4) @(negedge clk);
            if (stream_cycles - start_cycles != n) fail("group stream length wrong");
          end
        end
        begin
          if (write && g > 0) write_back(n, g - 1, cols, dec_half);
        end
      join
    end
  endtask

  // Output stream checks

  typedef struct {
    logic [63:0] data;
    bit last;
  } beat_t;

  beat_t exp_beats[$];
  logic [31:0] exp_status[$];
  int releases = 0;
  int stat_hold = 0;
  int stat_hold_max = 12;
  bit stat_hold_fixed = 1'b0;
  int ready_pct = 100;
  bit status_beat_before = 1'b0;
  bit aborted_record = 1'b0;

  always @(posedge clk) begin
    if (rst_n && m_tvalid && m_tready) begin
      if (exp_beats.size() == 0) begin
        fail("unexpected output beat");
      end else begin
        beat_t beat;
        beat = exp_beats.pop_front();
        if (m_tdata !== beat.data) begin
          fail($sformatf("output beat %h expected %h", m_tdata, beat.data));
        end
        if (m_tlast !== beat.last || m_tuser !== beat.last) fail("output tlast or tuser wrong");
      end
    end
    // A status word is pushed in the cycle after its beat, or alone for an aborted record
    if (rst_n && (status_beat_before ? !stat_push : stat_push && !aborted_record))
      fail("status push not in the cycle after the status beat");
    status_beat_before <= rst_n && m_tvalid && m_tready && m_tlast;
    if (rst_n && stat_push) begin
      if (exp_status.size() == 0) begin
        fail("unexpected status push");
      end else if (stat_data !== exp_status.pop_front()) begin
        fail("status word wrong");
      end
    end
    if (rst_n && rec_release) begin
      releases++;
      rec_valid[rec_release_half] <= 1'b0;
    end
  end

  // Status FIFO stand-in: full for a while after each push
  always @(posedge clk) begin
    if (stat_push) begin
      stat_hold <= stat_hold_fixed ? stat_hold_max : $urandom_range(stat_hold_max);
      stat_full <= 1'b1;
    end else if (stat_hold > 0) begin
      stat_hold <= stat_hold - 1;
    end else begin
      stat_full <= 1'b0;
    end
  end

  always @(negedge clk) m_tready = ($urandom_range(99) < ready_pct);

  function automatic logic [REC_W-1:0] make_record(input int n, input int k, input int tag,
                                                   input bit aborted);
    logic [REC_W-1:0] value;
    value = {$urandom, $urandom};
    value[`TSR_REC_TAG] = tag[7:0];
    value[`TSR_REC_N] = n[5:0];
    value[`TSR_REC_K] = k[5:0];
    value[`TSR_REC_ABORT] = aborted;
    return value;
  endfunction

  function automatic logic [31:0] status_of(input logic [REC_W-1:0] value);
    logic [31:0] status;
    status = '0;
    status[`TSR_STAT_TAG] = value[`TSR_REC_TAG];
    status[`TSR_STAT_HI] = value[`TSR_REC_HI];
    status[`TSR_STAT_CONV] = value[`TSR_REC_CONV];
    status[`TSR_STAT_ABORT] = value[`TSR_REC_ABORT];
    status[`TSR_STAT_LENERR] = value[`TSR_REC_LENERR];
    status[`TSR_STAT_FAIL] = value[`TSR_REC_FAIL];
    status[`TSR_STAT_VALID] = 1'b1;
    return status;
  endfunction

  int out_frames = 0;

  // Sends decision half `half` out as a frame with the given k and checks every beat
  task automatic run_output(input int half, input int n, input int k, input bit aborted,
                            output int cycles);
    logic [REC_W-1:0] value;
    int bits;
    int beats;
    int start;
    int guard;
    value = make_record(n, k, $urandom_range(255), aborted);
    if (!aborted) begin
      bits  = 6 * k * k;
      beats = (bits + 63) / 64;
      for (int t = 0; t < beats; t++) begin
        beat_t beat;
        beat.data = '0;
        beat.last = 1'b0;
        for (int x = 0; x < 64; x++) begin
          int p;
          p = 64 * t + x;
          if (p < bits) beat.data[x] = dec_model[half][(p/6)/k][(p/6)%k][p%6];
        end
        exp_beats.push_back(beat);
      end
      begin
        beat_t beat;
        beat.data = '0;
        beat.data[31:0] = status_of(value);
        beat.data[37:32] = n[5:0];
        beat.data[45:40] = k[5:0];
        beat.last = 1'b1;
        exp_beats.push_back(beat);
      end
    end
    exp_status.push_back(status_of(value));
    start = releases;
    @(negedge clk);
    aborted_record = aborted;
    rec[half*REC_W+:REC_W] = value;
    rec_valid[half] = 1'b1;
    cycles = 0;
    guard = 0;
    while (releases == start && guard < 100000) begin
      @(negedge clk);
      cycles++;
      guard++;
    end
    if (releases == start) fail("output record never released");
    if (exp_beats.size() != 0) fail("output beats missing");
    out_frames++;
  endtask

  // Tests

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Load, three half-iterations and output for one frame geometry
  task automatic frame_round(input int n, input int half, input int dec_half, input int r,
                             input bit queued);
    int cycles;
    int expected_loads;
    expected_loads = loads + 1;
    if (!queued) push_job(n, 1'b0, 1'b0);
    send_frame(n, 0, 1'b0, half);
    wait_loads(expected_loads);
    run_pass(n, half, 1'b0, 1'b1, 4'($urandom), 1'b1, dec_half);
    run_pass(n, half, 1'b1, 1'b0, 4'($urandom), 1'b1, dec_half);
    run_pass(n, half, 1'b0, 1'b0, 4'($urandom), 1'b0, dec_half);
    run_pass(n, half, 1'b1, 1'b0, 4'd15, 1'b0, dec_half);
    run_output(dec_half, n, n - r, 1'b0, cycles);
    $display("frame n=%0d k=%0d: output took %0d cycles", n, n - r, cycles);
  endtask

  int sizes[] = '{32, 33, 34, 35, 63, 47, 58, 38};
  int tready_low_between = 0;

  initial begin
    int cycles;
    int half;
    int dec_half;
    int expected_loads;
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    reset_dut();

    // No job: a beat waits, then is taken and dropped once a job arrives without tuser
    fork
      begin
        send_beat({$urandom, $urandom}, 1'b0, 1'b0);
        repeat (2) send_beat({$urandom, $urandom}, 1'b0, 1'b0);
        end_stream();
      end
      begin
        repeat (20) begin
          @(posedge clk);
          if (s_tready) fail("tready high with no job");
        end
        @(negedge clk);
        push_job(sizes[0], 1'b0, 1'b0);
      end
    join

    // Geometries over every n mod 4, both halves in turn
    half = 0;
    dec_half = 0;
    idle_limit_pct = 20;
    ready_pct = 60;
    foreach (sizes[x]) begin
      frame_round(sizes[x], half, dec_half, (x % 3) * 2 + 3, x == 0);
      half = 1 - half;
      dec_half = 1 - dec_half;
    end

    // Early tlast: the rest of the frame reads as zero
    idle_limit_pct = 10;
    expected_loads = loads + 1;
    push_job(35, 1'b0, 1'b1);
    send_frame(35, -100, 1'b0, half);
    wait_loads(expected_loads);
    run_pass(35, half, 1'b0, 1'b1, 4'd0, 1'b0, 0);
    half = 1 - half;

    // Late tlast: the extra beats are dropped
    expected_loads = loads + 1;
    push_job(34, 1'b0, 1'b1);
    send_frame(34, 9, 1'b0, half);
    wait_loads(expected_loads);
    run_pass(34, half, 1'b1, 1'b1, 4'd0, 1'b0, 0);
    half = 1 - half;

    // Marked job: consumed without a write, the half keeps its frame
    expected_loads = loads + 1;
    push_job(33, 1'b1, 1'b0);
    send_frame(33, 0, 1'b1, half);
    wait_loads(expected_loads);
    run_pass(34, 1 - half, 1'b0, 1'b1, 4'd0, 1'b0, 0);

    // Marked job with an early tlast: dropped, flagged
    expected_loads = loads + 1;
    push_job(40, 1'b1, 1'b1);
    send_frame(40, -300, 1'b1, half);
    wait_loads(expected_loads);

    // Marked while loading: the frame loads normally
    expected_loads = loads + 1;
    push_job(33, 1'b0, 1'b0);
    fork
      send_frame(33, 0, 1'b0, half);
      begin
        repeat (40) @(posedge clk);
        jobs[0].marked = 1'b0;
        job_marked <= 1'b1;
      end
    join
    wait_loads(expected_loads);
    run_pass(33, half, 1'b1, 1'b1, 4'd0, 1'b0, 0);
    half = 1 - half;

    // No free half: tready stays low until one is freed
    @(negedge clk);
    fill_free = 1'b0;
    expected_loads = loads + 1;
    push_job(32, 1'b0, 1'b0);
    fork
      send_frame(32, 0, 1'b0, half);
      begin
        repeat (50) begin
          @(posedge clk);
          if (s_tready) fail("tready high with no free half");
        end
        @(negedge clk);
        fill_free = 1'b1;
      end
    join
    wait_loads(expected_loads);
    run_pass(32, half, 1'b0, 1'b1, 4'd0, 1'b0, 0);
    half = 1 - half;

    // A frame that lost its tlast ends at the next frame's tuser beat, zero-filled
    idle_limit_pct = 5;
    expected_loads = loads + 2;
    push_job(35, 1'b0, 1'b1);
    push_job(32, 1'b0, 1'b0);
    send_frame(35, -100, 1'b0, half, 1'b0, 1'b0);
    send_frame(32, 0, 1'b0, 1 - half);
    wait_loads(expected_loads);
    run_pass(35, half, 1'b0, 1'b1, 4'd0, 1'b0, 0);
    run_pass(32, 1 - half, 1'b1, 1'b1, 4'd0, 1'b0, 0);

    // The same after a full frame and two late beats, waiting for its tlast
    expected_loads = loads + 2;
    push_job(33, 1'b0, 1'b1);
    push_job(34, 1'b0, 1'b0);
    send_frame(33, 2, 1'b0, half, 1'b0, 1'b0);
    send_frame(34, 0, 1'b0, 1 - half);
    wait_loads(expected_loads);
    run_pass(33, half, 1'b1, 1'b1, 4'd0, 1'b0, 0);
    run_pass(34, 1 - half, 1'b0, 1'b1, 4'd0, 1'b0, 0);

    // A dropped frame closed by a tuser beat needs no fill
    expected_loads = loads + 2;
    push_job(40, 1'b1, 1'b1);
    push_job(32, 1'b0, 1'b0);
    send_frame(40, -300, 1'b1, half, 1'b0, 1'b0);
    send_frame(32, 0, 1'b0, half);
    wait_loads(expected_loads);
    run_pass(32, half, 1'b1, 1'b1, 4'd0, 1'b0, 0);
    half = 1 - half;

    // With no job waiting, the tuser beat is held and tready stays low until one comes
    expected_loads = loads + 1;
    push_job(36, 1'b0, 1'b1);
    fork
      begin
        send_frame(36, -50, 1'b0, half, 1'b0, 1'b0);
        send_frame(33, 0, 1'b0, 1 - half);
      end
      begin
        wait_loads(expected_loads);
        repeat (60) begin
          @(posedge clk);
          if (s_tready) fail("tready high while the held beat has no job");
        end
        if (!u_input.held_reg) fail("no beat held after a tuser beat closed the frame");
        @(negedge clk);
        writes_allowed = 1'b1;
        push_job(33, 1'b0, 1'b0);
        expected_loads = loads + 1;
        wait_loads(expected_loads);
      end
    join
    run_pass(36, half, 1'b0, 1'b1, 4'd0, 1'b0, 0);
    run_pass(33, 1 - half, 1'b1, 1'b1, 4'd0, 1'b0, 0);

    // A beat with tuser and tlast inside a frame closes it and is a frame of one beat
    expected_loads = loads + 2;
    push_job(32, 1'b0, 1'b1);
    push_job(33, 1'b0, 1'b1);
    send_frame(32, 10 - 512, 1'b0, half, 1'b0, 1'b0);
    send_frame(33, 1 - 545, 1'b0, 1 - half);
    wait_loads(expected_loads);
    run_pass(32, half, 1'b1, 1'b1, 4'd0, 1'b0, 0);
    run_pass(33, 1 - half, 1'b0, 1'b1, 4'd0, 1'b0, 0);

    // Back to back frames with tvalid held: at most one idle cycle between them
    idle_limit_pct = 0;
    expected_loads = loads + 2;
    push_job(32, 1'b0, 1'b0);
    push_job(33, 1'b0, 1'b0);
    fork
      begin
        send_frame(32, 0, 1'b0, half, 1'b1);
        writes_allowed = 1'b1;
        send_frame(33, 0, 1'b0, 1 - half);
      end
      begin
        bit seen_last;
        bit counting;
        seen_last = 1'b0;
        counting  = 1'b1;
        while (counting) begin
          @(posedge clk);
          if (seen_last && s_tvalid && s_tready) counting = 1'b0;
          else if (seen_last) tready_low_between++;
          if (s_tvalid && s_tready && s_tlast) seen_last = 1'b1;
        end
      end
    join
    wait_loads(expected_loads);
    $display("idle cycles between back-to-back frames: %0d", tready_low_between);
    if (tready_low_between > 1)
      fail($sformatf("%0d idle cycles between frames", tready_low_between));
    run_pass(32, half, 1'b0, 1'b1, 4'd0, 1'b0, 0);
    run_pass(33, 1 - half, 1'b1, 1'b1, 4'd0, 1'b0, 0);

    // A full status queue holds an aborted record's push and a status beat
    stat_hold_fixed = 1'b1;
    stat_hold_max   = 2500;
    run_output(dec_half, 63, 56, 1'b1, cycles);
    dec_half = 1 - dec_half;
    run_output(dec_half, 33, 30, 1'b0, cycles);
    if (cycles < 2000) fail("status beat did not wait for the status queue");
    dec_half = 1 - dec_half;
    run_output(dec_half, 63, 56, 1'b1, cycles);
    if (cycles < 2000) fail("aborted record did not wait for the status queue");
    stat_hold_fixed = 1'b0;
    stat_hold_max = 12;
    dec_half = 1 - dec_half;

    // Aborted record: status only, then a normal one on the other half
    run_output(dec_half, 63, 56, 1'b1, cycles);
    dec_half = 1 - dec_half;
    ready_pct = 100;
    idle_limit_pct = 5;
    expected_loads = loads + 1;
    push_job(63, 1'b0, 1'b0);
    send_frame(63, 0, 1'b0, half);
    wait_loads(expected_loads);
    run_pass(63, half, 1'b0, 1'b1, 4'd0, 1'b1, dec_half);
    run_output(dec_half, 63, 56, 1'b0, cycles);
    $display("k=56 with the stream always ready: %0d cycles", cycles);
    if (cycles > 800) fail("output slower than one read a cycle");

    repeat (10) @(negedge clk);
    $display("%0d R_in checks, %0d frames loaded, %0d length errors, %0d output frames", checks,
             loads, len_err_events, out_frames);
    if (len_err_events != 9) fail("length error events miscounted");
    if (errors == 0) begin
      $display("tb_store: 1 passed, 0 failed");
    end else begin
      $display("tb_store: 0 passed, 1 failed (%0d errors)", errors);
      $fatal(1, "tb_store failed");
    end
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "tb_store timed out");
  end

endmodule
