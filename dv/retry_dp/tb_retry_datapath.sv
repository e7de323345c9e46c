// Unit testbench of the retry datapath
`include "tsr_retry_defs.vh"

module tb_retry_datapath;

  localparam MAX_VECTORS = 16384;
  localparam VECTOR_BITS = 408;
  localparam LANES = `TSR_RETRY_LANES;
  localparam LLR_BITS = `TSR_RETRY_LLR_BITS;
  localparam WORD_W = `TSR_RETRY_WORD_W;
  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam WEIGHT_W = `TSR_RETRY_WEIGHT_W;
  localparam GAIN_W = `TSR_RETRY_GAIN_W;
  localparam FLIPS_W = `TSR_RETRY_FLIPS_W;
  localparam MAG_W = `TSR_RETRY_MAG_W;
  localparam WRITE_LATENCY = 2;
  localparam OUT_LATENCY = 3;
  localparam HISTORY = 8;
  localparam MAX_REPORTS = 20;

  // Vector fields, lowest bit first, as gen_dp_vectors.py packs them
  localparam LLR_LSB = 0;
  localparam OLD_LSB = LLR_LSB + LLR_BITS;
  localparam WEIGHT_LSB = OLD_LSB + WORD_W;
  localparam GAIN_LSB = WEIGHT_LSB + WEIGHT_W;
  localparam ADDR_LSB = GAIN_LSB + GAIN_W;
  localparam FIRST_BIT = ADDR_LSB + ADDR_W;
  localparam LAST_BIT = FIRST_BIT + 1;
  localparam USE_OLD_BIT = LAST_BIT + 1;
  localparam WRITE_BIT = USE_OLD_BIT + 1;
  localparam SEND_BIT = WRITE_BIT + 1;
  localparam ZERO_BIT = SEND_BIT + 1;
  localparam NEW_JOB_BIT = ZERO_BIT + 1;
  localparam GAP_LSB = NEW_JOB_BIT + 1;
  localparam GAP_W = 4;
  localparam ACC_LSB = GAP_LSB + GAP_W;
  localparam OUT_LSB = ACC_LSB + WORD_W;
  localparam FLIPS_LSB = OUT_LSB + LLR_BITS;
  localparam MAG_LSB = FLIPS_LSB + FLIPS_W;

  reg clk;
  reg rst_n;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Design under test
  reg run_start;
  reg [WEIGHT_W-1:0] run_weight;
  reg [GAIN_W-1:0] run_gain;
  reg issue_valid;
  reg [LLR_BITS-1:0] issue_llr;
  reg [ADDR_W-1:0] issue_addr;
  reg issue_first;
  reg issue_last;
  reg issue_use_old;
  reg issue_write;
  reg issue_send;
  reg issue_zero;
  reg [WORD_W-1:0] old_word;
  wire wr_en;
  wire [ADDR_W-1:0] wr_addr;
  wire [WORD_W-1:0] wr_data;
  wire out_valid;
  wire [LLR_BITS-1:0] out_data;
  wire out_first;
  wire out_last;
  wire busy;
  wire [FLIPS_W-1:0] flips_sum;
  wire [MAG_W-1:0] mag_sum;

  tsr_retry_datapath u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .run_start(run_start),
      .run_weight(run_weight),
      .run_gain(run_gain),
      .issue_valid(issue_valid),
      .issue_llr(issue_llr),
      .issue_addr(issue_addr),
      .issue_first(issue_first),
      .issue_last(issue_last),
      .issue_use_old(issue_use_old),
      .issue_write(issue_write),
      .issue_send(issue_send),
      .issue_zero(issue_zero),
      .old_word(old_word),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .out_valid(out_valid),
      .out_data(out_data),
      .out_first(out_first),
      .out_last(out_last),
      .busy(busy),
      .flips_sum(flips_sum),
      .mag_sum(mag_sum)
  );

  // Vectors, with the count in word 0
  reg [VECTOR_BITS-1:0] vectors[MAX_VECTORS+1];
  int vector_count;

  task automatic read_vectors();
    string path;
    if (!$value$plusargs("vectors=%s", path)) path = "build/retry_dp/vectors.txt";
    vectors[0] = 'x;
    $readmemh(path, vectors);
    if ($isunknown(vectors[0]) || vectors[0] == 0 || vectors[0] > MAX_VECTORS) begin
      $error("no vectors in %s: run dv/retry_dp/gen_dp_vectors.py first", path);
      $finish;
    end
    vector_count = int'(vectors[0]);
    if ($isunknown(vectors[vector_count])) begin
      $error("%s holds fewer than %0d vectors", path, vector_count);
      $finish;
    end
  endtask

  function automatic reg [VECTOR_BITS-1:0] vector(int index);
    return vectors[index+1];
  endfunction

  // Results
  int passed;
  int failed;
  int writes_checked;
  int outputs_checked;
  int jobs_checked;

  task automatic fail(string what);
    failed++;
    if (failed <= MAX_REPORTS) $error("%s at cycle %0d", what, cycle);
  endtask

  // Driver. Weight, gain and the old word are only valid in an issue cycle, and every issue
  // input is unknown outside one, so a datapath that samples them late shows it.
  int issued;
  int job_first;
  bit done_issuing;

  task automatic idle_inputs();
    issue_valid = 1'b0;
    issue_llr = 'x;
    issue_addr = 'x;
    issue_first = 1'bx;
    issue_last = 1'bx;
    issue_use_old = 1'bx;
    issue_write = 1'bx;
    issue_send = 1'bx;
    issue_zero = 1'bx;
    old_word = 'x;
    run_weight = 'x;
    run_gain = 'x;
  endtask

  task automatic drive_beat(reg [VECTOR_BITS-1:0] word);
    issue_valid = 1'b1;
    issue_llr = word[LLR_LSB+:LLR_BITS];
    old_word = word[OLD_LSB+:WORD_W];
    run_weight = word[WEIGHT_LSB+:WEIGHT_W];
    run_gain = word[GAIN_LSB+:GAIN_W];
    issue_addr = word[ADDR_LSB+:ADDR_W];
    issue_first = word[FIRST_BIT];
    issue_last = word[LAST_BIT];
    issue_use_old = word[USE_OLD_BIT];
    issue_write = word[WRITE_BIT];
    issue_send = word[SEND_BIT];
    issue_zero = word[ZERO_BIT];
  endtask

  // A job ends once its beats have left: busy must fall within OUT_LATENCY + 1 cycles of the
  // last issue, and the sums then hold the job's totals
  task automatic finish_job(int last_vector);
    reg [VECTOR_BITS-1:0] word;
    int waited;
    word   = vector(last_vector);
    waited = 0;
    while (busy !== 1'b0 && waited <= OUT_LATENCY + 1) begin
      @(negedge clk);
      waited++;
    end
    if (busy !== 1'b0) begin
      fail("busy still high after the job's last beat left");
    end else if (flips_sum !== word[FLIPS_LSB+:FLIPS_W] || mag_sum !== word[MAG_LSB+:MAG_W]) begin
      fail($sformatf(
           "job of vectors %0d..%0d: FLIPS %0d MAG %0d, expected %0d and %0d",
           job_first,
           last_vector,
           flips_sum,
           mag_sum,
           word[FLIPS_LSB+:FLIPS_W],
           word[MAG_LSB+:MAG_W]
           ));
    end else begin
      passed++;
      jobs_checked++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    run_start = 1'b0;
    idle_inputs();
    issued = 0;
    done_issuing = 1'b0;
    read_vectors();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (issued < vector_count) begin
      reg [VECTOR_BITS-1:0] word;
      int gap;
      word = vector(issued);
      gap  = int'(word[GAP_LSB+:GAP_W]);
      if (word[NEW_JOB_BIT]) begin
        if (issued > 0) finish_job(issued - 1);
        job_first = issued;
        repeat (gap) @(negedge clk);

        // The job starts with its first beat or some cycles before it
        run_start = 1'b1;
        if ($urandom_range(0, 1) == 0) begin
          @(negedge clk);
          run_start = 1'b0;
          repeat ($urandom_range(0, 3)) @(negedge clk);
        end
      end else begin
        repeat (gap) @(negedge clk);
      end
      drive_beat(word);
      @(negedge clk);
      run_start = 1'b0;
      idle_inputs();
      issued++;
    end
    finish_job(vector_count - 1);
    done_issuing = 1'b1;
  end

  // Monitor: a beat issued in cycle c writes in cycle c + 2 and sends in cycle c + 3, and it
  // passes once both are right (or absent where the beat has none)
  int beat_of_cycle[HISTORY];
  bit beat_good[MAX_VECTORS];

  initial begin
    for (int k = 0; k < HISTORY; k++) beat_of_cycle[k] = -1;
  end

  task automatic check_write(int index);
    reg [VECTOR_BITS-1:0] word;
    word = (index >= 0) ? vector(index) : '0;
    if (index >= 0 && word[WRITE_BIT]) begin
      if (wr_en !== 1'b1) begin
        beat_good[index] = 1'b0;
        fail($sformatf("vector %0d: no write", index));
      end else if (wr_addr !== word[ADDR_LSB+:ADDR_W] || wr_data !== word[ACC_LSB+:WORD_W]) begin
        beat_good[index] = 1'b0;
        fail($sformatf(
             "vector %0d: wrote %h at %0d, expected %h at %0d",
             index,
             wr_data,
             wr_addr,
             word[ACC_LSB+:WORD_W],
             word[ADDR_LSB+:ADDR_W]
             ));
      end else begin
        writes_checked++;
      end
    end else if (wr_en !== 1'b0) begin
      fail("write with no write beat due");
    end
  endtask

  task automatic check_output(int index);
    reg [VECTOR_BITS-1:0] word;
    word = (index >= 0) ? vector(index) : '0;
    if (index >= 0 && word[SEND_BIT]) begin
      if (out_valid !== 1'b1) begin
        beat_good[index] = 1'b0;
        fail($sformatf("vector %0d: no output beat", index));
      end else if (out_data !== word[OUT_LSB+:LLR_BITS] || out_first !== word[FIRST_BIT] ||
                   out_last !== word[LAST_BIT]) begin
        beat_good[index] = 1'b0;
        fail($sformatf(
             "vector %0d: output %h first %b last %b, expected %h %b %b",
             index,
             out_data,
             out_first,
             out_last,
             word[OUT_LSB+:LLR_BITS],
             word[FIRST_BIT],
             word[LAST_BIT]
             ));
      end else begin
        outputs_checked++;
      end
    end else if (out_valid !== 1'b0) begin
      fail("output beat with no send beat due");
    end
    if (index >= 0 && beat_good[index]) passed++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_write(beat_of_cycle[(cycle+HISTORY-WRITE_LATENCY)%HISTORY]);
      check_output(beat_of_cycle[(cycle+HISTORY-OUT_LATENCY)%HISTORY]);
    end
    if (rst_n && issue_valid === 1'b1) begin
      beat_of_cycle[cycle%HISTORY] = issued;
      beat_good[issued] = 1'b1;
    end else begin
      beat_of_cycle[cycle%HISTORY] = -1;
    end
    cycle <= cycle + 1;
  end

  // End of run
  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    writes_checked = 0;
    outputs_checked = 0;
    jobs_checked = 0;
    wait (done_issuing);
    repeat (HISTORY) @(posedge clk);
    $display("retry_dp: %0d beats, %0d writes, %0d output beats and %0d jobs' sums checked",
             vector_count, writes_checked, outputs_checked, jobs_checked);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != vector_count + jobs_checked) $error("retry datapath test failed");
    $finish;
  end

  initial begin
    #2_000_000;
    $error("retry datapath test timed out at cycle %0d", cycle);
    $finish;
  end

endmodule
