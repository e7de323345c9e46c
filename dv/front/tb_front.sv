// Unit testbench of the front end, word buffer and pattern syndromes
`include "tsr_defs.vh"

module tb_front;

  localparam FE_LAT = 4;
  localparam PS_LAT = 3;
  localparam MAX_WORDS = 2048;
  localparam NMAX = `TSR_NMAX;
  localparam PATTERNS = `TSR_CANDS;
  localparam LANES = `TSR_LANES;
  localparam PMAX = `TSR_PMAX;
  localparam SYN_W = `TSR_SYN_W;
  localparam POS_W = `TSR_POS_W;
  localparam MAG_W = `TSR_MAG_W;
  localparam METRIC_W = `TSR_METRIC_W;
  localparam QUEUE = 16;
  localparam TIMEOUT = 2000000;

  reg clk;
  reg rst_n;
  integer cycle;
  integer errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Mode and symbol stream
  reg [5:0] mode_n;
  reg [2:0] mode_r;
  reg [2:0] mode_p;
  reg mode_bypass_en;
  reg [`TSR_THR_W-1:0] mode_thr;
  reg in_valid;
  reg in_first;
  reg in_last;
  reg [5:0] in_word;
  reg [35:0] in_rin;

  wire wb_wr_en;
  wire [1:0] wb_wr_slot;
  wire [5:0] wb_wr_addr;
  wire [35:0] wb_wr_data;
  wire fe_done;
  wire [1:0] fe_slot;
  wire [5:0] fe_word;
  wire [SYN_W-1:0] fe_syn;
  wire [PMAX*POS_W-1:0] fe_lrb_pos;
  wire [PMAX*MAG_W-1:0] fe_lrb_mag;
  wire fe_bypass;

  reg rd0_en;
  reg [1:0] rd0_slot;
  reg [5:0] rd0_addr;
  wire [35:0] rd0_data;
  reg rd1_en;
  reg [1:0] rd1_slot;
  reg [5:0] rd1_addr;
  wire [35:0] rd1_data;

  reg ps_start;
  reg ps_pass;
  wire load_valid;
  wire [LANES-1:0] load_lane_en;
  wire [LANES*SYN_W-1:0] load_syn;
  wire [LANES*METRIC_W-1:0] load_metric;
  wire [LANES*PMAX-1:0] load_flips;

  tsr_front_end u_front_end (
      .clk(clk),
      .rst_n(rst_n),
      .mode_n(mode_n),
      .mode_r(mode_r),
      .mode_p(mode_p),
      .mode_bypass_en(mode_bypass_en),
      .mode_thr(mode_thr),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_last(in_last),
      .in_word(in_word),
      .in_rin(in_rin),
      .wb_wr_en(wb_wr_en),
      .wb_wr_slot(wb_wr_slot),
      .wb_wr_addr(wb_wr_addr),
      .wb_wr_data(wb_wr_data),
      .fe_done(fe_done),
      .fe_slot(fe_slot),
      .fe_word(fe_word),
      .fe_syn(fe_syn),
      .fe_lrb_pos(fe_lrb_pos),
      .fe_lrb_mag(fe_lrb_mag),
      .fe_bypass(fe_bypass)
  );

  tsr_word_buf u_word_buf (
      .clk(clk),
      .wr_en(wb_wr_en),
      .wr_slot(wb_wr_slot),
      .wr_addr(wb_wr_addr),
      .wr_data(wb_wr_data),
      .rd0_en(rd0_en),
      .rd0_slot(rd0_slot),
      .rd0_addr(rd0_addr),
      .rd0_data(rd0_data),
      .rd1_en(rd1_en),
      .rd1_slot(rd1_slot),
      .rd1_addr(rd1_addr),
      .rd1_data(rd1_data)
  );

  tsr_pattern_syn u_pattern_syn (
      .clk(clk),
      .rst_n(rst_n),
      .mode_n(mode_n),
      .mode_r(mode_r),
      .mode_p(mode_p),
      .start(ps_start),
      .pass(ps_pass),
      .base_syn(fe_syn),
      .lrb_pos(fe_lrb_pos),
      .lrb_mag(fe_lrb_mag),
      .load_valid(load_valid),
      .load_lane_en(load_lane_en),
      .load_syn(load_syn),
      .load_metric(load_metric),
      .load_flips(load_flips)
  );

  // Vectors
  integer words;
  integer v_batch[0:MAX_WORDS-1];
  integer v_n[0:MAX_WORDS-1];
  integer v_r[0:MAX_WORDS-1];
  integer v_p[0:MAX_WORDS-1];
  reg v_bypass_en[0:MAX_WORDS-1];
  reg [`TSR_THR_W-1:0] v_thr[0:MAX_WORDS-1];
  reg [5:0] v_index[0:MAX_WORDS-1];
  reg [35:0] v_rin[0:MAX_WORDS*NMAX-1];
  reg [SYN_W-1:0] v_syn[0:MAX_WORDS-1];
  reg [PMAX*POS_W-1:0] v_lrb_pos[0:MAX_WORDS-1];
  reg [PMAX*MAG_W-1:0] v_lrb_mag[0:MAX_WORDS-1];
  reg v_bypass[0:MAX_WORDS-1];
  reg word_failed[0:MAX_WORDS-1];
  reg [SYN_W-1:0] v_lane_syn[0:MAX_WORDS*PATTERNS-1];
  reg [METRIC_W-1:0] v_lane_metric[0:MAX_WORDS*PATTERNS-1];
  reg [PMAX-1:0] v_lane_flips[0:MAX_WORDS*PATTERNS-1];

  task automatic load_vectors(input string path);
    integer fd;
    integer code;
    integer batch;
    integer sym;
    integer lane_count;
    integer q;
    integer value[0:5];
    integer pass;
    integer lane;
    reg [8*16-1:0] tag;
    reg [8*512-1:0] line;
    reg [63:0] hex;
    reg [63:0] hex2;
    reg [63:0] hex3;
    reg [POS_W-1:0] pos;
    reg [MAG_W-1:0] mag;
    reg finished;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $fatal(1, "cannot open vector file %0s", path);
      end
      words = 0;
      batch = 0;
      sym = 0;
      lane_count = 0;
      finished = 1'b0;
      while (!finished) begin
        code = $fscanf(fd, "%s", tag);
        if (code != 1) begin
          $fatal(1, "vector file ends without FINISH");
        end
        if (tag == "#") begin
          code = $fgets(line, fd);
        end else if (tag == "BATCH") begin
          code = $fscanf(fd, "%d", batch);
        end else if (tag == "WORD") begin
          if (words >= MAX_WORDS) begin
            $fatal(1, "more than %0d words", MAX_WORDS);
          end
          code = $fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], value[3], value[4],
                         value[5]);
          v_batch[words] = batch;
          v_n[words] = value[0];
          v_r[words] = value[1];
          v_p[words] = value[2];
          v_bypass_en[words] = value[3];
          v_thr[words] = value[4];
          v_index[words] = value[5];
          word_failed[words] = 1'b0;
          sym = 0;
          lane_count = 0;
        end else if (tag == "RIN") begin
          code = $fscanf(fd, "%h", hex);
          v_rin[words*NMAX+sym] = hex[35:0];
          sym = sym + 1;
        end else if (tag == "SYN") begin
          code = $fscanf(fd, "%h", hex);
          v_syn[words] = hex[SYN_W-1:0];
        end else if (tag == "LRB") begin
          for (q = 0; q < PMAX; q = q + 1) begin
            code = $fscanf(fd, "%h %h", pos, mag);
            v_lrb_pos[words][POS_W*q+:POS_W] = pos;
            v_lrb_mag[words][MAG_W*q+:MAG_W] = mag;
          end
        end else if (tag == "BYPASS") begin
          code = $fscanf(fd, "%d", value[0]);
          v_bypass[words] = value[0];
        end else if (tag == "LANE") begin
          code = $fscanf(fd, "%d %d %h %h %h", pass, lane, hex, hex2, hex3);
          v_lane_syn[words*PATTERNS+16*pass+lane] = hex[SYN_W-1:0];
          v_lane_metric[words*PATTERNS+16*pass+lane] = hex2[METRIC_W-1:0];
          v_lane_flips[words*PATTERNS+16*pass+lane] = hex3[PMAX-1:0];
          lane_count = lane_count + 1;
        end else if (tag == "END") begin
          if (sym != v_n[words] || lane_count != (1 << v_p[words])) begin
            $fatal(1, "word %0d of the vector file is incomplete", words);
          end
          words = words + 1;
        end else if (tag == "FINISH") begin
          finished = 1'b1;
        end else begin
          $fatal(1, "unknown vector tag %0s", tag);
        end
      end
      $fclose(fd);
    end
  endtask

  // Expected front-end results, in word order
  integer fe_due[0:QUEUE-1];
  integer fe_id[0:QUEUE-1];
  integer fe_head;
  integer fe_tail;
  integer fe_checked;
  integer slot_count;

  // Expected lane loads
  integer ps_due[0:QUEUE-1];
  integer ps_id[0:QUEUE-1];
  integer ps_pass_q[0:QUEUE-1];
  integer ps_head;
  integer ps_tail;
  integer ps_checked;
  integer pass1_at;
  integer pass1_id;

  // Word-buffer read sweep
  reg sweep_active;
  integer sweep_id;
  integer sweep_addr;
  reg [1:0] sweep_slot;
  reg compare_pending;
  integer compare_id;
  integer compare_addr0;
  integer compare_addr1;
  integer reads_checked;

  task automatic fail(input reg [8*64-1:0] what, input integer id);
    begin
      errors = errors + 1;
      word_failed[id] = 1'b1;
      $error("word %0d (batch %0d): %0s mismatch at cycle %0d", id, v_batch[id], what, cycle);
    end
  endtask

  task automatic check_front(input integer id);
    integer q;
    begin
      if (fe_syn !== v_syn[id]) begin
        fail("syndromes", id);
        $display("  got %h expected %h", fe_syn, v_syn[id]);
      end
      if (fe_bypass !== v_bypass[id]) begin
        fail("bypass", id);
      end
      if (fe_word !== v_index[id]) begin
        fail("word index", id);
      end
      if (fe_slot !== slot_count % 3) begin
        fail("slot", id);
      end
      for (q = 0; q < v_p[id]; q = q + 1) begin
        if (fe_lrb_pos[POS_W*q+:POS_W] !== v_lrb_pos[id][POS_W*q+:POS_W] ||
            fe_lrb_mag[MAG_W*q+:MAG_W] !== v_lrb_mag[id][MAG_W*q+:MAG_W]) begin
          fail("LRB", id);
          $display("  LRB %0d got %h/%0d expected %h/%0d", q, fe_lrb_pos[POS_W*q+:POS_W],
                   fe_lrb_mag[MAG_W*q+:MAG_W], v_lrb_pos[id][POS_W*q+:POS_W],
                   v_lrb_mag[id][MAG_W*q+:MAG_W]);
        end
      end
    end
  endtask

  task automatic check_lanes(input integer id, input integer pass);
    integer lane;
    integer pattern;
    reg [LANES-1:0] expected_en;
    begin
      expected_en = (v_p[id] == 3) ? 16'h00ff : 16'hffff;
      if (load_lane_en !== expected_en) begin
        fail("lane enables", id);
      end
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        pattern = 16 * pass + lane;
        if (expected_en[lane]) begin
          if (load_syn[SYN_W*lane+:SYN_W] !== v_lane_syn[id*PATTERNS+pattern]) begin
            fail("lane syndromes", id);
            $display("  pattern %0d got %h expected %h", pattern, load_syn[SYN_W*lane+:SYN_W],
                     v_lane_syn[id*PATTERNS+pattern]);
          end
          if (load_metric[METRIC_W*lane+:METRIC_W] !== v_lane_metric[id*PATTERNS+pattern]) begin
            fail("lane metric", id);
            $display("  pattern %0d got %0d expected %0d", pattern,
                     load_metric[METRIC_W*lane+:METRIC_W], v_lane_metric[id*PATTERNS+pattern]);
          end
          if (load_flips[PMAX*lane+:PMAX] !== v_lane_flips[id*PATTERNS+pattern]) begin
            fail("lane flips", id);
          end
        end
      end
    end
  endtask

  // Monitors run on the falling edge, when the registered outputs have settled
  always @(negedge clk) begin
    if (rst_n) begin
      // Word buffer data from the previous cycle's reads
      if (compare_pending) begin
        if (rd0_data !== v_rin[compare_id*NMAX+compare_addr0]) begin
          fail("word buffer port 0", compare_id);
        end
        if (rd1_data !== v_rin[compare_id*NMAX+compare_addr1]) begin
          fail("word buffer port 1", compare_id);
        end
        reads_checked = reads_checked + 2;
      end
      compare_pending = 1'b0;

      // Front end
      if (fe_head != fe_tail && fe_due[fe_head%QUEUE] == cycle && !fe_done) begin
        fail("missing fe_done", fe_id[fe_head%QUEUE]);
        fe_head = fe_head + 1;
      end
      ps_start = 1'b0;
      ps_pass  = 1'b0;
      if (fe_done) begin
        if (fe_head == fe_tail || fe_due[fe_head%QUEUE] != cycle) begin
          errors = errors + 1;
          $error("fe_done without a word due at cycle %0d", cycle);
        end else begin
          check_front(fe_id[fe_head%QUEUE]);
          fe_checked = fe_checked + 1;
          slot_count = slot_count + 1;

          // Pass 0 starts with fe_done, pass 1 a few cycles later
          ps_start = 1'b1;
          ps_pass = 1'b0;
          ps_due[ps_tail%QUEUE] = cycle + PS_LAT;
          ps_id[ps_tail%QUEUE] = fe_id[fe_head%QUEUE];
          ps_pass_q[ps_tail%QUEUE] = 0;
          ps_tail = ps_tail + 1;
          if (v_p[fe_id[fe_head%QUEUE]] == 5) begin
            pass1_at = cycle + 1 + ($urandom % 20);
            pass1_id = fe_id[fe_head%QUEUE];
          end

          // Read the word back on both ports, forwards and backwards
          sweep_active = 1'b1;
          sweep_id = fe_id[fe_head%QUEUE];
          sweep_slot = fe_slot;
          sweep_addr = 0;
          fe_head = fe_head + 1;
        end
      end
      if (pass1_at == cycle) begin
        ps_start = 1'b1;
        ps_pass = 1'b1;
        ps_due[ps_tail%QUEUE] = cycle + PS_LAT;
        ps_id[ps_tail%QUEUE] = pass1_id;
        ps_pass_q[ps_tail%QUEUE] = 1;
        ps_tail = ps_tail + 1;
        pass1_at = -1;
      end

      // Lane loads
      if (ps_head != ps_tail && ps_due[ps_head%QUEUE] == cycle && !load_valid) begin
        fail("missing load_valid", ps_id[ps_head%QUEUE]);
        ps_head = ps_head + 1;
      end
      if (load_valid) begin
        if (ps_head == ps_tail || ps_due[ps_head%QUEUE] != cycle) begin
          errors = errors + 1;
          $error("load_valid without a start due at cycle %0d", cycle);
        end else begin
          check_lanes(ps_id[ps_head%QUEUE], ps_pass_q[ps_head%QUEUE]);
          ps_checked = ps_checked + 1;
          ps_head = ps_head + 1;
        end
      end

      // Word buffer reads
      rd0_en = 1'b0;
      rd1_en = 1'b0;
      if (sweep_active) begin
        rd0_en = 1'b1;
        rd0_slot = sweep_slot;
        rd0_addr = sweep_addr;
        rd1_en = 1'b1;
        rd1_slot = sweep_slot;
        rd1_addr = v_n[sweep_id] - 1 - sweep_addr;
        compare_pending = 1'b1;
        compare_id = sweep_id;
        compare_addr0 = sweep_addr;
        compare_addr1 = v_n[sweep_id] - 1 - sweep_addr;
        sweep_addr = sweep_addr + 1;
        if (sweep_addr == v_n[sweep_id]) begin
          sweep_active = 1'b0;
        end
      end else begin
        rd0_addr = $urandom;
        rd1_addr = $urandom;
      end
    end
  end

  // Symbol driver
  task automatic idle_cycle;
    begin
      @(negedge clk);
      in_valid = 1'b0;
      in_first = 1'b0;
      in_last  = 1'b0;
      in_rin   = {$urandom, $urandom};
      in_word  = $urandom;
    end
  endtask

  task automatic send_word(input integer id);
    integer s;
    begin
      for (s = 0; s < v_n[id]; s = s + 1) begin
        @(negedge clk);
        in_valid = 1'b1;
        in_first = (s == 0);
        in_last  = (s == v_n[id] - 1);
        in_word  = v_index[id];
        in_rin   = v_rin[id*NMAX+s];
        if (in_last) begin
          fe_due[fe_tail%QUEUE] = cycle + FE_LAT;
          fe_id[fe_tail%QUEUE] = id;
          fe_tail = fe_tail + 1;
        end
      end
    end
  endtask

  function automatic drained;
    input integer dummy;
    begin
      drained = (fe_head == fe_tail) && (ps_head == ps_tail) && !sweep_active && !compare_pending &&
          (pass1_at < 0);
    end
  endfunction

  string  vector_path;
  integer id;
  integer gap;
  integer back_to_back;
  integer failed_words;

  initial begin
    errors = 0;
    cycle = 0;
    fe_head = 0;
    fe_tail = 0;
    fe_checked = 0;
    slot_count = 0;
    ps_head = 0;
    ps_tail = 0;
    ps_checked = 0;
    pass1_at = -1;
    sweep_active = 1'b0;
    compare_pending = 1'b0;
    reads_checked = 0;
    back_to_back = 0;
    ps_start = 1'b0;
    ps_pass = 1'b0;
    rd0_en = 1'b0;
    rd1_en = 1'b0;
    rd0_slot = 2'd0;
    rd1_slot = 2'd0;
    rd0_addr = 6'd0;
    rd1_addr = 6'd0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_last = 1'b0;
    in_word = 6'd0;
    in_rin = 36'd0;
    mode_n = 6'd63;
    mode_r = 3'd3;
    mode_p = 3'd3;
    mode_bypass_en = 1'b0;
    mode_thr = 5'd0;

    if (!$value$plusargs("vectors=%s", vector_path)) begin
      vector_path = "build/front/front_vectors.txt";
    end
    load_vectors(vector_path);
    $display("tb_front: %0d words from %0s", words, vector_path);
    if (words == 0) begin
      $fatal(1, "no words in the vector file");
    end

    rst_n = 1'b0;
    repeat (5) idle_cycle();
    rst_n = 1'b1;
    repeat (2) idle_cycle();

    for (id = 0; id < words; id = id + 1) begin
      // A new mode waits until the pipeline has drained
      if (id == 0 || v_batch[id] != v_batch[id-1]) begin
        while (!drained(
            0
        )) begin
          idle_cycle();
        end
        repeat ($urandom % 4) idle_cycle();
        mode_n = v_n[id];
        mode_r = v_r[id];
        mode_p = v_p[id];
        mode_bypass_en = v_bypass_en[id];
        mode_thr = v_thr[id];
        idle_cycle();
      end else begin
        gap = ($urandom % 2) ? 0 : ($urandom % 5);
        if (gap == 0) begin
          back_to_back = back_to_back + 1;
        end
        repeat (gap) idle_cycle();
      end
      send_word(id);
    end
    while (!drained(
        0
    )) begin
      idle_cycle();
    end
    repeat (4) idle_cycle();

    if (fe_checked != words) begin
      errors = errors + 1;
      $error("%0d of %0d words reached fe_done", fe_checked, words);
    end
    $display("tb_front: %0d words, %0d back to back, %0d lane loads, %0d buffer reads checked",
             fe_checked, back_to_back, ps_checked, reads_checked);
    failed_words = 0;
    for (id = 0; id < words; id = id + 1) begin
      if (word_failed[id]) begin
        failed_words = failed_words + 1;
      end
    end
    if (errors == 0) begin
      $display("tb_front: %0d passed, 0 failed", words);
    end else begin
      $error("tb_front: %0d mismatches, %0d passed, %0d failed", errors, words - failed_words,
             failed_words);
    end
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $fatal(1, "tb_front: timeout");
  end

endmodule
