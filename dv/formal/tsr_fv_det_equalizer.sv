// Formal harness of the detector's equalizer: its eight raw reads of a cycle on eight banks
`include "tsr_det_defs.vh"

// The equalizer reads rows 4k - 2 to 4k + 5 around stripe k from three raw slots, two rows of
// each slot bank (row parity) at the same address bit. The sequencer gives stripes k - 1, k and
// k + 1 three different slots, which we assume at the start. We check that no two reads of a
// cycle meet in a bank and that every read lies inside the page and inside the row.
module tsr_fv_det_equalizer #(
    parameter W_LOW = 8
) (
    input clk,
    input [2*`TSR_DET_MODE_BITS-1:0] ctx_mode,
    input start,
    input start_ctx,
    input [`TSR_DET_STRIPE_W-1:0] start_stripe,
    input start_last,
    input [`TSR_DET_RAW_BANK_W-2:0] start_raw_slot_up,
    input [`TSR_DET_RAW_BANK_W-2:0] start_raw_slot,
    input [`TSR_DET_RAW_BANK_W-2:0] start_raw_slot_down,
    input [`TSR_DET_Z_SLOT_W-1:0] start_z_slot,
    input [2*`TSR_DET_STRIPE_ROWS*`TSR_DET_RAW_WORD_W-1:0] raw_rd_data
);

  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam SW = `TSR_DET_STRIPE_W;
  localparam PORTS = 2 * `TSR_DET_STRIPE_ROWS;
  localparam BANK_W = `TSR_DET_RAW_BANK_W;
  localparam SLOT_W = BANK_W - 1;
  localparam ADDR_W = `TSR_DET_RAW_ADDR_W;
  localparam WORD_W = `TSR_DET_WORD_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire ready;
  wire rd_done;
  wire wr_done;
  wire [PORTS-1:0] raw_rd_en;
  wire [PORTS*BANK_W-1:0] raw_rd_slot;
  wire [PORTS*ADDR_W-1:0] raw_rd_addr;
  wire z_wr_en;
  wire [`TSR_DET_Z_SLOT_W-1:0] z_wr_slot;
  wire [`TSR_DET_COL_ADDR_W-1:0] z_wr_addr;
  wire [`TSR_DET_COL_WORD_W-1:0] z_wr_data;

  tsr_det_equalizer dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_mode(ctx_mode),
      .ready(ready),
      .start(start),
      .start_ctx(start_ctx),
      .start_stripe(start_stripe),
      .start_last(start_last),
      .start_raw_slot_up(start_raw_slot_up),
      .start_raw_slot(start_raw_slot),
      .start_raw_slot_down(start_raw_slot_down),
      .start_z_slot(start_z_slot),
      .rd_done(rd_done),
      .wr_done(wr_done),
      .raw_rd_en(raw_rd_en),
      .raw_rd_slot(raw_rd_slot),
      .raw_rd_addr(raw_rd_addr),
      .raw_rd_data(raw_rd_data),
      .z_wr_en(z_wr_en),
      .z_wr_slot(z_wr_slot),
      .z_wr_addr(z_wr_addr),
      .z_wr_data(z_wr_data)
  );

  // Starts as the sequencer gives them: a stripe of the page, its neighbours in other slots

  wire [MODE_BITS-1:0] start_mode = start_ctx ? ctx_mode[MODE_BITS+:MODE_BITS] :
      ctx_mode[0+:MODE_BITS];
  wire [W_W-1:0] start_w = start_mode[`TSR_DET_MODE_W_LSB+:W_W];
  wire [H_W-1:0] start_h = start_mode[`TSR_DET_MODE_H_LSB+:H_W];
  wire [H_W-1:0] h_minus_one = start_h - 1'b1;
  wire [SW-1:0] last_stripe = h_minus_one[SW+1:2];
  wire has_up = start_stripe != {SW{1'b0}};
  wire has_down = start_stripe != last_stripe;

  always @(*) begin
    if (rst_n) begin
      assume (!start || (ready && start_w >= W_LOW && start_w <= `TSR_DET_W_MAX &&
          start_h >= `TSR_DET_H_MIN && start_h <= `TSR_DET_H_MAX && start_stripe <= last_stripe &&
          start_last == !has_down && (!has_up || start_raw_slot_up != start_raw_slot) &&
          (!has_down || start_raw_slot_down != start_raw_slot) &&
          (!has_up || !has_down || start_raw_slot_up != start_raw_slot_down)));
    end
  end

  // The stripe being read, as started: its words a row and its rows in the page

  reg [W_W-1:0] pend_w_reg;
  reg [H_W-1:0] pend_h_reg;
  reg [SW-1:0] pend_stripe_reg;
  reg [W_W-1:0] read_w_reg;
  reg [H_W-1:0] read_h_reg;
  reg [SW-1:0] read_stripe_reg;
  reg [3*SLOT_W-1:0] pend_slots_reg;
  reg [3*SLOT_W-1:0] read_slots_reg;

  always @(posedge clk) begin
    if (start) begin
      pend_w_reg <= start_w;
      pend_h_reg <= start_h;
      pend_stripe_reg <= start_stripe;
      pend_slots_reg <= {start_raw_slot_down, start_raw_slot, start_raw_slot_up};
    end
    if (dut.take) begin
      read_w_reg <= pend_w_reg;
      read_h_reg <= pend_h_reg;
      read_stripe_reg <= pend_stripe_reg;
      read_slots_reg <= pend_slots_reg;
    end
  end

  wire [W_W:0] read_w_up = {1'b0, read_w_reg} + 10'd7;
  wire [WORD_W:0] read_words = read_w_up[W_W:3];

  // Row 4k - 2 + a of the page: the slot of its stripe, its parity and its half of the stripe
  function automatic [BANK_W:0] row_place;
    input integer a;
    reg [SLOT_W-1:0] slot;
    begin
      slot = read_slots_reg[((a + 2) / 4)*SLOT_W+:SLOT_W];
      row_place = {slot, a[0], (a % 4) < 2};
    end
  endfunction

  reg clash;
  reg outside;
  reg misplaced;

  always @(*) begin
    clash = 1'b0;
    outside = 1'b0;
    misplaced = 1'b0;
    for (integer a = 0; a < PORTS; a = a + 1) begin
      for (integer b = a + 1; b < PORTS; b = b + 1) begin
        if (raw_rd_en[a] && raw_rd_en[b] &&
            raw_rd_slot[a*BANK_W+:BANK_W] == raw_rd_slot[b*BANK_W+:BANK_W]) begin
          clash = 1'b1;
        end
      end
      if (raw_rd_en[a]) begin
        if ({1'b0, raw_rd_addr[a*ADDR_W+:WORD_W]} >= read_words) outside = 1'b1;
        if ({read_stripe_reg, 2'b00} + a < 2 || {read_stripe_reg, 2'b00} + a - 2 >= read_h_reg) begin
          outside = 1'b1;
        end
        if ({raw_rd_slot[a*BANK_W+:BANK_W], raw_rd_addr[a*ADDR_W+WORD_W]} != row_place(a)) begin
          misplaced = 1'b1;
        end
      end
    end
  end

  // Properties

  always @(*) begin
    if (rst_n) begin
      // Bank freedom: the eight reads of a cycle on eight banks
      a_bank_free : assert (!clash);

      // Every read inside the row and inside the page, at the bank and half of its row
      a_read_inside : assert (!outside);
      a_read_row : assert (!misplaced);
    end
  end

  // Lemmas: the start held for the column counter, and the stripe it reads, keep their slots apart

  wire pend_up = dut.pend_row_valid[0] || dut.pend_row_valid[1];
  wire pend_down = dut.pend_row_valid[6] || dut.pend_row_valid[7];
  wire read_up = dut.row_valid_reg[0] || dut.row_valid_reg[1];

  // Rows of the stripe being read that lie in the page
  reg [PORTS-1:0] read_rows;
  always @(*) begin
    for (integer a = 0; a < PORTS; a = a + 1) begin
      read_rows[a] = {read_stripe_reg, 2'b00} + a >= 2 && {read_stripe_reg, 2'b00} + a - 2 < read_h_reg;
    end
  end
  wire read_down = dut.row_valid_reg[6] || dut.row_valid_reg[7];

  always @(*) begin
    if (rst_n) begin
      l_pending :
      assert (!dut.pend_valid_reg || (dut.pend_w_reg == pend_w_reg &&
          dut.pend_h_reg == pend_h_reg && dut.pend_stripe_reg == pend_stripe_reg &&
          {dut.pend_slot_down_reg, dut.pend_slot_reg, dut.pend_slot_up_reg} == pend_slots_reg &&
          pend_w_reg >= W_LOW && pend_w_reg <= `TSR_DET_W_MAX &&
          (!pend_up || dut.pend_slot_up_reg != dut.pend_slot_reg) &&
          (!pend_down || dut.pend_slot_down_reg != dut.pend_slot_reg) &&
          (!pend_up || !pend_down || dut.pend_slot_up_reg != dut.pend_slot_down_reg)));
      l_reading :
      assert (!dut.run_reg || (dut.w_reg == read_w_reg && read_w_reg >= W_LOW &&
          read_w_reg <= `TSR_DET_W_MAX && dut.col_end_reg == {1'b0, read_w_reg} + 1'b1 &&
          dut.col_reg <= dut.col_end_reg && {1'b0, dut.words_reg} == read_words &&
          dut.last_word_reg == read_words[WORD_W-1:0] - 1'b1 &&
          {dut.slot_down_reg, dut.slot_reg, dut.slot_up_reg} == read_slots_reg &&
          dut.row_valid_reg == read_rows &&
          (!read_up || dut.slot_up_reg != dut.slot_reg) &&
          (!read_down || dut.slot_down_reg != dut.slot_reg) &&
          (!read_up || !read_down || dut.slot_up_reg != dut.slot_down_reg)));
    end
  end

  // Reachability: a stripe with both neighbours read to its end, and the next one taken right
  // behind it
  always @(posedge clk) begin
    if (rst_n) begin
      c_full_read : cover (rd_done && read_up && read_down);
      c_back_to_back : cover (dut.take && dut.run_reg);
    end
  end

endmodule
