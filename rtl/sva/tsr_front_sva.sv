// Bound checkers of the SISO front end
`include "tsr_defs.vh"

module tsr_front_sva #(
    parameter FE_LAT = 4
) (
    input clk,
    input rst_n,
    input [5:0] mode_n,
    input [2:0] mode_p,
    input in_valid,
    input in_first,
    input in_last,
    input wb_wr_en,
    input [1:0] wb_wr_slot,
    input [5:0] wb_wr_addr,
    input fe_done,
    input [1:0] fe_slot,
    input [5:0] fe_word,
    input [`TSR_SYN_W-1:0] fe_syn,
    input [`TSR_PMAX*`TSR_POS_W-1:0] fe_lrb_pos,
    input [`TSR_PMAX*`TSR_MAG_W-1:0] fe_lrb_mag,
    input fe_bypass
);

  localparam PMAX = `TSR_PMAX;
  localparam POS_W = `TSR_POS_W;
  localparam MAG_W = `TSR_MAG_W;

  // Word tracking
  reg inside_reg;
  reg [6:0] length_reg;
  reg [1:0] slot_reg;
  reg results_reg;

  wire [6:0] length_now = in_first ? 7'd1 : length_reg + 7'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      inside_reg <= 1'b0;
      length_reg <= 7'd0;
      slot_reg <= 2'd0;
      results_reg <= 1'b0;
    end else begin
      if (in_valid) begin
        inside_reg <= !in_last;
        length_reg <= length_now;
      end
      if (fe_done) begin
        slot_reg <= (slot_reg == 2'd2) ? 2'd0 : slot_reg + 2'd1;
        results_reg <= 1'b1;
      end
    end
  end

  // LRB keys (|R_in|, 6j+b) strictly increase over the first p entries
  function automatic lrb_sorted(input logic [PMAX*POS_W-1:0] pos, input logic [PMAX*MAG_W-1:0] mag,
                                input logic [2:0] p);
    integer q;
    begin
      lrb_sorted = 1'b1;
      for (q = 0; q + 1 < PMAX; q = q + 1) begin
        if (q + 1 < p && {mag[MAG_W*q+:MAG_W], pos[POS_W*q+:POS_W]} >=
            {mag[MAG_W*(q+1)+:MAG_W], pos[POS_W*(q+1)+:POS_W]}) begin
          lrb_sorted = 1'b0;
        end
      end
    end
  endfunction

  // Input stream
  a_valid_inside_word :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_first |-> inside_reg)
  else $error("in_valid outside a word");

  a_first_outside_word :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !inside_reg)
  else $error("in_first inside a word");

  a_first_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (in_first || in_last) |-> in_valid)
  else $error("in_first or in_last without in_valid");

  a_word_length :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_last |-> length_now == {
    1'b0, mode_n
  })
  else $error("word length differs from mode_n");

  // One fe_done per word, FE_LAT after its last symbol
  a_done_follows_last :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_last |-> ##FE_LAT fe_done)
  else $error("no fe_done FE_LAT cycles after in_last");

  a_done_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) fe_done |-> $past(
      in_valid && in_last, FE_LAT
  ))
  else $error("fe_done without a word");

  // Results
  a_lrb_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) fe_done |-> lrb_sorted(
      fe_lrb_pos, fe_lrb_mag, mode_p
  ))
  else $error("LRB list not sorted by key");

  a_results_held :
  assert property (@(posedge clk) disable iff (!rst_n) results_reg && !fe_done |-> $stable(
      {fe_slot, fe_word, fe_syn, fe_lrb_pos, fe_lrb_mag, fe_bypass}
  ))
  else $error("front-end results changed between fe_done pulses");

  // Slots rotate 0, 1, 2 and writes run in stream order within one slot
  a_slot_rotates :
  assert property (@(posedge clk) disable iff (!rst_n) fe_done |-> fe_slot == slot_reg)
  else $error("word slot out of rotation");

  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) wb_wr_en && wb_wr_addr != 6'd0 |-> $past(
      wb_wr_en
  ) && wb_wr_addr == $past(
      wb_wr_addr
  ) + 6'd1 && wb_wr_slot == $past(
      wb_wr_slot
  ))
  else $error("word-buffer writes out of stream order");

endmodule

bind tsr_front_end tsr_front_sva u_front_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mode_n(mode_n),
    .mode_p(mode_p),
    .in_valid(in_valid),
    .in_first(in_first),
    .in_last(in_last),
    .wb_wr_en(wb_wr_en),
    .wb_wr_slot(wb_wr_slot),
    .wb_wr_addr(wb_wr_addr),
    .fe_done(fe_done),
    .fe_slot(fe_slot),
    .fe_word(fe_word),
    .fe_syn(fe_syn),
    .fe_lrb_pos(fe_lrb_pos),
    .fe_lrb_mag(fe_lrb_mag),
    .fe_bypass(fe_bypass)
);
