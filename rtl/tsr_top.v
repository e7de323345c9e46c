`include "tsr_defs.vh"

// Tsurugi-TPC top level. The host interface queues jobs, the input loads their frames into the
// sample buffer and the scheduler runs them through the engines, which read and write the frame
// store. The output unit sends each finished frame from its decision half and posts its status.
module tsr_top #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n,

    input [`TSR_APB_ADDR_W-1:0] s_apb_paddr,
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pwrite,
    input [`TSR_APB_DATA_W-1:0] s_apb_pwdata,
    input [3:0] s_apb_pstrb,
    input [2:0] s_apb_pprot,
    output s_apb_pready,
    output [`TSR_APB_DATA_W-1:0] s_apb_prdata,
    output s_apb_pslverr,

    input [`TSR_BEAT_W-1:0] s_axis_tdata,
    input s_axis_tvalid,
    output s_axis_tready,
    input s_axis_tlast,
    input s_axis_tuser,

    output [`TSR_BEAT_W-1:0] m_axis_tdata,
    output m_axis_tvalid,
    input m_axis_tready,
    output m_axis_tlast,
    output m_axis_tuser,

    output irq
);

  localparam TAG_W = `TSR_TAG_W;
  localparam MODE_W = `TSR_MODE_W;
  localparam REC_W = `TSR_REC_W;
  localparam IDX_W = `TSR_IDX_W;
  localparam SOFT_SYM_W = `TSR_SOFT_SYM_W;
  localparam STAT_W = `TSR_STAT_W;

  // Host
  wire job_push;
  wire [TAG_W-1:0] job_push_tag;
  wire [MODE_W-1:0] job_push_mode;
  wire job_full;
  wire [`TSR_JOB_CNT_W-1:0] job_count;
  wire abort_req;
  wire stat_pop;
  wire stat_empty;
  wire [STAT_W-1:0] stat_head;
  wire [`TSR_STAT_LEVEL_W-1:0] stat_level;
  wire stat_push;
  wire [STAT_W-1:0] stat_data;
  wire stat_full;
  wire decoding;
  wire len_err_event;

  // Job queue
  wire load_valid;
  wire [IDX_W-1:0] load_n;
  wire load_marked;
  wire load_done;
  wire load_len_err;
  wire load_dropped;
  wire load_half;
  wire head_valid;
  wire head_loaded;
  wire head_marked;
  wire head_len_err;
  wire head_dropped;
  wire head_half;
  wire [TAG_W-1:0] head_tag;
  wire [MODE_W-1:0] head_mode;
  wire pop;
  wire mark_oldest;
  wire any_unmarked;

  // Sample writes
  wire fill_free;
  wire fill_half;
  wire [1:0] smp_wr_en;
  wire smp_wr_half;
  wire [2*`TSR_BANK_W-1:0] smp_wr_bank;
  wire [2*`TSR_ADDR_W-1:0] smp_wr_addr;
  wire [2*`TSR_SMP_SYM_W-1:0] smp_wr_data;

  // Dispatch and active mode
  wire disp_valid;
  wire [IDX_W-1:0] disp_group;
  wire [ENGINES-1:0] disp_mask;
  wire disp_cols;
  wire disp_first;
  wire disp_half;
  wire [IDX_W-1:0] disp_n;
  wire [`TSR_ALPHA_W-1:0] disp_alpha;
  wire disp_busy;
  wire [IDX_W-1:0] act_n;
  wire [`TSR_R_W-1:0] act_r;
  wire [`TSR_P_W-1:0] act_p;
  wire act_bypass_en;
  wire [`TSR_THR_W-1:0] act_thr;
  wire [`TSR_BETA_W-1:0] act_beta;
  wire act_cols;
  wire act_dec_half;

  // Engine streams and write-back
  wire [ENGINES-1:0] eng_valid;
  wire eng_first;
  wire eng_last;
  wire [ENGINES*IDX_W-1:0] eng_word;
  wire [ENGINES*SOFT_SYM_W-1:0] eng_rin;
  wire [ENGINES-1:0] eng_wr_valid;
  wire [ENGINES*IDX_W-1:0] eng_wr_word;
  wire [ENGINES*IDX_W-1:0] eng_wr_sym;
  wire [ENGINES*SOFT_SYM_W-1:0] eng_wr_ext;
  wire [ENGINES*IDX_W-1:0] eng_wr_dec;
  wire [ENGINES-1:0] eng_done;
  wire [ENGINES-1:0] eng_failed;
  wire [ENGINES-1:0] eng_busy;

  // Cross syndromes and frame records
  wire xs_start;
  wire xs_zero;
  wire [1:0] rec_valid;
  wire [2*REC_W-1:0] rec;
  wire rec_release;
  wire rec_release_half;

  // Output reads
  wire out_rd_en;
  wire out_rd_half;
  wire [IDX_W-1:0] out_rd_row;
  wire [`TSR_OUT_GRP_W-1:0] out_rd_colgrp;
  wire out_rd_valid;
  wire [`TSR_OUT_SYMS*`TSR_SYM_W-1:0] out_rd_data;

  tsr_apb_regs u_apb_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .job_push(job_push),
      .job_push_tag(job_push_tag),
      .job_push_mode(job_push_mode),
      .job_full(job_full),
      .job_count(job_count),
      .abort_req(abort_req),
      .stat_pop(stat_pop),
      .stat_empty(stat_empty),
      .stat_head(stat_head),
      .stat_level(stat_level),
      .decoding(decoding),
      .len_err_event(len_err_event),
      .irq(irq)
  );

  tsr_job_queue u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(job_push),
      .push_tag(job_push_tag),
      .push_mode(job_push_mode),
      .full(job_full),
      .count(job_count),
      .load_valid(load_valid),
      .load_n(load_n),
      .load_marked(load_marked),
      .load_done(load_done),
      .load_len_err(load_len_err),
      .load_dropped(load_dropped),
      .load_half(load_half),
      .head_valid(head_valid),
      .head_loaded(head_loaded),
      .head_marked(head_marked),
      .head_len_err(head_len_err),
      .head_dropped(head_dropped),
      .head_half(head_half),
      .head_tag(head_tag),
      .head_mode(head_mode),
      .pop(pop),
      .mark_oldest(mark_oldest),
      .any_unmarked(any_unmarked)
  );

  tsr_status_fifo u_status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(stat_push),
      .push_data(stat_data),
      .full(stat_full),
      .pop(stat_pop),
      .empty(stat_empty),
      .head(stat_head),
      .level(stat_level)
  );

  tsr_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .job_valid(load_valid),
      .job_n(load_n),
      .job_marked(load_marked),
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

  tsr_frame_store #(
      .ENGINES(ENGINES)
  ) u_frame_store (
      .clk(clk),
      .rst_n(rst_n),
      .smp_wr_en(smp_wr_en),
      .smp_wr_half(smp_wr_half),
      .smp_wr_bank(smp_wr_bank),
      .smp_wr_addr(smp_wr_addr),
      .smp_wr_data(smp_wr_data),
      .disp_valid(disp_valid),
      .disp_group(disp_group),
      .disp_mask(disp_mask),
      .disp_cols(disp_cols),
      .disp_first(disp_first),
      .disp_half(disp_half),
      .disp_n(disp_n),
      .disp_alpha(disp_alpha),
      .disp_busy(disp_busy),
      .eng_valid(eng_valid),
      .eng_first(eng_first),
      .eng_last(eng_last),
      .eng_word(eng_word),
      .eng_rin(eng_rin),
      .eng_wr_valid(eng_wr_valid),
      .eng_wr_word(eng_wr_word),
      .eng_wr_sym(eng_wr_sym),
      .eng_wr_ext(eng_wr_ext),
      .eng_wr_dec(eng_wr_dec),
      .wr_cols(act_cols),
      .wr_dec_half(act_dec_half),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .out_rd_row(out_rd_row),
      .out_rd_colgrp(out_rd_colgrp),
      .out_rd_valid(out_rd_valid),
      .out_rd_data(out_rd_data)
  );

  tsr_scheduler #(
      .ENGINES(ENGINES)
  ) u_scheduler (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head_loaded(head_loaded),
      .head_marked(head_marked),
      .head_len_err(head_len_err),
      .head_dropped(head_dropped),
      .head_half(head_half),
      .head_tag(head_tag),
      .head_mode(head_mode),
      .pop(pop),
      .mark_oldest(mark_oldest),
      .any_unmarked(any_unmarked),
      .abort_req(abort_req),
      .fill_free(fill_free),
      .fill_half(fill_half),
      .load_done(load_done),
      .load_dropped(load_dropped),
      .load_half(load_half),
      .disp_valid(disp_valid),
      .disp_group(disp_group),
      .disp_mask(disp_mask),
      .disp_cols(disp_cols),
      .disp_first(disp_first),
      .disp_half(disp_half),
      .disp_n(disp_n),
      .disp_alpha(disp_alpha),
      .disp_busy(disp_busy),
      .act_n(act_n),
      .act_r(act_r),
      .act_p(act_p),
      .act_bypass_en(act_bypass_en),
      .act_thr(act_thr),
      .act_beta(act_beta),
      .act_cols(act_cols),
      .act_dec_half(act_dec_half),
      .eng_done(eng_done),
      .eng_failed(eng_failed),
      .eng_busy(eng_busy),
      .xs_start(xs_start),
      .xs_zero(xs_zero),
      .rec_valid(rec_valid),
      .rec(rec),
      .rec_release(rec_release),
      .rec_release_half(rec_release_half),
      .decoding(decoding)
  );

  tsr_xsyn_acc #(
      .ENGINES(ENGINES)
  ) u_xsyn_acc (
      .clk(clk),
      .rst_n(rst_n),
      .act_n(act_n),
      .act_r(act_r),
      .start(xs_start),
      .wr_valid(eng_wr_valid),
      .wr_word(eng_wr_word),
      .wr_sym(eng_wr_sym),
      .wr_dec(eng_wr_dec),
      .zero(xs_zero)
  );

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      tsr_engine u_engine (
          .clk(clk),
          .rst_n(rst_n),
          .mode_n(act_n),
          .mode_r(act_r),
          .mode_p(act_p),
          .mode_bypass_en(act_bypass_en),
          .mode_thr(act_thr),
          .beta(act_beta),
          .in_valid(eng_valid[e]),
          .in_first(eng_first && eng_valid[e]),
          .in_last(eng_last && eng_valid[e]),
          .in_word(eng_word[e*IDX_W+:IDX_W]),
          .in_rin(eng_rin[e*SOFT_SYM_W+:SOFT_SYM_W]),
          .wr_valid(eng_wr_valid[e]),
          .wr_word(eng_wr_word[e*IDX_W+:IDX_W]),
          .wr_sym(eng_wr_sym[e*IDX_W+:IDX_W]),
          .wr_ext(eng_wr_ext[e*SOFT_SYM_W+:SOFT_SYM_W]),
          .wr_dec(eng_wr_dec[e*IDX_W+:IDX_W]),
          .done(eng_done[e]),
          .failed(eng_failed[e]),
          .busy(eng_busy[e])
      );
    end
  endgenerate

  tsr_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .rec_valid(rec_valid),
      .rec(rec),
      .rec_release(rec_release),
      .rec_release_half(rec_release_half),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .out_rd_row(out_rd_row),
      .out_rd_colgrp(out_rd_colgrp),
      .out_rd_valid(out_rd_valid),
      .out_rd_data(out_rd_data),
      .stat_push(stat_push),
      .stat_data(stat_data),
      .stat_full(stat_full),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser)
  );

endmodule
