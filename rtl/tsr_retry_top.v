// Top of the retry engine. The sequencer runs one job at a time: the input frames the
// page and issues one beat a cycle, the reader prefetches the slot's old words, and the
// datapath combines them and writes the spare buffer, which the sequencer swaps into the
// slot when the pass commits. Output beats leave through a credited FIFO.
`include "tsr_retry_defs.vh"

module tsr_retry_top #(
    parameter SLOTS = 2
) (
    input clk,
    input rst_n,

    input  [`TSR_RETRY_ADDR_BITS-1:0] s_apb_paddr,
    input                             s_apb_psel,
    input                             s_apb_penable,
    input                             s_apb_pwrite,
    input  [                    31:0] s_apb_pwdata,
    input  [                     3:0] s_apb_pstrb,
    input  [                     2:0] s_apb_pprot,
    output                            s_apb_pready,
    output [                    31:0] s_apb_prdata,
    output                            s_apb_pslverr,

    input  [`TSR_RETRY_BEAT_W-1:0] s_axis_tdata,
    input                          s_axis_tvalid,
    output                         s_axis_tready,
    input                          s_axis_tlast,
    input                          s_axis_tuser,

    output [`TSR_RETRY_BEAT_W-1:0] m_axis_tdata,
    output                         m_axis_tvalid,
    input                          m_axis_tready,
    output                         m_axis_tlast,
    output                         m_axis_tuser,

    output irq
);

  localparam BUFS = SLOTS + 1;
  localparam JOB_BITS = `TSR_RETRY_JOB_BITS;
  localparam STAT_BITS = `TSR_RETRY_STAT_BITS;
  localparam OP_W = `TSR_RETRY_OP_W;
  localparam BUF_W = `TSR_RETRY_BUF_W;
  localparam K_W = `TSR_RETRY_K_W;
  localparam CELLS_W = `TSR_RETRY_CELLS_W;
  localparam WEIGHT_W = `TSR_RETRY_WEIGHT_W;
  localparam GAIN_W = `TSR_RETRY_GAIN_W;
  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam WORD_W = `TSR_RETRY_WORD_W;
  localparam LLR_BITS = `TSR_RETRY_LLR_BITS;
  localparam OWED_W = `TSR_RETRY_OWED_W;

  // Host interface
  wire job_valid;
  wire [JOB_BITS-1:0] job_data;
  wire job_pop;
  wire [`TSR_RETRY_JOB_CNT_W-1:0] job_count;
  wire status_push;
  wire [STAT_BITS-1:0] status_data;
  wire status_full;
  wire abort_req;
  wire forgive_req;
  wire [SLOTS*K_W-1:0] slot_k;
  wire [SLOTS*CELLS_W-1:0] slot_cells;
  wire [OWED_W-1:0] owed_count;

  // Running job
  wire run_start;
  wire [OP_W-1:0] run_op;
  wire [CELLS_W-1:0] run_cells;
  wire [WEIGHT_W-1:0] run_weight;
  wire [GAIN_W-1:0] run_gain;
  wire run_no_out;
  wire [BUF_W-1:0] run_rd_buf;
  wire [BUF_W-1:0] run_wr_buf;
  wire run_abort;
  wire owe_page;

  // Input to sequencer
  wire last_issue;
  wire beats_done;
  wire page_len_err;

  // Beats into the datapath
  wire issue_valid;
  wire [LLR_BITS-1:0] issue_llr;
  wire [ADDR_W-1:0] issue_addr;
  wire issue_first;
  wire issue_last;
  wire issue_use_old;
  wire issue_write;
  wire issue_send;
  wire issue_zero;

  // Reader FIFO
  wire rd_head_valid;
  wire [WORD_W-1:0] rd_head_data;
  wire rd_pop;

  // Buffer ports
  wire store_rd_en;
  wire [BUF_W-1:0] store_rd_buf;
  wire [ADDR_W-1:0] store_rd_addr;
  wire [WORD_W-1:0] store_rd_data;
  wire store_wr_en;
  wire [ADDR_W-1:0] store_wr_addr;
  wire [WORD_W-1:0] store_wr_data;

  // Datapath to output and sequencer
  wire out_valid;
  wire [LLR_BITS-1:0] out_data;
  wire out_first;
  wire out_last;
  wire out_credit;
  wire dp_busy;
  wire [`TSR_RETRY_FLIPS_W-1:0] flips_sum;
  wire [`TSR_RETRY_MAG_W-1:0] mag_sum;

  tsr_retry_apb_regs #(
      .SLOTS(SLOTS)
  ) u_apb_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .job_valid    (job_valid),
      .job_data     (job_data),
      .job_pop      (job_pop),
      .job_count    (job_count),
      .status_push  (status_push),
      .status_data  (status_data),
      .status_full  (status_full),
      .abort_req    (abort_req),
      .forgive_req  (forgive_req),
      .slot_k       (slot_k),
      .slot_cells   (slot_cells),
      .owed_count   (owed_count),
      .irq          (irq)
  );

  tsr_retry_seq #(
      .SLOTS(SLOTS)
  ) u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (job_valid),
      .job_data    (job_data),
      .job_pop     (job_pop),
      .job_count   (job_count),
      .abort_req   (abort_req),
      .status_push (status_push),
      .status_data (status_data),
      .status_full (status_full),
      .slot_k      (slot_k),
      .slot_cells  (slot_cells),
      .run_start   (run_start),
      .run_op      (run_op),
      .run_cells   (run_cells),
      .run_weight  (run_weight),
      .run_gain    (run_gain),
      .run_no_out  (run_no_out),
      .run_rd_buf  (run_rd_buf),
      .run_wr_buf  (run_wr_buf),
      .run_abort   (run_abort),
      .owe_page    (owe_page),
      .last_issue  (last_issue),
      .beats_done  (beats_done),
      .page_len_err(page_len_err),
      .dp_busy     (dp_busy),
      .flips_sum   (flips_sum),
      .mag_sum     (mag_sum)
  );

  tsr_retry_input u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .run_start    (run_start),
      .run_op       (run_op),
      .run_cells    (run_cells),
      .run_no_out   (run_no_out),
      .run_abort    (run_abort),
      .owe_page     (owe_page),
      .forgive_req  (forgive_req),
      .owed_count   (owed_count),
      .last_issue   (last_issue),
      .beats_done   (beats_done),
      .page_len_err (page_len_err),
      .rd_head_valid(rd_head_valid),
      .rd_pop       (rd_pop),
      .out_credit   (out_credit),
      .issue_valid  (issue_valid),
      .issue_llr    (issue_llr),
      .issue_addr   (issue_addr),
      .issue_first  (issue_first),
      .issue_last   (issue_last),
      .issue_use_old(issue_use_old),
      .issue_write  (issue_write),
      .issue_send   (issue_send),
      .issue_zero   (issue_zero)
  );

  tsr_retry_reader u_reader (
      .clk       (clk),
      .rst_n     (rst_n),
      .run_start (run_start),
      .run_op    (run_op),
      .run_cells (run_cells),
      .run_rd_buf(run_rd_buf),
      .flush     (beats_done),
      .rd_en     (store_rd_en),
      .rd_buf    (store_rd_buf),
      .rd_addr   (store_rd_addr),
      .rd_data   (store_rd_data),
      .head_valid(rd_head_valid),
      .head_data (rd_head_data),
      .pop       (rd_pop)
  );

  tsr_retry_datapath u_datapath (
      .clk          (clk),
      .rst_n        (rst_n),
      .run_start    (run_start),
      .run_weight   (run_weight),
      .run_gain     (run_gain),
      .issue_valid  (issue_valid),
      .issue_llr    (issue_llr),
      .issue_addr   (issue_addr),
      .issue_first  (issue_first),
      .issue_last   (issue_last),
      .issue_use_old(issue_use_old),
      .issue_write  (issue_write),
      .issue_send   (issue_send),
      .issue_zero   (issue_zero),
      .old_word     (rd_head_data),
      .wr_en        (store_wr_en),
      .wr_addr      (store_wr_addr),
      .wr_data      (store_wr_data),
      .out_valid    (out_valid),
      .out_data     (out_data),
      .out_first    (out_first),
      .out_last     (out_last),
      .busy         (dp_busy),
      .flips_sum    (flips_sum),
      .mag_sum      (mag_sum)
  );

  tsr_retry_store #(
      .BUFS(BUFS)
  ) u_store (
      .clk    (clk),
      .rd_en  (store_rd_en),
      .rd_buf (store_rd_buf),
      .rd_addr(store_rd_addr),
      .rd_data(store_rd_data),
      .wr_en  (store_wr_en),
      .wr_buf (run_wr_buf),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data)
  );

  tsr_retry_output u_output (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_send   (issue_valid && issue_send),
      .in_valid     (out_valid),
      .in_data      (out_data),
      .in_first     (out_first),
      .in_last      (out_last),
      .credit       (out_credit),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser)
  );

endmodule
