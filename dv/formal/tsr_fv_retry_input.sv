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

  localparam [14:0] CELLS_LOW = `TSR_RETRY_CELLS_MIN;
  localparam [14:0] CELLS_HIGH = 15'd40;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire last_issue;
  wire beats_done;
  wire page_len_err;

  `include "tsr_fv_retry_input_dut.svh"

  `include "tsr_fv_retry_job.svh"

  // Sequencer side of the handshake: one job at a time with legal, held fields, and an abort
  // only in the beat phase, never with the last beat
  always @(*) begin
    if (rst_n) begin
      assume (start_fields && (!run_start || !job_reg));
      assume (run_held);
      assume (abort_in_window);
    end
  end

  // Input side of the handshake
  always @(posedge clk) begin
    if (rst_n) begin
      a_last_window : assert (last_in_window);
      a_done_window : assert (done_in_window);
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
