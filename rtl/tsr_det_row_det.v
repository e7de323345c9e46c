// Max-log-MAP detector of one row, one cell a cycle, with a fixed latency of 72 cycles.
// Cells go into a history of 64 slots, one slot a cycle while the detector is busy. The run of
// each window starts 31 cycles after its first cell, in one of two backward units, which writes
// its state metrics into a metric store of the same 64 slots. The forward recursion reads the
// history 64 cycles late, meets every cell's backward metrics there in forward order, and the
// difference of the two best sums is weighted, rounded and saturated to the LLR. A slot keeps
// the sample, its marks and its page context, and the taps and weight come from that context
// wherever the slot is read.
`include "tsr_det_defs.vh"

module tsr_det_row_det (
    input clk,
    input rst_n,
    input in_valid,
    input in_first,
    input in_last,
    input [`TSR_DET_U_W-1:0] in_u,
    input in_ctx,
    input [`TSR_DET_CTXS*3*`TSR_DET_TGT_TAP_W-1:0] ctx_taps,
    input [`TSR_DET_CTXS*`TSR_DET_WEIGHT_W-1:0] ctx_weight,
    output out_valid,
    output out_first,
    output out_last,
    output [`TSR_DET_LLR_W-1:0] out_llr
);

  localparam U_W = `TSR_DET_U_W;
  localparam TAP_W = `TSR_DET_TGT_TAP_W;
  localparam TAPS_W = 3 * TAP_W;
  localparam WEIGHT_W = `TSR_DET_WEIGHT_W;
  localparam G_W = `TSR_DET_GAMMA_W;
  localparam DELTA_W = G_W + 1;
  localparam M_W = `TSR_DET_D_W;
  localparam REL_W = M_W - 1;
  localparam LLR_W = `TSR_DET_LLR_W;
  localparam COL_W = `TSR_DET_COL_W;
  localparam WIN = `TSR_DET_WIN;

  // History and metric store: slots of one cycle each
  localparam SLOT_W = 6;
  localparam SLOTS = 64;
  localparam RUN_W = 5;
  localparam [SLOT_W-1:0] HEAD_AGE = 2 * WIN - 1;
  localparam [RUN_W-1:0] RUN_FULL = 2 * WIN - 1;
  localparam [7:0] BUSY_CYCLES = SLOTS;

  // Weighting
  localparam PART_W = WEIGHT_W / 3;
  localparam PROD_W = M_W + PART_W;
  localparam SUM_W = M_W + WEIGHT_W;
  localparam SHIFT = `TSR_DET_WEIGHT_SHIFT;
  localparam Q_W = SUM_W - SHIFT;

  // Busy window: the history advances until the last cell has been read by the forward side
  reg [7:0] busy_count_reg;
  reg [SLOT_W-1:0] slot_ptr_reg;
  reg [COL_W-1:0] col_reg;

  wire busy = in_valid || (busy_count_reg != 8'd0);
  wire [COL_W-1:0] col_now = in_first ? {COL_W{1'b0}} : col_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_count_reg <= 8'd0;
      slot_ptr_reg <= {SLOT_W{1'b0}};
      col_reg <= {COL_W{1'b0}};
    end else begin
      if (in_valid) begin
        busy_count_reg <= BUSY_CYCLES;
        col_reg <= col_now;
      end else if (busy_count_reg != 8'd0) begin
        busy_count_reg <= busy_count_reg - 8'd1;
      end
      if (busy) begin
        slot_ptr_reg <= slot_ptr_reg + 1'b1;
      end
    end
  end

  // Window heads: every window start except the row's last window, row start included
  wire col_at_window = (col_now[3:0] == 4'd0);
  wire head_now = in_first || (col_at_window && !in_last);

  // The final run spans the last one or two windows, so its length is known only at the last cell.
  // We write it into the run's head slot then, and clear the head mark of the last window.
  wire col_short = (col_now[COL_W-1:5] == {(COL_W - 5) {1'b0}});
  wire [RUN_W-1:0] final_steps = col_short ? col_now[RUN_W-1:0] : {1'b1, col_now[3:0]};
  wire final_wr = in_valid && in_last;
  wire [SLOT_W-1:0] final_slot = slot_ptr_reg - {{(SLOT_W - RUN_W) {1'b0}}, final_steps};
  wire col_past_window = (col_now[COL_W-1:4] != {(COL_W - 4) {1'b0}});
  wire unhead_wr = final_wr && col_past_window && !col_at_window;
  wire [SLOT_W-1:0] unhead_slot = slot_ptr_reg - {{(SLOT_W - 4) {1'b0}}, col_now[3:0]};

  // History. The taps and weight are read from ctx_taps and ctx_weight up to 64 cycles after the
  // cell, so a context's values must hold while any of its cells is inside.
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOTS-1:0] slot_first_reg;
  reg [SLOTS-1:0] slot_last_reg;
  reg [SLOTS-1:0] slot_head_reg;
  reg [SLOTS-1:0] slot_final_reg;
  reg [SLOTS-1:0] slot_ctx_reg;
  reg [RUN_W-1:0] slot_steps_reg[0:SLOTS-1];
  reg [U_W-1:0] slot_u_reg[0:SLOTS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      slot_first_reg <= {SLOTS{1'b0}};
      slot_last_reg  <= {SLOTS{1'b0}};
      slot_head_reg  <= {SLOTS{1'b0}};
      slot_final_reg <= {SLOTS{1'b0}};
    end else begin
      if (busy) begin
        slot_valid_reg[slot_ptr_reg] <= in_valid;
      end
      if (in_valid) begin
        slot_first_reg[slot_ptr_reg] <= in_first;
        slot_last_reg[slot_ptr_reg]  <= in_last;
        slot_head_reg[slot_ptr_reg]  <= head_now;
        slot_final_reg[slot_ptr_reg] <= 1'b0;
      end
      if (final_wr) begin
        slot_final_reg[final_slot] <= 1'b1;
      end
      if (unhead_wr) begin
        slot_head_reg[unhead_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      slot_ctx_reg[slot_ptr_reg] <= in_ctx;
      slot_u_reg[slot_ptr_reg]   <= in_u;
    end
    if (final_wr) begin
      slot_steps_reg[final_slot] <= final_steps;
    end
  end

  // Run launch, 31 cycles after the head, when the run's last cell is in. The head two runs later
  // is at least as many cells behind as this run has steps (a final run of n cells covers n cells,
  // and a windowed run of 32 is followed by at least 32 cells of its row), so two units taken in
  // turn never collide, whatever the row lengths.
  wire [SLOT_W-1:0] head_slot = slot_ptr_reg - HEAD_AGE;
  wire head_found = slot_valid_reg[head_slot] && slot_head_reg[head_slot];
  // A final run of 32 cells gets its length in the cycle its head is read
  wire head_bypass = final_wr && (final_steps == RUN_FULL);
  wire run_final = head_bypass || slot_final_reg[head_slot];
  wire [RUN_W-1:0] run_steps = (run_final && !head_bypass) ? slot_steps_reg[head_slot] : RUN_FULL;
  wire [SLOT_W-1:0] run_slot = head_slot + {{(SLOT_W - RUN_W) {1'b0}}, run_steps};

  reg unit_sel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      unit_sel_reg <= 1'b0;
    end else if (head_found) begin
      unit_sel_reg <= !unit_sel_reg;
    end
  end

  // Backward units
  wire [1:0] back_free;
  wire [1:0] back_rd_en;
  wire [2*SLOT_W-1:0] back_rd_slot;
  wire [1:0] back_wr_en;
  wire [2*SLOT_W-1:0] back_wr_slot;
  wire [2*3*REL_W-1:0] back_wr_data;

  genvar i;
  generate
    for (i = 0; i < 2; i = i + 1) begin : g_back
      wire [SLOT_W-1:0] rd_slot = back_rd_slot[i*SLOT_W+:SLOT_W];
      wire rd_ctx = slot_ctx_reg[rd_slot];

      tsr_det_row_back #(
          .SLOT_W(SLOT_W),
          .RUN_W (RUN_W)
      ) u_back (
          .clk(clk),
          .rst_n(rst_n),
          .launch(head_found && (unit_sel_reg == i)),
          .launch_slot(run_slot),
          .launch_final(run_final),
          .launch_steps(run_steps),
          .free(back_free[i]),
          .rd_en(back_rd_en[i]),
          .rd_slot(back_rd_slot[i*SLOT_W+:SLOT_W]),
          .rd_first(slot_first_reg[rd_slot]),
          .rd_last(slot_last_reg[rd_slot]),
          .rd_u(slot_u_reg[rd_slot]),
          .rd_taps(ctx_taps[rd_ctx*TAPS_W+:TAPS_W]),
          .wr_en(back_wr_en[i]),
          .wr_slot(back_wr_slot[i*SLOT_W+:SLOT_W]),
          .wr_data(back_wr_data[i*3*REL_W+:3*REL_W])
      );
    end
  endgenerate

  // Metric store
  reg [3*REL_W-1:0] beta_store_reg[0:SLOTS-1];

  always @(posedge clk) begin
    if (back_wr_en[0]) begin
      beta_store_reg[back_wr_slot[0+:SLOT_W]] <= back_wr_data[0+:3*REL_W];
    end
    if (back_wr_en[1]) begin
      beta_store_reg[back_wr_slot[SLOT_W+:SLOT_W]] <= back_wr_data[3*REL_W+:3*REL_W];
    end
  end

  // Forward side: the slot about to be overwritten is the cell of 64 cycles ago
  wire fwd_valid = slot_valid_reg[slot_ptr_reg];
  wire fwd_first = slot_first_reg[slot_ptr_reg];
  wire fwd_last = slot_last_reg[slot_ptr_reg];
  wire fwd_ctx = slot_ctx_reg[slot_ptr_reg];
  wire [WEIGHT_W-1:0] fwd_weight = ctx_weight[fwd_ctx*WEIGHT_W+:WEIGHT_W];

  localparam FWD_TAG_W = WEIGHT_W + SLOT_W + 2;

  wire fwd_branch_valid;
  wire [FWD_TAG_W-1:0] fwd_branch_tag;
  wire [8*G_W-1:0] fwd_gamma;
  wire [4*DELTA_W-1:0] fwd_delta;

  tsr_det_row_branch #(
      .BACKWARD(0),
      .TAG_W(FWD_TAG_W)
  ) u_fwd_branch (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fwd_valid),
      .in_tag({fwd_first, fwd_last, slot_ptr_reg, fwd_weight}),
      .in_first(fwd_first),
      .in_last(fwd_last),
      .in_u(slot_u_reg[slot_ptr_reg]),
      .in_taps(ctx_taps[fwd_ctx*TAPS_W+:TAPS_W]),
      .out_valid(fwd_branch_valid),
      .out_tag(fwd_branch_tag),
      .out_gamma(fwd_gamma),
      .out_delta(fwd_delta)
  );

  wire fwd_branch_first = fwd_branch_tag[FWD_TAG_W-1];

  // Forward recursion, and its metrics before each cell held for the sums
  reg [4*M_W-1:0] alpha_reg;
  wire [4*M_W-1:0] alpha_next;

  tsr_det_row_acs #(
      .BACKWARD(0)
  ) u_fwd_acs (
      .restart(fwd_branch_first),
      .metric(alpha_reg),
      .gamma(fwd_gamma),
      .delta(fwd_delta),
      .metric_next(alpha_next)
  );

  reg hold_valid_reg;
  reg [FWD_TAG_W-1:0] hold_tag_reg;
  reg [4*M_W-1:0] hold_alpha_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= fwd_branch_valid;
    end
  end

  always @(posedge clk) begin
    if (fwd_branch_valid) begin
      alpha_reg <= alpha_next;
      hold_tag_reg <= fwd_branch_tag;
      hold_alpha_reg <= fwd_branch_first ? {4 * M_W{1'b0}} : alpha_reg;
    end
  end

  wire [SLOT_W-1:0] hold_slot = hold_tag_reg[WEIGHT_W+:SLOT_W];
  wire [2+WEIGHT_W-1:0] hold_frame = {hold_tag_reg[FWD_TAG_W-1-:2], hold_tag_reg[WEIGHT_W-1:0]};

  // Sums of forward and backward metrics
  wire [3*REL_W-1:0] beta_relative = beta_store_reg[hold_slot];
  wire [4*M_W-1:0] total_next;

  assign total_next[0+:M_W] = hold_alpha_reg[0+:M_W];

  generate
    for (i = 1; i < 4; i = i + 1) begin : g_total
      wire [REL_W-1:0] relative = beta_relative[(i-1)*REL_W+:REL_W];

      assign total_next[i*M_W+:M_W] = hold_alpha_reg[i*M_W+:M_W] + {relative[REL_W-1], relative};
    end
  endgenerate

  reg total_valid_reg;
  reg [2+WEIGHT_W-1:0] total_frame_reg;
  reg [4*M_W-1:0] total_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      total_valid_reg <= 1'b0;
    end else begin
      total_valid_reg <= hold_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (hold_valid_reg) begin
      total_frame_reg <= hold_frame;
      total_reg <= total_next;
    end
  end

  // D: best sum with x(c) = -1 (states 1, 3) minus best with x(c) = +1 (states 0, 2)
  wire [M_W-1:0] total0 = total_reg[0+:M_W];
  wire [M_W-1:0] total1 = total_reg[M_W+:M_W];
  wire [M_W-1:0] total2 = total_reg[2*M_W+:M_W];
  wire [M_W-1:0] total3 = total_reg[3*M_W+:M_W];

  wire [M_W-1:0] diff13 = total1 - total3;
  wire [M_W-1:0] diff02 = total0 - total2;
  wire [M_W-1:0] diff10 = total1 - total0;
  wire [M_W-1:0] diff12 = total1 - total2;
  wire [M_W-1:0] diff30 = total3 - total0;
  wire [M_W-1:0] diff32 = total3 - total2;

  wire minus_is_1 = diff13[M_W-1];
  wire plus_is_0 = diff02[M_W-1];
  wire [M_W-1:0] metric_diff = minus_is_1 ? (plus_is_0 ? diff10 : diff12) :
      (plus_is_0 ? diff30 : diff32);

  reg diff_valid_reg;
  reg [2+WEIGHT_W-1:0] diff_frame_reg;
  reg [M_W-1:0] diff_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= total_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (total_valid_reg) begin
      diff_frame_reg <= total_frame_reg;
      diff_reg <= metric_diff;
    end
  end

  // Weighting in three parts of the weight. Halves missed the clock at the slow corner, and the
  // rounding stage after it has room for the third sum.
  wire [WEIGHT_W-1:0] diff_weight = diff_frame_reg[WEIGHT_W-1:0];
  wire signed [M_W-1:0] diff_signed = diff_reg;
  wire signed [PART_W:0] weight_low = {1'b0, diff_weight[PART_W-1:0]};
  wire signed [PART_W:0] weight_mid = {1'b0, diff_weight[2*PART_W-1:PART_W]};
  wire signed [PART_W:0] weight_high = {1'b0, diff_weight[WEIGHT_W-1:2*PART_W]};
  wire signed [PROD_W-1:0] product_low = diff_signed * weight_low;
  wire signed [PROD_W-1:0] product_mid = diff_signed * weight_mid;
  wire signed [PROD_W-1:0] product_high = diff_signed * weight_high;

  reg prod_valid_reg;
  reg [1:0] prod_frame_reg;
  reg signed [PROD_W-1:0] product_low_reg;
  reg signed [PROD_W-1:0] product_mid_reg;
  reg signed [PROD_W-1:0] product_high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_valid_reg <= 1'b0;
    end else begin
      prod_valid_reg <= diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (diff_valid_reg) begin
      prod_frame_reg   <= diff_frame_reg[WEIGHT_W+:2];
      product_low_reg  <= product_low;
      product_mid_reg  <= product_mid;
      product_high_reg <= product_high;
    end
  end

  // Rounding and saturation
  localparam signed [SUM_W-1:0] ROUND = 1 << (SHIFT - 1);

  wire signed [SUM_W-1:0] low_wide = {
    {(SUM_W - PROD_W) {product_low_reg[PROD_W-1]}}, product_low_reg
  };
  wire signed [SUM_W-1:0] mid_wide = {
    {(SUM_W - PROD_W) {product_mid_reg[PROD_W-1]}}, product_mid_reg
  };
  wire signed [SUM_W-1:0] high_wide = {
    {(SUM_W - PROD_W) {product_high_reg[PROD_W-1]}}, product_high_reg
  };
  wire signed [SUM_W-1:0] weighted =
      low_wide + (mid_wide <<< PART_W) + (high_wide <<< (2 * PART_W)) + ROUND;
  wire [Q_W-1:0] quotient = weighted[SUM_W-1:SHIFT];
  wire unused_fraction = &{1'b0, weighted[SHIFT-1:0]};
  wire q_negative = quotient[Q_W-1];
  wire q_in_range = (quotient[Q_W-1:LLR_W-1] == {(Q_W - LLR_W + 1) {q_negative}});
  wire [LLR_W-1:0] llr_next = q_in_range ? quotient[LLR_W-1:0] :
      {q_negative, {(LLR_W - 1) {!q_negative}}};

  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [LLR_W-1:0] out_llr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (prod_valid_reg) begin
      out_first_reg <= prod_frame_reg[1];
      out_last_reg  <= prod_frame_reg[0];
      out_llr_reg   <= llr_next;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_first = out_first_reg;
  assign out_last  = out_last_reg;
  assign out_llr   = out_llr_reg;

  wire unused_free = &{1'b0, back_free, back_rd_en};

endmodule
