// Frames of the input as its port delimits them, and the element each sample write must carry
`include "tsr_defs.vh"

// The input's checker and its formal harness both instantiate this model and read its signals
// by hierarchical name.
module tsr_input_order_sva (
    input clk,
    input rst_n,

    input       s_axis_tvalid,
    input       s_axis_tready,
    input       s_axis_tuser,
    input       take_reg,
    input       load_done,
    input       job_marked,
    input [5:0] job_n,
    input [1:0] smp_wr_en,
    input       smp_wr_half
);

  localparam ADDR_W = `TSR_ADDR_W;

  // Frames as the port delimits them. A tuser beat inside a frame ends it and is held
  // until the input takes it as the first beat of the next frame.
  logic frame_reg;
  logic dropped_reg;
  logic held_reg;

  wire  accept = s_axis_tvalid && s_axis_tready;
  wire  user_close = frame_reg && accept && s_axis_tuser;
  wire  opening = (!frame_reg && accept && s_axis_tuser) || take_reg;
  wire  in_frame = frame_reg || opening;
  wire  dropped = opening ? job_marked : dropped_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || load_done) frame_reg <= 1'b0;
    else frame_reg <= in_frame;
    if (opening) dropped_reg <= job_marked;
    if (!rst_n || take_reg) held_reg <= 1'b0;
    else if (user_close) held_reg <= 1'b1;
  end

  // The writes reach the banks one cycle after their beat, so they belong to the port's
  // frames one cycle late
  logic open_late_reg;
  logic done_late_reg;
  logic open_marked_late_reg;
  logic [5:0] open_n_late_reg;

  always_ff @(posedge clk) begin
    open_late_reg <= rst_n && opening;
    done_late_reg <= rst_n && load_done;
    open_marked_late_reg <= job_marked;
    open_n_late_reg <= job_n;
  end

  // Frame whose writes are due and the next element to write
  logic write_frame_reg;
  logic write_dropped_reg;
  logic [5:0] n_reg;
  logic [5:0] row_reg;
  logic [5:0] col_reg;

  wire write_frame = write_frame_reg || open_late_reg;
  wire write_dropped = open_late_reg ? open_marked_late_reg : write_dropped_reg;
  wire [5:0] n = open_late_reg ? open_n_late_reg : n_reg;

  wire [5:0] row1 = (col_reg == n - 6'd1) ? row_reg + 6'd1 : row_reg;
  wire [5:0] col1 = (col_reg == n - 6'd1) ? 6'd0 : col_reg + 6'd1;
  wire [5:0] row2 = (col1 == n - 6'd1) ? row1 + 6'd1 : row1;
  wire [5:0] col2 = (col1 == n - 6'd1) ? 6'd0 : col1 + 6'd1;

  wire [5:0] row_after = smp_wr_en[1] ? row2 : smp_wr_en[0] ? row1 : row_reg;
  wire [5:0] col_after = smp_wr_en[1] ? col2 : smp_wr_en[0] ? col1 : col_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || done_late_reg) begin
      write_frame_reg <= 1'b0;
      row_reg <= 6'd0;
      col_reg <= 6'd0;
    end else begin
      write_frame_reg <= write_frame;
      row_reg <= row_after;
      col_reg <= col_after;
    end
    if (open_late_reg) begin
      write_dropped_reg <= open_marked_late_reg;
      n_reg <= open_n_late_reg;
    end
  end

  // Diagonal bank map of the frame store
  wire [1:0] bank0 = row_reg[1:0] + col_reg[1:0];
  wire [1:0] bank1 = row1[1:0] + col1[1:0];
  wire [ADDR_W-1:0] addr0 = ADDR_W'(row_reg) * 16 + ADDR_W'(col_reg >> 2);
  wire [ADDR_W-1:0] addr1 = ADDR_W'(row1) * 16 + ADDR_W'(col1 >> 2);

  // Half of the frame's first write
  logic half_set_reg;
  logic half_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || done_late_reg) half_set_reg <= 1'b0;
    else if (smp_wr_en[0]) half_set_reg <= 1'b1;
    if (smp_wr_en[0] && !half_set_reg) half_reg <= smp_wr_half;
  end

endmodule
