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

    input         out_ctx_reg,
    input [  5:0] buf_count_reg,
    input [159:0] buf_reg,
    input [  1:0] slot_state_0,
    input [  1:0] slot_state_1,
    input         tslot_ce_0,
    input         tslot_ce_1,
    input         drain,
    input         drain_tslot,
    input         pack_issue,
    input         pack_slot_reg
);

  localparam [1:0] SLOT_WRITING = 2'd1;
  localparam [1:0] SLOT_FULL = 2'd2;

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

  // Transposition RAM enables: exactly on an access that the slot state allows
  wire [1:0] tslot_ce = {tslot_ce_1, tslot_ce_0};
  wire [1:0] tslot_write = {
    drain && drain_tslot && slot_state_1 == SLOT_WRITING,
    drain && !drain_tslot && slot_state_0 == SLOT_WRITING
  };
  wire [1:0] tslot_read = {
    pack_issue && pack_slot_reg && slot_state_1 == SLOT_FULL,
    pack_issue && !pack_slot_reg && slot_state_0 == SLOT_FULL
  };

  a_tslot_ce_reset :
  assert property (@(posedge clk) !rst_n |-> tslot_ce == 2'b00)
  else $error("transposition RAM enabled in reset");

  a_tslot_ce_access :
  assert property (@(posedge clk) disable iff (!rst_n) tslot_ce == (tslot_write | tslot_read))
  else
    $error(
        "transposition RAM enables %b, allowed writes %b and reads %b",
        tslot_ce,
        tslot_write,
        tslot_read
    );

  // Cell buffer: never past its size, and cells past the count are zero
  a_buffer_count :
  assert property (@(posedge clk) disable iff (!rst_n) buf_count_reg <= 6'd32)
  else $error("cell buffer holds %0d cells", buf_count_reg);

  a_buffer_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_reg & ~(~160'd0 >> (160 - 5 * buf_count_reg))) == 160'd0 || buf_count_reg == 6'd32)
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
    .out_ctx_reg(out_ctx_reg),
    .buf_count_reg(buf_count_reg),
    .buf_reg(buf_reg),
    .slot_state_0(slot_state_reg[0]),
    .slot_state_1(slot_state_reg[1]),
    .tslot_ce_0(g_tslot[0].u_ram.ce),
    .tslot_ce_1(g_tslot[1].u_ram.ce),
    .drain(drain),
    .drain_tslot(drain_tslot),
    .pack_issue(pack_issue),
    .pack_slot_reg(pack_slot_reg)
);
