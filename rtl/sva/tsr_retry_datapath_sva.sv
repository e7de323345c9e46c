`include "tsr_retry_defs.vh"

// Checkers of the retry engine's datapath, bound at the end of the file
module tsr_retry_datapath_sva (
    input clk,
    input rst_n,

    input                         run_start,
    input                         issue_valid,
    input [`TSR_RETRY_ADDR_W-1:0] issue_addr,
    input                         issue_first,
    input                         issue_last,
    input                         issue_write,
    input                         issue_send,
    input                         issue_zero,

    input                           wr_en,
    input [  `TSR_RETRY_ADDR_W-1:0] wr_addr,
    input [  `TSR_RETRY_WORD_W-1:0] wr_data,
    input                           out_valid,
    input [`TSR_RETRY_LLR_BITS-1:0] out_data,
    input                           out_first,
    input                           out_last,
    input                           busy,
    input [ `TSR_RETRY_FLIPS_W-1:0] flips_sum,
    input [   `TSR_RETRY_MAG_W-1:0] mag_sum
);

  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam WRITE_LATENCY = 2;
  localparam OUT_LATENCY = 3;
  localparam SUMS_LATENCY = 3;

  // Issued beats, entry k from k cycles ago
  logic [OUT_LATENCY:1] valid_q;
  logic [OUT_LATENCY:1] write_q;
  logic [OUT_LATENCY:1] send_q;
  logic [OUT_LATENCY:1] zero_q;
  logic [OUT_LATENCY:1] first_q;
  logic [OUT_LATENCY:1] last_q;
  logic [OUT_LATENCY:1][ADDR_W-1:0] addr_q;
  logic run_start_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      write_q <= '0;
      send_q  <= '0;
    end else begin
      valid_q <= {valid_q[OUT_LATENCY-1:1], issue_valid};
      write_q <= {write_q[OUT_LATENCY-1:1], issue_valid && issue_write};
      send_q  <= {send_q[OUT_LATENCY-1:1], issue_valid && issue_send};
    end
    zero_q <= {zero_q[OUT_LATENCY-1:1], issue_zero};
    first_q <= {first_q[OUT_LATENCY-1:1], issue_first};
    last_q <= {last_q[OUT_LATENCY-1:1], issue_last};
    addr_q <= {addr_q[OUT_LATENCY-1:1], issue_addr};
    run_start_q <= run_start;
  end

  // The testbench releases rst_n at a clock edge, where disable iff already sees it high while
  // the sampled values are still those of reset, so every rule also asks for the sampled rst_n.
  // A rule that compares a cycle with the one before asks for settled_q as well, because the
  // cycle before may lie in reset.
  logic settled_q;

  always_ff @(posedge clk) settled_q <= rst_n;

  // Reset
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !wr_en && !out_valid && !busy)
  else $error("datapath active after a reset cycle");

  a_reset_sums :
  assert property (@(posedge clk) !rst_n |=> flips_sum == '0 && mag_sum == '0)
  else $error("pass statistics not cleared by reset");

  // Writes: one per write beat, at its address, a fixed number of cycles after it issued
  a_write_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || wr_en == write_q[WRITE_LATENCY])
  else
    $error(
        "wr_en %b, but a write beat issued %0d cycles ago is %b",
        $sampled(
            wr_en
        ),
        WRITE_LATENCY,
        $sampled(
            write_q[WRITE_LATENCY]
        )
    );

  a_write_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && wr_en |-> wr_addr == addr_q[WRITE_LATENCY])
  else
    $error(
        "write to %0d, the beat issued at %0d", $sampled(wr_addr), $sampled(addr_q[WRITE_LATENCY])
    );

  // Output beats: exactly the send beats, with their marks, and zero for a close beat
  a_out_latency :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || out_valid == send_q[OUT_LATENCY])
  else
    $error(
        "out_valid %b, but a send beat issued %0d cycles ago is %b",
        $sampled(
            out_valid
        ),
        OUT_LATENCY,
        $sampled(
            send_q[OUT_LATENCY]
        )
    );

  a_out_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_valid |-> out_first == first_q[OUT_LATENCY] && out_last == last_q[OUT_LATENCY])
  else
    $error(
        "output marks first %b last %b, issued as %b %b",
        $sampled(
            out_first
        ),
        $sampled(
            out_last
        ),
        $sampled(
            first_q[OUT_LATENCY]
        ),
        $sampled(
            last_q[OUT_LATENCY]
        )
    );

  a_close_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_valid && zero_q[OUT_LATENCY] |-> out_data == '0)
  else $error("close beat sent with data %h", $sampled(out_data));

  // Busy covers every beat still to write or send, and no more
  a_busy_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (valid_q[1] || valid_q[WRITE_LATENCY] || out_valid) |-> busy)
  else $error("busy low with a beat in flight");

  a_busy_has_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && busy |-> valid_q != '0)
  else $error("busy high with no beat issued in the last %0d cycles", OUT_LATENCY);

  // Results hold while no beat moves, and the sums change only for a beat or a new job
  wire [`TSR_RETRY_WORD_W+`TSR_RETRY_LLR_BITS+ADDR_W+1:0] results = {
    wr_addr, wr_data, out_data, out_first, out_last
  };
  wire [`TSR_RETRY_FLIPS_W+`TSR_RETRY_MAG_W-1:0] sums = {flips_sum, mag_sum};
  logic [$bits(results)-1:0] results_q;
  logic [$bits(sums)-1:0] sums_q;

  always_ff @(posedge clk) begin
    results_q <= results;
    sums_q <= sums;
  end

  a_idle_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && settled_q && valid_q == '0 |-> results === results_q)
  else $error("datapath outputs changed with no beat in flight");

  a_sums_move :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && settled_q && sums !== sums_q |-> run_start_q || valid_q[SUMS_LATENCY])
  else $error("pass statistics changed with no beat to count");

endmodule

bind tsr_retry_datapath tsr_retry_datapath_sva u_datapath_sva (
    .clk(clk),
    .rst_n(rst_n),
    .run_start(run_start),
    .issue_valid(issue_valid),
    .issue_addr(issue_addr),
    .issue_first(issue_first),
    .issue_last(issue_last),
    .issue_write(issue_write),
    .issue_send(issue_send),
    .issue_zero(issue_zero),
    .wr_en(wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .out_valid(out_valid),
    .out_data(out_data),
    .out_first(out_first),
    .out_last(out_last),
    .busy(busy),
    .flips_sum(flips_sum),
    .mag_sum(mag_sum)
);
