// Checkers of the retry engine's input unit, bound at the end of the file
`include "tsr_retry_defs.vh"

// Most rules are single-expression assertions over the model registers below, so that the formal
// proofs can read them too. Only the stream's temporal rules, the X checks and the covers stay
// out of a FORMAL build. Besides the ports we bind four nets of the unit: the skid's take, the
// open page, the opening of an owed page and the page owed by an abort.
//
// The testbench releases rst_n at a clock edge, where disable iff already sees it high while the
// sampled values are still those of reset, so every rule also asks for the sampled rst_n.
module tsr_retry_input_sva (
    input logic clk,
    input logic rst_n,

    input logic [`TSR_RETRY_LLR_BITS-1:0] s_axis_llr,
    input logic                           s_axis_tvalid,
    input logic                           s_axis_tready,
    input logic                           s_axis_tlast,
    input logic                           s_axis_tuser,

    input logic                          run_start,
    input logic [   `TSR_RETRY_OP_W-1:0] run_op,
    input logic [`TSR_RETRY_CELLS_W-1:0] run_cells,
    input logic                          run_no_out,
    input logic                          run_abort,
    input logic                          owe_page,
    input logic                          forgive_req,
    input logic [ `TSR_RETRY_OWED_W-1:0] owed_count,
    input logic                          last_issue,
    input logic                          beats_done,
    input logic                          page_len_err,

    input logic rd_head_valid,
    input logic rd_pop,
    input logic out_credit,

    input logic                           issue_valid,
    input logic [`TSR_RETRY_LLR_BITS-1:0] issue_llr,
    input logic [  `TSR_RETRY_ADDR_W-1:0] issue_addr,
    input logic                           issue_first,
    input logic                           issue_last,
    input logic                           issue_use_old,
    input logic                           issue_write,
    input logic                           issue_send,
    input logic                           issue_zero,

    input logic head_take,
    input logic page_open,
    input logic owed_open,
    input logic abort_owe
);

  localparam LANES = `TSR_RETRY_LANES;
  localparam LLR_W = `TSR_RETRY_LLR_W;
  localparam LLR_BITS = `TSR_RETRY_LLR_BITS;
  localparam CELLS_W = `TSR_RETRY_CELLS_W;
  localparam OWED_W = `TSR_RETRY_OWED_W;
  localparam COUNT_W = `TSR_RETRY_ADDR_W + 1;

  // Beats accepted at the port and not yet taken by the unit, oldest first. A third place
  // catches a beat accepted into a full skid.
  logic [1:0] pending_q;
  logic [2:0][LLR_BITS-1:0] pending_llr_q;
  logic [2:0] pending_user_q;
  logic [2:0] pending_last_q;

  wire accepted = s_axis_tvalid && s_axis_tready;
  wire head_present = pending_q != 2'd0;
  wire head_user = head_present && pending_user_q[0];
  wire head_last = pending_last_q[0];
  wire [1:0] left_after_take = pending_q - {1'b0, head_take && head_present};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 2'd0;
    end else begin
      pending_q <= left_after_take + {1'b0, accepted && left_after_take != 2'd3};
      for (int place = 0; place < 3; place++) begin
        if (head_take && place < 2) begin
          pending_llr_q[place]  <= pending_llr_q[place+1];
          pending_user_q[place] <= pending_user_q[place+1];
          pending_last_q[place] <= pending_last_q[place+1];
        end
        if (accepted && left_after_take == 2'(place)) begin
          pending_llr_q[place]  <= s_axis_llr;
          pending_user_q[place] <= s_axis_tuser;
          pending_last_q[place] <= s_axis_tlast;
        end
      end
    end
  end

  // Running job, from run_start to beats_done
  logic job_q;
  logic phase_q;
  logic closing_q;
  logic aborted_q;
  logic started_q;
  logic last_seen_q;
  logic len_err_q;
  logic ended_q;
  logic [`TSR_RETRY_OP_W-1:0] op_q;
  logic no_out_q;
  logic [CELLS_W-1:0] cells_q;
  logic [COUNT_W-1:0] issued_q;

  // Beat q of the page covers cells 12q to 12q + 11
  wire [COUNT_W+3:0] cells_before = {issued_q, 3'b000} + {1'b0, issued_q, 2'b00};
  wire [COUNT_W+3:0] cells_through = cells_before + (COUNT_W + 4)'(LANES);
  wire beat_exists = cells_before < (COUNT_W + 4)'(cells_q);
  wire beat_is_last = cells_through >= (COUNT_W + 4)'(cells_q);
  wire [COUNT_W+3:0] tail_cells = (COUNT_W + 4)'(cells_q) - cells_before;

  logic [LLR_BITS-1:0] lanes_kept;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lanes_kept[LLR_W*lane+:LLR_W] = {LLR_W{!beat_is_last || tail_cells > (COUNT_W + 4)'(lane)}};
    end
  end

  // The waiting job's page has not opened, and a stream beat is a beat of the open page
  wire op_readout = op_q == `TSR_RETRY_OP_READOUT;
  wire waits = phase_q && !op_readout && issued_q == '0 && !page_open;
  wire opening = waits && head_user && owed_count == '0;
  wire stream_issue = issue_valid && !issue_zero && !op_readout && (page_open || opening);
  wire user_close = page_open && head_user && issued_q != '0;
  wire data_issue = issue_valid && !issue_zero;
  wire close_issue = issue_valid && issue_zero;
  wire job_abort = run_abort && phase_q;
  wire started_now = started_q || (data_issue && issue_send);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q <= 1'b0;
      phase_q <= 1'b0;
      closing_q <= 1'b0;
      aborted_q <= 1'b0;
      started_q <= 1'b0;
      last_seen_q <= 1'b0;
      len_err_q <= 1'b0;
      ended_q <= 1'b0;
      issued_q <= '0;
    end else begin
      ended_q <= last_issue || close_issue || (job_abort && !started_now);
      if (run_start) begin
        job_q <= 1'b1;
        phase_q <= 1'b1;
        closing_q <= 1'b0;
        aborted_q <= 1'b0;
        started_q <= 1'b0;
        last_seen_q <= 1'b0;
        len_err_q <= 1'b0;
        issued_q <= '0;
        op_q <= run_op;
        no_out_q <= run_no_out;
        cells_q <= run_cells;
      end else begin
        if (beats_done) job_q <= 1'b0;
        if (last_issue || job_abort) phase_q <= 1'b0;
        if (job_abort) aborted_q <= 1'b1;
        if (job_abort && started_now) closing_q <= 1'b1;
        else if (close_issue) closing_q <= 1'b0;
        if (data_issue) issued_q <= issued_q + 1'b1;
        if (data_issue && issue_send) started_q <= 1'b1;
        if (issue_valid && issue_last) last_seen_q <= 1'b1;
        if ((user_close && !run_abort) || (stream_issue && (head_last != beat_is_last))) begin
          len_err_q <= 1'b1;
        end
      end
    end
  end

  // Owed pages as the sequencer, the host and the port count them
  logic [OWED_W-1:0] owed_q;
  wire [1:0] owes = 2'(owe_page) + 2'(abort_owe);
  wire [OWED_W+1:0] owed_sum = (OWED_W + 2)'(owed_q) + (OWED_W + 2)'(owes) -
      (OWED_W + 2)'(owed_open);

  always_ff @(posedge clk) begin
    if (!rst_n) owed_q <= '0;
    else if (forgive_req) owed_q <= OWED_W'(owes);
    else if (owed_sum > (OWED_W + 2)'({OWED_W{1'b1}})) owed_q <= '1;
    else owed_q <= OWED_W'(owed_sum);
  end

  // Pages numbered by their tuser beat at the port. The waiting job or an owed drop takes a page
  // at the head, and it must be the oldest page not taken yet. A beat without tuser carries the
  // number of the page the source is in.
  logic [3:0] page_in_q;
  logic [3:0] page_next_q;
  logic [2:0][3:0] pending_page_q;
  logic taken_q;
  logic [3:0] job_page_q;

  wire [3:0] port_page = s_axis_tuser ? page_in_q : page_in_q - 4'd1;
  wire page_taken = opening || owed_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      page_in_q <= '0;
      page_next_q <= '0;
      taken_q <= 1'b0;
    end else begin
      if (accepted && s_axis_tuser) page_in_q <= page_in_q + 4'd1;
      if (page_taken) page_next_q <= page_next_q + 4'd1;
      for (int place = 0; place < 3; place++) begin
        if (head_take && place < 2) pending_page_q[place] <= pending_page_q[place+1];
        if (accepted && left_after_take == 2'(place)) pending_page_q[place] <= port_page;
      end
      if (run_start) begin
        taken_q <= 1'b0;
      end else if (opening) begin
        taken_q <= 1'b1;
        job_page_q <= pending_page_q[0];
      end
    end
  end

  // Page openings and closes, checked a cycle later
  logic settled_q;
  logic page_open_q;
  logic open_allowed_q;
  logic page_ends_q;

  always_ff @(posedge clk) begin
    settled_q <= rst_n;
    page_open_q <= rst_n && page_open;
    open_allowed_q <= rst_n && opening && !run_abort;
    page_ends_q <= rst_n && ((user_close && !run_abort) ||
        (stream_issue && (head_last || beat_is_last)) || (run_abort && page_open));
  end

  // Stream port
  a_reset_ready :
  assert property (@(posedge clk) rst_n || !s_axis_tready)
  else $error("s_axis_tready high in reset");

  a_ready_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !settled_q || s_axis_tready == (pending_q < 2'd2))
  else $error("s_axis_tready %0d with %0d beats waiting", s_axis_tready, pending_q);

  a_skid_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || pending_q <= 2'd2 && !(accepted && left_after_take == 2'd2))
  else $error("more than two beats accepted and not taken");

  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !head_take || head_present)
  else $error("beat taken from an empty skid");

  // A drop never waits on the reader or the output
  a_drop_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(head_present && !page_open && (!head_user || owed_count != '0)) || head_take)
  else $error("a beat to drop waited at the head (tuser %0d, owed %0d)", head_user, owed_count);

  a_owed_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || owed_open == (head_user && !page_open && owed_count != '0))
  else $error("owed page opened wrongly");

  // A tuser beat that no job takes stays at the head
  a_tuser_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(head_user && !page_open && owed_count == '0 && !waits) || !head_take)
  else $error("tuser beat taken with no job waiting and no page owed");

  // Page framing
  a_page_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !page_open || page_open_q || open_allowed_q)
  else $error("page opened without a tuser beat for a waiting job");

  a_page_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !page_open || (phase_q && !op_readout))
  else $error("page open without a START or COMBINE in its beat phase");

  a_page_ends :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !page_ends_q || !page_open)
  else $error("page still open after its last beat, tlast, a tuser beat or an abort");

  a_page_issue_takes :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(issue_valid && page_open) || head_take)
  else $error("page beat issued without taking the head");

  a_user_close_held :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !user_close || !head_take)
  else $error("tuser beat inside a page was not held");

  a_abort_drops_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(run_abort && (opening || (page_open && head_present && !user_close))) ||
      head_take)
  else $error("aborted page's beat left at the head");

  // Issue bus
  a_issue_in_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !issue_valid || phase_q || closing_q)
  else $error("beat issued outside a job's beat phase");

  a_stream_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !stream_issue || issue_llr == (pending_llr_q[0] & lanes_kept))
  else $error("beat %0d: LLRs differ from the accepted beat", issue_addr);

  a_zero_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !issue_valid || stream_issue || issue_llr == '0)
  else $error("beat %0d: zero fill, READOUT or close beat with LLRs", issue_addr);

  a_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !data_issue ||
      (issue_addr == issued_q[COUNT_W-2:0] && issued_q[COUNT_W-1] == 1'b0 && beat_exists))
  else $error("beat address %0d issued, expected %0d", issue_addr, issued_q);

  a_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !issue_valid || issue_first == (issue_addr == '0))
  else $error("issue_first wrong on beat %0d", issue_addr);

  a_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !data_issue || issue_last == beat_is_last)
  else $error("issue_last wrong on beat %0d", issue_addr);

  a_last_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(issue_valid && issue_last) || !last_seen_q)
  else $error("second issue_last in a job");

  a_last_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || last_issue == (data_issue && issue_last))
  else $error("last_issue differs from the last data beat's issue");

  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !data_issue ||
      (issue_use_old == (op_q != `TSR_RETRY_OP_START) && issue_write == !op_readout &&
      issue_send == !no_out_q))
  else $error("beat kind wrong for op %0d", op_q);

  a_close_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !close_issue ||
      (closing_q && issue_last && issue_send && !issue_use_old && !issue_write))
  else $error("close beat wrong");

  a_close_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(issue_valid && closing_q) || issue_zero)
  else $error("data beat after an abort");

  a_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || rd_pop == (issue_valid && issue_use_old) && (!rd_pop || rd_head_valid))
  else $error("reader popped wrongly");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(issue_valid && issue_send) || out_credit)
  else $error("beat for the output issued without a credit");

  // Jobs
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !run_start ||
      (!job_q && run_op != 2'd3 && run_cells >= CELLS_W'(`TSR_RETRY_CELLS_MIN) &&
      run_cells <= CELLS_W'(`TSR_RETRY_CELLS_MAX)))
  else $error("run_start during a job or with op %0d and %0d cells", run_op, run_cells);

  a_abort_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !run_abort || (phase_q && !run_start))
  else $error("run_abort outside a job's beat phase");

  a_done_timing :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || beats_done == (ended_q && job_q))
  else $error("beats_done %0d, expected %0d", beats_done, ended_q);

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(beats_done && !aborted_q) || (last_seen_q && !beat_exists))
  else $error("job done after %0d beats", issued_q);

  a_done_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(beats_done && aborted_q) || last_seen_q == started_q)
  else $error("aborted job closed its output page wrongly");

  a_len_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || page_len_err == (beats_done && !aborted_q && !op_readout && len_err_q))
  else $error("page_len_err %0d, expected %0d", page_len_err, len_err_q);

  // Owed pages
  a_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || owed_count == owed_q)
  else $error("owed_count %0d, expected %0d", owed_count, owed_q);

  a_abort_owe :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || abort_owe == (run_abort && waits && !opening))
  else $error("abort owed a page wrongly");

  // Page pairing
  a_take_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !page_taken || pending_page_q[0] == page_next_q)
  else $error("page %0d taken, page %0d is next", pending_page_q[0], page_next_q);

  a_beat_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(stream_issue && taken_q) || pending_page_q[0] == job_page_q)
  else $error("beat of page %0d issued for the job of page %0d", pending_page_q[0], job_page_q);

  a_beat_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(data_issue && phase_q && !op_readout) || taken_q || opening)
  else $error("START or COMBINE beat issued before the job took its page");

  a_page_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rst_n || !(beats_done && !aborted_q && !op_readout) || taken_q)
  else $error("START or COMBINE completed without taking a page");

