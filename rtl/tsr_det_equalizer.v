// 5 x 5 equalizer of one stripe, four z values (one stripe column) a cycle.
// A column counter reads a word of each of the eight raw rows around the stripe every eight
// columns and feeds one sample a row into a five-column window, so each stripe takes W + 2
// cycles and the next stripe's counter starts right behind it. Rows 4k + 2 and 4k + 3 are
// read a cycle before the others because they share banks with rows 4k and 4k + 1.
`include "tsr_det_defs.vh"

module tsr_det_equalizer (
    input clk,
    input rst_n,
    input [2*`TSR_DET_MODE_BITS-1:0] ctx_mode,
    output ready,
    input start,
    input start_ctx,
    input [`TSR_DET_STRIPE_W-1:0] start_stripe,
    input start_last,
    input [`TSR_DET_RAW_BANK_W-2:0] start_raw_slot_up,
    input [`TSR_DET_RAW_BANK_W-2:0] start_raw_slot,
    input [`TSR_DET_RAW_BANK_W-2:0] start_raw_slot_down,
    input [`TSR_DET_Z_SLOT_W-1:0] start_z_slot,
    output rd_done,
    output wr_done,
    output [2*`TSR_DET_STRIPE_ROWS-1:0] raw_rd_en,
    output [2*`TSR_DET_STRIPE_ROWS*`TSR_DET_RAW_BANK_W-1:0] raw_rd_slot,
    output [2*`TSR_DET_STRIPE_ROWS*`TSR_DET_RAW_ADDR_W-1:0] raw_rd_addr,
    input [2*`TSR_DET_STRIPE_ROWS*`TSR_DET_RAW_WORD_W-1:0] raw_rd_data,
    output z_wr_en,
    output [`TSR_DET_Z_SLOT_W-1:0] z_wr_slot,
    output [`TSR_DET_COL_ADDR_W-1:0] z_wr_addr,
    output [`TSR_DET_COL_WORD_W-1:0] z_wr_data
);

  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam STRIPE_W = `TSR_DET_STRIPE_W;
  localparam STRIPE_ROWS = `TSR_DET_STRIPE_ROWS;
  localparam COL_W = `TSR_DET_COL_W;
  localparam WORD_W = `TSR_DET_WORD_W;
  localparam BANK_W = `TSR_DET_RAW_BANK_W;
  localparam SLOT_W = BANK_W - 1;
  localparam ADDR_W = `TSR_DET_RAW_ADDR_W;
  localparam RAW_W = `TSR_DET_RAW_WORD_W;
  localparam Y_W = `TSR_DET_Y_W;
  localparam TAP_W = `TSR_DET_EQ_TAP_W;
  localparam TAPS = `TSR_DET_EQ_TAPS;
  localparam SHIFT = `TSR_DET_EQ_SHIFT;
  localparam ACC_W = `TSR_DET_EQ_ACC_W;
  localparam Z_W = `TSR_DET_Z_W;
  localparam Z_SLOT_W = `TSR_DET_Z_SLOT_W;

  // Eight raw rows 4k-2 to 4k+5, a five-column window of each
  localparam ROWS = 2 * STRIPE_ROWS;
  localparam SPAN = 5;
  localparam LANE_W = 3;
  localparam WINDOW_W = SPAN * Y_W;

  // Adder tree: 25 products and the rounding constant in 13 pair sums, then 4, then 1
  localparam PROD_W = 2 * Y_W;
  localparam SUM1_N = (TAPS + 1) / 2;
  localparam SUM1_W = PROD_W + 1;
  localparam SUM2_N = 4;
  localparam SUM2_W = SUM1_W + 2;  // two adder levels
  localparam [PROD_W-1:0] ROUND = 1 << (SHIFT - 1);

  localparam [H_W:0] TWO = 2;
  localparam [COL_W-1:0] COL_ONE = 1;
  localparam [COL_W-1:0] COL_TWO = 2;

  // Pending start
  reg pend_valid_reg;
  reg pend_ctx_reg;
  reg [STRIPE_W-1:0] pend_stripe_reg;
  reg [SLOT_W-1:0] pend_slot_up_reg;
  reg [SLOT_W-1:0] pend_slot_reg;
  reg [SLOT_W-1:0] pend_slot_down_reg;
  reg [Z_SLOT_W-1:0] pend_z_slot_reg;
  reg [W_W-1:0] pend_w_reg;
  reg [H_W-1:0] pend_h_reg;

  // Column counter of the stripe being read
  reg run_reg;
  reg ctx_reg;
  reg [COL_W-1:0] col_reg;
  reg [COL_W-1:0] col_end_reg;
  reg [W_W-1:0] w_reg;
  reg [WORD_W-1:0] words_reg;
  reg [WORD_W-1:0] last_word_reg;
  reg [ROWS-1:0] row_valid_reg;
  reg [SLOT_W-1:0] slot_up_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [SLOT_W-1:0] slot_down_reg;
  reg [Z_SLOT_W-1:0] z_slot_reg;

  wire [W_W-1:0] start_w = ctx_mode[start_ctx*MODE_BITS+`TSR_DET_MODE_W_LSB+:W_W];
  wire [H_W-1:0] start_h = ctx_mode[start_ctx*MODE_BITS+`TSR_DET_MODE_H_LSB+:H_W];
  wire col_at_end = (col_reg == col_end_reg);
  wire take = pend_valid_reg && (!run_reg || col_at_end);

  assign ready = rst_n && !pend_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
    end else if (start) begin
      pend_valid_reg <= 1'b1;
    end else if (take) begin
      pend_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      pend_ctx_reg <= start_ctx;
      pend_stripe_reg <= start_stripe;
      pend_slot_up_reg <= start_raw_slot_up;
      pend_slot_reg <= start_raw_slot;
      pend_slot_down_reg <= start_raw_slot_down;
      pend_z_slot_reg <= start_z_slot;
      pend_w_reg <= start_w;
      pend_h_reg <= start_h;
    end
  end

  // start_last is implied by H, which covers partial last stripes too
  wire unused_start_last = start_last;

  // Rows of the window inside the page: 0 <= 4k - 2 + i < H
  wire [H_W:0] stripe_row = {{(H_W - STRIPE_W - 1) {1'b0}}, pend_stripe_reg, 2'b00};
  wire [H_W:0] row_limit = {1'b0, pend_h_reg} + TWO;
  wire [ROWS-1:0] pend_row_valid;

  genvar i;
  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_valid
      localparam [H_W:0] OFFSET = i;
      wire [H_W:0] row = stripe_row + OFFSET;

      assign pend_row_valid[i] = (row >= TWO) && (row < row_limit);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else if (take) begin
      run_reg <= 1'b1;
    end else if (col_at_end) begin
      run_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      col_reg <= {COL_W{1'b0}};
    end else if (run_reg && !col_at_end) begin
      col_reg <= col_reg + COL_ONE;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      ctx_reg <= pend_ctx_reg;
      col_end_reg <= pend_w_reg + COL_ONE;
      w_reg <= pend_w_reg;
      words_reg <= pend_w_reg[W_W-1:LANE_W] + {5'd0, |pend_w_reg[LANE_W-1:0]};
      last_word_reg <= pend_w_reg[W_W-1:LANE_W] - {5'd0, ~|pend_w_reg[LANE_W-1:0]};
      row_valid_reg <= pend_row_valid;
      slot_up_reg <= pend_slot_up_reg;
      slot_reg <= pend_slot_reg;
      slot_down_reg <= pend_slot_down_reg;
      z_slot_reg <= pend_z_slot_reg;
    end
  end

  // Raw reads: word col/8 of every row, two rows of each bank a cycle apart
  wire [WORD_W-1:0] col_word = col_reg[COL_W-1:LANE_W];
  wire word_in_row = run_reg && (col_word < words_reg);
  wire early_phase = word_in_row && (col_reg[LANE_W-1:0] == 3'd0);
  wire late_phase = word_in_row && (col_reg[LANE_W-1:0] == 3'd1);

  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_rd
      localparam EARLY = (i == 4) || (i == 5);
      localparam [SLOT_W:0] PARITY = i % 2;
      localparam [0:0] ROW_BIT = (i < 2) || (i == 4) || (i == 5);
      wire [SLOT_W-1:0] slot = (i < 2) ? slot_up_reg : (i < 6) ? slot_reg : slot_down_reg;

      assign raw_rd_en[i] = row_valid_reg[i] && (EARLY ? early_phase : late_phase);
      assign raw_rd_slot[i*BANK_W+:BANK_W] = {slot, 1'b0} | PARITY;
      assign raw_rd_addr[i*ADDR_W+:ADDR_W] = {ROW_BIT, col_word};
    end
  endgenerate

  assign rd_done = late_phase && (col_word == last_word_reg);

  // Column tokens, three cycles from the counter to the window
  localparam DELAY = 3;

  reg [DELAY-1:0] tok_valid_reg;
  reg [DELAY*COL_W-1:0] tok_col_reg;
  reg [DELAY-1:0] tok_first_reg;
  reg [DELAY-1:0] tok_in_row_reg;
  reg [DELAY-1:0] tok_last_reg;
  reg [DELAY*ROWS-1:0] tok_row_valid_reg;
  reg [DELAY-1:0] tok_ctx_reg;
  reg [DELAY*Z_SLOT_W-1:0] tok_z_slot_reg;
  reg [ROWS-1:0] rd_en_d1_reg;
  reg [1:0] park_move_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_valid_reg <= {DELAY{1'b0}};
      rd_en_d1_reg  <= {ROWS{1'b0}};
      park_move_reg <= 2'b00;
    end else begin
      tok_valid_reg <= {tok_valid_reg[DELAY-2:0], run_reg};
      rd_en_d1_reg  <= raw_rd_en;
      park_move_reg <= rd_en_d1_reg[5:4];
    end
  end

  always @(posedge clk) begin
    if (run_reg) begin
      tok_col_reg[0+:COL_W] <= col_reg;
      tok_first_reg[0] <= (col_reg == {COL_W{1'b0}});
      tok_in_row_reg[0] <= (col_reg < {{(COL_W - W_W) {1'b0}}, w_reg});
      tok_last_reg[0] <= col_at_end;
      tok_row_valid_reg[0+:ROWS] <= row_valid_reg;
      tok_ctx_reg[0] <= ctx_reg;
      tok_z_slot_reg[0+:Z_SLOT_W] <= z_slot_reg;
    end
  end

  genvar d;
  generate
    for (d = 1; d < DELAY; d = d + 1) begin : g_tok
      always @(posedge clk) begin
        if (tok_valid_reg[d-1]) begin
          tok_col_reg[d*COL_W+:COL_W] <= tok_col_reg[(d-1)*COL_W+:COL_W];
          tok_first_reg[d] <= tok_first_reg[d-1];
          tok_in_row_reg[d] <= tok_in_row_reg[d-1];
          tok_last_reg[d] <= tok_last_reg[d-1];
          tok_row_valid_reg[d*ROWS+:ROWS] <= tok_row_valid_reg[(d-1)*ROWS+:ROWS];
          tok_ctx_reg[d] <= tok_ctx_reg[d-1];
          tok_z_slot_reg[d*Z_SLOT_W+:Z_SLOT_W] <= tok_z_slot_reg[(d-1)*Z_SLOT_W+:Z_SLOT_W];
        end
      end
    end
  endgenerate

  // Feed stage
  wire feed = tok_valid_reg[DELAY-1];
  wire [COL_W-1:0] feed_col = tok_col_reg[(DELAY-1)*COL_W+:COL_W];
  wire feed_first = tok_first_reg[DELAY-1];
  wire feed_in_row = tok_in_row_reg[DELAY-1];
  wire [ROWS-1:0] feed_row_valid = tok_row_valid_reg[(DELAY-1)*ROWS+:ROWS];
  wire feed_ctx = tok_ctx_reg[DELAY-1];
  wire [LANE_W-1:0] feed_lane = feed_col[LANE_W-1:0];

  wire [ROWS*WINDOW_W-1:0] window;

  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_row
      localparam EARLY = (i == 4) || (i == 5);
      wire [RAW_W-1:0] rd_data = raw_rd_data[i*RAW_W+:RAW_W];
      reg [RAW_W-1:0] word_reg;
      reg [WINDOW_W-1:0] window_reg;

      // The early rows park their word for a cycle
      if (EARLY) begin : g_early
        reg [RAW_W-1:0] park_reg;

        always @(posedge clk) begin
          if (rd_en_d1_reg[i]) begin
            park_reg <= rd_data;
          end
        end

        always @(posedge clk) begin
          if (park_move_reg[i-4]) begin
            word_reg <= park_reg;
          end
        end
      end else begin : g_late
        always @(posedge clk) begin
          if (rd_en_d1_reg[i]) begin
            word_reg <= rd_data;
          end
        end
      end

      wire [Y_W-1:0] lane_sample = word_reg[feed_lane*Y_W+:Y_W];
      wire [Y_W-1:0] sample = (feed_in_row && feed_row_valid[i]) ? lane_sample : {Y_W{1'b0}};

      // Columns left of the page start empty
      always @(posedge clk) begin
        if (feed) begin
          if (feed_first) begin
            window_reg <= {sample, {(WINDOW_W - Y_W) {1'b0}}};
          end else begin
            window_reg <= {sample, window_reg[WINDOW_W-1:Y_W]};
          end
        end
      end

      assign window[i*WINDOW_W+:WINDOW_W] = window_reg;
    end
  endgenerate

  // Taps of the stripe, taken with its first column
  reg  [TAPS*TAP_W-1:0] taps_reg;
  wire [TAPS*TAP_W-1:0] feed_taps = ctx_mode[feed_ctx*MODE_BITS+`TSR_DET_MODE_EQ_LSB+:TAPS*TAP_W];

  always @(posedge clk) begin
    if (feed && feed_first) begin
      taps_reg <= feed_taps;
    end
  end

  // Output column: the window holds columns c - 2 to c + 2
  reg s1_valid_reg;
  reg [COL_W-1:0] s1_col_reg;
  reg s1_last_reg;
  reg [Z_SLOT_W-1:0] s1_z_slot_reg;
  reg s2_valid_reg;
  reg [COL_W-1:0] s2_col_reg;
  reg s2_last_reg;
  reg [Z_SLOT_W-1:0] s2_z_slot_reg;
  reg s3_valid_reg;
  reg [COL_W-1:0] s3_col_reg;
  reg s3_last_reg;
  reg [Z_SLOT_W-1:0] s3_z_slot_reg;
  reg s4_valid_reg;
  reg [COL_W-1:0] s4_col_reg;
  reg s4_last_reg;
  reg [Z_SLOT_W-1:0] s4_z_slot_reg;
  reg z_wr_en_reg;
  reg [COL_W-1:0] z_wr_addr_reg;
  reg z_last_reg;
  reg [Z_SLOT_W-1:0] z_wr_slot_reg;

  wire feed_out = feed && !feed_first && (feed_col != COL_ONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      z_wr_en_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= feed_out;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      z_wr_en_reg  <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (feed_out) begin
      s1_col_reg <= feed_col - COL_TWO;
      s1_last_reg <= tok_last_reg[DELAY-1];
      s1_z_slot_reg <= tok_z_slot_reg[(DELAY-1)*Z_SLOT_W+:Z_SLOT_W];
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_col_reg <= s1_col_reg;
      s2_last_reg <= s1_last_reg;
      s2_z_slot_reg <= s1_z_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_col_reg <= s2_col_reg;
      s3_last_reg <= s2_last_reg;
      s3_z_slot_reg <= s2_z_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_col_reg <= s3_col_reg;
      s4_last_reg <= s3_last_reg;
      s4_z_slot_reg <= s3_z_slot_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      z_wr_addr_reg <= s4_col_reg;
      z_last_reg <= s4_last_reg;
      z_wr_slot_reg <= s4_z_slot_reg;
    end
  end

  // Four output rows; row j uses window rows j to j + 4
  genvar j;
  genvar t;
  generate
    for (j = 0; j < STRIPE_ROWS; j = j + 1) begin : g_out
      wire [(2*SUM1_N)*PROD_W-1:0] term;
      reg [SUM1_N*SUM1_W-1:0] sum1_reg;
      reg [SUM2_N*SUM2_W-1:0] sum2_reg;
      reg signed [ACC_W-1:0] acc_reg;
      reg [Z_W-1:0] z_reg;

      // Products f(a, b) y(4k + j + a, c + b)
      for (t = 0; t < TAPS; t = t + 1) begin : g_prod
        wire signed [TAP_W-1:0] tap = taps_reg[t*TAP_W+:TAP_W];
        wire signed [Y_W-1:0] y = window[(j+t/SPAN)*WINDOW_W+(t%SPAN)*Y_W+:Y_W];
        wire signed [PROD_W-1:0] prod = tap * y;

        assign term[t*PROD_W+:PROD_W] = prod;
      end

      assign term[TAPS*PROD_W+:PROD_W] = ROUND;

      // Pair sums with the multiplies
      for (t = 0; t < SUM1_N; t = t + 1) begin : g_sum1
        wire signed [PROD_W-1:0] lhs = term[(2*t)*PROD_W+:PROD_W];
        wire signed [PROD_W-1:0] rhs = term[(2*t+1)*PROD_W+:PROD_W];

        always @(posedge clk) begin
          if (s1_valid_reg) begin
            sum1_reg[t*SUM1_W+:SUM1_W] <= $signed(lhs) + $signed(rhs);
          end
        end
      end

      // 13 sums to 4, the last group padded with zeros
      wire [4*SUM2_N*SUM1_W-1:0] sum1_pad = {{((4 * SUM2_N - SUM1_N) * SUM1_W) {1'b0}}, sum1_reg};

      for (t = 0; t < SUM2_N; t = t + 1) begin : g_sum2
        wire [SUM1_W-1:0] a0 = sum1_pad[(4*t+0)*SUM1_W+:SUM1_W];
        wire [SUM1_W-1:0] a1 = sum1_pad[(4*t+1)*SUM1_W+:SUM1_W];
        wire [SUM1_W-1:0] a2 = sum1_pad[(4*t+2)*SUM1_W+:SUM1_W];
        wire [SUM1_W-1:0] a3 = sum1_pad[(4*t+3)*SUM1_W+:SUM1_W];
        wire [SUM2_W-1:0] pair0 = {{2{a0[SUM1_W-1]}}, a0} + {{2{a1[SUM1_W-1]}}, a1};
        wire [SUM2_W-1:0] pair1 = {{2{a2[SUM1_W-1]}}, a2} + {{2{a3[SUM1_W-1]}}, a3};

        always @(posedge clk) begin
          if (s2_valid_reg) begin
            sum2_reg[t*SUM2_W+:SUM2_W] <= pair0 + pair1;
          end
        end
      end

      // Final sum, rounding shift and saturation
      wire signed [SUM2_W-1:0] b0 = sum2_reg[0*SUM2_W+:SUM2_W];
      wire signed [SUM2_W-1:0] b1 = sum2_reg[1*SUM2_W+:SUM2_W];
      wire signed [SUM2_W-1:0] b2 = sum2_reg[2*SUM2_W+:SUM2_W];
      wire signed [SUM2_W-1:0] b3 = sum2_reg[3*SUM2_W+:SUM2_W];
      wire signed [ ACC_W-1:0] half0 = b0 + b1;
      wire signed [ ACC_W-1:0] half1 = b2 + b3;

      always @(posedge clk) begin
        if (s3_valid_reg) begin
          acc_reg <= half0 + half1;
        end
      end

      wire [ACC_W-SHIFT-1:0] scaled = acc_reg[ACC_W-1:SHIFT];
      wire [SHIFT-1:0] unused_fraction = acc_reg[SHIFT-1:0];
      wire fits =
          (scaled[ACC_W-SHIFT-1:Z_W-1] == {(ACC_W - SHIFT - Z_W + 1) {scaled[ACC_W-SHIFT-1]}});
      wire [Z_W-1:0] z_sat = fits ? scaled[Z_W-1:0] :
          {scaled[ACC_W-SHIFT-1], {(Z_W - 1) {~scaled[ACC_W-SHIFT-1]}}};

      always @(posedge clk) begin
        if (s4_valid_reg) begin
          z_reg <= z_sat;
        end
      end

      assign z_wr_data[j*Z_W+:Z_W] = z_reg;
    end
  endgenerate

  assign z_wr_en   = z_wr_en_reg;
  assign z_wr_slot = z_wr_slot_reg;
  assign z_wr_addr = z_wr_addr_reg;
  assign wr_done   = z_wr_en_reg && z_last_reg;

endmodule
