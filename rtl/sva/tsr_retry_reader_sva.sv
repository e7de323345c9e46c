`include "tsr_retry_defs.vh"

// Checkers of the retry engine's reader, bound at the end of the file
module tsr_retry_reader_sva (
    input clk,
    input rst_n,

    input                          run_start,
    input [   `TSR_RETRY_OP_W-1:0] run_op,
    input [`TSR_RETRY_CELLS_W-1:0] run_cells,
    input [  `TSR_RETRY_BUF_W-1:0] run_rd_buf,
    input                          flush,

    input                         rd_en,
    input [ `TSR_RETRY_BUF_W-1:0] rd_buf,
    input [`TSR_RETRY_ADDR_W-1:0] rd_addr,
    input [`TSR_RETRY_WORD_W-1:0] rd_data,

    input                         head_valid,
    input [`TSR_RETRY_WORD_W-1:0] head_data,
    input                         pop,

    input fifo_push,
    input fifo_full
);

  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam WORD_W = `TSR_RETRY_WORD_W;
  localparam LANES = `TSR_RETRY_LANES;
  localparam FIFO_DEPTH = 4;

  wire start_read = run_start &&
      (run_op == `TSR_RETRY_OP_COMBINE || run_op == `TSR_RETRY_OP_READOUT);
  wire [ADDR_W:0] job_beats = (ADDR_W + 1)'((32'(run_cells) + LANES - 1) / LANES);

  // The job's reads: how many are left, the next address, and the words not yet popped
  logic [ADDR_W:0] reads_left_q;
  logic [ADDR_W:0] next_addr_q;
  logic [2:0] outstanding_q;
  logic read_q;

  wire [ADDR_W:0] reads_left = start_read ? job_beats : reads_left_q;
  wire [ADDR_W:0] next_addr = start_read ? '0 : next_addr_q;
  wire [2:0] outstanding = (start_read || flush) ? 3'd0 : outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_left_q  <= '0;
      next_addr_q   <= '0;
      outstanding_q <= '0;
      read_q        <= 1'b0;
    end else begin
      reads_left_q <= (flush && !start_read) ? '0 : reads_left - (ADDR_W + 1)'(rd_en);
      next_addr_q <= next_addr + (ADDR_W + 1)'(rd_en);
      outstanding_q <= outstanding + 3'(rd_en) - 3'(pop && head_valid && !flush);
      read_q <= rd_en;
    end
  end

  // Every rule asks for the sampled rst_n as well, because disable iff already sees rst_n high at
  // the edge that ends the last reset cycle.

  // Reads: only for a job that has words left, in address order from 0, each once
  a_no_read_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd_en |-> reads_left != '0)
  else $error("read with no word of the job left to read");

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && rd_en |-> rd_addr == next_addr[ADDR_W-1:0])
  else $error("read of address %0d, expected %0d", $sampled(rd_addr), $sampled(next_addr));

  a_read_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd_en |-> rd_buf == run_rd_buf)
  else
    $error("read of buffer %0d, the job reads buffer %0d", $sampled(rd_buf), $sampled(run_rd_buf));

  a_no_read_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rd_en || start_read)
  else $error("read right after a reset cycle");

  // One word a cycle while there is room for it
  a_reads_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && reads_left != '0 && !flush && outstanding < FIFO_DEPTH |-> rd_en)
  else
    $error(
        "reader idle with %0d words left and %0d outstanding",
        $sampled(
            reads_left
        ),
        $sampled(
            outstanding
        )
    );

  // FIFO
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && fifo_push && !flush |-> !fifo_full)
  else $error("read data pushed into a full FIFO");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pop |-> head_valid)
  else $error("pop of an empty reader FIFO");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && flush |=> !head_valid)
  else $error("reader FIFO holds a word after a flush");

  // Words leave in the order their reads returned them, and a flush drops them all
  logic [WORD_W-1:0] words_q[$];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      words_q.delete();
    end else begin
      if (pop && head_valid) begin
        a_head_word :
        assert (words_q.size() != 0 && head_data === words_q[0])
        else $error("head word %h popped, expected %h", head_data, words_q[0]);
        if (words_q.size() != 0) void'(words_q.pop_front());
      end
      if (read_q) words_q.push_back(rd_data);
    end
  end

endmodule

bind tsr_retry_reader tsr_retry_reader_sva u_reader_sva (
    .clk(clk),
    .rst_n(rst_n),
    .run_start(run_start),
    .run_op(run_op),
    .run_cells(run_cells),
    .run_rd_buf(run_rd_buf),
    .flush(flush),
    .rd_en(rd_en),
    .rd_buf(rd_buf),
    .rd_addr(rd_addr),
    .rd_data(rd_data),
    .head_valid(head_valid),
    .head_data(head_data),
    .pop(pop),
    .fifo_push(in_flight_reg),
    .fifo_full(unused_fifo_full)
);
