`include "tsr_det_defs.vh"

// Checkers of the read detector's input unit, bound at the end of the file
module tsr_det_input_sva (
    input clk,
    input rst_n,

    input [63:0] s_axis_tdata,
    input        s_axis_tvalid,
    input        s_axis_tready,
    input        s_axis_tlast,
    input        s_axis_tuser,

    input        job_valid,
    input [ 8:0] job_width,
    input [10:0] job_height,
    input        job_pop,
    input        page_open,
    input        page_close,
    input        page_len_err,
    input        stripe_done,

    input [ 1:0] raw_wr_en,
    input [ 5:0] raw_wr_bank,
    input [13:0] raw_wr_addr
);

  // Source rules of the stream
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  a_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid &&
      $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ))
  else $error("input beat dropped or changed before it was taken");

  // Pages
  logic page_is_open_q;
  always_ff @(posedge clk) begin
    if (!rst_n) page_is_open_q <= 1'b0;
    else if (page_open) page_is_open_q <= 1'b1;
    else if (page_close) page_is_open_q <= 1'b0;
  end

  a_open_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) page_open |-> !page_is_open_q && !page_close)
  else $error("page_open while a page is open");

  // Every page opens from its own accepted tuser beat: a beat held behind an early end
  // opens exactly one page, and no page opens without a beat
  logic [1:0] starts_pending_q;
  wire start_taken = s_axis_tvalid && s_axis_tready && s_axis_tuser;
  always_ff @(posedge clk) begin
    if (!rst_n) starts_pending_q <= 2'd0;
    else starts_pending_q <= starts_pending_q + {1'b0, start_taken} - {1'b0, page_open};
  end

  a_open_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) page_open |-> starts_pending_q != 2'd0)
  else $error("page opened without an unused tuser beat");

  a_starts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) starts_pending_q <= 2'd2)
  else $error("%0d tuser beats taken and not opened", starts_pending_q);

  a_close_alternates :
  assert property (@(posedge clk) disable iff (!rst_n) page_close |-> page_is_open_q)
  else $error("page_close without an open page");

  a_len_err_with_close :
  assert property (@(posedge clk) disable iff (!rst_n) page_len_err |-> page_close)
  else $error("page_len_err without page_close");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> job_valid)
  else $error("job pop of an empty queue");

  // Writes of every stripe, counted against its rows and words
  logic [8:0] width_q;
  logic [10:0] height_q;
  logic [7:0] stripe_q;
  logic [9:0] writes_q;
  logic page_started_q;

  wire [10:0] rows_left = height_q - {1'b0, stripe_q, 2'b00};
  wire [2:0] stripe_rows = (rows_left >= 11'd4) ? 3'd4 : rows_left[2:0];
  wire [5:0] row_words = 6'((width_q + 9'd7) >> 3);
  wire [9:0] stripe_writes = 10'(stripe_rows * row_words);
  wire [1:0] writes_now = 2'(raw_wr_en[0]) + 2'(raw_wr_en[1]);
  wire last_stripe = ({1'b0, stripe_q, 2'b00} + 11'd4) >= height_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stripe_q <= 8'd0;
      writes_q <= 10'd0;
      page_started_q <= 1'b0;
    end else begin
      if (page_open) begin
        width_q <= job_width;
        height_q <= job_height;
        stripe_q <= 8'd0;
        page_started_q <= 1'b1;
      end else if (stripe_done) begin
        stripe_q <= last_stripe ? 8'd0 : stripe_q + 8'd1;
        if (last_stripe) page_started_q <= 1'b0;
      end
      writes_q <= (stripe_done ? 10'd0 : writes_q) + 10'(writes_now);
    end
  end

  a_stripe_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      stripe_done |-> writes_q == stripe_writes && writes_now == 2'd0)
  else $error("stripe %0d done after %0d writes, expected %0d", stripe_q, writes_q, stripe_writes);

  a_writes_inside_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      (raw_wr_en != 2'd0) |-> page_started_q || page_open)
  else $error("raw ring write outside a page");

  a_stripe_inside_page :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_done |-> page_started_q)
  else $error("stripe_done outside a page");

  a_open_after_last_stripe :
  assert property (@(posedge clk) disable iff (!rst_n) page_open |-> !page_started_q)
  else $error("a page opened before the last stripe of the one before was done");

  // The deferred tail word never meets a write to its own bank
  a_tail_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_wr_en == 2'b11 |-> raw_wr_bank[5:3] != raw_wr_bank[2:0])
  else $error("both raw write ports on bank %0d", raw_wr_bank[2:0]);

  a_tail_follows_row :
  assert property (@(posedge clk) disable iff (!rst_n) raw_wr_en[1] |-> $past(
      raw_wr_en[0]
  ) && raw_wr_bank[5:3] == $past(
      raw_wr_bank[2:0]
  ) && raw_wr_addr[13:7] == $past(
      raw_wr_addr[6:0]
  ) + 7'd1)
  else $error("tail word not next to the row's last full word");

endmodule

bind tsr_det_input tsr_det_input_sva u_input_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_tdata(s_axis_tdata),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .job_valid(job_valid),
    .job_width(job_data[`TSR_DET_MODE_W_LSB+:`TSR_DET_W_W]),
    .job_height(job_data[`TSR_DET_MODE_H_LSB+:`TSR_DET_H_W]),
    .job_pop(job_pop),
    .page_open(page_open),
    .page_close(page_close),
    .page_len_err(page_len_err),
    .stripe_done(stripe_done),
    .raw_wr_en(raw_wr_en),
    .raw_wr_bank(raw_wr_bank),
    .raw_wr_addr(raw_wr_addr)
);
