// Formal harness of the input unit: the pair of a beat in two banks, every element written once
`include "tsr_defs.vh"

// We follow the element (row, col) that the next sample write must carry and check each write
// against the frame store's bank map. A frame opens on an accepted beat with tuser outside a
// frame and ends with load_done.
module tsr_fv_input (
    input clk,
    input [63:0] s_axis_tdata,
    input s_axis_tvalid,
    input s_axis_tlast,
    input s_axis_tuser,
    input job_valid,
    input [5:0] job_n,
    input job_marked,
    input fill_free,
    input fill_half
);

  localparam ADDR_W = `TSR_ADDR_W;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire s_axis_tready;
  wire load_done;
  wire load_len_err;
  wire load_dropped;
  wire load_half;
  wire [1:0] smp_wr_en;
  wire smp_wr_half;
  wire [3:0] smp_wr_bank;
  wire [2*ADDR_W-1:0] smp_wr_addr;
  wire [2*`TSR_SMP_SYM_W-1:0] smp_wr_data;
  wire len_err_event;

  tsr_input dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .job_valid(job_valid),
      .job_n(job_n),
      .job_marked(job_marked),
      .load_done(load_done),
      .load_len_err(load_len_err),
      .load_dropped(load_dropped),
      .load_half(load_half),
      .fill_free(fill_free),
      .fill_half(fill_half),
      .smp_wr_en(smp_wr_en),
      .smp_wr_half(smp_wr_half),
      .smp_wr_bank(smp_wr_bank),
      .smp_wr_addr(smp_wr_addr),
      .smp_wr_data(smp_wr_data),
      .len_err_event(len_err_event)
  );

  // The job at the load side of the queue stays until its frame is consumed, and it can only
  // become marked. The fill half moves, and a free fill half becomes full, only after a load.
  reg job_valid_reg;
  reg [5:0] job_n_reg;
  reg job_marked_reg;
  reg fill_half_reg;
  reg fill_free_reg;
  reg load_done_reg;

  always @(posedge clk) begin
    job_valid_reg <= rst_n && job_valid && !load_done;
    job_n_reg <= job_n;
    job_marked_reg <= job_marked;
    fill_half_reg <= fill_half;
    fill_free_reg <= fill_free;
    load_done_reg <= rst_n && load_done;
  end

  always @(*) begin
    if (job_valid) assume (job_n >= `TSR_NMIN && job_n <= `TSR_NMAX);
    if (job_valid_reg) assume (job_valid && job_n == job_n_reg && (job_marked || !job_marked_reg));
    if (rst_n && !load_done_reg) assume (fill_half == fill_half_reg && (fill_free || !fill_free_reg));
  end

  // Frames as the port delimits them, and the next element to write
  tsr_input_order_sva order (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tuser(s_axis_tuser),
      .take_reg(dut.take_reg),
      .load_done(load_done),
      .job_marked(job_marked),
      .job_n(job_n),
      .smp_wr_en(smp_wr_en),
      .smp_wr_half(smp_wr_half)
  );

  always @(posedge clk) begin
    if (rst_n) begin
      a_pair_banks_differ : assert (smp_wr_en != 2'b11 || smp_wr_bank[1:0] != smp_wr_bank[3:2]);
      a_second_write_pairs : assert (!smp_wr_en[1] || smp_wr_en[0]);
      a_write_in_frame : assert (smp_wr_en == 2'b00 || (order.write_frame && !order.write_dropped));
      a_write_first : assert (!smp_wr_en[0] ||
          (smp_wr_bank[1:0] == order.bank0 && smp_wr_addr[ADDR_W-1:0] == order.addr0));
      a_write_second : assert (!smp_wr_en[1] ||
          (smp_wr_bank[3:2] == order.bank1 && smp_wr_addr[2*ADDR_W-1:ADDR_W] == order.addr1));
      a_write_inside : assert (!smp_wr_en[0] || order.row_reg < order.n);
      a_write_half : assert (!smp_wr_en[0] || !order.half_set_reg || smp_wr_half == order.half_reg);
      a_frame_complete : assert (!order.done_late_reg || order.write_dropped ||
          (order.row_after == order.n && order.col_after == 6'd0));
      a_dropped_empty : assert (!order.done_late_reg || !order.write_dropped ||
          (order.row_after == 6'd0 && order.col_after == 6'd0));
      a_done_in_frame : assert (!load_done || order.in_frame);
      a_done_flag : assert (!load_done || load_dropped == order.dropped);
      a_held : assert (dut.held_reg == order.held_reg);
      a_held_not_ready : assert (!order.held_reg || !s_axis_tready);
      a_take : assert (!dut.take_reg ||
          (order.held_reg && !order.frame_reg && job_valid && (fill_free || job_marked)));
    end
  end

  // Reachability: a pair across a row end, a zero fill after an early tlast, a dropped frame
  always @(posedge clk) begin
    if (rst_n) begin
      c_row_change : cover (smp_wr_en == 2'b11 && order.row1 != order.row_reg && order.n[0]);
      c_fill : cover (dut.state_reg == 2'd2 && dut.write_pair);
      c_dropped : cover (load_done && load_dropped);
      c_user_fill : cover (order.user_close && dut.state_reg == 2'd1 && !dut.drop_reg);
      c_held_write : cover (order.open_late_reg && smp_wr_en == 2'b11 && order.frame_reg &&
          !order.dropped_reg && $past(dut.take_reg));
    end
  end

  // Lemmas that make the proof inductive. The input's position runs one pair ahead of the
  // harness's while a write waits in the write stage.
  always @(posedge clk) begin
    if (rst_n) begin
      l_state : assert (order.frame_reg == (dut.state_reg != 2'd0));
      l_late_open : assert ((order.frame_reg && !order.write_frame_reg) ==
          (order.open_late_reg && !order.done_late_reg));
      l_late_frame : assert (order.write_frame_reg ==
          (!order.open_late_reg && (order.frame_reg || order.done_late_reg)));
      l_done_gap : assert (!order.done_late_reg || (!order.frame_reg && !dut.tready_reg));
      l_late_dropped : assert (!order.frame_reg || order.write_dropped == order.dropped_reg);
      l_late_n : assert (!order.frame_reg || order.n == dut.n_last_reg + 6'd1);
      l_write_idle : assert (order.frame_reg || order.done_late_reg || !dut.wr_en_reg[0]);
      l_position : assert (!order.frame_reg || dut.drop_reg || (dut.state_reg == 2'd3) ||
          (dut.row_reg == order.row_after && dut.col_reg == order.col_after));
      l_idle_position : assert (order.frame_reg || (dut.row_reg == 6'd0 && dut.col_reg == 6'd0));
      l_skip : assert (dut.state_reg != 2'd3 || order.dropped_reg ||
          (order.row_after == order.n && order.col_after == 6'd0));
      l_size : assert (!order.frame_reg ||
          (dut.n_last_reg >= `TSR_NMIN - 1 && dut.n_last_reg <= `TSR_NMAX - 1));
      l_write_size : assert (!order.write_frame || (order.n >= `TSR_NMIN && order.n <= `TSR_NMAX));
      l_inside : assert (!order.frame_reg || ((dut.state_reg == 2'd3) ?
          (dut.row_reg == dut.n_last_reg + 6'd1 && dut.col_reg <= 6'd1) : (dut.row_reg <= dut.n_last_reg)));
      l_even : assert (!order.frame_reg || (dut.state_reg == 2'd3) ||
          ((dut.row_reg[0] & !dut.n_last_reg[0]) ^ dut.col_reg[0]) == 1'b0);
      l_col : assert (!order.write_frame || order.col_reg < order.n);
      l_drop : assert (!order.frame_reg || dut.drop_reg == order.dropped_reg);
      l_drop_position : assert (!order.write_frame || !order.write_dropped ||
          (order.row_reg == 6'd0 && order.col_reg == 6'd0));
      l_drop_write : assert (!order.write_frame || !order.write_dropped || !dut.wr_en_reg[0]);
      l_drop_inside : assert (!order.frame_reg || !order.dropped_reg || dut.row_reg <= dut.n_last_reg + 6'd1);
      l_held_idle : assert (!order.held_reg || !order.frame_reg || dut.state_reg == 2'd2);
      l_take_held : assert (!dut.take_reg ||
          (order.held_reg && dut.state_reg == 2'd0 && !order.done_late_reg));
      l_ready : assert (dut.state_reg != 2'd0 || !dut.tready_reg ||
          (job_valid_reg && dut.n_last_reg == job_n_reg - 6'd1 && job_n_reg >= `TSR_NMIN && job_n_reg <= `TSR_NMAX));
      l_fill : assert (dut.state_reg != 2'd2 || !dut.tready_reg);
      l_idle : assert (order.write_frame || (order.row_reg == 6'd0 && order.col_reg == 6'd0));
      l_half : assert (!order.frame_reg || !order.half_set_reg || dut.half_reg == order.half_reg);
      l_half_pending : assert (!dut.wr_en_reg[0] || !order.half_set_reg || dut.wr_half_reg == order.half_reg);
      l_half_set : assert (order.half_set_reg ==
          (order.write_frame && (order.row_reg != 6'd0 || order.col_reg != 6'd0)));
    end
  end

endmodule
