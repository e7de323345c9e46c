`include "tsr_retry_defs.vh"

// Page buffers of the retry engine, one read and one write a cycle on different buffers
module tsr_retry_store #(
    parameter BUFS = 3
) (
    input clk,

    input                          rd_en,
    input  [ `TSR_RETRY_BUF_W-1:0] rd_buf,
    input  [`TSR_RETRY_ADDR_W-1:0] rd_addr,
    output [`TSR_RETRY_WORD_W-1:0] rd_data,

    input                         wr_en,
    input [ `TSR_RETRY_BUF_W-1:0] wr_buf,
    input [`TSR_RETRY_ADDR_W-1:0] wr_addr,
    input [`TSR_RETRY_WORD_W-1:0] wr_data
);

  localparam BUF_W = `TSR_RETRY_BUF_W;
  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam WORD_W = `TSR_RETRY_WORD_W;
  localparam DEPTH = `TSR_RETRY_DEPTH;

  // Accesses per buffer
  wire [BUFS-1:0] buf_read;
  wire [BUFS-1:0] buf_write;
  wire [BUFS-1:0] buf_ce;
  wire [BUFS*WORD_W-1:0] buf_rd_data;

  genvar b;
  generate
    for (b = 0; b < BUFS; b = b + 1) begin : g_buffer
      assign buf_read[b]  = rd_en && (rd_buf == b);
      assign buf_write[b] = wr_en && (wr_buf == b);
      assign buf_ce[b]    = buf_read[b] || buf_write[b];

      tsr_ram_1rw #(
          .DEPTH (DEPTH),
          .WIDTH (WORD_W),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .ce(buf_ce[b]),
          .we(buf_write[b]),
          .addr(buf_write[b] ? wr_addr : rd_addr),
          .wr_data(wr_data),
          .rd_data(buf_rd_data[b*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Read data of the buffer read last
  reg [BUF_W-1:0] rd_buf_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_buf_reg <= rd_buf;
    end
  end

  reg [WORD_W-1:0] rd_word;
  integer index;

  always @(*) begin
    rd_word = {WORD_W{1'b0}};
    for (index = 0; index < BUFS; index = index + 1) begin
      if (rd_buf_reg == index[BUF_W-1:0]) begin
        rd_word = buf_rd_data[index*WORD_W+:WORD_W];
      end
    end
  end

  assign rd_data = rd_word;

endmodule
