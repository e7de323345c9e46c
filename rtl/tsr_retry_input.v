// Input unit of the retry engine. Every accepted beat lands in a two-entry skid behind the
// registered s_axis_tready, and we frame pages from the skid's head: a running START or COMBINE
// opens its page on a tuser beat and issues one beat a cycle into the datapath, zero-filling the
// rest after an early end, and a READOUT issues its beats from the counter alone. Beats outside
// an open page are dropped as they reach the head, and a tuser beat goes to an owed page first,
// then to a waiting job, and otherwise waits at the head.
`include "tsr_retry_defs.vh"

module tsr_retry_input (
    input clk,
    input rst_n,

    input  [`TSR_RETRY_BEAT_W-1:0] s_axis_tdata,
    input                          s_axis_tvalid,
    output                         s_axis_tready,
    input                          s_axis_tlast,
    input                          s_axis_tuser,

    input                           run_start,
    input  [   `TSR_RETRY_OP_W-1:0] run_op,
    input  [`TSR_RETRY_CELLS_W-1:0] run_cells,
    input                           run_no_out,
    input                           run_abort,
    input                           owe_page,
    input                           forgive_req,
    output [ `TSR_RETRY_OWED_W-1:0] owed_count,
    output                          last_issue,
    output                          beats_done,
    output                          page_len_err,

    input  rd_head_valid,
    output rd_pop,
    input  out_credit,

    output                           issue_valid,
    output [`TSR_RETRY_LLR_BITS-1:0] issue_llr,
    output [  `TSR_RETRY_ADDR_W-1:0] issue_addr,
    output                           issue_first,
    output                           issue_last,
    output                           issue_use_old,
    output                           issue_write,
    output                           issue_send,
    output                           issue_zero
);

  localparam LANES = `TSR_RETRY_LANES;
  localparam LLR_W = `TSR_RETRY_LLR_W;
  localparam LLR_BITS = `TSR_RETRY_LLR_BITS;
  localparam BEAT_W = `TSR_RETRY_BEAT_W;
  localparam CELLS_W = `TSR_RETRY_CELLS_W;
  localparam ADDR_W = `TSR_RETRY_ADDR_W;
  localparam OWED_W = `TSR_RETRY_OWED_W;
  localparam ENTRY_W = LLR_BITS + 2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT = 3'd1;
  localparam [2:0] ST_PAGE = 3'd2;
  localparam [2:0] ST_COUNT = 3'd3;
  localparam [2:0] ST_CLOSE = 3'd4;

  localparam [CELLS_W-1:0] LANES_CELLS = LANES;
  localparam [OWED_W-1:0] OWED_MAX = {OWED_W{1'b1}};

  // Lanes below count kept, the rest cleared
  function [LLR_BITS-1:0] lanes_below;
    input [3:0] count;
    integer lane;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lanes_below[LLR_W*lane+:LLR_W] = {LLR_W{lane[3:0] < count}};
      end
    end
  endfunction

  // Skid entries hold tuser, tlast and the twelve LLRs
  reg [1:0] skid_count_reg;
  reg [ENTRY_W-1:0] skid_head_reg;
  reg [ENTRY_W-1:0] skid_tail_reg;
  reg tready_reg;

  // Running job
  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [ADDR_W-1:0] beat_reg;
  reg [CELLS_W-1:0] cells_left_reg;
  reg len_err_reg;

  reg [OWED_W-1:0] owed_reg;
  reg beats_done_reg;
  reg page_len_err_reg;

  // Bits 63:60 of a beat carry nothing
  wire unused_tdata = &{1'b0, s_axis_tdata[BEAT_W-1:LLR_BITS]};

  // Reset wins over a transfer in the cycle rst_n falls. The skid leaves rst_n out, because
  // its count is reset in that cycle anyway.
  assign s_axis_tready = tready_reg && rst_n;
  wire accept = s_axis_tvalid && tready_reg;

  wire head_valid = skid_count_reg != 2'd0;
  wire head_user = skid_head_reg[ENTRY_W-1];
  wire head_last = skid_head_reg[ENTRY_W-2];
  wire [LLR_BITS-1:0] head_llr = skid_head_reg[LLR_BITS-1:0];

  // Job shape
  wire op_start = run_op == `TSR_RETRY_OP_START;
  wire op_readout = run_op == `TSR_RETRY_OP_READOUT;
  wire first_beat = beat_reg == {ADDR_W{1'b0}};
  wire last_beat = cells_left_reg <= LANES_CELLS;
  wire owed_any = owed_reg != {OWED_W{1'b0}};

  // Role of the head beat. A page opens in the cycle its tuser beat reaches the head while a
  // START or COMBINE waits, even if that beat then waits for the reader or the output.
  wire page_open = state_reg == ST_PAGE;
  wire page_opens = (state_reg == ST_WAIT) && head_valid && head_user && !owed_any;
  wire user_close = page_open && head_valid && head_user && !first_beat;
  wire page_beat = page_opens || (page_open && head_valid && !user_close);
  wire owed_open = !page_open && head_valid && head_user && owed_any;
  wire junk = !page_open && head_valid && !head_user;

  // Aborts of the running job
  wire running = (state_reg == ST_WAIT) || page_open || (state_reg == ST_COUNT);
  wire abort = run_abort && running;
  wire abort_owe = abort && (state_reg == ST_WAIT) && !page_opens;

  // Issue to the datapath
  wire count_beat = state_reg == ST_COUNT;
  wire close_beat = state_reg == ST_CLOSE;
  wire data_beat = page_beat || count_beat;
  wire [LLR_BITS-1:0] lanes_kept = last_beat ? lanes_below(cells_left_reg[3:0]) : {LLR_BITS{1'b1}};

  assign issue_use_old = data_beat && !op_start;
  assign issue_write = data_beat && !op_readout;
  assign issue_send = (data_beat && !run_no_out) || close_beat;
  assign issue_zero = close_beat;
  assign issue_valid = (data_beat || close_beat) && (rd_head_valid || !issue_use_old) &&
      (out_credit || !issue_send);
  assign issue_llr = page_beat ? (head_llr & lanes_kept) : {LLR_BITS{1'b0}};
  assign issue_addr = beat_reg;
  assign issue_first = first_beat;
  assign issue_last = (data_beat && last_beat) || close_beat;
  assign last_issue = issue_valid && data_beat && last_beat;
  assign rd_pop = issue_valid && issue_use_old;

  // A beat may still issue in the cycle of an abort, because issue_valid must not wait on
  // run_abort: the sequencer takes last_issue into account when it resolves the abort. Such a
  // beat is never the job's last, and if it starts the output page the close beat follows.
  wire output_started = !run_no_out && (!first_beat || (issue_valid && data_beat));

  // The aborted page's own head beat goes with the abort, so that it cannot open another page
  wire head_take = junk || owed_open || (page_beat && (issue_valid || abort));
  wire page_issue = page_beat && issue_valid;
  wire early_end = !abort && (user_close || (page_issue && !last_beat && head_last));
  wire tlast_missing = page_issue && last_beat && !head_last;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (run_start) begin
          state_next = op_readout ? ST_COUNT : ST_WAIT;
        end
      end
      ST_WAIT, ST_PAGE: begin
        if (abort) begin
          state_next = output_started ? ST_CLOSE : ST_IDLE;
        end else if (user_close) begin
          state_next = ST_COUNT;
        end else if (page_issue && last_beat) begin
          state_next = ST_IDLE;
        end else if (page_issue && head_last) begin
          state_next = ST_COUNT;
        end else if (page_beat) begin
          state_next = ST_PAGE;
        end
      end
      ST_COUNT: begin
        if (abort) begin
          state_next = output_started ? ST_CLOSE : ST_IDLE;
        end else if (issue_valid && last_beat) begin
          state_next = ST_IDLE;
        end
      end
      ST_CLOSE: begin
        if (issue_valid) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  // Owed pages
  wire [1:0] owes = {1'b0, owe_page} + {1'b0, abort_owe};
  wire [OWED_W+1:0] owed_sum = {2'b00, owed_reg} + {{OWED_W{1'b0}}, owes} -
      {{(OWED_W + 1) {1'b0}}, owed_open};
  wire [OWED_W-1:0] owed_next = forgive_req ? {{(OWED_W - 2) {1'b0}}, owes} :
      (owed_sum[OWED_W+1:OWED_W] != 2'b00) ? OWED_MAX : owed_sum[OWED_W-1:0];

  // Skid moves. The skid is never full when a beat is accepted, because the ready register
  // follows its count.
  wire [1:0] skid_count_next = skid_count_reg + {1'b0, accept} - {1'b0, head_take};
  wire [ENTRY_W-1:0] in_entry = {s_axis_tuser, s_axis_tlast, s_axis_tdata[LLR_BITS-1:0]};
  wire head_from_input = accept && ((skid_count_reg == 2'd0) ||
      ((skid_count_reg == 2'd1) && head_take));
  wire head_from_tail = head_take && (skid_count_reg == 2'd2);
  wire tail_load = accept && (skid_count_reg == 2'd1) && !head_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      skid_count_reg <= 2'd0;
      tready_reg <= 1'b0;
      state_reg <= ST_IDLE;
      beat_reg <= {ADDR_W{1'b0}};
      cells_left_reg <= {CELLS_W{1'b0}};
      len_err_reg <= 1'b0;
      owed_reg <= {OWED_W{1'b0}};
      beats_done_reg <= 1'b0;
      page_len_err_reg <= 1'b0;
    end else begin
      skid_count_reg <= skid_count_next;
      tready_reg <= skid_count_next != 2'd2;
      state_reg <= state_next;

      if (run_start) begin
        beat_reg <= {ADDR_W{1'b0}};
        cells_left_reg <= run_cells;
      end else if (issue_valid && data_beat) begin
        beat_reg <= beat_reg + 1'b1;
        cells_left_reg <= cells_left_reg - LANES_CELLS;
      end

      if (run_start) begin
        len_err_reg <= 1'b0;
      end else if (early_end) begin
        len_err_reg <= 1'b1;
      end

      owed_reg <= owed_next;
      beats_done_reg <= last_issue || (abort && !output_started) || (close_beat && issue_valid);
      page_len_err_reg <= last_issue && (len_err_reg || tlast_missing);
    end
  end

  always @(posedge clk) begin
    if (head_from_input) begin
      skid_head_reg <= in_entry;
    end else if (head_from_tail) begin
      skid_head_reg <= skid_tail_reg;
    end
    if (tail_load) begin
      skid_tail_reg <= in_entry;
    end
  end

  assign owed_count   = owed_reg;
  assign beats_done   = beats_done_reg;
  assign page_len_err = page_len_err_reg;

endmodule
