`include "tsr_retry_defs.vh"

// Checkers of the retry engine's output stage, bound at the end of the file
module tsr_retry_output_sva #(
    parameter PLACES = 9,
    parameter PTR_W  = 3
) (
    input clk,
    input rst_n,

    input                           issue_send,
    input                           in_valid,
    input [`TSR_RETRY_LLR_BITS-1:0] in_data,
    input                           in_first,
    input                           in_last,
    input                           credit,

    input [`TSR_RETRY_BEAT_W-1:0] m_axis_tdata,
    input                         m_axis_tvalid,
    input                         m_axis_tready,
    input                         m_axis_tlast,
    input                         m_axis_tuser,

    input           fifo_push,
    input           fifo_full,
    input [PTR_W:0] fifo_count,
    input           out_valid_reg
);

  localparam LLR_BITS = `TSR_RETRY_LLR_BITS;
  localparam ENTRY_W = LLR_BITS + 2;
  localparam COUNT_W = 5;
  localparam SHADOW = 16;

  wire transfer = m_axis_tvalid && m_axis_tready;

  // Beats promised but not yet handed over, and beats held in the FIFO and the register
  logic [COUNT_W-1:0] in_flight_q;
  logic [COUNT_W-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= '0;
      held_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + COUNT_W'(issue_send) - COUNT_W'(in_valid);
      held_q <= held_q + COUNT_W'(in_valid) - COUNT_W'(transfer);
    end
  end

  // Beats in arrival order, compared as they leave
  logic [ENTRY_W-1:0] shadow_q[SHADOW];
  logic [3:0] shadow_wr_q;
  logic [3:0] shadow_rd_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
    end else begin
      if (in_valid) begin
        shadow_q[shadow_wr_q] <= {in_first, in_last, in_data};
        shadow_wr_q <= shadow_wr_q + 4'd1;
      end
      if (transfer) shadow_rd_q <= shadow_rd_q + 4'd1;
    end
  end

  wire [ENTRY_W-1:0] expected = shadow_q[shadow_rd_q];

  // Stream rules
  a_reset_valid :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  a_beat_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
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
      rst_n && m_axis_tvalid |-> m_axis_tdata[63:60] == 4'd0)
  else $error("bits 63:60 of an output beat set");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_axis_tvalid |->
      {m_axis_tuser, m_axis_tlast, m_axis_tdata[LLR_BITS-1:0]} == expected)
  else
    $error(
        "output beat %h differs from the beat handed over, %h",
        $sampled(
            m_axis_tdata
        ),
        $sampled(
            expected
        )
    );

  // A held beat is always offered, so a beat that finds the stage empty leaves a cycle later
  a_offered :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> m_axis_tvalid == (held_q != '0))
  else $error("m_axis_tvalid %b with %0d beats held", $sampled(m_axis_tvalid), $sampled(held_q));

  // Credits
  a_no_issue_without_credit :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && issue_send |-> credit)
  else $error("beat issued without a credit");

  a_beat_promised :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && in_valid |-> in_flight_q != '0)
  else $error("beat handed over without a credit taken for it");

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> 32'(in_flight_q) + 32'(held_q) <= PLACES)
  else
    $error(
        "%0d beats in flight and %0d held, for %0d places",
        $sampled(
            in_flight_q
        ),
        $sampled(
            held_q
        ),
        PLACES
    );

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> credit == (32'(in_flight_q) + 32'(held_q) < PLACES))
  else
    $error(
        "credit %b with %0d beats in flight and %0d held",
        $sampled(
            credit
        ),
        $sampled(
            in_flight_q
        ),
        $sampled(
            held_q
        )
    );

  a_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> 32'(held_q) == 32'(fifo_count) + 32'(out_valid_reg))
  else $error("%0d beats held, FIFO count %0d", $sampled(held_q), $sampled(fifo_count));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fifo_push |-> !fifo_full)
  else $error("output FIFO overflow");

endmodule

bind tsr_retry_output tsr_retry_output_sva #(
    .PLACES(PLACES),
    .PTR_W (PTR_W)
) u_output_sva (
    .clk(clk),
    .rst_n(rst_n),
    .issue_send(issue_send),
    .in_valid(in_valid),
    .in_data(in_data),
    .in_first(in_first),
    .in_last(in_last),
    .credit(credit),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .fifo_push(fifo_push),
    .fifo_full(fifo_full),
    .fifo_count(fifo_count),
    .out_valid_reg(out_valid_reg)
);
