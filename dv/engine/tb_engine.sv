// Engine testbench: reference-model word vectors at full rate, every write compared
`include "tsr_defs.vh"

module tb_engine;

  localparam int MAX_WORDS = 4096;
  localparam int NMAX = `TSR_NMAX;
  localparam int MAX_ERRORS = 20;
  localparam longint LATENCY_LIMIT = 240;
  localparam int DRAIN_CYCLES = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Mode and stream
  logic [5:0] mode_n;
  logic [2:0] mode_r;
  logic [2:0] mode_p;
  logic mode_bypass_en;
  logic [`TSR_THR_W-1:0] mode_thr;
  logic [`TSR_BETA_W-1:0] beta;
  logic in_valid;
  logic in_first;
  logic in_last;
  logic [5:0] in_word;
  logic [35:0] in_rin;
  logic wr_valid;
  logic [5:0] wr_word;
  logic [5:0] wr_sym;
  logic [35:0] wr_ext;
  logic [5:0] wr_dec;
  logic done;
  logic failed;
  logic busy;

  tsr_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .mode_n(mode_n),
      .mode_r(mode_r),
      .mode_p(mode_p),
      .mode_bypass_en(mode_bypass_en),
      .mode_thr(mode_thr),
      .beta(beta),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_last(in_last),
      .in_word(in_word),
      .in_rin(in_rin),
      .wr_valid(wr_valid),
      .wr_word(wr_word),
      .wr_sym(wr_sym),
      .wr_ext(wr_ext),
      .wr_dec(wr_dec),
      .done(done),
      .failed(failed),
      .busy(busy)
  );

  // Vectors
  int words;
  int word_n[MAX_WORDS];
  int word_r[MAX_WORDS];
  int word_p[MAX_WORDS];
  int word_bypass_en[MAX_WORDS];
  int word_thr[MAX_WORDS];
  int word_beta[MAX_WORDS];
  int word_index[MAX_WORDS];
  int word_failed[MAX_WORDS];
  logic [35:0] word_rin[MAX_WORDS][NMAX];
  logic [35:0] word_ext[MAX_WORDS][NMAX];
  logic [5:0] word_dec[MAX_WORDS][NMAX];

  task automatic read_vectors(input string path);
    int fd;
    int items;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    words = 0;
    forever begin
      items = $fscanf(fd, "%s", tag);
      if (items != 1) break;
      if (tag != "WORD") $fatal(1, "vector file: expected WORD, found %s", tag);
      if (words == MAX_WORDS) $fatal(1, "vector file holds more than %0d words", MAX_WORDS);
      items = $fscanf(
          fd,
          "%h %h %h %h %h %h %h",
          word_n[words],
          word_r[words],
          word_p[words],
          word_bypass_en[words],
          word_thr[words],
          word_beta[words],
          word_index[words]
      );
      if (items != 7) $fatal(1, "vector file: bad WORD line in word %0d", words);
      if (word_n[words] < `TSR_NMIN || word_n[words] > NMAX)
        $fatal(1, "vector file: n = %0d in word %0d", word_n[words], words);
      for (int s = 0; s < word_n[words]; s++) begin
        if ($fscanf(fd, "%h", word_rin[words][s]) != 1)
          $fatal(1, "vector file: R_in of word %0d symbol %0d", words, s);
      end
      for (int s = 0; s < word_n[words]; s++) begin
        if ($fscanf(fd, "%h %h", word_ext[words][s], word_dec[words][s]) != 2)
          $fatal(1, "vector file: W of word %0d symbol %0d", words, s);
      end
      if ($fscanf(fd, "%s %d", tag, word_failed[words]) != 2 || tag != "DONE")
        $fatal(1, "vector file: DONE of word %0d", words);
      words++;
    end
    $fclose(fd);
    if (words == 0) $fatal(1, "vector file %s holds no words", path);
  endtask

  function automatic bit same_mode(int a, int b);
    return word_n[a] == word_n[b] && word_r[a] == word_r[b] && word_p[a] == word_p[b] &&
        word_bypass_en[a] == word_bypass_en[b] && word_thr[a] == word_thr[b] &&
        word_beta[a] == word_beta[b];
  endfunction

  // Scoreboard
  int errors = 0;
  int checked_writes = 0;
  int checked_words = 0;
  int failed_words = 0;
  longint max_latency = 0;
  int sent_words = 0;
  int next_check = 0;
  int expect_sym = 0;
  longint cycle = 0;
  longint start_cycle[MAX_WORDS];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic report_error(input string text);
    errors++;
    if (errors <= MAX_ERRORS) $error("%s", text);
  endtask

  always @(posedge clk) begin
    if (rst_n && wr_valid) begin
      if (next_check >= sent_words) begin
        report_error($sformatf("write of symbol %0d with no word in flight", wr_sym));
      end else begin
        int w;
        w = next_check;
        checked_writes++;
        if (wr_word !== 6'(word_index[w]) || wr_sym !== 6'(expect_sym) ||
            wr_ext !== word_ext[w][expect_sym] || wr_dec !== word_dec[w][expect_sym]) begin
          report_error($sformatf(
                       "word %0d symbol %0d: got word %0d sym %0d W %09h dec %02h, expected W %09h dec %02h",
                       w,
                       expect_sym,
                       wr_word,
                       wr_sym,
                       wr_ext,
                       wr_dec,
                       word_ext[w][expect_sym],
                       word_dec[w][expect_sym]
                       ));
        end
        if (done !== (expect_sym == word_n[w] - 1)) begin
          report_error($sformatf("word %0d symbol %0d: done = %0b", w, expect_sym, done));
        end
        if (expect_sym == word_n[w] - 1) begin
          if (failed !== word_failed[w][0]) begin
            report_error($sformatf("word %0d: failed = %0b, expected %0d", w, failed, word_failed[w]
                         ));
          end
          if (cycle - start_cycle[w] > max_latency) max_latency = cycle - start_cycle[w];
          if (word_p[w] != 5 && cycle - start_cycle[w] > LATENCY_LIMIT) begin
            report_error($sformatf("word %0d: latency %0d cycles", w, cycle - start_cycle[w]));
          end
          failed_words += word_failed[w];
          checked_words++;
          next_check <= next_check + 1;
          expect_sym <= 0;
        end else begin
          expect_sym <= expect_sym + 1;
        end
      end
    end else if (rst_n && (done || failed)) begin
      report_error("done or failed without a write");
    end
  end

  // Driver: words of one mode back to back every II cycles, the engine drained
  // before the mode changes
  // send_word leaves its last symbol on the stream, and the caller idles the stream only before
  // a wait. Verilator 5.052 can commit the clear after the next word's first symbol when both
  // are assigned in the same time step from different loop levels, which dropped that symbol.
  task automatic send_word(input int w);
    start_cycle[w] <= cycle;
    sent_words <= w + 1;
    for (int s = 0; s < word_n[w]; s++) begin
      in_valid <= 1'b1;
      in_first <= (s == 0);
      in_last  <= (s == word_n[w] - 1);
      in_word  <= 6'(word_index[w]);
      in_rin   <= word_rin[w][s];
      @(posedge clk);
    end
  endtask

  task automatic idle_stream();
    in_valid <= 1'b0;
    in_first <= 1'b0;
    in_last  <= 1'b0;
  endtask

  task automatic drain();
    int waited = 0;
    while ((busy || next_check < sent_words) && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    if (waited == DRAIN_CYCLES) begin
      report_error($sformatf("engine did not drain: %0d of %0d words done", next_check, sent_words
                   ));
    end
  endtask

  initial begin
    string path;
    int seed;
    longint interval;
    int back_to_back;
    back_to_back = 0;
    if (!$value$plusargs("vectors=%s", path)) path = "build/engine/engine_vectors.txt";
    read_vectors(path);
    $display("tb_engine: %0d words from %s", words, path);

    in_valid = 1'b0;
    in_first = 1'b0;
    in_last = 1'b0;
    in_word = '0;
    in_rin = '0;
    mode_n = 6'(word_n[0]);
    mode_r = 3'(word_r[0]);
    mode_p = 3'(word_p[0]);
    mode_bypass_en = word_bypass_en[0][0];
    mode_thr = `TSR_THR_W'(word_thr[0]);
    beta = `TSR_BETA_W'(word_beta[0]);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int w = 0; w < words; w++) begin
      if (w > 0 && !same_mode(w, w - 1)) begin
        idle_stream();
        drain();
        repeat (2) @(posedge clk);
        mode_n <= 6'(word_n[w]);
        mode_r <= 3'(word_r[w]);
        mode_p <= 3'(word_p[w]);
        mode_bypass_en <= word_bypass_en[w][0];
        mode_thr <= `TSR_THR_W'(word_thr[w]);
        beta <= `TSR_BETA_W'(word_beta[w]);
        repeat (2) @(posedge clk);
      end else if (w > 0) begin
        interval = (word_p[w] == 5) ? 2 * `TSR_II : `TSR_II;
        if (cycle - start_cycle[w-1] < interval) idle_stream();
        while (cycle - start_cycle[w-1] < interval) @(posedge clk);
        back_to_back++;
      end
      send_word(w);
    end
    idle_stream();
    drain();
    repeat (20) @(posedge clk);

    if (checked_words != words) begin
      report_error($sformatf("%0d of %0d words checked", checked_words, words));
    end
    $display(
        "tb_engine: %0d words, %0d back to back, %0d writes checked, %0d failed words, latency up to %0d cycles, %0d errors",
        checked_words, back_to_back, checked_writes, failed_words, max_latency, errors);
    if (errors != 0) $error("tb_engine: FAILED with %0d errors", errors);
    else $display("tb_engine: PASSED");
    $finish;
  end

  initial begin
    #20000000;
    $fatal(1, "tb_engine: time-out");
  end

endmodule
