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
    input job_marked,
    input fill_free,
    input load_done,
    input [1:0] smp_wr_en,
    input [3:0] smp_wr_bank,
    input [1:0] state_reg
);

  localparam [1:0] ST_IDLE = 2'd0;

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

endmodule

module tsr_frame_store_sva #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n,
    input [1:0] smp_wr_en,
    input smp_wr_half,
    input disp_valid,
    input [5:0] disp_n,
    input [ENGINES-1:0] eng_wr_valid,
    input [ENGINES*6-1:0] eng_wr_sym,
    input out_rd_en,
    input out_rd_half,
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
    input [7:0] dec_ce
);

  localparam E = ENGINES;
  localparam BANKS = 4;

  // Engines that touch each bank in this cycle
  function automatic int bank_users(input [E*2-1:0] bank, input [E-1:0] active, input [1:0] b);
    int count;
    count = 0;
    for (int e = 0; e < E; e++) begin
      if (active[e] && (bank[e*2+:2] == b)) count++;
    end
    return count;
  endfunction

  function automatic bit same_sym(input [E*6-1:0] sym, input [E-1:0] active);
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
    input [7:0] res_reg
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
    .job_marked(job_marked),
    .fill_free(fill_free),
    .load_done(load_done),
    .smp_wr_en(smp_wr_en),
    .smp_wr_bank(smp_wr_bank),
    .state_reg(state_reg)
);

bind tsr_frame_store tsr_frame_store_sva #(
    .ENGINES(ENGINES)
) u_frame_store_sva (
    .clk(clk),
    .rst_n(rst_n),
    .smp_wr_en(smp_wr_en),
    .smp_wr_half(smp_wr_half),
    .disp_valid(disp_valid),
    .disp_n(disp_n),
    .eng_wr_valid(eng_wr_valid),
    .eng_wr_sym(eng_wr_sym),
    .out_rd_en(out_rd_en),
    .out_rd_half(out_rd_half),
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
    .dec_ce(dec_ce)
);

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
    .res_reg(res_reg)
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
