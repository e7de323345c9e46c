`include "tsr_retry_defs.vh"

// Checkers of the retry engine's page buffers, bound at the end of the file
module tsr_retry_store_sva #(
    parameter BUFS = 3
) (
    input clk,
    input rst_n,

    input                         rd_en,
    input [ `TSR_RETRY_BUF_W-1:0] rd_buf,
    input [`TSR_RETRY_ADDR_W-1:0] rd_addr,
    input [`TSR_RETRY_WORD_W-1:0] rd_data,
    input                         wr_en,
    input [ `TSR_RETRY_BUF_W-1:0] wr_buf,
    input [`TSR_RETRY_ADDR_W-1:0] wr_addr,
    input [`TSR_RETRY_WORD_W-1:0] wr_data,

    input [BUFS-1:0] buf_ce,
    input [BUFS-1:0] buf_we,

    input [`TSR_RETRY_BUF_W-1:0] spare
);

  localparam WORD_W = `TSR_RETRY_WORD_W;
  localparam DEPTH = `TSR_RETRY_DEPTH;

  // The store has no reset of its own. Its rules hold outside the block's reset, because the
  // sequencer's registers are random until the first reset edge.
  wire known = rst_n && !$isunknown({rd_en, wr_en});

  // Accesses
  a_buffer_range :
  assert property (@(posedge clk)
      known |-> (!rd_en || 32'(rd_buf) < BUFS) && (!wr_en || 32'(wr_buf) < BUFS))
  else $error("access to buffer %0d or %0d of %0d", $sampled(rd_buf), $sampled(wr_buf), BUFS);

  a_one_access :
  assert property (@(posedge clk) known && rd_en && wr_en |-> rd_buf != wr_buf)
  else $error("buffer %0d read and written in one cycle", $sampled(rd_buf));

  // A pass writes only the spare of the buffer map, so no write can land in a slot's buffer after
  // the swap that commits it, and a read never goes to the spare
  a_write_spare :
  assert property (@(posedge clk) known && wr_en |-> wr_buf == spare)
  else $error("write to buffer %0d, the spare is %0d", $sampled(wr_buf), $sampled(spare));

  a_read_slot :
  assert property (@(posedge clk) known && rd_en |-> rd_buf != spare)
  else $error("read of the spare buffer %0d", $sampled(rd_buf));

  // Chip enables only on the buffer addressed, and a write enable only with a write
  logic [BUFS-1:0] read_select;
  logic [BUFS-1:0] write_select;

  always_comb begin
    read_select  = '0;
    write_select = '0;
    for (int b = 0; b < BUFS; b++) begin
      read_select[b]  = rd_en && 32'(rd_buf) == b;
      write_select[b] = wr_en && 32'(wr_buf) == b;
    end
  end

  a_ce_on_access :
  assert property (@(posedge clk) known |-> buf_ce == (read_select | write_select))
  else
    $error(
        "chip enables %b for read %b and write %b",
        $sampled(
            buf_ce
        ),
        $sampled(
            read_select
        ),
        $sampled(
            write_select
        )
    );

  a_we_on_write :
  assert property (@(posedge clk) known |-> buf_we == write_select)
  else $error("write enables %b for write %b", $sampled(buf_we), $sampled(write_select));

  // Reference contents, compared only where written since time zero. A write still leaving the
  // datapath in the first cycle of a reset reaches the RAM, so we take every write with a known
  // buffer and address, in reset or not.
  logic [WORD_W-1:0] memory[BUFS*DEPTH];
  logic [BUFS*DEPTH-1:0] written;
  logic [WORD_W-1:0] read_value;
  logic read_known;

  initial begin
    written = '0;
    read_known = 1'b0;
  end

  always @(posedge clk) begin
    read_known <= 1'b0;
    if (known && rd_en && 32'(rd_buf) < BUFS) begin
      read_value <= memory[rd_buf*DEPTH+rd_addr];
      read_known <= written[rd_buf*DEPTH+rd_addr];
    end
    if (wr_en === 1'b1 && !$isunknown({wr_buf, wr_addr}) && 32'(wr_buf) < BUFS) begin
      memory[wr_buf*DEPTH+wr_addr]  <= wr_data;
      written[wr_buf*DEPTH+wr_addr] <= 1'b1;
    end
  end

  a_read_data :
  assert property (@(posedge clk) read_known |-> rd_data === read_value)
  else $error("read data %h, the buffer holds %h", $sampled(rd_data), $sampled(read_value));

endmodule

bind tsr_retry_top tsr_retry_store_sva #(
    .BUFS(BUFS)
) u_store_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd_en(u_store.rd_en),
    .rd_buf(u_store.rd_buf),
    .rd_addr(u_store.rd_addr),
    .rd_data(u_store.rd_data),
    .wr_en(u_store.wr_en),
    .wr_buf(u_store.wr_buf),
    .wr_addr(u_store.wr_addr),
    .wr_data(u_store.wr_data),
    .buf_ce(u_store.buf_ce),
    .buf_we(u_store.buf_write),
    .spare(u_seq.spare_reg)
);