`ifndef FORMAL
  a_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_llr
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ))
  else $error("input beat dropped or changed before it was taken");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !rst_n || !$isunknown(
      {s_axis_tready, issue_valid, rd_pop, last_issue, beats_done, page_len_err, owed_count}
  ))
  else $error("unknown control output");

  c_owed_drop :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && owed_open && !out_credit);
  c_user_close :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && user_close && !run_abort);
  c_missing_tlast :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && stream_issue && beat_is_last && !head_last);
  c_abort_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && abort_owe);
  c_abort_page :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && run_abort && page_open && started_q);
  c_abort_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && run_abort && !page_open && !waits && !op_readout);
  c_close_beat :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && close_issue);
  c_drop_blocked :
  cover property (@(posedge clk) disable iff (!rst_n)
      rst_n && head_take && !page_open && !rd_head_valid && !out_credit);
  c_owed_max :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n && owed_count == '1 && owe_page);
`endif

endmodule

bind tsr_retry_input tsr_retry_input_sva u_input_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_llr(s_axis_tdata[`TSR_RETRY_LLR_BITS-1:0]),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .s_axis_tuser(s_axis_tuser),
    .run_start(run_start),
    .run_op(run_op),
    .run_cells(run_cells),
    .run_no_out(run_no_out),
    .run_abort(run_abort),
    .owe_page(owe_page),
    .forgive_req(forgive_req),
    .owed_count(owed_count),
    .last_issue(last_issue),
    .beats_done(beats_done),
    .page_len_err(page_len_err),
    .rd_head_valid(rd_head_valid),
    .rd_pop(rd_pop),
    .out_credit(out_credit),
    .issue_valid(issue_valid),
    .issue_llr(issue_llr),
    .issue_addr(issue_addr),
    .issue_first(issue_first),
    .issue_last(issue_last),
    .issue_use_old(issue_use_old),
    .issue_write(issue_write),
    .issue_send(issue_send),
    .issue_zero(issue_zero),
    .head_take(head_take),
    .page_open(page_open),
    .owed_open(owed_open),
    .abort_owe(abort_owe)
);
