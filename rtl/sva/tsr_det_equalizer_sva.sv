// Bound checkers of the equalizer
`include "tsr_det_defs.vh"

module tsr_det_equalizer_sva (
    input clk,
    input rst_n,
    input [2*`TSR_DET_MODE_BITS-1:0] ctx_mode,
    input ready,
    input start,
    input start_ctx,
    input [`TSR_DET_STRIPE_W-1:0] start_stripe,
    input rd_done,
    input wr_done,
    input [2*`TSR_DET_STRIPE_ROWS-1:0] raw_rd_en,
    input [2*`TSR_DET_STRIPE_ROWS*`TSR_DET_RAW_BANK_W-1:0] raw_rd_slot,
    input [2*`TSR_DET_STRIPE_ROWS*`TSR_DET_RAW_ADDR_W-1:0] raw_rd_addr,
    input z_wr_en,
    input [`TSR_DET_COL_ADDR_W-1:0] z_wr_addr
);

  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam PORTS = 2 * `TSR_DET_STRIPE_ROWS;
  localparam BANK_W = `TSR_DET_RAW_BANK_W;
  localparam ADDR_W = `TSR_DET_RAW_ADDR_W;
  localparam WORD_W = `TSR_DET_WORD_W;
  localparam DEPTH = 8;

  // Bank clash among the eight read ports
  function automatic logic bank_clash(input logic [PORTS-1:0] en,
                                      input logic [PORTS*BANK_W-1:0] bank);
    bank_clash = 1'b0;
    for (int a = 0; a < PORTS; a++) begin
      for (int b = a + 1; b < PORTS; b++) begin
        if (en[a] && en[b] && bank[a*BANK_W+:BANK_W] == bank[b*BANK_W+:BANK_W]) begin
          bank_clash = 1'b1;
        end
      end
    end
  endfunction

  // Stripes in flight, with the shape they were started with
  logic [W_W-1:0] w_q[DEPTH];
  logic [H_W-1:0] h_q[DEPTH];
  logic [`TSR_DET_STRIPE_W-1:0] k_q[DEPTH];
  int started;
  int read;
  int written;
  int writes;

  wire [W_W-1:0] start_w = ctx_mode[start_ctx*MODE_BITS+`TSR_DET_MODE_W_LSB+:W_W];
  wire [H_W-1:0] start_h = ctx_mode[start_ctx*MODE_BITS+`TSR_DET_MODE_H_LSB+:H_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 0;
      read <= 0;
      written <= 0;
      writes <= 0;
    end else begin
      if (start) begin
        w_q[started%DEPTH] <= start_w;
        h_q[started%DEPTH] <= start_h;
        k_q[started%DEPTH] <= start_stripe;
        started <= started + 1;
      end
      if (rd_done) read <= read + 1;
      if (wr_done) written <= written + 1;
      if (wr_done) writes <= 0;
      else if (z_wr_en) writes <= writes + 1;
    end
  end

  wire reading = (read < started);
  wire writing = (written < started);
  wire [W_W-1:0] rd_w = w_q[read%DEPTH];
  wire [H_W-1:0] rd_h = h_q[read%DEPTH];
  wire [`TSR_DET_STRIPE_W-1:0] rd_k = k_q[read%DEPTH];
  wire [W_W-1:0] wr_w = w_q[written%DEPTH];
  wire [W_W-1:0] rd_w_up = rd_w + W_W'(7);
  wire [WORD_W:0] rd_words = {1'b0, rd_w_up[W_W-1:3]};
  wire [2:0] unused_rd_w_up = rd_w_up[2:0];

  // Addresses of the stripe being read: word inside the row, row inside the page
  function automatic logic raw_read_ok(
      input logic [PORTS-1:0] en, input logic [PORTS*ADDR_W-1:0] addr, input logic [WORD_W:0] words,
      input logic [`TSR_DET_STRIPE_W-1:0] k, input logic [H_W-1:0] h);
    raw_read_ok = 1'b1;
    for (int p = 0; p < PORTS; p++) begin
      if (en[p]) begin
        if ({1'b0, addr[p*ADDR_W+:WORD_W]} >= words) raw_read_ok = 1'b0;
        if (4 * k + p < 2 || 4 * k + p - 2 >= h) raw_read_ok = 1'b0;
      end
    end
  endfunction

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ready)
  else $error("start while not ready");

  a_started_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) started - written <= DEPTH - 1)
  else $error("more stripes in flight than the checker tracks");

  a_bank_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_clash(raw_rd_en, raw_rd_slot))
  else $error("two raw reads on one bank in a cycle");

  a_read_in_stripe :
  assert property (@(posedge clk) disable iff (!rst_n) (|raw_rd_en) |-> reading)
  else $error("raw read outside a started stripe");

  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) (|raw_rd_en) |-> raw_read_ok(
      raw_rd_en, raw_rd_addr, rd_words, rd_k, rd_h
  ))
  else $error("raw read past the row's last word or of a row outside the page");

  a_rd_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> reading)
  else $error("rd_done without a stripe being read");

  a_rd_done_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_done |-> (|raw_rd_en))
  else $error("rd_done in a cycle without a raw read");

  a_write_in_stripe :
  assert property (@(posedge clk) disable iff (!rst_n) z_wr_en |-> writing)
  else $error("z write outside a started stripe");

  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) z_wr_en |-> int'(z_wr_addr) == writes)
  else $error("z writes not in column order");

  a_wr_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> written < read)
  else $error("wr_done before the stripe's rd_done or without a stripe");

  a_wr_done_last_column :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> z_wr_en && z_wr_addr == wr_w - 1)
  else $error("wr_done not with the write of column W - 1");

endmodule

bind tsr_det_equalizer tsr_det_equalizer_sva u_equalizer_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_mode(ctx_mode),
    .ready(ready),
    .start(start),
    .start_ctx(start_ctx),
    .start_stripe(start_stripe),
    .rd_done(rd_done),
    .wr_done(wr_done),
    .raw_rd_en(raw_rd_en),
    .raw_rd_slot(raw_rd_slot),
    .raw_rd_addr(raw_rd_addr),
    .z_wr_en(z_wr_en),
    .z_wr_addr(z_wr_addr)
);
