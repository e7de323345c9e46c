`include "tsr_retry_defs.vh"

// Reader of the retry engine. For a COMBINE or READOUT it reads the slot's buffer from
// address 0 up, one word a cycle while the FIFO and the read in flight leave room, so that
// beat q of the page finds its old word at the FIFO head. The first read goes out in the
// run_start cycle. A flush empties the FIFO, drops the read in flight and stops reading.
module tsr_retry_reader (
    input clk,
    input rst_n,

    input                          run_start,
    input [   `TSR_RETRY_OP_W-1:0] run_op,
    input [`TSR_RETRY_CELLS_W-1:0] run_cells,
    input [  `TSR_RETRY_BUF_W-1:0] run_rd_buf,
    input                          flush,

    output                         rd_en,
    output [ `TSR_RETRY_BUF_W-1:0] rd_buf,
    output [`TSR_RETRY_ADDR_W-1:0] rd_addr,
    input  [`TSR_RETRY_WORD_W-1:0] rd_data,

    output                         head_valid,
    output [`TSR_RETRY_WORD_W-1:0] head_data,
    input                          pop
);

  localparam CELLS_W = `TSR_RETRY_CELLS_W;
  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam WORD_W = `TSR_RETRY_WORD_W;

  // A word reaches the head two cycles after its read, and its entry counts as taken until
  // the cycle after its pop. Three entries keep one read a cycle going, and the fourth lets
  // the reader stay one word ahead of a stalled input.
  localparam FIFO_PTR_W = 2;
  localparam [FIFO_PTR_W:0] FIFO_DEPTH = 1 << FIFO_PTR_W;
  localparam [CELLS_W-1:0] BEAT_CELLS = `TSR_RETRY_LANES;

  wire start_read = run_start &&
      (run_op == `TSR_RETRY_OP_COMBINE || run_op == `TSR_RETRY_OP_READOUT);

  // Read position
  reg reading_reg;
  reg in_flight_reg;
  reg [ADDR_W-1:0] addr_reg;
  reg [CELLS_W-1:0] cells_left_reg;

  wire [FIFO_PTR_W:0] fifo_count;
  wire [FIFO_PTR_W:0] reserved = fifo_count + {{FIFO_PTR_W{1'b0}}, in_flight_reg};
  wire room = reserved < FIFO_DEPTH;

  wire [ADDR_W-1:0] read_addr = start_read ? {ADDR_W{1'b0}} : addr_reg;
  wire [CELLS_W-1:0] read_cells = start_read ? run_cells : cells_left_reg;
  wire read_last = read_cells <= BEAT_CELLS;

  assign rd_en   = (start_read || reading_reg) && room && !flush;
  assign rd_buf  = run_rd_buf;
  assign rd_addr = read_addr;

  // A job that starts in the flush cycle reads from the next cycle on
  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg   <= 1'b0;
      in_flight_reg <= 1'b0;
    end else begin
      in_flight_reg <= rd_en;
      if (rd_en) begin
        reading_reg <= !read_last;
      end else if (start_read) begin
        reading_reg <= 1'b1;
      end else if (flush) begin
        reading_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      addr_reg <= read_addr + 1'b1;
      cells_left_reg <= read_cells - BEAT_CELLS;
    end else if (start_read) begin
      addr_reg <= {ADDR_W{1'b0}};
      cells_left_reg <= run_cells;
    end
  end

  // Prefetch FIFO. Its synchronous reset doubles as the flush, which also drops the data of a
  // read issued the cycle before.
  wire fifo_rst_n = rst_n && !flush;
  wire fifo_empty;
  wire unused_fifo_full;

  tsr_retry_fifo #(
      .WIDTH(WORD_W),
      .PTR_W(FIFO_PTR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .push     (in_flight_reg),
      .push_data(rd_data),
      .full     (unused_fifo_full),
      .pop      (pop),
      .empty    (fifo_empty),
      .head     (head_data),
      .count    (fifo_count)
  );

  assign head_valid = !fifo_empty;

endmodule
