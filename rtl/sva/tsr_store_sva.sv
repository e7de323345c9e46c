// Checkers of the input, frame store, output and RAM wrappers
`include "tsr_defs.vh"

// The checkers of one block share this file
/* verilator lint_off DECLFILENAME */

module tsr_input_sva (
    input clk,
    input rst_n,
    input [63:0] s_axis_tdata,
    input s_axis_tvalid,
    input s_axis_tready,
    input s_axis_tlast,
    input s_axis_tuser,
    input job_valid,
    input [5:0] job_n,
    input job_marked,
    input fill_free,
    input load_done,
    input load_dropped,
    input [1:0] smp_wr_en,
    input smp_wr_half,
    input [3:0] smp_wr_bank,
    input [2*`TSR_ADDR_W-1:0] smp_wr_addr,
    input [2*`TSR_SMP_SYM_W-1:0] smp_wr_data,
    input [1:0] state_reg,
    input held_reg,
    input take_reg
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam SYM2_W = 2 * `TSR_SMP_SYM_W;
  localparam ADDR_W = `TSR_ADDR_W;

  // Stream rules at the input
  a_tready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready);

  a_source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  // No beat is taken between frames without a job that can take it
  a_ready_needs_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state_reg == ST_IDLE) && s_axis_tready |-> job_valid && (fill_free || job_marked));

  // A beat's two writes never meet in a bank
  a_pair_banks_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    (smp_wr_en == 2'b11) |-> (smp_wr_bank[1:0] != smp_wr_bank[3:2]));

  a_second_write_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) smp_wr_en[1] |-> smp_wr_en[0]);

  a_load_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |=> !load_done);

  // Frames as the port delimits them, and the next element to write
  tsr_input_order_sva order (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tuser(s_axis_tuser),
      .take_reg(take_reg),
      .load_done(load_done),
      .job_marked(job_marked),
      .job_n(job_n),
      .smp_wr_en(smp_wr_en),
      .smp_wr_half(smp_wr_half)
  );

  // Data of the beat held after a tuser inside a frame
  logic [SYM2_W-1:0] held_data_reg;

  always_ff @(posedge clk) begin
    if (order.user_close) held_data_reg <= s_axis_tdata[SYM2_W-1:0];
  end

  a_held_after_tuser :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg == order.held_reg);

  a_held_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) held_reg |-> !s_axis_tready);

  a_take_between_frames :
  assert property (@(posedge clk) disable iff (!rst_n)
    take_reg |-> held_reg && !order.frame_reg && (state_reg == ST_IDLE) && job_valid &&
      (fill_free || job_marked));

  // The held beat opens the next frame no earlier than a beat at the port could
  a_take_after_idle :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |=> !take_reg);

  // The first pair of a frame opened by a held beat carries that beat
  logic open_held_late_reg;
  logic [SYM2_W-1:0] open_data_late_reg;

  always_ff @(posedge clk) begin
    open_held_late_reg <= take_reg;
    open_data_late_reg <= held_data_reg;
  end

  a_held_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    order.open_late_reg && open_held_late_reg && smp_wr_en[0] |->
      smp_wr_data == open_data_late_reg);

  // Elements the writes actually reach, decoded from bank and address, and the frame's bitmap
  wire [5:0] written_row0 = smp_wr_addr[ADDR_W-1:4];
  wire [5:0] written_col0 = {smp_wr_addr[3:0], smp_wr_bank[1:0] - written_row0[1:0]};
  wire [5:0] written_row1 = smp_wr_addr[2*ADDR_W-1:ADDR_W+4];
  wire [5:0] written_col1 = {smp_wr_addr[ADDR_W+3:ADDR_W], smp_wr_bank[3:2] - written_row1[1:0]};

  logic [63:0] written_reg[64];
  logic [12:0] written_count_reg;

  wire [12:0] written_count = written_count_reg + 13'(smp_wr_en[0]) + 13'(smp_wr_en[1]);

  always_ff @(posedge clk) begin
    if (!rst_n || order.done_late_reg) begin
      for (int row = 0; row < 64; row++) written_reg[row] <= '0;
      written_count_reg <= '0;
    end else begin
      if (smp_wr_en[0]) written_reg[written_row0][written_col0] <= 1'b1;
      if (smp_wr_en[1]) written_reg[written_row1][written_col1] <= 1'b1;
      written_count_reg <= written_count;
    end
  end

  // Every write lands on the next element in order, once, inside the frame
  a_write_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|smp_wr_en) |-> order.write_frame && !order.write_dropped);

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_wr_en[0] |-> (smp_wr_bank[1:0] == order.bank0) && (smp_wr_addr[ADDR_W-1:0] == order.addr0));

  a_write_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_wr_en[1] |->
      (smp_wr_bank[3:2] == order.bank1) && (smp_wr_addr[2*ADDR_W-1:ADDR_W] == order.addr1));

  a_write_inside :
  assert property (@(posedge clk) disable iff (!rst_n) smp_wr_en[0] |-> order.row_reg < order.n);

  a_write_once_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_wr_en[0] |-> (written_row0 < order.n) && (written_col0 < order.n) &&
      !written_reg[written_row0][written_col0]);

  a_write_once_second :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_wr_en[1] |-> (written_row1 < order.n) && (written_col1 < order.n) &&
      !written_reg[written_row1][written_col1] &&
      ({written_row1, written_col1} != {written_row0, written_col0}));

  a_write_half :
  assert property (@(posedge clk) disable iff (!rst_n)
    smp_wr_en[0] && order.half_set_reg |-> smp_wr_half == order.half_reg);

  // Frame end: load_done comes with the last request, and the last write lands a cycle later
  a_frame_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    order.done_late_reg && !order.write_dropped |->
      (order.row_after == order.n) && (order.col_after == 6'd0) &&
      (written_count == 13'(order.n) * 13'(order.n)));

  a_dropped_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    order.done_late_reg && order.write_dropped |->
      (order.row_after == 6'd0) && (order.col_after == 6'd0) && (written_count == 13'd0));

  a_done_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> order.in_frame);

  a_done_flag :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> load_dropped == order.dropped);

endmodule

module tsr_frame_store_sva #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n,
    input [1:0] smp_wr_en,
    input smp_wr_half,
    input [3:0] smp_wr_bank,
    input [2*`TSR_ADDR_W-1:0] smp_wr_addr,
    input disp_valid,
    input [`TSR_IDX_W-1:0] disp_group,
    input [ENGINES-1:0] disp_mask,
    input disp_cols,
    input disp_first,
    input disp_half,
    input [5:0] disp_n,
    input disp_busy,
    input [ENGINES-1:0] eng_wr_valid,
    input [ENGINES*6-1:0] eng_wr_word,
    input [ENGINES*6-1:0] eng_wr_sym,
    input wr_cols,
    input wr_dec_half,
    input out_rd_en,
    input out_rd_half,
    input [5:0] out_rd_row,
    input [3:0] out_rd_colgrp,
    input busy_reg,
    input stream_last,
    input first_reg,
    input half_reg,
    input [ENGINES-1:0] mask_reg,
    input [ENGINES*2-1:0] issue_bank,
    input [ENGINES-1:0] wb_valid_reg,
    input [ENGINES*2-1:0] wb_bank,
    input wb_half_reg,
    input [3:0] wr_bank_en,
    input [3:0] ext_rd_en,
    input [7:0] smp_ce,
    input [7:0] dec_ce,
    input [7:0] smp_ram_ce,
    input [7:0] smp_ram_we,
    input [8*`TSR_ADDR_W-1:0] smp_ram_addr,
    input [7:0] dec_ram_ce,
    input [7:0] dec_ram_we,
    input [8*`TSR_ADDR_W-1:0] dec_ram_addr,
    input [3:0] ext_ram_rd_en,
    input [4*`TSR_ADDR_W-1:0] ext_ram_rd_addr,
    input [3:0] ext_ram_wr_en,
    input [4*`TSR_ADDR_W-1:0] ext_ram_wr_addr
);

  localparam E = ENGINES;
  localparam BANKS = 4;
  localparam ADDR_W = `TSR_ADDR_W;
  localparam GROUP_SHIFT = (E == 4) ? 2 : (E == 2) ? 1 : 0;

  // Engines that touch each bank in this cycle
  function automatic int bank_users(input logic [E*2-1:0] bank, input logic [E-1:0] active,
                                    input logic [1:0] b);
    int count;
    count = 0;
    for (int e = 0; e < E; e++) begin
      if (active[e] && (bank[e*2+:2] == b)) count++;
    end
    return count;
  endfunction

  function automatic bit same_sym(input logic [E*6-1:0] sym, input logic [E-1:0] active);
    bit same;
    int first;
    same  = 1'b1;
    first = -1;
    for (int e = 0; e < E; e++) begin
      if (active[e]) begin
        if (first < 0) first = e;
        else if (sym[e*6+:6] != sym[first*6+:6]) same = 1'b0;
      end
    end
    return same;
  endfunction

  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      a_one_stream_read :
      assert property (@(posedge clk) disable iff (!rst_n) bank_users(
          issue_bank, busy_reg ? mask_reg : '0, b
      ) <= 1);

      a_one_write_back :
      assert property (@(posedge clk) disable iff (!rst_n) bank_users(
          wb_bank, wb_valid_reg, b
      ) <= 1);
    end
  endgenerate

  // Sample banks: the fill half is never the half being streamed
  a_sample_halves_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|smp_wr_en) && busy_reg |-> (smp_wr_half != half_reg));

  // Decision banks: write-back and output reads use different halves
  a_decision_halves_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|wr_bank_en) && out_rd_en |-> (wb_half_reg != out_rd_half));

  // Chip enables only with an access
  a_sample_ce_access :
  assert property (@(posedge clk) disable iff (!rst_n) (|smp_ce) |-> (|smp_wr_en) || busy_reg);

  a_ext_read_access :
  assert property (@(posedge clk) disable iff (!rst_n) (|ext_rd_en) |-> busy_reg && !first_reg);

  a_decision_ce_access :
  assert property (@(posedge clk) disable iff (!rst_n) (|dec_ce) |-> (|wb_valid_reg) || out_rd_en);

  // Dispatch and write-back rules
  a_dispatch_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> !busy_reg || stream_last);

  a_dispatch_length :
  assert property (@(posedge clk) disable iff (!rst_n) disp_valid |-> (disp_n >= `TSR_NMIN));

  a_write_back_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) same_sym(eng_wr_sym, eng_wr_valid));

  // Reference model of the accesses the contract asks for
  function automatic [ADDR_W-1:0] element_addr(input logic cols, input logic [5:0] word,
                                               input logic [5:0] sym);
    return cols ? ADDR_W'(sym) * 16 + ADDR_W'(word >> 2) : ADDR_W'(word) * 16 + ADDR_W'(sym >> 2);
  endfunction

  // Stream of a dispatched group: symbol s is read s + 1 cycles after the dispatch
  logic model_stream_reg;
  logic [5:0] model_sym_reg;
  logic [5:0] model_n_reg;
  logic [5:0] model_group_reg;
  logic [E-1:0] model_mask_reg;
  logic model_cols_reg;
  logic model_first_reg;
  logic model_half_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_stream_reg <= 1'b0;
      model_sym_reg <= 6'd0;
    end else if (disp_valid) begin
      model_stream_reg <= 1'b1;
      model_sym_reg <= 6'd0;
    end else if (model_stream_reg) begin
      model_stream_reg <= (model_sym_reg + 6'd1 != model_n_reg);
      model_sym_reg <= model_sym_reg + 6'd1;
    end
    if (disp_valid) begin
      model_n_reg <= disp_n;
      model_group_reg <= 6'(disp_group);
      model_mask_reg <= disp_mask;
      model_cols_reg <= disp_cols;
      model_first_reg <= disp_first;
      model_half_reg <= disp_half;
    end
  end

  // Write-back one cycle after the engines write
  logic [E-1:0] model_wb_valid_reg;
  logic [E*6-1:0] model_wb_word_reg;
  logic [E*6-1:0] model_wb_sym_reg;
  logic model_wb_cols_reg;
  logic model_wb_half_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) model_wb_valid_reg <= '0;
    else model_wb_valid_reg <= eng_wr_valid;
    model_wb_word_reg <= eng_wr_word;
    model_wb_sym_reg  <= eng_wr_sym;
    model_wb_cols_reg <= wr_cols;
    model_wb_half_reg <= wr_dec_half;
  end

  // Accesses per bank
  logic [2:0] stream_reads[BANKS];
  logic [ADDR_W-1:0] stream_addr[BANKS];
  logic [2:0] write_backs[BANKS];
  logic [ADDR_W-1:0] write_back_addr[BANKS];

  logic [5:0] word;
  logic [5:0] sym;
  logic [1:0] bank;

  always_comb begin
    word = 6'd0;
    sym  = 6'd0;
    bank = 2'd0;
    for (int b = 0; b < BANKS; b++) begin
      stream_reads[b] = 3'd0;
      stream_addr[b] = '0;
      write_backs[b] = 3'd0;
      write_back_addr[b] = '0;
    end
    for (int e = 0; e < E; e++) begin
      if (model_stream_reg && model_mask_reg[e]) begin
        word = (model_group_reg << GROUP_SHIFT) + 6'(e);
        bank = word[1:0] + model_sym_reg[1:0];
        stream_reads[bank]++;
        stream_addr[bank] = element_addr(model_cols_reg, word, model_sym_reg);
      end
      if (model_wb_valid_reg[e]) begin
        word = model_wb_word_reg[e*6+:6];
        sym  = model_wb_sym_reg[e*6+:6];
        bank = word[1:0] + sym[1:0];
        write_backs[bank]++;
        write_back_addr[bank] = element_addr(model_wb_cols_reg, word, sym);
      end
    end
  end

  wire [ADDR_W-1:0] out_addr = ADDR_W'(out_rd_row) * 16 + ADDR_W'(out_rd_colgrp);

  // The store is busy while it streams, except in the last cycle
  a_busy_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    disp_busy == (model_stream_reg && (model_sym_reg + 6'd1 != model_n_reg)));

  // Every RAM port carries at most one access, and exactly the one asked for
  generate
    for (genvar b = 0; b < BANKS; b++) begin : g_port
      wire [2:0] reads = stream_reads[b];
      wire [2:0] writes = write_backs[b];
      wire [ADDR_W-1:0] read_addr = stream_addr[b];
      wire [ADDR_W-1:0] write_addr = write_back_addr[b];
      wire ext_rd_en_port = ext_ram_rd_en[b];
      wire ext_wr_en_port = ext_ram_wr_en[b];
      wire [ADDR_W-1:0] ext_rd_addr_port = ext_ram_rd_addr[b*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] ext_wr_addr_port = ext_ram_wr_addr[b*ADDR_W+:ADDR_W];

      // Stream words are consecutive, so only engines out of lockstep can meet in a bank
      a_one_write_back :
      assert property (@(posedge clk) disable iff (!rst_n) writes <= 3'd1);

      a_ext_read_port :
      assert property (@(posedge clk) disable iff (!rst_n)
        ext_rd_en_port == ((reads != 3'd0) && !model_first_reg));

      a_ext_read_addr :
      assert property (@(posedge clk) disable iff (!rst_n)
        ext_rd_en_port |-> ext_rd_addr_port == read_addr);

      a_ext_write_port :
      assert property (@(posedge clk) disable iff (!rst_n) ext_wr_en_port == (writes != 3'd0));

      a_ext_write_addr :
      assert property (@(posedge clk) disable iff (!rst_n)
        ext_wr_en_port |-> ext_wr_addr_port == write_addr);

      for (genvar h = 0; h < 2; h++) begin : g_half
        localparam int PORT = h * BANKS + b;

        wire smp_ce_port = smp_ram_ce[PORT];
        wire smp_we_port = smp_ram_we[PORT];
        wire [ADDR_W-1:0] smp_addr_port = smp_ram_addr[PORT*ADDR_W+:ADDR_W];
        wire dec_ce_port = dec_ram_ce[PORT];
        wire dec_we_port = dec_ram_we[PORT];
        wire [ADDR_W-1:0] dec_addr_port = dec_ram_addr[PORT*ADDR_W+:ADDR_W];

        // Sample bank: two input writes and the stream read
        wire in0 = smp_wr_en[0] && (smp_wr_half == h) && (smp_wr_bank[1:0] == b);
        wire in1 = smp_wr_en[1] && (smp_wr_half == h) && (smp_wr_bank[3:2] == b);
        wire stream = (reads != 3'd0) && (model_half_reg == h);
        wire [2:0] smp_accesses = 3'(in0) + 3'(in1) + (stream ? reads : 3'd0);
        wire [ADDR_W-1:0] smp_expect = in0 ? smp_wr_addr[ADDR_W-1:0] :
            in1 ? smp_wr_addr[2*ADDR_W-1:ADDR_W] : read_addr;

        // Decision bank: write-back and the output read
        wire wb = (writes != 3'd0) && (model_wb_half_reg == h);
        wire out = out_rd_en && (out_rd_half == h);
        wire [2:0] dec_accesses = (wb ? writes : 3'd0) + 3'(out);
        wire [ADDR_W-1:0] dec_expect = wb ? write_addr : out_addr;

        a_smp_one_access :
        assert property (@(posedge clk) disable iff (!rst_n) smp_accesses <= 3'd1);

        a_smp_port :
        assert property (@(posedge clk) disable iff (!rst_n)
          (smp_ce_port == (smp_accesses != 3'd0)) && (smp_we_port == (in0 || in1)));

        a_smp_addr :
        assert property (@(posedge clk) disable iff (!rst_n)
          smp_ce_port |-> smp_addr_port == smp_expect);

        a_dec_one_access :
        assert property (@(posedge clk) disable iff (!rst_n) dec_accesses <= 3'd1);

        a_dec_port :
        assert property (@(posedge clk) disable iff (!rst_n)
          (dec_ce_port == (dec_accesses != 3'd0)) && (dec_we_port == wb));

        a_dec_addr :
        assert property (@(posedge clk) disable iff (!rst_n)
          dec_ce_port |-> dec_addr_port == dec_expect);
      end
    end
  endgenerate

endmodule

module tsr_output_sva (
    input clk,
    input rst_n,
    input [1:0] rec_valid,
    input rec_release,
    input rec_release_half,
    input out_rd_en,
    input out_rd_half,
    input out_rd_valid,
    input stat_push,
    input stat_full,
    input [63:0] m_axis_tdata,
    input m_axis_tvalid,
    input m_axis_tready,
    input m_axis_tlast,
    input m_axis_tuser,
    input rd_p1_valid_reg,
    input rd_p2_valid_reg,
    input [2:0] rd_p1_syms_reg,
    input [2:0] rd_p2_syms_reg,
    input [7:0] acc_cnt_reg,
    input [7:0] res_reg,
    input push,
    input skid_valid_reg
);

  wire [7:0] p1_bits = rd_p1_valid_reg ? 8'(rd_p1_syms_reg) * 8'd6 : 8'd0;
  wire [7:0] p2_bits = rd_p2_valid_reg ? 8'(rd_p2_syms_reg) * 8'd6 : 8'd0;

  a_tvalid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));

  // Register slice: the skid entry fills only behind a stalled beat and empties first
  a_skid_behind_beat :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_reg |-> m_axis_tvalid);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !skid_valid_reg);

  a_skid_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    !skid_valid_reg && !(m_axis_tvalid && !m_axis_tready && push) |=> !skid_valid_reg);

  a_beat_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && (skid_valid_reg || push) |=> m_axis_tvalid);

  a_status_push_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && m_axis_tready && m_axis_tlast |=> stat_push);

  a_reads_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_en |-> rec_valid[out_rd_half]);

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_valid == rd_p2_valid_reg);

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) stat_push |-> !stat_full);

  a_release_valid_record :
  assert property (@(posedge clk) disable iff (!rst_n) rec_release |-> rec_valid[rec_release_half]);

  // Reserved room covers the accumulator and every read in flight
  a_reserve_exact :
  assert property (@(posedge clk) disable iff (!rst_n) res_reg == acc_cnt_reg + p1_bits + p2_bits);

  a_accumulator_bound :
  assert property (@(posedge clk) disable iff (!rst_n) acc_cnt_reg <= 8'd160);

endmodule

module tsr_ram_1r1w_sva #(
    parameter ADDR_W = 10
) (
    input clk,
    input rd_en,
    input [ADDR_W-1:0] rd_addr,
    input wr_en,
    input [ADDR_W-1:0] wr_addr
);

  // A read never meets a write of the same entry
  a_no_read_during_write :
  assert property (@(posedge clk) rd_en && wr_en |-> (rd_addr != wr_addr));

endmodule

bind tsr_input tsr_input_sva u_input_sva (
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
    .fill_free(fill_free),
    .load_done(load_done),
    .load_dropped(load_dropped),
    .smp_wr_en(smp_wr_en),
    .smp_wr_half(smp_wr_half),
    .smp_wr_bank(smp_wr_bank),
    .smp_wr_addr(smp_wr_addr),
    .smp_wr_data(smp_wr_data),
    .state_reg(state_reg),
    .held_reg(held_reg),
    .take_reg(take_reg)
);

// One pin of the eight sample or decision RAMs, bank 0 of half 0 in the lowest bits
`define TSR_STORE_BANK_PINS(ram, pin) { \
  g_half[1].g_bank[3].ram.pin, g_half[1].g_bank[2].ram.pin, g_half[1].g_bank[1].ram.pin, \
  g_half[1].g_bank[0].ram.pin, g_half[0].g_bank[3].ram.pin, g_half[0].g_bank[2].ram.pin, \
  g_half[0].g_bank[1].ram.pin, g_half[0].g_bank[0].ram.pin}

// One pin of the four extrinsic RAMs, bank 0 in the lowest bits
`define TSR_STORE_EXT_PINS(pin) { \
  g_ext[3].u_ext.pin, g_ext[2].u_ext.pin, g_ext[1].u_ext.pin, g_ext[0].u_ext.pin}

bind tsr_frame_store tsr_frame_store_sva #(
    .ENGINES(ENGINES)
) u_frame_store_sva (
    .clk(clk),
    .rst_n(rst_n),
    .smp_wr_en(smp_wr_en),
    .smp_wr_half(smp_wr_half),
    .smp_wr_bank(smp_wr_bank),
    .smp_wr_addr(smp_wr_addr),
    .disp_valid(disp_valid),
    .disp_group(disp_group),
    .disp_mask(disp_mask),
    .disp_cols(disp_cols),
    .disp_first(disp_first),
    .disp_half(disp_half),
    .disp_n(disp_n),
    .disp_busy(disp_busy),
    .eng_wr_valid(eng_wr_valid),
    .eng_wr_word(eng_wr_word),
    .eng_wr_sym(eng_wr_sym),
    .wr_cols(wr_cols),
    .wr_dec_half(wr_dec_half),
    .out_rd_en(out_rd_en),
    .out_rd_half(out_rd_half),
    .out_rd_row(out_rd_row),
    .out_rd_colgrp(out_rd_colgrp),
    .busy_reg(busy_reg),
    .stream_last(stream_last),
    .first_reg(first_reg),
    .half_reg(half_reg),
    .mask_reg(mask_reg),
    .issue_bank(issue_bank),
    .wb_valid_reg(wb_valid_reg),
    .wb_bank(wb_bank),
    .wb_half_reg(wb_half_reg),
    .wr_bank_en(wr_bank_en),
    .ext_rd_en(ext_rd_en),
    .smp_ce(smp_ce),
    .dec_ce(dec_ce),
    .smp_ram_ce(`TSR_STORE_BANK_PINS(u_smp, ce)),
    .smp_ram_we(`TSR_STORE_BANK_PINS(u_smp, we)),
    .smp_ram_addr(`TSR_STORE_BANK_PINS(u_smp, addr)),
    .dec_ram_ce(`TSR_STORE_BANK_PINS(u_dec, ce)),
    .dec_ram_we(`TSR_STORE_BANK_PINS(u_dec, we)),
    .dec_ram_addr(`TSR_STORE_BANK_PINS(u_dec, addr)),
    .ext_ram_rd_en(`TSR_STORE_EXT_PINS(rd_en)),
    .ext_ram_rd_addr(`TSR_STORE_EXT_PINS(rd_addr)),
    .ext_ram_wr_en(`TSR_STORE_EXT_PINS(wr_en)),
    .ext_ram_wr_addr(`TSR_STORE_EXT_PINS(wr_addr))
);

`undef TSR_STORE_BANK_PINS
`undef TSR_STORE_EXT_PINS

bind tsr_output tsr_output_sva u_output_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rec_valid(rec_valid),
    .rec_release(rec_release),
    .rec_release_half(rec_release_half),
    .out_rd_en(out_rd_en),
    .out_rd_half(out_rd_half),
    .out_rd_valid(out_rd_valid),
    .stat_push(stat_push),
    .stat_full(stat_full),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .rd_p1_valid_reg(rd_p1_valid_reg),
    .rd_p2_valid_reg(rd_p2_valid_reg),
    .rd_p1_syms_reg(rd_p1_syms_reg),
    .rd_p2_syms_reg(rd_p2_syms_reg),
    .acc_cnt_reg(acc_cnt_reg),
    .res_reg(res_reg),
    .push(push),
    .skid_valid_reg(skid_valid_reg)
);

bind tsr_ram_1r1w tsr_ram_1r1w_sva #(
    .ADDR_W(ADDR_W)
) u_ram_1r1w_sva (
    .clk(clk),
    .rd_en(rd_en),
    .rd_addr(rd_addr),
    .wr_en(wr_en),
    .wr_addr(wr_addr)
);
