// One detector stage: cancellation of the rows above and below, then four row detectors.
// A column counter reads z and, past stage 1, the previous stage's LLRs of rows 4k - 1 to
// 4k + 4, turns the LLRs into estimates and keeps them in a three-column window. Each
// stripe takes W + 1 cycles, and the next one follows at once, so the row detectors see
// rows with at most one idle cycle between them. The write slot of every started stripe
// waits in a small queue until its last LLR column leaves the detectors.
`include "tsr_det_defs.vh"

module tsr_det_stage #(
    parameter STAGE = 1
) (
    input clk,
    input rst_n,
    input [2*`TSR_DET_MODE_BITS-1:0] ctx_mode,
    output ready,
    input start,
    input start_ctx,
    input [`TSR_DET_STRIPE_W-1:0] start_stripe,
    input start_last,
    input [`TSR_DET_Z_SLOT_W-1:0] start_z_slot,
    input [`TSR_DET_LLR_SLOT_W-1:0] start_prev_slot_up,
    input [`TSR_DET_LLR_SLOT_W-1:0] start_prev_slot,
    input [`TSR_DET_LLR_SLOT_W-1:0] start_prev_slot_down,
    input [`TSR_DET_LLR_SLOT_W-1:0] start_wr_slot,
    output rd_done,
    output wr_done,
    output z_rd_en,
    output [`TSR_DET_Z_SLOT_W-1:0] z_rd_slot,
    output [`TSR_DET_COL_ADDR_W-1:0] z_rd_addr,
    input [`TSR_DET_COL_WORD_W-1:0] z_rd_data,
    output [2:0] prev_rd_en,
    output [3*`TSR_DET_LLR_SLOT_W-1:0] prev_rd_slot,
    output [3*`TSR_DET_COL_ADDR_W-1:0] prev_rd_addr,
    input [3*`TSR_DET_COL_WORD_W-1:0] prev_rd_data,
    output llr_wr_en,
    output [`TSR_DET_LLR_SLOT_W-1:0] llr_wr_slot,
    output [`TSR_DET_COL_ADDR_W-1:0] llr_wr_addr,
    output [`TSR_DET_COL_WORD_W-1:0] llr_wr_data
);

  `include "tsr_det_est_table.vh"

  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam CTXS = `TSR_DET_CTXS;
  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam STRIPE_W = `TSR_DET_STRIPE_W;
  localparam ROWS = `TSR_DET_STRIPE_ROWS;
  localparam COL_W = `TSR_DET_COL_W;
  localparam Z_W = `TSR_DET_Z_W;
  localparam Z_SLOT_W = `TSR_DET_Z_SLOT_W;
  localparam LLR_SLOT_W = `TSR_DET_LLR_SLOT_W;
  localparam ADDR_W = `TSR_DET_COL_ADDR_W;
  localparam WORD_W = `TSR_DET_COL_WORD_W;
  localparam TAP_W = `TSR_DET_TGT_TAP_W;
  localparam EST_W = `TSR_DET_EST_W;
  localparam SHIFT = `TSR_DET_CANCEL_SHIFT;
  localparam U_W = `TSR_DET_U_W;
  localparam LLR_W = `TSR_DET_LLR_W;
  localparam WEIGHT_W = `TSR_DET_WEIGHT_W;
  localparam TGT_W = `TSR_DET_TGT_TAPS * TAP_W;

  // Estimates of rows 4k - 1 to 4k + 4 over columns c - 1 to c + 1
  localparam M_ROWS = ROWS + 2;
  localparam SPAN = 3;
  localparam M_WINDOW_W = SPAN * EST_W;

  // Cancellation: six products of 8 x 6 bits, summed in 15 bits
  localparam PROD_W = TAP_W + EST_W;
  localparam PAIR_W = PROD_W + 1;
  localparam CANCEL_W = PROD_W + 1;
  localparam RC_W = CANCEL_W - SHIFT;
  localparam DIFF_W = RC_W + 1;
  localparam [CANCEL_W-1:0] ROUND = 1 << (SHIFT - 1);

  // Stripes started and not yet written
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_PTR_W = 3;
  localparam ENTRY_W = ROWS + LLR_SLOT_W;

  localparam [COL_W-1:0] COL_ONE = 1;

  // Write-slot queue
  reg [QUEUE_PTR_W:0] queue_count_reg;
  reg [QUEUE_PTR_W-1:0] queue_wr_ptr_reg;
  reg [QUEUE_PTR_W-1:0] queue_rd_ptr_reg;
  reg [QUEUE_DEPTH*ENTRY_W-1:0] queue_reg;

  // Pending start
  reg pend_valid_reg;
  reg pend_ctx_reg;
  reg pend_first_reg;
  reg pend_last_reg;
  reg [Z_SLOT_W-1:0] pend_z_slot_reg;
  reg [LLR_SLOT_W-1:0] pend_slot_up_reg;
  reg [LLR_SLOT_W-1:0] pend_slot_reg;
  reg [LLR_SLOT_W-1:0] pend_slot_down_reg;
  reg [W_W-1:0] pend_w_reg;
  reg [ROWS-1:0] pend_row_valid_reg;

  // Column counter of the stripe being read
  reg run_reg;
  reg ctx_reg;
  reg [COL_W-1:0] col_reg;
  reg [COL_W-1:0] col_end_reg;
  reg up_valid_reg;
  reg down_valid_reg;
  reg [ROWS-1:0] row_valid_reg;
  reg [Z_SLOT_W-1:0] z_slot_reg;
  reg [LLR_SLOT_W-1:0] slot_up_reg;
  reg [LLR_SLOT_W-1:0] slot_reg;
  reg [LLR_SLOT_W-1:0] slot_down_reg;

  wire queue_full = (queue_count_reg == QUEUE_DEPTH);
  wire col_at_end = (col_reg == col_end_reg);
  wire take = pend_valid_reg && (!run_reg || col_at_end);

  assign ready = rst_n && !pend_valid_reg && !queue_full;

  // Rows 4k + i of the stripe inside the page
  wire [ W_W-1:0] start_w = ctx_mode[start_ctx*MODE_BITS+`TSR_DET_MODE_W_LSB+:W_W];
  wire [ H_W-1:0] start_h = ctx_mode[start_ctx*MODE_BITS+`TSR_DET_MODE_H_LSB+:H_W];
  wire [ H_W-1:0] start_row = {{(H_W - STRIPE_W - 2) {1'b0}}, start_stripe, 2'b00};
  wire [ROWS-1:0] start_row_valid;

  genvar i;
  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_row_valid
      localparam [H_W-1:0] OFFSET = i;

      assign start_row_valid[i] = (start_row + OFFSET) < start_h;
    end
  endgenerate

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
      pend_first_reg <= (start_stripe == {STRIPE_W{1'b0}});
      pend_last_reg <= start_last;
      pend_z_slot_reg <= start_z_slot;
      pend_slot_up_reg <= start_prev_slot_up;
      pend_slot_reg <= start_prev_slot;
      pend_slot_down_reg <= start_prev_slot_down;
      pend_w_reg <= start_w;
      pend_row_valid_reg <= start_row_valid;
    end
  end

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
      col_end_reg <= pend_w_reg;
      up_valid_reg <= !pend_first_reg;
      down_valid_reg <= !pend_last_reg;
      row_valid_reg <= pend_row_valid_reg;
      z_slot_reg <= pend_z_slot_reg;
      slot_up_reg <= pend_slot_up_reg;
      slot_reg <= pend_slot_reg;
      slot_down_reg <= pend_slot_down_reg;
    end
  end

  // Reads of columns 0 to W - 1; the extra cycle at W shifts in the column past the page
  wire read_col = run_reg && !col_at_end;
  wire [COL_W-1:0] col_before_end = col_end_reg - COL_ONE;

  assign rd_done   = read_col && (col_reg == col_before_end);
  assign z_rd_en   = read_col;
  assign z_rd_slot = z_slot_reg;
  assign z_rd_addr = col_reg;

  // Column tokens: d1 has the read data, c1 to c3 form u
  reg d1_valid_reg;
  reg [COL_W-1:0] d1_col_reg;
  reg d1_first_reg;
  reg d1_in_row_reg;
  reg d1_last_reg;
  reg d1_ctx_reg;
  reg d1_up_valid_reg;
  reg d1_down_valid_reg;
  reg [ROWS-1:0] d1_row_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= run_reg;
    end
  end

  always @(posedge clk) begin
    if (run_reg) begin
      d1_col_reg <= col_reg;
      d1_first_reg <= (col_reg == {COL_W{1'b0}});
      d1_in_row_reg <= !col_at_end;
      d1_last_reg <= col_at_end;
      d1_ctx_reg <= ctx_reg;
      d1_up_valid_reg <= up_valid_reg;
      d1_down_valid_reg <= down_valid_reg;
      d1_row_valid_reg <= row_valid_reg;
    end
  end

  // z of columns c + 1 and c
  reg [WORD_W-1:0] z_next_reg;
  reg [WORD_W-1:0] z_reg;

  always @(posedge clk) begin
    if (d1_valid_reg) begin
      z_next_reg <= z_rd_data;
      z_reg <= z_next_reg;
    end
  end

  // The window holds columns c - 1 to c + 1 after the shift of column c + 1
  wire d1_out = d1_valid_reg && !d1_first_reg;
  wire [M_ROWS*M_WINDOW_W-1:0] m_window;

  generate
    if (STAGE > 1) begin : g_prev
      wire [M_ROWS-1:0] m_valid = {d1_down_valid_reg, d1_row_valid_reg, d1_up_valid_reg};
      wire [M_ROWS*LLR_W-1:0] prev_llr = {
        prev_rd_data[2*WORD_W+:LLR_W],
        prev_rd_data[WORD_W+:ROWS*LLR_W],
        prev_rd_data[WORD_W-LLR_W+:LLR_W]
      };
      wire [2*(WORD_W-LLR_W)-1:0] unused_prev_rd_data = {
        prev_rd_data[3*WORD_W-1:2*WORD_W+LLR_W], prev_rd_data[WORD_W-LLR_W-1:0]
      };

      assign prev_rd_en[0] = read_col && up_valid_reg;
      assign prev_rd_en[1] = read_col;
      assign prev_rd_en[2] = read_col && down_valid_reg;
      assign prev_rd_slot  = {slot_down_reg, slot_reg, slot_up_reg};
      assign prev_rd_addr  = {col_reg, col_reg, col_reg};

      for (i = 0; i < M_ROWS; i = i + 1) begin : g_m
        reg [M_WINDOW_W-1:0] m_window_reg;
        wire [EST_W-1:0] m_raw = tsr_det_est(prev_llr[i*LLR_W+:LLR_W]);
        wire [EST_W-1:0] m = (d1_in_row_reg && m_valid[i]) ? m_raw : {EST_W{1'b0}};

        // Columns left of the page start empty
        always @(posedge clk) begin
          if (d1_valid_reg) begin
            if (d1_first_reg) begin
              m_window_reg <= {m, {(M_WINDOW_W - EST_W) {1'b0}}};
            end else begin
              m_window_reg <= {m, m_window_reg[M_WINDOW_W-1:EST_W]};
            end
          end
        end

        assign m_window[i*M_WINDOW_W+:M_WINDOW_W] = m_window_reg;
      end
    end else begin : g_first
      wire [3*WORD_W-1:0] unused_prev_rd_data = prev_rd_data;
      wire [3*LLR_SLOT_W-1:0] unused_prev_slots = {slot_down_reg, slot_reg, slot_up_reg};
      wire [ROWS+2:0] unused_valid = {
        d1_up_valid_reg, d1_down_valid_reg, d1_in_row_reg, d1_row_valid_reg
      };

      assign prev_rd_en = 3'b000;
      assign prev_rd_slot = {3 * LLR_SLOT_W{1'b0}};
      assign prev_rd_addr = {3 * ADDR_W{1'b0}};
      assign m_window = {M_ROWS * M_WINDOW_W{1'b0}};
    end
  endgenerate

  // Off-row taps h(-1, b) and h(1, b), taken with the stripe's first column
  reg [2*SPAN*TAP_W-1:0] cancel_taps_reg;
  wire [TGT_W-1:0] d1_tgt = ctx_mode[d1_ctx_reg*MODE_BITS+`TSR_DET_MODE_TGT_LSB+:TGT_W];
  wire [SPAN*TAP_W-1:0] unused_d1_tgt = d1_tgt[SPAN*TAP_W+:SPAN*TAP_W];

  always @(posedge clk) begin
    if (d1_valid_reg && d1_first_reg) begin
      cancel_taps_reg <= {d1_tgt[2*SPAN*TAP_W+:SPAN*TAP_W], d1_tgt[0+:SPAN*TAP_W]};
    end
  end

  // u pipeline tokens
  reg c1_valid_reg;
  reg c1_first_reg;
  reg c1_last_reg;
  reg c1_ctx_reg;
  reg [WORD_W-1:0] c1_z_reg;
  reg c2_valid_reg;
  reg c2_first_reg;
  reg c2_last_reg;
  reg c2_ctx_reg;
  reg [WORD_W-1:0] c2_z_reg;
  reg c3_valid_reg;
  reg c3_first_reg;
  reg c3_last_reg;
  reg c3_ctx_reg;
  reg in_valid_reg;
  reg in_first_reg;
  reg in_last_reg;
  reg in_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c1_valid_reg <= 1'b0;
      c2_valid_reg <= 1'b0;
      c3_valid_reg <= 1'b0;
      in_valid_reg <= 1'b0;
    end else begin
      c1_valid_reg <= d1_out;
      c2_valid_reg <= c1_valid_reg;
      c3_valid_reg <= c2_valid_reg;
      in_valid_reg <= c3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (d1_out) begin
      c1_first_reg <= (d1_col_reg == COL_ONE);
      c1_last_reg  <= d1_last_reg;
      c1_ctx_reg   <= d1_ctx_reg;
    end
  end

  always @(posedge clk) begin
    if (c1_valid_reg) begin
      c1_z_reg <= z_reg;
      c2_first_reg <= c1_first_reg;
      c2_last_reg <= c1_last_reg;
      c2_ctx_reg <= c1_ctx_reg;
    end
  end

  always @(posedge clk) begin
    if (c2_valid_reg) begin
      c2_z_reg <= c1_z_reg;
      c3_first_reg <= c2_first_reg;
      c3_last_reg <= c2_last_reg;
      c3_ctx_reg <= c2_ctx_reg;
    end
  end

  always @(posedge clk) begin
    if (c3_valid_reg) begin
      in_first_reg <= c3_first_reg;
      in_last_reg  <= c3_last_reg;
      in_ctx_reg   <= c3_ctx_reg;
    end
  end

  // In-row taps h(0, -1), h(0, 0), h(0, 1) and the stage's weight of both contexts
  localparam WEIGHT_LSB = `TSR_DET_MODE_WEIGHT_LSB + (STAGE - 1) * WEIGHT_W;
  wire [CTXS*SPAN*TAP_W-1:0] row_taps;
  wire [  CTXS*WEIGHT_W-1:0] row_weight;

  generate
    for (i = 0; i < CTXS; i = i + 1) begin : g_ctx
      assign row_taps[i*SPAN*TAP_W+:SPAN*TAP_W] =
          ctx_mode[i*MODE_BITS+`TSR_DET_MODE_TGT_LSB+SPAN*TAP_W+:SPAN*TAP_W];
      assign row_weight[i*WEIGHT_W+:WEIGHT_W] = ctx_mode[i*MODE_BITS+WEIGHT_LSB+:WEIGHT_W];
    end
  endgenerate

  // u of the four rows and their detectors
  wire [ROWS-1:0] out_valid;
  wire [ROWS-1:0] out_first;
  wire [ROWS-1:0] out_last;
  wire [ROWS*LLR_W-1:0] out_llr;

  genvar b;
  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_det
      reg [3*PAIR_W-1:0] pair_reg;
      reg [RC_W-1:0] rc_reg;
      reg [U_W-1:0] u_reg;

      // h(-1, b) m(4k + i - 1, c + b) + h(1, b) m(4k + i + 1, c + b)
      for (b = 0; b < SPAN; b = b + 1) begin : g_pair
        wire signed [TAP_W-1:0] tap_up = cancel_taps_reg[b*TAP_W+:TAP_W];
        wire signed [TAP_W-1:0] tap_down = cancel_taps_reg[(SPAN+b)*TAP_W+:TAP_W];
        wire signed [EST_W-1:0] m_up = m_window[i*M_WINDOW_W+b*EST_W+:EST_W];
        wire signed [EST_W-1:0] m_down = m_window[(i+2)*M_WINDOW_W+b*EST_W+:EST_W];
        wire signed [PROD_W-1:0] prod_up = tap_up * m_up;
        wire signed [PROD_W-1:0] prod_down = tap_down * m_down;
        wire [PAIR_W-1:0] pair = {prod_up[PROD_W-1], prod_up} + {prod_down[PROD_W-1], prod_down};

        always @(posedge clk) begin
          if (c1_valid_reg) begin
            pair_reg[b*PAIR_W+:PAIR_W] <= pair;
          end
        end
      end

      // rnd(cancel, 4)
      wire [CANCEL_W-1:0] cancel = pair_reg[0*PAIR_W+:PAIR_W] + pair_reg[1*PAIR_W+:PAIR_W] +
          pair_reg[2*PAIR_W+:PAIR_W] + ROUND;
      wire [SHIFT-1:0] unused_fraction = cancel[SHIFT-1:0];

      always @(posedge clk) begin
        if (c2_valid_reg) begin
          rc_reg <= cancel[CANCEL_W-1:SHIFT];
        end
      end

      // u = sat_9(z - rnd(cancel, 4))
      wire [Z_W-1:0] z = c2_z_reg[i*Z_W+:Z_W];
      wire [DIFF_W-1:0] diff = {{(DIFF_W - Z_W) {z[Z_W-1]}}, z} - {rc_reg[RC_W-1], rc_reg};
      wire fits = (diff[DIFF_W-1:U_W-1] == {(DIFF_W - U_W + 1) {diff[DIFF_W-1]}});
      wire [U_W-1:0] u_sat = fits ? diff[U_W-1:0] : {diff[DIFF_W-1], {(U_W - 1) {~diff[DIFF_W-1]}}};

      always @(posedge clk) begin
        if (c3_valid_reg) begin
          u_reg <= u_sat;
        end
      end

      tsr_det_row_det u_row_det (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(in_valid_reg),
          .in_first(in_first_reg),
          .in_last(in_last_reg),
          .in_u(u_reg),
          .in_ctx(in_ctx_reg),
          .ctx_taps(row_taps),
          .ctx_weight(row_weight),
          .out_valid(out_valid[i]),
          .out_first(out_first[i]),
          .out_last(out_last[i]),
          .out_llr(out_llr[i*LLR_W+:LLR_W])
      );
    end
  endgenerate

  // The four detectors run in step, so row 0 frames the column
  wire [ROWS-2:0] unused_out_valid = out_valid[ROWS-1:1];
  wire [ROWS-2:0] unused_out_first = out_first[ROWS-1:1];
  wire [ROWS-2:0] unused_out_last = out_last[ROWS-1:1];

  // LLR writes; rows past the page's last row are written as zero
  wire [ENTRY_W-1:0] queue_head = queue_reg[queue_rd_ptr_reg*ENTRY_W+:ENTRY_W];
  wire [ROWS-1:0] head_row_valid = queue_head[LLR_SLOT_W+:ROWS];
  wire [WORD_W-1:0] row_mask;

  generate
    for (i = 0; i < ROWS; i = i + 1) begin : g_mask
      assign row_mask[i*LLR_W+:LLR_W] = {LLR_W{head_row_valid[i]}};
    end
  endgenerate

  reg llr_wr_en_reg;
  reg llr_last_reg;
  reg [LLR_SLOT_W-1:0] llr_wr_slot_reg;
  reg [ADDR_W-1:0] llr_wr_addr_reg;
  reg [WORD_W-1:0] llr_wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      llr_wr_en_reg <= 1'b0;
    end else begin
      llr_wr_en_reg <= out_valid[0];
    end
  end

  always @(posedge clk) begin
    if (out_valid[0]) begin
      llr_last_reg <= out_last[0];
      llr_wr_slot_reg <= queue_head[LLR_SLOT_W-1:0];
      llr_wr_addr_reg <= out_first[0] ? {ADDR_W{1'b0}} : llr_wr_addr_reg + COL_ONE;
      llr_wr_data_reg <= out_llr & row_mask;
    end
  end

  assign llr_wr_en = llr_wr_en_reg;
  assign llr_wr_slot = llr_wr_slot_reg;
  assign llr_wr_addr = llr_wr_addr_reg;
  assign llr_wr_data = llr_wr_data_reg;
  assign wr_done = llr_wr_en_reg && llr_last_reg;

  // The head leaves with the stripe's last LLR column
  wire queue_push = start;
  wire queue_pop = out_valid[0] && out_last[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg  <= {(QUEUE_PTR_W + 1) {1'b0}};
      queue_wr_ptr_reg <= {QUEUE_PTR_W{1'b0}};
      queue_rd_ptr_reg <= {QUEUE_PTR_W{1'b0}};
    end else begin
      if (queue_push && !queue_pop) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
      if (queue_push) begin
        queue_wr_ptr_reg <= queue_wr_ptr_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr_reg <= queue_rd_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push) begin
      queue_reg[queue_wr_ptr_reg*ENTRY_W+:ENTRY_W] <= {start_row_valid, start_wr_slot};
    end
  end

endmodule
