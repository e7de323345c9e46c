// Formal harness of the retry input: page pairing, owed pages and the unit's own checker
`include "tsr_retry_defs.vh"

// The input runs under the sequencer's side of their handshake, which the proof of the two
// units together shows, so the sequencer is left out and its outputs are free inside those
// rules. The properties are those of the input's bound checker (tsr_retry_input_sva), page
// pairing included, and the input's side of the handshake.
module tsr_fv_retry_input (
    input clk,

    input        run_start,
    input [ 1:0] run_op,
    input [14:0] run_cells,
    input        run_no_out,
    input        run_abort,
    input        owe_page,
    input        forgive_req,

    input [63:0] s_axis_tdata,
    input        s_axis_tvalid,
    input        s_axis_tlast,
    input        s_axis_tuser,

    input rd_head_valid,
    input out_credit
);

  localparam OWED_W = `TSR_RETRY_OWED_W;
  localparam [14:0] CELLS_LOW = `TSR_RETRY_CELLS_MIN;
  localparam [14:0] CELLS_HIGH = 15'd40;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire s_axis_tready;

  wire [OWED_W-1:0] owed_count;
  wire last_issue;
  wire beats_done;
  wire page_len_err;
  wire rd_pop;
  wire issue_valid;
  wire [59:0] issue_llr;
  wire [10:0] issue_addr;
  wire issue_first;
  wire issue_last;
  wire issue_use_old;
  wire issue_write;
  wire issue_send;
  wire issue_zero;

  tsr_retry_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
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
      .issue_zero(issue_zero)
  );

  // Beat phase of the running job
  reg job_reg;
  reg [1:0] job_op_reg;
  reg [14:0] job_cells_reg;
  reg job_no_out_reg;
  reg job_last_reg;
  reg job_aborted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg <= 1'b0;
    end else begin
      if (run_start) begin
        job_reg <= 1'b1;
        job_op_reg <= run_op;
        job_cells_reg <= run_cells;
        job_no_out_reg <= run_no_out;
        job_last_reg <= 1'b0;
        job_aborted_reg <= 1'b0;
      end else begin
        if (beats_done) job_reg <= 1'b0;
        if (run_abort) job_aborted_reg <= 1'b1;
        if (last_issue) job_last_reg <= 1'b1;
      end
    end
  end

  // Sequencer side of the handshake: one job at a time with legal, held fields, and an abort
  // only in the beat phase, never with the last beat
  always @(*) begin
    if (rst_n) begin
      assume (!run_start ||
          (!job_reg && run_op != 2'd3 && run_cells >= CELLS_LOW && run_cells <= CELLS_HIGH));
      assume (!job_reg || run_start ||
          (run_op == job_op_reg && run_cells == job_cells_reg && run_no_out == job_no_out_reg));
      assume (!run_abort ||
          (job_reg && !run_start && !last_issue && !job_last_reg && !job_aborted_reg));
    end
  end

  // Input side of the handshake
  always @(posedge clk) begin
    if (rst_n) begin
      a_last_window :
      assert (!last_issue || (job_reg && !run_start && !job_last_reg && !job_aborted_reg));
      a_done_window :
      assert (!beats_done || (job_reg && !run_start && (job_last_reg || job_aborted_reg)));
    end
  end

  // Reachability: a START aborted before its page owes it, an owed page dropped while a job
  // waits, the close beat of a page aborted while open, a tuser beat that closes a page early and
  // is then taken by the next job, and a forgive with pages owed
  reg user_closed_reg;
  reg forgiven_reg;

  always @(posedge clk) begin
    user_closed_reg <= rst_n && (user_closed_reg || u_input.user_close);
    forgiven_reg <= rst_n && (forgiven_reg || (forgive_req && owed_count != 8'd0));
  end

  always @(posedge clk) begin
    if (rst_n) begin
      c_abort_owes : cover (u_input.abort_owe && run_op == `TSR_RETRY_OP_START);
      c_owed_drop : cover (u_input.owed_open && job_reg && u_input.state_reg == 3'd1);
      c_close_beat : cover (issue_valid && issue_zero);
      c_held_taken : cover (user_closed_reg && u_input.page_opens);
      c_forgive : cover (forgiven_reg && u_input.page_opens);
    end
  end

endmodule
