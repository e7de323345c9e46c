// SISO front end of an engine: hard decisions, base syndromes, LRBs and the word buffer writes
//
// Each symbol is registered once, then written to the word buffer, folded into
// the Horner syndrome accumulators and passed to the LRB sorter. The word's
// results are loaded into the output registers together with the sorter's
// final list, four cycles (FE_LAT) after in_last, and held until the next word.
`include "tsr_defs.vh"

module tsr_front_end (
    input clk,
    input rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Word length and p are only checked by the bound assertions
    input [`TSR_IDX_W-1:0] mode_n,
    input [`TSR_P_W-1:0] mode_p,
    /* verilator lint_on UNUSEDSIGNAL */
    input [`TSR_R_W-1:0] mode_r,
    input mode_bypass_en,
    input [`TSR_THR_W-1:0] mode_thr,
    input in_valid,
    input in_first,
    input in_last,
    input [`TSR_IDX_W-1:0] in_word,
    input [`TSR_SOFT_SYM_W-1:0] in_rin,
    output wb_wr_en,
    output [`TSR_SLOT_W-1:0] wb_wr_slot,
    output [`TSR_IDX_W-1:0] wb_wr_addr,
    output [`TSR_SOFT_SYM_W-1:0] wb_wr_data,
    output fe_done,
    output [`TSR_SLOT_W-1:0] fe_slot,
    output [`TSR_IDX_W-1:0] fe_word,
    output [`TSR_SYN_W-1:0] fe_syn,
    output [`TSR_PMAX*`TSR_POS_W-1:0] fe_lrb_pos,
    output [`TSR_PMAX*`TSR_MAG_W-1:0] fe_lrb_mag,
    output fe_bypass
);

  localparam BITS = `TSR_SYM_W;
  localparam SOFT_W = `TSR_SOFT_W;
  localparam MAG_W = `TSR_MAG_W;
  localparam IDX_W = `TSR_IDX_W;
  localparam RMAX = `TSR_RMAX;
  localparam SYN_W = `TSR_SYN_W;
  localparam SLOT_W = `TSR_SLOT_W;
  localparam [SLOT_W-1:0] LAST_SLOT = `TSR_SLOTS - 1;

  `include "tsr_gf.vh"

  // Magnitudes of the incoming symbol
  reg [`TSR_MAG_SYM_W-1:0] in_mag;
  reg [SOFT_W-1:0] value;
  integer k;

  always @(*) begin
    for (k = 0; k < BITS; k = k + 1) begin
      value = in_rin[SOFT_W*k+:SOFT_W];
      if (value[SOFT_W-1]) begin
        value = -value;
      end
      in_mag[MAG_W*k+:MAG_W] = value[MAG_W-1:0];
    end
  end

  // Symbol index and slot rotation
  reg  [ IDX_W-1:0] sym_count_reg;
  reg  [SLOT_W-1:0] next_slot_reg;
  reg  [SLOT_W-1:0] word_slot_reg;
  reg  [ IDX_W-1:0] word_index_reg;

  wire [ IDX_W-1:0] in_sym = in_first ? {IDX_W{1'b0}} : sym_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_count_reg  <= {IDX_W{1'b0}};
      next_slot_reg  <= {SLOT_W{1'b0}};
      word_slot_reg  <= {SLOT_W{1'b0}};
      word_index_reg <= {IDX_W{1'b0}};
    end else if (in_valid) begin
      sym_count_reg <= in_sym + 1'b1;
      if (in_first) begin
        word_slot_reg  <= next_slot_reg;
        word_index_reg <= in_word;
        next_slot_reg  <= (next_slot_reg == LAST_SLOT) ? {SLOT_W{1'b0}} : next_slot_reg + 1'b1;
      end
    end
  end

  // Stage 1
  reg sym_valid_reg;
  reg sym_first_reg;
  reg sym_last_reg;
  reg [IDX_W-1:0] sym_index_reg;
  reg [SOFT_W*BITS-1:0] sym_rin_reg;
  reg [`TSR_MAG_SYM_W-1:0] sym_mag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sym_valid_reg <= 1'b0;
    end else begin
      sym_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      sym_first_reg <= in_first;
      sym_last_reg  <= in_last;
      sym_index_reg <= in_sym;
      sym_rin_reg   <= in_rin;
      sym_mag_reg   <= in_mag;
    end
  end

  // word_slot_reg changes on the edge that takes in_first, so it already
  // names the new word's slot when stage 1 writes the first symbol.
  assign wb_wr_en   = sym_valid_reg;
  assign wb_wr_slot = word_slot_reg;
  assign wb_wr_addr = sym_index_reg;
  assign wb_wr_data = sym_rin_reg;

  // Hard decisions
  reg [BITS-1:0] sym_y0;

  always @(*) begin
    for (k = 0; k < BITS; k = k + 1) begin
      sym_y0[k] = sym_rin_reg[SOFT_W*k+SOFT_W-1];
    end
  end

  // Horner syndrome accumulators
  reg  [SYN_W-1:0] syn_acc_reg;
  wire [SYN_W-1:0] syn_acc_next;

  genvar root;
  generate
    for (root = 1; root <= RMAX; root = root + 1) begin : g_syn
      localparam [5:0] ROOT_EXP = root;
      wire [BITS-1:0] held = sym_first_reg ? {BITS{1'b0}} : syn_acc_reg[BITS*root-1-:BITS];
      wire [BITS-1:0] folded = gf_mul(held, gf_alpha_pow(ROOT_EXP)) ^ sym_y0;
      assign syn_acc_next[BITS*root-1-:BITS] = (root <= mode_r) ? folded : {BITS{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (sym_valid_reg) begin
      syn_acc_reg <= syn_acc_next;
    end
  end

  // LRB_0 >= thr is the same as every magnitude of the word being >= thr
  reg above_acc_reg;
  reg sym_above;

  always @(*) begin
    sym_above = 1'b1;
    for (k = 0; k < BITS; k = k + 1) begin
      if (sym_mag_reg[MAG_W*k+:MAG_W] < mode_thr) begin
        sym_above = 1'b0;
      end
    end
  end

  wire above_next = (sym_first_reg || above_acc_reg) && sym_above;

  always @(posedge clk) begin
    if (sym_valid_reg) begin
      above_acc_reg <= above_next;
    end
  end

  // Word results wait here for the sorter
  reg word_done_reg;
  reg result_load_reg;
  reg [SYN_W-1:0] word_syn_reg;
  reg word_above_reg;
  reg [SLOT_W-1:0] word_done_slot_reg;
  reg [IDX_W-1:0] word_done_index_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      word_done_reg   <= 1'b0;
      result_load_reg <= 1'b0;
    end else begin
      word_done_reg   <= sym_valid_reg && sym_last_reg;
      result_load_reg <= word_done_reg;
    end
  end

  always @(posedge clk) begin
    if (sym_valid_reg && sym_last_reg) begin
      word_syn_reg <= syn_acc_next;
      word_above_reg <= above_next;
      word_done_slot_reg <= word_slot_reg;
      word_done_index_reg <= word_index_reg;
    end
  end

  // LRB sorter
  tsr_lrb_sorter u_lrb_sorter (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sym_valid_reg),
      .in_first(sym_first_reg),
      .in_last(sym_last_reg),
      .in_sym(sym_index_reg),
      .in_mag(sym_mag_reg),
      .lrb_valid(fe_done),
      .lrb_pos(fe_lrb_pos),
      .lrb_mag(fe_lrb_mag)
  );

  // Outputs, loaded in step with the sorter's result
  reg [SYN_W-1:0] fe_syn_reg;
  reg fe_bypass_reg;
  reg [SLOT_W-1:0] fe_slot_reg;
  reg [IDX_W-1:0] fe_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fe_syn_reg <= {SYN_W{1'b0}};
      fe_bypass_reg <= 1'b0;
      fe_slot_reg <= {SLOT_W{1'b0}};
      fe_word_reg <= {IDX_W{1'b0}};
    end else if (result_load_reg) begin
      fe_syn_reg <= word_syn_reg;
      fe_bypass_reg <= mode_bypass_en && (word_syn_reg == {SYN_W{1'b0}}) && word_above_reg;
      fe_slot_reg <= word_done_slot_reg;
      fe_word_reg <= word_done_index_reg;
    end
  end

  assign fe_syn = fe_syn_reg;
  assign fe_bypass = fe_bypass_reg;
  assign fe_slot = fe_slot_reg;
  assign fe_word = fe_word_reg;

endmodule
