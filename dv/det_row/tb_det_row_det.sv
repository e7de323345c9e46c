// Unit testbench of the row detector
`include "tsr_det_defs.vh"

module tb_det_row_det;

  localparam U_W = `TSR_DET_U_W;
  localparam TAP_W = `TSR_DET_TGT_TAP_W;
  localparam WEIGHT_W = `TSR_DET_WEIGHT_W;
  localparam LLR_W = `TSR_DET_LLR_W;
  localparam MAX_CELLS = `TSR_DET_W_MAX;
  localparam EXHAUSTIVE_MAX = 16;
  localparam RANDOM_RUNS = 100;
  localparam RUN_ROWS = 10;
  localparam CTXS = `TSR_DET_CTXS;
  localparam TAPS_W = 3 * TAP_W;
  localparam QUEUE = 4096;
  localparam TIMEOUT = 3000000;
  localparam MAX_REPORTS = 20;
  localparam DRAIN_CYCLES = 4 * MAX_CELLS;

  reg clk;
  reg rst_n;
  integer cycle;
  integer errors;
  integer seed;
  integer rng;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Design under test
  reg in_valid;
  reg in_first;
  reg in_last;
  reg signed [U_W-1:0] in_u;
  reg in_ctx;
  reg [CTXS*TAPS_W-1:0] ctx_taps;
  reg [CTXS*WEIGHT_W-1:0] ctx_weight;
  wire out_valid;
  wire out_first;
  wire out_last;
  wire signed [LLR_W-1:0] out_llr;

  tsr_det_row_det u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_last(in_last),
      .in_u(in_u),
      .in_ctx(in_ctx),
      .ctx_taps(ctx_taps),
      .ctx_weight(ctx_weight),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_llr(out_llr)
  );

  // Expected outputs, one entry per cell taken, in input order
  integer exp_llr[0:QUEUE-1];
  reg exp_first[0:QUEUE-1];
  reg exp_last[0:QUEUE-1];
  reg exp_ctx[0:QUEUE-1];
  integer exp_cycle[0:QUEUE-1];
  integer exp_row[0:QUEUE-1];
  integer exp_cell[0:QUEUE-1];
  integer exp_width[0:QUEUE-1];
  integer head;
  integer tail;
  integer latency;
  integer cells_checked;
  integer unsaturated;

  // Cells of each context whose LLR has not yet come out
  integer flight[0:CTXS-1];
  integer mixed_rows;

  // Row under construction
  integer row_u[0:MAX_CELLS-1];
  integer row_llr[0:MAX_CELLS-1];
  integer row_d[0:EXHAUSTIVE_MAX-1];
  integer row_w;
  integer row_taps[0:2];
  integer row_weight;
  integer row_ctx;
  integer rows_sent;
  integer exhaustive_rows;
  integer vector_rows;

  task automatic report(input [8*64-1:0] what, input integer index, input integer expected,
                        input integer seen);
    begin
      errors = errors + 1;
      if (errors <= MAX_REPORTS) begin
        $display(
            "MISMATCH %0s: seed %0d row %0d (W %0d) cell %0d, expected %0d, seen %0d, cycle %0d",
            what, seed, exp_row[index], exp_width[index], exp_cell[index], expected, seen, cycle);
      end
    end
  endtask

  // Output monitor: order, value, flags and the fixed latency
  always @(posedge clk) begin
    if (rst_n && out_valid === 1'b1) begin
      if (head == tail) begin
        errors = errors + 1;
        $display("ERROR: out_valid with no cell outstanding, cycle %0d", cycle);
      end else begin
        if (latency < 0) latency = cycle - exp_cycle[head%QUEUE];
        if (cycle - exp_cycle[head%QUEUE] != latency) begin
          report("latency", head % QUEUE, latency, cycle - exp_cycle[head%QUEUE]);
        end
        if (out_llr !== exp_llr[head%QUEUE])
          report("llr", head % QUEUE, exp_llr[head%QUEUE], out_llr);
        if (out_first !== exp_first[head%QUEUE]) begin
          report("out_first", head % QUEUE, exp_first[head%QUEUE], out_first);
        end
        if (out_last !== exp_last[head%QUEUE]) begin
          report("out_last", head % QUEUE, exp_last[head%QUEUE], out_last);
        end
        if (exp_llr[head%QUEUE] != 127 && exp_llr[head%QUEUE] != -128) begin
          unsaturated = unsaturated + 1;
        end
        cells_checked = cells_checked + 1;
        flight[exp_ctx[head%QUEUE]] = flight[exp_ctx[head%QUEUE]] - 1;
        head = head + 1;
      end
    end else if (rst_n && out_valid !== 1'b0) begin
      errors = errors + 1;
      $display("ERROR: out_valid unknown, cycle %0d", cycle);
    end else if (rst_n && latency >= 0 && head != tail) begin
      if (cycle - exp_cycle[head%QUEUE] >= latency) begin
        report("missing output", head % QUEUE, exp_llr[head%QUEUE], 0);
        flight[exp_ctx[head%QUEUE]] = flight[exp_ctx[head%QUEUE]] - 1;
        head = head + 1;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > TIMEOUT) begin
      $error("tb_det_row_det FAILED: watchdog after %0d cycles, %0d cells outstanding", cycle,
             tail - head);
      $finish;
    end
  end

  // Reference: every sequence of the row, x_(-1) = x_W = 0
  function automatic integer weigh(input longint d, input integer weight);
    longint scaled;
    begin
      scaled = (d * weight + 8192) >>> 14;
      if (scaled > 127) scaled = 127;
      if (scaled < -128) scaled = -128;
      weigh = scaled;
    end
  endfunction

  task automatic exhaustive_reference;
    integer seq;
    integer c;
    integer metric;
    integer x_prev;
    integer x_cell;
    integer x_next;
    integer diff;
    integer x[-1:EXHAUSTIVE_MAX];
    integer best_minus[0:EXHAUSTIVE_MAX-1];
    integer best_plus[0:EXHAUSTIVE_MAX-1];
    begin
      for (c = 0; c < row_w; c = c + 1) begin
        best_minus[c] = 32'h7FFF_FFFF;
        best_plus[c]  = 32'h7FFF_FFFF;
      end
      x[-1] = 0;
      x[row_w] = 0;
      for (seq = 0; seq < (1 << row_w); seq = seq + 1) begin
        for (c = 0; c < row_w; c = c + 1) x[c] = ((seq >> c) & 1) ? -1 : 1;
        metric = 0;
        for (c = 0; c < row_w; c = c + 1) begin
          x_prev = x[c-1];
          x_cell = x[c];
          x_next = x[c+1];
          diff   = row_u[c] - (row_taps[0] * x_prev + row_taps[1] * x_cell + row_taps[2] * x_next);
          metric = metric + diff * diff;
        end
        for (c = 0; c < row_w; c = c + 1) begin
          if (x[c] < 0) begin
            if (metric < best_minus[c]) best_minus[c] = metric;
          end else begin
            if (metric < best_plus[c]) best_plus[c] = metric;
          end
        end
      end
      for (c = 0; c < row_w; c = c + 1) begin
        row_d[c]   = best_minus[c] - best_plus[c];
        row_llr[c] = weigh(row_d[c], row_weight);
      end
    end
  endtask

  // Random stimulus values
  function automatic integer pick(input integer low, input integer high);
    begin
      pick = low + ({$random(rng)} % (high - low + 1));
    end
  endfunction

  function automatic integer pick_tap;
    integer choice;
    begin
      choice = pick(0, 9);
      case (choice)
        0: pick_tap = -128;
        1: pick_tap = 127;
        2: pick_tap = 0;
        default: pick_tap = pick(-128, 127);
      endcase
    end
  endfunction

  function automatic integer pick_weight;
    integer choice;
    begin
      choice = pick(0, 7);
      case (choice)
        0: pick_weight = 0;
        1: pick_weight = 4095;
        2, 3, 4: pick_weight = pick(0, 63);
        default: pick_weight = pick(0, 4095);
      endcase
    end
  endfunction

  // A run of rows shares its context's taps and weight, as the rows of a page do. One run in
  // four has channel-sized values, where a small error in D still shows in L.
  integer run_w[0:RUN_ROWS-1];
  integer run_u[0:RUN_ROWS*EXHAUSTIVE_MAX-1];
  integer run_d[0:RUN_ROWS*EXHAUSTIVE_MAX-1];

  task automatic random_run(input integer run);
    integer r;
    integer c;
    integer quiet;
    integer largest;
    begin
      quiet = (pick(0, 3) == 0);
      for (c = 0; c < 3; c = c + 1) row_taps[c] = quiet ? pick(-48, 48) : pick_tap();
      row_weight = pick_weight();
      largest = 1;
      for (r = 0; r < RUN_ROWS; r = r + 1) begin
        row_w = pick(2, EXHAUSTIVE_MAX);
        for (c = 0; c < row_w; c = c + 1) begin
          case (pick(
              0, 9
          ))
            0: row_u[c] = quiet ? pick(-64, 64) : -256;
            1: row_u[c] = quiet ? pick(-64, 64) : 255;
            default: row_u[c] = quiet ? pick(-64, 64) : pick(-256, 255);
          endcase
        end
        exhaustive_reference();
        run_w[r] = row_w;
        for (c = 0; c < row_w; c = c + 1) begin
          run_u[r*EXHAUSTIVE_MAX+c] = row_u[c];
          run_d[r*EXHAUSTIVE_MAX+c] = row_d[c];
          if (row_d[c] > largest) largest = row_d[c];
          if (-row_d[c] > largest) largest = -row_d[c];
        end
      end

      // in one run of three, the largest weight that keeps every LLR of the run off the rails
      if (pick(0, 2) == 0) begin
        row_weight = (127 * 16384) / largest;
        if (row_weight > 4095) row_weight = 4095;
      end

      row_ctx = run % CTXS;
      for (r = 0; r < RUN_ROWS; r = r + 1) begin
        row_w = run_w[r];
        for (c = 0; c < row_w; c = c + 1) begin
          row_u[c]   = run_u[r*EXHAUSTIVE_MAX+c];
          row_llr[c] = weigh(run_d[r*EXHAUSTIVE_MAX+c], row_weight);
        end
        send_row(row_gap((run / 2) % 2));
        exhaustive_rows = exhaustive_rows + 1;
      end
    end
  endtask

  // Contexts with no cell inside get noise, so that a read of the wrong context shows
  task automatic scramble_idle(input integer keep);
    integer k;
    begin
      for (k = 0; k < CTXS; k = k + 1) begin
        if (k != keep && flight[k] == 0) begin
          ctx_taps[k*TAPS_W+:TAPS_W] <= $random(rng);
          ctx_weight[k*WEIGHT_W+:WEIGHT_W] <= $random(rng);
        end
      end
    end
  endtask

  task automatic noise_cycle;
    begin
      @(posedge clk);
      in_valid <= 1'b0;
      in_first <= $random(rng);
      in_last <= $random(rng);
      in_u <= $random(rng);
      in_ctx <= $random(rng);
      scramble_idle(-1);
    end
  endtask

  function automatic [TAPS_W+WEIGHT_W-1:0] row_values;
    begin
      row_values = {
        row_weight[WEIGHT_W-1:0],
        row_taps[2][TAP_W-1:0],
        row_taps[1][TAP_W-1:0],
        row_taps[0][TAP_W-1:0]
      };
    end
  endfunction

  function automatic [TAPS_W+WEIGHT_W-1:0] ctx_values(input integer k);
    begin
      ctx_values = {ctx_weight[k*WEIGHT_W+:WEIGHT_W], ctx_taps[k*TAPS_W+:TAPS_W]};
    end
  endfunction

  // Driver: gap cycles of noise with in_valid low, then more until the row's context holds its
  // values or is empty, then the row's cells back to back
  task automatic send_row(input integer gap);
    integer c;
    integer slot;
    reg [TAPS_W+WEIGHT_W-1:0] values;
    begin
      values = row_values();
      repeat (gap) noise_cycle();
      while (flight[row_ctx] != 0 && ctx_values(row_ctx) != values) noise_cycle();
      while (tail - head > QUEUE - MAX_CELLS) @(posedge clk);
      if (flight[CTXS-1-row_ctx] != 0) mixed_rows = mixed_rows + 1;
      for (c = 0; c < row_w; c = c + 1) begin
        @(posedge clk);
        in_valid <= 1'b1;
        in_first <= (c == 0);
        in_last  <= (c == row_w - 1);
        in_u     <= row_u[c];
        in_ctx   <= row_ctx;
        if (c == 0) begin
          ctx_taps[row_ctx*TAPS_W+:TAPS_W] <= values[TAPS_W-1:0];
          ctx_weight[row_ctx*WEIGHT_W+:WEIGHT_W] <= values[TAPS_W+:WEIGHT_W];
        end
        scramble_idle(row_ctx);
        slot = tail % QUEUE;
        exp_llr[slot] = row_llr[c];
        exp_first[slot] = (c == 0);
        exp_last[slot] = (c == row_w - 1);
        exp_ctx[slot] = row_ctx;
        exp_cycle[slot] = cycle + 1;
        exp_row[slot] = rows_sent;
        exp_cell[slot] = c;
        exp_width[slot] = row_w;
        flight[row_ctx] = flight[row_ctx] + 1;
        tail = tail + 1;
      end
      rows_sent = rows_sent + 1;
    end
  endtask

  task automatic idle(input integer cycles);
    begin
      repeat (cycles) begin
        @(posedge clk);
        in_valid <= 1'b0;
      end
    end
  endtask

  function automatic integer row_gap(input integer spaced);
    begin
      row_gap = spaced ? pick(1, 6) : 0;
    end
  endfunction

  // Directed extremes: rows of 2 cells over every corner, and full-scale rows of 16
  task automatic directed_rows;
    integer u_case;
    integer tap_case;
    integer weight_case;
    integer c;
    begin
      for (u_case = 0; u_case < 4; u_case = u_case + 1) begin
        for (tap_case = 0; tap_case < 4; tap_case = tap_case + 1) begin
          for (weight_case = 0; weight_case < 2; weight_case = weight_case + 1) begin
            row_w = 2;
            row_u[0] = (u_case & 1) ? 255 : -256;
            row_u[1] = (u_case & 2) ? 255 : -256;
            row_taps[0] = (tap_case == 0 || tap_case == 2) ? -128 : 127;
            row_taps[1] = (tap_case == 0 || tap_case == 3) ? -128 : 127;
            row_taps[2] = (tap_case == 0 || tap_case == 2) ? -128 : 127;
            row_weight = weight_case ? 4095 : 0;
            row_ctx = rows_sent % CTXS;
            exhaustive_reference();
            send_row(row_gap(tap_case[0]));
            exhaustive_rows = exhaustive_rows + 1;
          end
        end
      end
      for (u_case = 0; u_case < 4; u_case = u_case + 1) begin
        row_w = EXHAUSTIVE_MAX;
        for (c = 0; c < row_w; c = c + 1) begin
          row_u[c] = (u_case[0] ^ (u_case[1] & c[0])) ? 255 : -256;
        end
        row_taps[0] = u_case[1] ? 127 : -128;
        row_taps[1] = 127;
        row_taps[2] = u_case[0] ? -128 : 127;
        row_weight = u_case[0] ? 4095 : 1;
        row_ctx = rows_sent % CTXS;
        exhaustive_reference();
        send_row(0);
        exhaustive_rows = exhaustive_rows + 1;
      end
    end
  endtask

  // Long rows from the model's vectors
  task automatic vector_file_rows(input [8*512-1:0] path);
    integer fd;
    integer count;
    integer row;
    integer c;
    integer got;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $error("tb_det_row_det FAILED: cannot open vectors %0s", path);
        $finish;
      end
      got = $fscanf(fd, "%d", count);
      if (got != 1 || count < 1) begin
        $error("tb_det_row_det FAILED: no row count in %0s", path);
        $finish;
      end
      for (row = 0; row < count; row = row + 1) begin
        got =
            $fscanf(fd, "%d %d %d %d %d", row_w, row_taps[0], row_taps[1], row_taps[2], row_weight);
        if (got != 5 || row_w < 2 || row_w > MAX_CELLS) begin
          $error("tb_det_row_det FAILED: bad row header %0d in %0s", row, path);
          $finish;
        end
        for (c = 0; c < row_w; c = c + 1) begin
          got = $fscanf(fd, "%d %d", row_u[c], row_llr[c]);
          if (got != 2) begin
            $error("tb_det_row_det FAILED: short row %0d in %0s", row, path);
            $finish;
          end
        end
        row_ctx = row % CTXS;
        send_row(row_gap(row[1]));
        vector_rows = vector_rows + 1;
      end
      $fclose(fd);
    end
  endtask

  reg [8*512-1:0] vectors;
  integer i;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed;
    errors = 0;
    head = 0;
    tail = 0;
    latency = -1;
    cells_checked = 0;
    unsaturated = 0;
    flight[0] = 0;
    flight[1] = 0;
    mixed_rows = 0;
    rows_sent = 0;
    exhaustive_rows = 0;
    vector_rows = 0;

    rst_n = 1'b0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last = 1'b0;
    in_u = '0;
    in_ctx = 1'b0;
    ctx_taps = '0;
    ctx_weight = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idle(3);

    directed_rows();

    // random rows of 2 to 16 cells, in runs back to back and runs with gaps, the contexts in turn
    for (i = 0; i < RANDOM_RUNS; i = i + 1) random_run(i);

    if ($value$plusargs("vectors=%s", vectors)) begin
      vector_file_rows(vectors);
    end else begin
      $error("tb_det_row_det FAILED: no +vectors file for the long rows");
    end

    // drain, then a quiet spell in which no output may appear
    idle(1);
    i = 0;
    while (head != tail && i < DRAIN_CYCLES) begin
      @(posedge clk);
      i = i + 1;
    end
    idle(50);

    if (errors == 0 && cells_checked == tail && tail > 0 && mixed_rows > 0) begin
      $display(
          "tb_det_row_det PASSED: seed %0d, %0d rows (%0d exhaustive, %0d from vectors, %0d behind the other context), %0d cells, %0d unsaturated, latency %0d",
          seed, rows_sent, exhaustive_rows, vector_rows, mixed_rows, cells_checked, unsaturated,
          latency);
    end else begin
      $error(
          "tb_det_row_det FAILED: seed %0d, %0d errors, %0d of %0d cells checked, %0d rows behind the other context",
          seed, errors, cells_checked, tail, mixed_rows);
    end
    $finish;
  end

endmodule
