// Unit testbench of the cross-syndrome accumulator against directly computed syndromes
`include "tsr_defs.vh"

module tb_xsyn;

  `include "tsr_gf.vh"

  parameter ENGINES = 4;
  localparam XS_LAT = 4;
  localparam SYN_W = `TSR_SYN_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [5:0] act_n = 6'd63;
  logic [2:0] act_r = 3'd7;
  logic start = 1'b0;
  logic [ENGINES-1:0] wr_valid = '0;
  logic [ENGINES*6-1:0] wr_word = '0;
  logic [ENGINES*6-1:0] wr_sym = '0;
  logic [ENGINES*6-1:0] wr_dec = '0;
  wire zero;

  always #1 clk = !clk;

  tsr_xsyn_acc #(
      .ENGINES(ENGINES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .act_n(act_n),
      .act_r(act_r),
      .start(start),
      .wr_valid(wr_valid),
      .wr_word(wr_word),
      .wr_sym(wr_sym),
      .wr_dec(wr_dec),
      .zero(zero)
  );

  logic [5:0] frame[0:62][0:62];
  int errors = 0;
  int checks = 0;

  // Syndrome l of the word of the other direction at position s
  function automatic logic [5:0] reference_syndrome(int n, bit cols, int s, int l);
    logic [5:0] sum = '0;
    for (int w = 0; w < n; w++) begin
      logic [5:0] symbol = cols ? frame[s][w] : frame[w][s];
      sum ^= gf_mul(symbol, gf_alpha_pow(6'((l * (n - 1 - w)) % 63)));
    end
    return sum;
  endfunction

  // Every row (rows = 1) or every column a multiple of the generator polynomial of r roots
  task automatic fill_codewords(int n, int code_r, bit rows);
    logic [5:0] generator[0:7];
    logic [5:0] word[0:62];
    for (int d = 0; d < 8; d++) generator[d] = '0;
    generator[0] = 6'd1;
    for (int root = 1; root <= code_r; root++) begin
      logic [5:0] a = gf_alpha_pow(6'(root));
      for (int d = root; d >= 1; d--) generator[d] = generator[d-1] ^ gf_mul(generator[d], a);
      generator[0] = gf_mul(generator[0], a);
    end
    for (int v = 0; v < n; v++) begin
      for (int d = 0; d < n; d++) word[d] = '0;
      for (int m = 0; m < n - code_r; m++) begin
        logic [5:0] coefficient = 6'($urandom_range(0, 63));
        for (int d = 0; d <= code_r; d++) word[m+d] ^= gf_mul(coefficient, generator[d]);
      end
      // symbol u of the word has degree n-1-u
      for (int u = 0; u < n; u++) begin
        if (rows) frame[v][u] = word[n-1-u];
        else frame[u][v] = word[n-1-u];
      end
    end
  endtask

  task automatic fill_random(int n, int density);
    for (int i = 0; i < 63; i++) begin
      for (int j = 0; j < 63; j++) begin
        frame[i][j] = ($urandom_range(0, 99) < density) ? 6'($urandom_range(1, 63)) : 6'd0;
      end
    end
  endtask

  // One half-iteration of writes, groups in order with random gaps
  task automatic run_half(int n, int r, bit cols, string name);
    bit expect_zero = 1'b1;
    int groups = (n + ENGINES - 1) / ENGINES;
    act_n <= 6'(n);
    act_r <= 3'(r);
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    repeat ($urandom_range(0, 3)) @(posedge clk);
    for (int g = 0; g < groups; g++) begin
      for (int s = 0; s < n; s++) begin
        for (int e = 0; e < ENGINES; e++) begin
          int w = g * ENGINES + e;
          wr_valid[e] <= (w < n);
          wr_word[e*6+:6] <= 6'(w);
          wr_sym[e*6+:6] <= (w < n) ? 6'(s) : 6'($urandom_range(0, 63));
          wr_dec[e*6+:6] <= (w >= n) ? 6'($urandom_range(0, 63)) : cols ? frame[s][w] : frame[w][s];
        end
        @(posedge clk);
      end

      // Clear wr_valid only where a gap follows. Verilator can commit a second nonblocking
      // assignment of the same time step ahead of the first, which dropped the next group's
      // first write.
      repeat ($urandom_range(0, 8)) begin
        wr_valid <= '0;
        @(posedge clk);
      end
    end
    wr_valid <= '0;

    // Writes are done; zero is due XS_LAT cycles after the last one
    repeat (XS_LAT) @(posedge clk);
    @(negedge clk);
    for (int s = 0; s < n; s++) begin
      for (int l = 1; l <= 7; l++) begin
        logic [5:0] expected = reference_syndrome(n, cols, s, l);
        if (dut.syndrome_reg[s][(l-1)*6+:6] !== expected) begin
          errors++;
          if (errors < 10)
            $error(
                "%s: entry %0d syndrome %0d is %h, expected %h",
                name,
                s,
                l,
                dut.syndrome_reg[s][(l-1)*6+:6],
                expected
            );
        end
        if (l <= r && expected != 0) expect_zero = 1'b0;
      end
    end
    checks++;
    if (zero !== expect_zero) begin
      errors++;
      $error("%s: zero is %b, expected %b", name, zero, expect_zero);
    end
    $display("%s: n %0d r %0d %s zero %b", name, n, r, cols ? "cols" : "rows", zero);
  endtask

  initial begin
    int n;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Empty frame
    fill_random(63, 0);
    run_half(63, 7, 1'b0, "all zero");

    // One nonzero symbol in each position class
    fill_random(63, 0);
    frame[62][0] = 6'd1;
    run_half(63, 3, 1'b0, "single symbol");

    // Random decisions, rows and columns, every n class
    for (int trial = 0; trial < 8; trial++) begin
      n = $urandom_range(32, 63);
      fill_random(n, 50);
      run_half(n, 3 + 2 * $urandom_range(0, 2), trial[0], "random");
    end

    // Codewords of the other direction give zero for every r up to the code's
    for (int trial = 0; trial < 6; trial++) begin
      int code_r;
      code_r = 3 + 2 * (trial % 3);
      n = (trial < 3) ? 63 : $urandom_range(32, 62);
      fill_codewords(n, code_r, trial[0]);
      run_half(n, code_r, trial[0], "codewords");
      run_half(n, 3, trial[0], "codewords, lower r");
    end

    // A code of three roots checked with r = 7 is not zero
    fill_codewords(45, 3, 1'b1);
    run_half(45, 7, 1'b1, "codewords, higher r");
    if (zero !== 1'b0) begin
      errors++;
      $error("r = 3 codewords passed a check of r = 7");
    end

    // One error in a codeword frame
    fill_codewords(57, 5, 1'b0);
    frame[13][29] ^= 6'd4;
    run_half(57, 5, 1'b0, "codewords with an error");
    if (zero !== 1'b0) begin
      errors++;
      $error("an error was not seen");
    end

    if (checks != 24) begin
      errors++;
      $error("ran %0d checks, expected 24", checks);
    end
    if (errors == 0) $display("TEST PASSED tb_xsyn: %0d half-iterations", checks);
    else $error("TEST FAILED tb_xsyn: %0d errors", errors);
    $finish;
  end

endmodule
