// Algebraic lane testbench: engine load and sweep timing, results against galois vectors
`include "tsr_defs.vh"

module tb_alg_lane;

  localparam MAX_VECTORS = 16384;
  localparam NMAX = `TSR_NMAX;
  localparam PMAX = `TSR_PMAX;
  localparam SYM_W = `TSR_SYM_W;
  localparam LOC_LAT = `TSR_LOC_LAT;
  localparam LANE_LAT = `TSR_LANE_LAT;
  localparam RESULT_LAT = LOC_LAT + NMAX - 1 + LANE_LAT;
  localparam NO_LRB = 511;
  localparam FIRST_LOAD = 10;

  reg clk;
  reg rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Lane ports
  reg [`TSR_IDX_W-1:0] mode_n;
  reg [`TSR_R_W-1:0] mode_r;
  reg load_valid;
  reg load_en;
  reg [`TSR_SYN_W-1:0] load_syn;
  reg [`TSR_METRIC_W-1:0] load_metric;
  reg [`TSR_PMAX-1:0] load_flips;
  reg sweep_valid;
  reg [`TSR_IDX_W-1:0] sweep_deg;
  reg [`TSR_MAG_SYM_W-1:0] sweep_mag;
  reg [`TSR_PMAX*SYM_W-1:0] sweep_lrb_hit;
  wire result_valid;
  wire result_ok;
  wire [`TSR_METRIC_W-1:0] result_metric;
  wire [1:0] result_cnt;
  wire [`TSR_TMAX*SYM_W-1:0] result_deg;
  wire [`TSR_TMAX*SYM_W-1:0] result_val;

  tsr_alg_lane dut (
      .clk(clk),
      .rst_n(rst_n),
      .mode_n(mode_n),
      .mode_r(mode_r),
      .load_valid(load_valid),
      .load_en(load_en),
      .load_syn(load_syn),
      .load_metric(load_metric),
      .load_flips(load_flips),
      .sweep_valid(sweep_valid),
      .sweep_deg(sweep_deg),
      .sweep_mag(sweep_mag),
      .sweep_lrb_hit(sweep_lrb_hit),
      .result_valid(result_valid),
      .result_ok(result_ok),
      .result_metric(result_metric),
      .result_cnt(result_cnt),
      .result_deg(result_deg),
      .result_val(result_val)
  );

  // Vectors
  int vector_count;
  int kind[MAX_VECTORS];
  int code_r[MAX_VECTORS];
  int code_n[MAX_VECTORS];
  logic [`TSR_SYN_W-1:0] syn[MAX_VECTORS];
  int metric_in[MAX_VECTORS];
  logic [`TSR_PMAX-1:0] flips[MAX_VECTORS];
  int lrb_pos[MAX_VECTORS][PMAX];
  logic [`TSR_MAG_SYM_W-1:0] mag[MAX_VECTORS][NMAX];
  int exp_ok[MAX_VECTORS];
  int exp_cnt[MAX_VECTORS];
  int exp_deg[MAX_VECTORS][3];
  int exp_val[MAX_VECTORS][3];
  int exp_metric[MAX_VECTORS];

  // Schedule
  int load_cycle[MAX_VECTORS];
  bit lane_en[MAX_VECTORS];
  int back_to_back;
  int inside_sweep;

  task automatic read_vectors();
    string path;
    int fd;
    int got;
    int k;
    int q;
    int m;
    if (!$value$plusargs("vectors=%s", path)) path = "build/lane/lane_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s: run dv/lane/gen_lane_vectors.py first", path);
      $finish;
    end
    got = $fscanf(fd, "%d", vector_count);
    if (got != 1 || vector_count < 1 || vector_count > MAX_VECTORS) begin
      $error("bad vector count in %s", path);
      $finish;
    end
    for (k = 0; k < vector_count; k++) begin
      got = $fscanf(fd, "%d %d %d %h %d %h", kind[k], code_r[k], code_n[k], syn[k], metric_in[k],
                    flips[k]);
      for (q = 0; q < PMAX; q++) got += $fscanf(fd, "%d", lrb_pos[k][q]);
      for (m = 0; m < NMAX; m++) got += $fscanf(fd, "%h", mag[k][m]);
      got += $fscanf(
          fd,
          "%d %d %d %d %d %h %h %h %d",
          exp_ok[k],
          exp_cnt[k],
          exp_deg[k][0],
          exp_deg[k][1],
          exp_deg[k][2],
          exp_val[k][0],
          exp_val[k][1],
          exp_val[k][2],
          exp_metric[k]
      );
      if (got != 6 + PMAX + NMAX + 9) begin
        $error("vector %0d of %s is malformed", k, path);
        $finish;
      end
    end
    $fclose(fd);
  endtask

  // Loads are 63 cycles apart or more. Gaps below 12 put the load inside the running sweep,
  // and a gap of 0 is the back-to-back pass pair of p = 5.
  task automatic make_schedule();
    int k;
    int gap;
    int pick;
    load_cycle[0] = FIRST_LOAD;
    back_to_back  = 0;
    inside_sweep  = 0;
    for (k = 0; k < vector_count; k++) begin
      lane_en[k] = ($urandom_range(0, 9) != 0) || (kind[k] == 2);
      if (k > 0) begin
        pick = $urandom_range(0, 9);
        if (pick < 5) gap = 0;
        else if (pick < 8) gap = $urandom_range(1, 11);
        else gap = $urandom_range(12, 90);
        if (gap == 0) back_to_back++;
        if (gap < LOC_LAT) inside_sweep++;
        load_cycle[k] = load_cycle[k-1] + NMAX + gap;
      end
    end
  endtask

  function automatic logic [`TSR_PMAX*SYM_W-1:0] lrb_hits(int positions[PMAX], int deg);
    logic [`TSR_PMAX*SYM_W-1:0] hits;
    int q;
    hits = '0;
    for (q = 0; q < PMAX; q++) begin
      if (positions[q] != NO_LRB && (positions[q] >> 3) == deg) begin
        hits[SYM_W*q+(positions[q]&7)] = 1'b1;
      end
    end
    return hits;
  endfunction

  // Driver
  // Inputs outside their valid cycles, and the load of a disabled lane, are driven unknown, so a
  // lane that reads them shows X in its results. The mode changes with every load because the
  // lane keeps the n and r of the pattern it sweeps.
  int cycle;
  int next_load;
  int sweeping;

  initial begin
    cycle = 0;
    next_load = 0;
    sweeping = 0;
    rst_n = 1'b0;
    read_vectors();
    make_schedule();
    load_valid = 1'b0;
    load_en = 1'bx;
    load_syn = 'x;
    load_metric = 'x;
    load_flips = 'x;
    mode_n = 6'd63;
    mode_r = 3'd7;
    sweep_valid = 1'b0;
    sweep_deg = 'x;
    sweep_mag = 'x;
    sweep_lrb_hit = 'x;
    forever begin
      @(negedge clk);
      if (cycle == 4) rst_n = 1'b1;

      load_valid = 1'b0;
      load_en = 1'bx;
      load_syn = 'x;
      load_metric = 'x;
      load_flips = 'x;
      if (next_load < vector_count && load_cycle[next_load] == cycle) begin
        load_valid = 1'b1;
        load_en = lane_en[next_load];
        mode_n = code_n[next_load][`TSR_IDX_W-1:0];
        mode_r = code_r[next_load][`TSR_R_W-1:0];
        if (lane_en[next_load]) begin
          load_syn = syn[next_load];
          load_metric = metric_in[next_load][`TSR_METRIC_W-1:0];
          load_flips = flips[next_load];
        end
        next_load++;
      end

      sweep_valid = 1'b0;
      sweep_deg = 'x;
      sweep_mag = 'x;
      sweep_lrb_hit = 'x;
      if (sweeping < vector_count && cycle >= load_cycle[sweeping] + LOC_LAT) begin
        sweep_valid = 1'b1;
        sweep_deg = 6'(cycle - load_cycle[sweeping] - LOC_LAT);
        sweep_mag = mag[sweeping][sweep_deg];
        sweep_lrb_hit = lrb_hits(lrb_pos[sweeping], int'(sweep_deg));
        if (sweep_deg == 6'(NMAX - 1)) sweeping++;
      end
    end
  end

  // Monitor
  int expect_next;
  int passed;
  int failed;
  int held_checks;
  int valid_checks;
  logic [`TSR_METRIC_W-1:0] prev_metric;
  logic [1:0] prev_cnt;
  logic [`TSR_TMAX*SYM_W-1:0] prev_deg;
  logic [`TSR_TMAX*SYM_W-1:0] prev_val;
  logic prev_ok;

  function automatic bit fields_held();
    return result_metric === prev_metric && result_cnt === prev_cnt && result_deg === prev_deg &&
        result_val === prev_val;
  endfunction

  task automatic check_result(int k);
    bit good;
    int u;
    good = 1'b1;
    if (!lane_en[k]) begin
      good = (result_ok === 1'b0) && fields_held();
      held_checks++;
    end else if (result_ok !== exp_ok[k][0]) begin
      good = 1'b0;
    end else if (exp_ok[k] != 0) begin
      valid_checks++;
      if (result_cnt !== exp_cnt[k][1:0] || result_metric !== exp_metric[k][`TSR_METRIC_W-1:0]) begin
        good = 1'b0;
      end
      for (u = 0; u < exp_cnt[k]; u++) begin
        if (result_deg[SYM_W*u+:SYM_W] !== exp_deg[k][u][SYM_W-1:0] ||
            result_val[SYM_W*u+:SYM_W] !== exp_val[k][u][SYM_W-1:0]) begin
          good = 1'b0;
        end
      end
    end
    if (good) begin
      passed++;
    end else begin
      failed++;
      $error(
          "vector %0d (kind %0d, r %0d, n %0d, en %0d): got ok %b cnt %0d deg %h val %h metric %0d, expected ok %0d cnt %0d deg %0d %0d %0d val %h %h %h metric %0d",
          k, kind[k], code_r[k], code_n[k], lane_en[k], result_ok, result_cnt, result_deg,
          result_val, result_metric, exp_ok[k], exp_cnt[k], exp_deg[k][0], exp_deg[k][1],
          exp_deg[k][2], exp_val[k][0], exp_val[k][1], exp_val[k][2], exp_metric[k]);
    end
  endtask

  initial begin
    expect_next = 0;
    passed = 0;
    failed = 0;
    held_checks = 0;
    valid_checks = 0;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        if (expect_next < vector_count && cycle == load_cycle[expect_next] + RESULT_LAT) begin
          if (result_valid !== 1'b1) begin
            failed++;
            $error("vector %0d: result_valid low at cycle %0d", expect_next, cycle);
          end else begin
            check_result(expect_next);
          end
          expect_next++;
        end else if (result_valid !== 1'b0) begin
          failed++;
          $error("result_valid %b at cycle %0d, no result due", result_valid, cycle);
        end else if (!fields_held()) begin
          failed++;
          $error("result fields changed without result_valid at cycle %0d", cycle);
        end else if (result_ok !== prev_ok) begin
          failed++;
          $error("result_ok changed without result_valid at cycle %0d", cycle);
        end
      end
      prev_metric <= result_metric;
      prev_cnt <= result_cnt;
      prev_deg <= result_deg;
      prev_val <= result_val;
      prev_ok <= result_ok;
      cycle <= cycle + 1;
    end
  end

  // End of run
  initial begin
    wait (vector_count > 0);
    wait (expect_next == vector_count);
    repeat (NMAX + 10) @(posedge clk);
    $display("lane: %0d vectors, %0d valid results and %0d disabled-lane holds checked",
             vector_count, valid_checks, held_checks);
    $display("lane: %0d loads during a sweep, %0d of them back to back", inside_sweep,
             back_to_back);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != vector_count) begin
      $error("lane test failed");
    end
    $finish;
  end

  initial begin
    #4_000_000;
    $error("lane test timed out at cycle %0d", cycle);
    $finish;
  end

endmodule
