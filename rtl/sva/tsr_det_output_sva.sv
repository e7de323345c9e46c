`include "tsr_det_defs.vh"

// Checkers of the read detector's output unit, bound at the end of the file
module tsr_det_output_sva (
    input clk,
    input rst_n,

    input ready,
    input start,
    input rd_done,
    input [2:0] llr_rd_en,

    input [1:0] ctx_closed,
    input       status_push,
    input       status_full,
    input       page_done,
    input       page_done_ctx,

    input [63:0] m_axis_tdata,
    input        m_axis_tvalid,
    input        m_axis_tready,
    input        m_axis_tlast,
    input        m_axis_tuser,

    input [2*`TSR_DET_MODE_BITS-1:0] ctx_mode,

    input         out_ctx_reg,
    input         skid_valid_reg,
    input [  5:0] buf_count_reg,
    input [279:0] buf_reg,
    input         pair_valid_reg,
    input [  4:0] pair_cells_reg,
    input         load,
    input [  1:0] slot_state_0,
    input [  1:0] slot_state_1,
    input [  1:0] slot_last_row_0,
    input [  1:0] slot_last_row_1,
    input [  5:0] slot_last_word_0,
    input [  5:0] slot_last_word_1,
    input         tslot_ce_0_0,
    input         tslot_ce_0_1,
    input         tslot_ce_1_0,
    input         tslot_ce_1_1,
    input [  6:0] tslot_addr_0_0,
    input [  6:0] tslot_addr_0_1,
    input [  6:0] tslot_addr_1_0,
    input [  6:0] tslot_addr_1_1,
    input         drain,
    input         drain_tslot,
    input [  1:0] drain_row_reg,
    input [  5:0] drain_word,
    input         pack_issue,
    input         pack_slot_end,
    input         pack_slot_reg,
    input [  1:0] pack_row_reg,
    input [  5:0] pack_word_reg,
    input [  1:0] pack_next_row_reg,
    input [  5:0] pack_next_word_reg
);

  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam [1:0] SLOT_WRITING = 2'd1;
  localparam [1:0] SLOT_FULL = 2'd2;
  localparam int BufCells = 56;
  localparam int BeatCells = 12;
  localparam int StripeRows = 4;

  wire transfer = m_axis_tvalid && m_axis_tready;

  // Stream rules
  a_reset_valid :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  a_beat_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
      $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("output beat dropped or changed before it was taken");

  a_top_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tdata[63:60] == 4'd0)
  else $error("bits 63:60 of an output beat set");

  // First beat after a last one
  logic after_last_q;
  always_ff @(posedge clk) begin
    if (!rst_n) after_last_q <= 1'b1;
    else if (transfer) after_last_q <= m_axis_tlast;
  end

  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tuser == after_last_q)
  else $error("tuser %b on a beat, expected %b", m_axis_tuser, after_last_q);

  // Output rate: once a beat has left, the next one follows at once unless it holds the first
  // cell of a stripe (q = 4 k W) or is the page's last beat
  int unsigned beat_q;
  always_ff @(posedge clk) begin
    if (!rst_n) beat_q <= 0;
    else if (transfer) beat_q <= m_axis_tlast ? 0 : beat_q + 1;
  end

  wire [MODE_BITS-1:0] out_mode = ctx_mode[out_ctx_reg*MODE_BITS+:MODE_BITS];
  int unsigned page_cells;
  int unsigned stripe_cells;
  int unsigned next_first;
  int unsigned next_end;
  int unsigned next_stripe_start;
  bit next_may_wait;

  always_comb begin
    page_cells = out_mode[`TSR_DET_MODE_W_LSB+:W_W] * out_mode[`TSR_DET_MODE_H_LSB+:H_W];
    stripe_cells = StripeRows * out_mode[`TSR_DET_MODE_W_LSB+:W_W];
    next_first = (beat_q + 1) * BeatCells;
    next_end = next_first + BeatCells;
    next_stripe_start = stripe_cells == 0 ? 0 :
        (next_first + stripe_cells - 1) / stripe_cells * stripe_cells;
    next_may_wait = next_end >= page_cells ||
        (next_stripe_start < next_end && next_stripe_start < page_cells);
  end

  a_stripe_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && !m_axis_tlast && !next_may_wait |=> m_axis_tvalid)
  else $error("no beat offered in the cycle after beat %0d of a page, inside a stripe", beat_q - 1);

  a_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_reg |-> m_axis_tvalid)
  else $error("second queue entry held with no beat offered");

  // Status
  a_status_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) status_push == (transfer && m_axis_tlast))
  else $error("status push apart from the last beat's transfer");

  a_status_room :
  assert property (@(posedge clk) disable iff (!rst_n) status_push |-> !status_full)
  else $error("status push into a full FIFO");

  a_done_closed :
  assert property (@(posedge clk) disable iff (!rst_n) page_done |-> ctx_closed[page_done_ctx])
  else $error("page done before the input closed it");

  a_last_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |-> ctx_closed[out_ctx_reg])
  else $error("last beat offered before its page was closed");

  // Stripe handshake and ring reads
  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ready)
  else $error("start while not ready");

  a_one_ring :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(llr_rd_en))
  else $error("several LLR rings read at once");

  a_rd_done_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> llr_rd_en != 3'd0)
  else $error("rd_done without a read");

  logic [1:0] stripes_reading_q;
  always_ff @(posedge clk) begin
    if (!rst_n) stripes_reading_q <= 2'd0;
    else stripes_reading_q <= stripes_reading_q + 2'(start && ready) - 2'(rd_done);
  end

  a_rd_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_done |-> stripes_reading_q != 2'd0) and (llr_rd_en != 3'd0 |-> stripes_reading_q != 2'd0))
  else $error("ring read or rd_done without a started stripe");

  // Transposition slots: the writer and the packer never meet on one
  a_tslot_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (drain |-> (drain_tslot ? slot_state_1 : slot_state_0) == SLOT_WRITING) and
      (pack_issue |-> (pack_slot_reg ? slot_state_1 : slot_state_0) == SLOT_FULL))
  else $error("transposition slot used in the wrong state");

  a_tslot_one_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(drain && pack_issue && (drain_tslot == pack_slot_reg)))
  else $error("transposition slot written and read in one cycle");

  // Transposition banks. Word w of row r of a stripe of n words a row is its raster word
  // r n + w, and it goes to bank (r n + w) mod 2 at address {r, w / 2}. The packer reads an even
  // raster word from bank 0 and the one after it from bank 1 in the same cycle.
  logic [1:0] state[2];
  logic [1:0] last_row[2];
  logic [5:0] last_word[2];
  logic [6:0] addr[2][2];

  always_comb begin
    state[0] = slot_state_0;
    state[1] = slot_state_1;
    last_row[0] = slot_last_row_0;
    last_row[1] = slot_last_row_1;
    last_word[0] = slot_last_word_0;
    last_word[1] = slot_last_word_1;
    addr[0][0] = tslot_addr_0_0;
    addr[0][1] = tslot_addr_0_1;
    addr[1][0] = tslot_addr_1_0;
    addr[1][1] = tslot_addr_1_1;
  end

  int unsigned drain_words_a_row;
  int unsigned drain_raster;
  int unsigned pack_words_a_row;
  int unsigned pack_raster;
  int unsigned pack_next_raster;
  int unsigned pack_last_raster;
  bit pack_pair;

  always_comb begin
    drain_words_a_row = last_word[drain_tslot] + 1;
    drain_raster = drain_row_reg * drain_words_a_row + drain_word;
    pack_words_a_row = last_word[pack_slot_reg] + 1;
    pack_raster = pack_row_reg * pack_words_a_row + pack_word_reg;
    pack_next_raster = pack_next_row_reg * pack_words_a_row + pack_next_word_reg;
    pack_last_raster = (last_row[pack_slot_reg] + 1) * pack_words_a_row - 1;
    pack_pair = pack_raster != pack_last_raster;
  end

  a_pack_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_issue |-> pack_raster % 2 == 0 && pack_raster <= pack_last_raster &&
      pack_next_raster == pack_raster + 1 && pack_next_word_reg <= last_word[pack_slot_reg])
  else
    $error(
        "packer reads raster words %0d and %0d of a stripe of %0d",
        pack_raster,
        pack_next_raster,
        pack_last_raster + 1
    );

  a_pack_slot_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_issue |-> pack_slot_end == (pack_raster + 2 > pack_last_raster))
  else $error("packer leaves a slot at raster word %0d of %0d", pack_raster, pack_last_raster + 1);

  // Every word of a full slot is read exactly once: the packer starts at word 0 of a slot
  int unsigned words_read_q;
  always_ff @(posedge clk) begin
    if (!rst_n) words_read_q <= 0;
    else if (pack_slot_end) words_read_q <= 0;
    else if (pack_issue) words_read_q <= words_read_q + 2;
  end

  a_pack_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pack_issue |-> pack_raster == words_read_q)
  else
    $error("packer reads raster word %0d after %0d words of the slot", pack_raster, words_read_q);

  // Chip enables and addresses: exactly on an access that the slot state allows
  logic [1:0] tslot_write[2];
  logic [1:0] tslot_read[2];
  logic [3:0] tslot_ce_all;
  logic [3:0] tslot_allowed;
  logic [6:0] read_address;
  bit address_bad;

  always_comb begin
    tslot_ce_all  = {tslot_ce_1_1, tslot_ce_1_0, tslot_ce_0_1, tslot_ce_0_0};
    tslot_allowed = 4'd0;
    address_bad   = 1'b0;
    for (int g = 0; g < 2; g++) begin
      for (int b = 0; b < 2; b++) begin
        tslot_write[g][b] = drain && drain_tslot == g && state[g] == SLOT_WRITING &&
            drain_raster % 2 == b;
        tslot_read[g][b] = pack_issue && pack_slot_reg == g && state[g] == SLOT_FULL &&
            (b == 0 || pack_pair);
        tslot_allowed[2*g+b] = tslot_write[g][b] || tslot_read[g][b];
        read_address = b == 0 ? {pack_row_reg, pack_word_reg[5:1]} :
            {pack_next_row_reg, pack_next_word_reg[5:1]};
        if (tslot_write[g][b] && addr[g][b] != {drain_row_reg, drain_word[5:1]}) address_bad = 1'b1;
        if (tslot_read[g][b] && addr[g][b] != read_address) address_bad = 1'b1;
      end
    end
  end

  a_tslot_ce_reset :
  assert property (@(posedge clk) !rst_n |-> tslot_ce_all == 4'd0)
  else $error("transposition RAM enabled in reset");

  a_tslot_ce_access :
  assert property (@(posedge clk) disable iff (!rst_n) tslot_ce_all == tslot_allowed)
  else
    $error(
        "transposition RAM enables %b (slot 1 bank 1 first), allowed %b",
        tslot_ce_all,
        tslot_allowed
    );

  a_tslot_address :
  assert property (@(posedge clk) disable iff (!rst_n) !address_bad)
  else $error("transposition RAM addressed away from the word it writes or reads");

  // Cell buffer: never past its size, also before the count is cut to its width, and cells
  // past the count are zero
  int buffer_next;
  always_comb begin
    buffer_next = buf_count_reg + (pair_valid_reg ? pair_cells_reg : 0);
    if (load) buffer_next -= buf_count_reg < BeatCells ? buf_count_reg : BeatCells;
  end

  a_buffer_count :
  assert property (@(posedge clk) disable iff (!rst_n) buf_count_reg <= BufCells)
  else $error("cell buffer holds %0d cells", buf_count_reg);

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_next <= BufCells)
  else $error("cell buffer would take %0d cells", buffer_next);

  a_buffer_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_reg & ~(~280'd0 >> (280 - 5 * buf_count_reg))) == 280'd0 || buf_count_reg == BufCells)
  else $error("cell buffer has data past its count");

endmodule

bind tsr_det_output tsr_det_output_sva u_output_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .start(start),
    .rd_done(rd_done),
    .llr_rd_en(llr_rd_en),
    .ctx_closed(ctx_closed),
    .status_push(status_push),
    .status_full(status_full),
    .page_done(page_done),
    .page_done_ctx(page_done_ctx),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .ctx_mode(ctx_mode),
    .out_ctx_reg(out_ctx_reg),
    .skid_valid_reg(skid_valid_reg),
    .buf_count_reg(buf_count_reg),
    .buf_reg(buf_reg),
    .pair_valid_reg(pair_valid_reg),
    .pair_cells_reg(pair_cells_reg),
    .load(load),
    .slot_state_0(slot_state_reg[0]),
    .slot_state_1(slot_state_reg[1]),
    .slot_last_row_0(slot_last_row_reg[0]),
    .slot_last_row_1(slot_last_row_reg[1]),
    .slot_last_word_0(slot_last_word_reg[0]),
    .slot_last_word_1(slot_last_word_reg[1]),
    .tslot_ce_0_0(g_tslot[0].g_bank[0].u_ram.ce),
    .tslot_ce_0_1(g_tslot[0].g_bank[1].u_ram.ce),
    .tslot_ce_1_0(g_tslot[1].g_bank[0].u_ram.ce),
    .tslot_ce_1_1(g_tslot[1].g_bank[1].u_ram.ce),
    .tslot_addr_0_0(g_tslot[0].g_bank[0].u_ram.addr),
    .tslot_addr_0_1(g_tslot[0].g_bank[1].u_ram.addr),
    .tslot_addr_1_0(g_tslot[1].g_bank[0].u_ram.addr),
    .tslot_addr_1_1(g_tslot[1].g_bank[1].u_ram.addr),
    .drain(drain),
    .drain_tslot(drain_tslot),
    .drain_row_reg(drain_row_reg),
    .drain_word(drain_word),
    .pack_issue(pack_issue),
    .pack_slot_end(pack_slot_end),
    .pack_slot_reg(pack_slot_reg),
    .pack_row_reg(pack_row_reg),
    .pack_word_reg(pack_word_reg),
    .pack_next_row_reg(pack_next_row_reg),
    .pack_next_word_reg(pack_next_word_reg)
);
