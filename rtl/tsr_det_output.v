`include "tsr_det_defs.vh"

// Output unit of the read detector. A stripe is read from the last stage's LLR ring one
// column a cycle, scaled by the page's gain and saturated, and gathered in a 4 x 8 register
// block whose row words are written into one of two transposition slots. Each slot has two
// banks split by the parity of a word's place in the stripe's raster order, so the packer
// reads two consecutive words a cycle (9 to 16 cells) into a cell buffer that feeds a
// two-beat output queue at twelve cells a beat. The page's last beat is only queued once
// the input has closed the page and the status FIFO has room, and its status is pushed as
// it leaves.
module tsr_det_output (
    input clk,
    input rst_n,

    output                           ready,
    input                            start,
    input                            start_ctx,
    input  [  `TSR_DET_STRIPE_W-1:0] start_stripe,
    input                            start_last,
    input  [       `TSR_DET_S_W-1:0] start_ring,
    input  [`TSR_DET_LLR_SLOT_W-1:0] start_slot,
    output                           rd_done,

    input [`TSR_DET_CTXS*`TSR_DET_MODE_BITS-1:0] ctx_mode,

    output [                    `TSR_DET_STAGES-1:0] llr_rd_en,
    output [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] llr_rd_slot,
    output [`TSR_DET_STAGES*`TSR_DET_COL_ADDR_W-1:0] llr_rd_addr,
    input  [`TSR_DET_STAGES*`TSR_DET_COL_WORD_W-1:0] llr_rd_data,

    input [`TSR_DET_CTXS*`TSR_DET_TAG_W-1:0] ctx_tag,
    input [               `TSR_DET_CTXS-1:0] ctx_closed,
    input [               `TSR_DET_CTXS-1:0] ctx_len_err,

    output                    status_push,
    output [`TSR_DET_TAG_W:0] status_word,
    input                     status_full,
    output                    page_done,
    output                    page_done_ctx,

    output [63:0] m_axis_tdata,
    output        m_axis_tvalid,
    input         m_axis_tready,
    output        m_axis_tlast,
    output        m_axis_tuser
);

  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam STAGES = `TSR_DET_STAGES;
  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam COL_W = `TSR_DET_COL_W;
  localparam WORD_W = `TSR_DET_WORD_W;
  localparam SLOT_W = `TSR_DET_LLR_SLOT_W;
  localparam ADDR_W = `TSR_DET_COL_ADDR_W;
  localparam COLUMN_W = `TSR_DET_COL_WORD_W;
  localparam LLR_W = `TSR_DET_LLR_W;
  localparam GAIN_W = `TSR_DET_GAIN_W;
  localparam OUT_W = `TSR_DET_OUT_W;
  localparam TAG_W = `TSR_DET_TAG_W;
  localparam T_ADDR_W = `TSR_DET_OUT_ADDR_W;
  localparam T_WORD_W = `TSR_DET_OUT_WORD_W;
  localparam ROWS = `TSR_DET_STRIPE_ROWS;
  localparam CELLS = 8;
  localparam PAIR_CELLS = 2 * CELLS;
  localparam PAIR_COUNT_W = 5;
  localparam BANKS = 2;
  localparam BEAT_CELLS = 12;
  localparam BUF_CELLS = 56;
  localparam BUF_COUNT_W = 6;
  localparam ROOM_W = 7;
  localparam GROUP_W = ROWS * T_WORD_W + WORD_W + 2;
  localparam PRODUCT_W = LLR_W + GAIN_W + 1;

  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WRITING = 2'd1;
  localparam [1:0] SLOT_FULL = 2'd2;

  localparam [BUF_COUNT_W-1:0] BEAT_COUNT = BEAT_CELLS;
  localparam [ROOM_W-1:0] ISSUE_LIMIT = BUF_CELLS - PAIR_CELLS;
  localparam [ROOM_W-1:0] CREDIT_LIMIT = BUF_CELLS - PAIR_CELLS + BEAT_CELLS;
  localparam signed [PRODUCT_W-1:0] ROUND_HALF = 8;
  localparam signed [PRODUCT_W-5:0] OUT_MAX = 15;
  localparam signed [PRODUCT_W-5:0] OUT_MIN = -16;

  // Mode of the starting stripe's page
  wire [MODE_BITS-1:0] start_mode = ctx_mode[start_ctx*MODE_BITS+:MODE_BITS];
  wire [W_W-1:0] start_width = start_mode[`TSR_DET_MODE_W_LSB+:W_W];
  wire [H_W-1:0] start_height = start_mode[`TSR_DET_MODE_H_LSB+:H_W];
  wire [GAIN_W-1:0] start_gain = start_mode[`TSR_DET_MODE_GAIN_LSB+:GAIN_W];
  wire [W_W-1:0] start_last_col = start_width - 1'b1;
  wire [H_W-1:0] rows_left = start_height - {1'b0, start_stripe, 2'b00};
  wire [1:0] start_last_row = (rows_left >= ROWS) ? 2'd3 : rows_left[1:0] - 1'b1;
  wire [3:0] start_tail_cells = (start_width[2:0] == 3'd0) ? 4'd8 : {1'b0, start_width[2:0]};

  // Transposition slots and what each holds
  reg [1:0] slot_state_reg[0:1];
  reg slot_ctx_reg[0:1];
  reg slot_final_reg[0:1];
  reg [1:0] slot_last_row_reg[0:1];
  reg [WORD_W-1:0] slot_last_word_reg[0:1];
  reg [3:0] slot_tail_cells_reg[0:1];
  reg [GAIN_W-1:0] slot_gain_reg[0:1];
  reg write_slot_reg;

  // Ring reader
  reg reading_reg;
  reg [COL_W-1:0] read_col_reg;
  reg [COL_W-1:0] read_last_col_reg;
  reg [1:0] read_ring_reg;
  reg [SLOT_W-1:0] read_slot_reg;
  reg read_tslot_reg;

  assign ready = !reading_reg && (slot_state_reg[write_slot_reg] == SLOT_FREE);

  wire take = start && ready;
  wire read_issue = reading_reg;
  wire read_end = reading_reg && (read_col_reg == read_last_col_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg <= 1'b0;
      write_slot_reg <= 1'b0;
    end else begin
      if (take) begin
        reading_reg <= 1'b1;
        write_slot_reg <= !write_slot_reg;
      end else if (read_end) begin
        reading_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      read_col_reg <= {COL_W{1'b0}};
      read_last_col_reg <= start_last_col;
      read_ring_reg <= start_ring - 1'b1;
      read_slot_reg <= start_slot;
      read_tslot_reg <= write_slot_reg;
    end else if (read_issue) begin
      read_col_reg <= read_col_reg + 1'b1;
    end
  end

  genvar g;
  generate
    for (g = 0; g < STAGES; g = g + 1) begin : g_llr_port
      assign llr_rd_en[g] = read_issue && (read_ring_reg == g);
      assign llr_rd_slot[g*SLOT_W+:SLOT_W] = read_slot_reg;
      assign llr_rd_addr[g*ADDR_W+:ADDR_W] = read_col_reg;
    end
  endgenerate

  assign rd_done = read_end;

  // Ring data, then scaling, then the register block
  reg b_valid_reg;
  reg [COL_W-1:0] b_col_reg;
  reg b_end_reg;
  reg [1:0] b_ring_reg;
  reg b_tslot_reg;
  reg c_valid_reg;
  reg [COL_W-1:0] c_col_reg;
  reg c_end_reg;
  reg c_tslot_reg;
  reg [COLUMN_W-1:0] c_llr_reg;
  reg d_valid_reg;
  reg [COL_W-1:0] d_col_reg;
  reg d_end_reg;
  reg d_tslot_reg;
  reg [ROWS*OUT_W-1:0] d_out_reg;

  // o = sat_5(rnd(L g, 4))
  wire [GAIN_W-1:0] gain = slot_gain_reg[c_tslot_reg];
  reg [ROWS*OUT_W-1:0] scaled;
  reg signed [PRODUCT_W-1:0] product;
  reg signed [PRODUCT_W-5:0] rounded;
  integer row;

  always @(*) begin
    scaled  = {ROWS * OUT_W{1'b0}};
    product = {PRODUCT_W{1'b0}};
    rounded = {(PRODUCT_W - 4) {1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      product = $signed(c_llr_reg[row*LLR_W+:LLR_W]) * $signed({1'b0, gain}) + ROUND_HALF;
      rounded = product[PRODUCT_W-1:4];
      if (rounded > OUT_MAX) begin
        scaled[row*OUT_W+:OUT_W] = OUT_MAX[OUT_W-1:0];
      end else if (rounded < OUT_MIN) begin
        scaled[row*OUT_W+:OUT_W] = OUT_MIN[OUT_W-1:0];
      end else begin
        scaled[row*OUT_W+:OUT_W] = rounded[OUT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      d_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= read_issue;
      c_valid_reg <= b_valid_reg;
      d_valid_reg <= c_valid_reg;
    end
  end

  // Data of the ring the stripe was read from
  wire [COLUMN_W-1:0] ring_data = (b_ring_reg == 2'd0) ? llr_rd_data[0+:COLUMN_W] :
      (b_ring_reg == 2'd1) ? llr_rd_data[COLUMN_W+:COLUMN_W] : llr_rd_data[2*COLUMN_W+:COLUMN_W];

  always @(posedge clk) begin
    if (read_issue) begin
      b_col_reg   <= read_col_reg;
      b_end_reg   <= read_end;
      b_ring_reg  <= read_ring_reg;
      b_tslot_reg <= read_tslot_reg;
    end
    if (b_valid_reg) begin
      c_col_reg   <= b_col_reg;
      c_end_reg   <= b_end_reg;
      c_tslot_reg <= b_tslot_reg;
      c_llr_reg   <= ring_data;
    end
    if (c_valid_reg) begin
      d_col_reg   <= c_col_reg;
      d_end_reg   <= c_end_reg;
      d_tslot_reg <= c_tslot_reg;
      d_out_reg   <= scaled;
    end
  end

  // Register block of eight columns; cells past the row's end are written as zero
  reg [OUT_W-1:0] block_reg[0:ROWS-1][0:CELLS-1];
  reg [ROWS*T_WORD_W-1:0] group_words;
  integer lane;

  always @(posedge clk) begin
    if (d_valid_reg) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        block_reg[row][d_col_reg[2:0]] <= d_out_reg[row*OUT_W+:OUT_W];
      end
    end
  end

  always @(*) begin
    group_words = {ROWS * T_WORD_W{1'b0}};
    for (row = 0; row < ROWS; row = row + 1) begin
      for (lane = 0; lane < CELLS; lane = lane + 1) begin
        if (lane[2:0] < d_col_reg[2:0]) begin
          group_words[row*T_WORD_W+lane*OUT_W+:OUT_W] = block_reg[row][lane];
        end else if (lane[2:0] == d_col_reg[2:0]) begin
          group_words[row*T_WORD_W+lane*OUT_W+:OUT_W] = d_out_reg[row*OUT_W+:OUT_W];
        end
      end
    end
  end

  // Completed groups wait here for their four row writes. A stripe's short last group can
  // complete while the group before it is still being written, so two entries are kept.
  wire group_push = d_valid_reg && ((d_col_reg[2:0] == 3'd7) || d_end_reg);
  wire group_full;
  wire group_empty;
  wire [GROUP_W-1:0] group_head;
  wire [1:0] group_count;
  reg [1:0] drain_row_reg;
  wire drain = !group_empty;
  wire drain_pop = drain && (drain_row_reg == 2'd3);
  wire [ROWS*T_WORD_W-1:0] drain_words = group_head[ROWS*T_WORD_W-1:0];
  wire [WORD_W-1:0] drain_word = group_head[ROWS*T_WORD_W+:WORD_W];
  wire drain_tslot = group_head[ROWS*T_WORD_W+WORD_W];
  wire drain_end = group_head[ROWS*T_WORD_W+WORD_W+1];

  tsr_det_fifo #(
      .WIDTH  (GROUP_W),
      .DEPTH  (2),
      .PTR_W  (1),
      .COUNT_W(2)
  ) u_group_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(group_push),
      .push_data({d_end_reg, d_tslot_reg, d_col_reg[COL_W-1:3], group_words}),
      .full(group_full),
      .pop(drain_pop),
      .empty(group_empty),
      .head(group_head),
      .count(group_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_row_reg <= 2'd0;
    end else if (drain) begin
      drain_row_reg <= drain_row_reg + 1'b1;
    end
  end

  // Packer reads, the even word of the pair from bank 0 and the odd one from bank 1
  reg pack_slot_reg;
  reg [1:0] pack_row_reg;
  reg [WORD_W-1:0] pack_word_reg;
  reg [1:0] pack_next_row_reg;
  reg [WORD_W-1:0] pack_next_word_reg;
  reg page_hold_reg;
  reg [BUF_COUNT_W-1:0] buf_count_reg;
  reg buf_final_reg;
  reg skid_valid_reg;
  reg p1_valid_reg;
  reg p1_slot_reg;
  reg [3:0] p1_cells_reg;
  reg [3:0] p1_next_cells_reg;
  reg p1_final_reg;
  reg p1_ctx_reg;
  reg pair_valid_reg;
  reg [PAIR_CELLS*OUT_W-1:0] pair_reg;
  reg [PAIR_COUNT_W-1:0] pair_cells_reg;
  reg pair_final_reg;
  reg pair_ctx_reg;

  wire [1:0] pack_last_row = slot_last_row_reg[pack_slot_reg];
  wire [WORD_W-1:0] pack_last_word = slot_last_word_reg[pack_slot_reg];
  wire [3:0] pack_tail_cells = slot_tail_cells_reg[pack_slot_reg];
  wire pack_word_end = pack_word_reg == pack_last_word;
  wire pack_next_word_end = pack_next_word_reg == pack_last_word;

  // A partial stripe of odd rows and odd words a row ends on an even word alone
  wire pack_single = pack_word_end && (pack_row_reg == pack_last_row);
  wire pack_pair_end = pack_next_word_end && (pack_next_row_reg == pack_last_row);

  // The next pair starts on the word after the odd one
  wire [1:0] after_row = pack_next_word_end ? pack_next_row_reg + 1'b1 : pack_next_row_reg;
  wire [WORD_W-1:0] after_word = pack_next_word_end ? {WORD_W{1'b0}} : pack_next_word_reg + 1'b1;
  wire after_word_end = after_word == pack_last_word;
  wire [1:0] after_next_row = after_word_end ? after_row + 1'b1 : after_row;
  wire [WORD_W-1:0] after_next_word = after_word_end ? {WORD_W{1'b0}} : after_word + 1'b1;

  // Room check. A full beat leaving for the queue is credited, because it depends on registers
  // only; m_axis_tready never reaches the issue or the macro pins.
  wire [PAIR_COUNT_W-1:0] p1_count = {1'b0, p1_cells_reg} + {1'b0, p1_next_cells_reg};
  wire [ROOM_W-1:0] in_flight = (p1_valid_reg ? {{(ROOM_W - PAIR_COUNT_W) {1'b0}}, p1_count} :
      {ROOM_W{1'b0}}) + (pair_valid_reg ? {{(ROOM_W - PAIR_COUNT_W) {1'b0}}, pair_cells_reg} :
      {ROOM_W{1'b0}});
  wire queue_room = !skid_valid_reg;
  wire beat_full = buf_count_reg >= BEAT_COUNT;
  wire load_credit = beat_full && !buf_final_reg && queue_room;
  wire [ROOM_W-1:0] cells_held = {{(ROOM_W - BUF_COUNT_W) {1'b0}}, buf_count_reg} + in_flight;
  wire pack_ready = (slot_state_reg[pack_slot_reg] == SLOT_FULL) && !page_hold_reg;
  wire pack_room = cells_held <= (load_credit ? CREDIT_LIMIT : ISSUE_LIMIT);
  wire pack_issue = pack_ready && pack_room;
  wire pack_slot_end = pack_issue && (pack_single || pack_pair_end);
  wire pack_final = pack_slot_end && slot_final_reg[pack_slot_reg];

  // Cell buffer, cell 0 the oldest
  reg [BUF_CELLS*OUT_W-1:0] buf_reg;
  reg buf_ctx_reg;
  reg [63:0] out_data_reg;
  reg out_valid_reg;
  reg out_last_reg;
  reg out_user_reg;
  reg out_ctx_reg;
  reg [63:0] skid_data_reg;
  reg skid_last_reg;
  reg skid_user_reg;
  reg skid_ctx_reg;
  reg first_beat_reg;

  // A beat enters the queue while its second entry is free, so m_axis_tready is not needed here
  wire out_free = !out_valid_reg || m_axis_tready;
  wire beat_last = buf_final_reg && (buf_count_reg <= BEAT_COUNT);
  wire last_allowed = ctx_closed[buf_ctx_reg] && !status_full;
  wire load_full = queue_room && beat_full && !beat_last;
  wire load_last = queue_room && beat_last && (buf_count_reg != {BUF_COUNT_W{1'b0}}) &&
      last_allowed;
  wire load = load_full || load_last;
  wire [63:0] beat_data = {4'd0, buf_reg[BEAT_CELLS*OUT_W-1:0]};

  // The last beat empties the buffer and no pair arrives with it, because the packer holds
  // the next page until then. Only the full beat goes through the shifter, which keeps
  // ctx_closed and status_full off the buffer's long paths.
  wire [BUF_COUNT_W-1:0] kept_after_load = buf_count_reg - BEAT_COUNT;
  wire [BUF_COUNT_W-1:0] insert_at = load_full ? kept_after_load : buf_count_reg;
  wire [BUF_CELLS*OUT_W-1:0] pair_cells = pair_valid_reg ?
      {{(BUF_CELLS - PAIR_CELLS) * OUT_W{1'b0}}, pair_reg} : {BUF_CELLS * OUT_W{1'b0}};
  wire [BUF_COUNT_W-1:0] pair_count = pair_valid_reg ?
      {{(BUF_COUNT_W - PAIR_COUNT_W) {1'b0}}, pair_cells_reg} : {BUF_COUNT_W{1'b0}};
  wire [BUF_CELLS*OUT_W-1:0] buf_kept = load_full ? buf_reg >> (BEAT_CELLS * OUT_W) : buf_reg;
  wire [BUF_CELLS*OUT_W-1:0] buf_next = buf_kept | (pair_cells << (insert_at * OUT_W));
  wire [BUF_COUNT_W-1:0] count_next = insert_at + pair_count;

  // Slot states
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < 2; s = s + 1) begin
        slot_state_reg[s] <= SLOT_FREE;
      end
    end else begin
      for (s = 0; s < 2; s = s + 1) begin
        if (take && (write_slot_reg == s[0])) begin
          slot_state_reg[s] <= SLOT_WRITING;
        end else if (drain_pop && drain_end && (drain_tslot == s[0])) begin
          slot_state_reg[s] <= SLOT_FULL;
        end else if (pack_slot_end && (pack_slot_reg == s[0])) begin
          slot_state_reg[s] <= SLOT_FREE;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < 2; s = s + 1) begin
      if (take && (write_slot_reg == s[0])) begin
        slot_ctx_reg[s] <= start_ctx;
        slot_final_reg[s] <= start_last;
        slot_last_row_reg[s] <= start_last_row;
        slot_last_word_reg[s] <= start_last_col[W_W-1:3];
        slot_tail_cells_reg[s] <= start_tail_cells;
        slot_gain_reg[s] <= start_gain;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pack_slot_reg <= 1'b0;
      pack_row_reg <= 2'd0;
      pack_word_reg <= {WORD_W{1'b0}};
      pack_next_row_reg <= 2'd0;
      pack_next_word_reg <= {{(WORD_W - 1) {1'b0}}, 1'b1};
      page_hold_reg <= 1'b0;
      p1_valid_reg <= 1'b0;
      pair_valid_reg <= 1'b0;
    end else begin
      if (pack_slot_end) begin
        pack_row_reg <= 2'd0;
        pack_word_reg <= {WORD_W{1'b0}};
        pack_next_row_reg <= 2'd0;
        pack_next_word_reg <= {{(WORD_W - 1) {1'b0}}, 1'b1};
      end else if (pack_issue) begin
        pack_row_reg <= after_row;
        pack_word_reg <= after_word;
        pack_next_row_reg <= after_next_row;
        pack_next_word_reg <= after_next_word;
      end
      if (pack_slot_end) begin
        pack_slot_reg <= !pack_slot_reg;
      end
      if (pack_final) begin
        page_hold_reg <= 1'b1;
      end else if (load_last) begin
        page_hold_reg <= 1'b0;
      end
      p1_valid_reg   <= pack_issue;
      pair_valid_reg <= p1_valid_reg;
    end
  end

  // Transposition RAMs; the writer and the packer never own one slot at once. Word w of row r
  // sits in bank (r n + w) mod 2 at {r, w / 2}, with n words a row, so the two words of a
  // pair are always in different banks, also across the end of a row.
  // The chip enables are gated with rst_n, as in the rings, so no access reaches a macro
  // before the first reset edge has cleared the control registers.
  wire drain_odd_words = !slot_last_word_reg[drain_tslot][0];
  wire drain_bank = drain_word[0] ^ (drain_row_reg[0] && drain_odd_words);
  wire [T_ADDR_W-1:0] drain_address = {drain_row_reg, drain_word[WORD_W-1:1]};
  wire [T_ADDR_W-1:0] pack_address[0:BANKS-1];
  wire [BANKS*T_WORD_W-1:0] tslot_rd_data[0:1];

  assign pack_address[0] = {pack_row_reg, pack_word_reg[WORD_W-1:1]};
  assign pack_address[1] = {pack_next_row_reg, pack_next_word_reg[WORD_W-1:1]};

  genvar b;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_tslot
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire write_here = drain && (drain_tslot == g) && (drain_bank == b);
        wire read_here = pack_issue && (pack_slot_reg == g) && ((b == 0) || !pack_single);
        wire [T_ADDR_W-1:0] address = write_here ? drain_address : pack_address[b];

        tsr_ram_1rw #(
            .DEPTH (`TSR_DET_OUT_DEPTH),
            .WIDTH (T_WORD_W),
            .ADDR_W(T_ADDR_W)
        ) u_ram (
            .clk(clk),
            .ce((write_here || read_here) && rst_n),
            .we(write_here && rst_n),
            .addr(address),
            .wr_data(drain_words[drain_row_reg*T_WORD_W+:T_WORD_W]),
            .rd_data(tslot_rd_data[g][b*T_WORD_W+:T_WORD_W])
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (pack_issue) begin
      p1_slot_reg <= pack_slot_reg;
      p1_cells_reg <= pack_word_end ? pack_tail_cells : 4'd8;
      p1_next_cells_reg <= pack_single ? 4'd0 : pack_next_word_end ? pack_tail_cells : 4'd8;
      p1_final_reg <= pack_final;
      p1_ctx_reg <= slot_ctx_reg[pack_slot_reg];
    end
  end

  // Pair of words, the odd word's cells placed right after the even word's
  wire [BANKS*T_WORD_W-1:0] p1_words = tslot_rd_data[p1_slot_reg];
  wire [T_WORD_W-1:0] even_mask = ~({T_WORD_W{1'b1}} << (p1_cells_reg * OUT_W));
  wire [T_WORD_W-1:0] odd_mask = ~({T_WORD_W{1'b1}} << (p1_next_cells_reg * OUT_W));
  wire [PAIR_CELLS*OUT_W-1:0] even_cells = {{T_WORD_W{1'b0}}, p1_words[0+:T_WORD_W] & even_mask};
  wire [PAIR_CELLS*OUT_W-1:0] odd_cells = {
    {T_WORD_W{1'b0}}, p1_words[T_WORD_W+:T_WORD_W] & odd_mask
  };

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      pair_reg <= even_cells | (odd_cells << (p1_cells_reg * OUT_W));
      pair_cells_reg <= p1_count;
      pair_final_reg <= p1_final_reg;
      pair_ctx_reg <= p1_ctx_reg;
    end
  end

  // Cells past the buffer count are kept at zero, so the last beat's empty lanes are zero
  always @(posedge clk) begin
    if (!rst_n) begin
      buf_reg <= {BUF_CELLS * OUT_W{1'b0}};
      buf_count_reg <= {BUF_COUNT_W{1'b0}};
      buf_final_reg <= 1'b0;
    end else begin
      if (load_last) begin
        buf_reg <= {BUF_CELLS * OUT_W{1'b0}};
        buf_count_reg <= {BUF_COUNT_W{1'b0}};
      end else if (pair_valid_reg || load_full) begin
        buf_reg <= buf_next;
        buf_count_reg <= count_next;
      end
      if (pair_valid_reg && pair_final_reg) begin
        buf_final_reg <= 1'b1;
      end else if (load_last) begin
        buf_final_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pair_valid_reg) begin
      buf_ctx_reg <= pair_ctx_reg;
    end
  end

  // Output queue: the output register and one skid entry behind it. m_axis_tready only
  // enables the output register and picks where a queued beat goes.
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
      out_user_reg   <= 1'b0;
      skid_valid_reg <= 1'b0;
      first_beat_reg <= 1'b1;
    end else begin
      if (out_free) begin
        out_valid_reg <= skid_valid_reg || load;
        if (skid_valid_reg) begin
          out_last_reg <= skid_last_reg;
          out_user_reg <= skid_user_reg;
        end else if (load) begin
          out_last_reg <= beat_last;
          out_user_reg <= first_beat_reg;
        end
      end
      skid_valid_reg <= skid_valid_reg ? !out_free : load && !out_free;
      if (load) begin
        first_beat_reg <= beat_last;
      end
    end
  end

  always @(posedge clk) begin
    if (out_free && (skid_valid_reg || load)) begin
      out_data_reg <= skid_valid_reg ? skid_data_reg : beat_data;
      out_ctx_reg  <= skid_valid_reg ? skid_ctx_reg : buf_ctx_reg;
    end
    if (load && !out_free) begin
      skid_data_reg <= beat_data;
      skid_last_reg <= beat_last;
      skid_user_reg <= first_beat_reg;
      skid_ctx_reg  <= buf_ctx_reg;
    end
  end

  // Status of a page, pushed as its last beat transfers
  wire last_transfer = out_valid_reg && m_axis_tready && out_last_reg;

  assign status_push = last_transfer;
  assign status_word = {ctx_len_err[out_ctx_reg], ctx_tag[out_ctx_reg*TAG_W+:TAG_W]};
  assign page_done = last_transfer;
  assign page_done_ctx = out_ctx_reg;

  assign m_axis_tdata = out_data_reg;
  assign m_axis_tvalid = out_valid_reg && rst_n;
  assign m_axis_tlast = out_last_reg;
  assign m_axis_tuser = out_user_reg;

  wire unused_signals = &{
    1'b0, group_full, group_count, start_mode, start_last_col[2:0], product[3:0]
  };

endmodule
