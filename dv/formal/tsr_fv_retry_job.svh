// Beat phase of the running job as the sequencer's run outputs and the input's replies show it,
// shared by the retry harnesses

  reg job_reg;
  reg [1:0] job_op_reg;
  reg [14:0] job_cells_reg;
  reg job_no_out_reg;
  reg job_last_reg;
  reg job_aborted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_reg <= 1'b0;
    end else if (run_start) begin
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

  // Each unit's side of the handshake, assumed or asserted by the harness
  wire start_fields = !run_start ||
      (run_op != 2'd3 && run_cells >= CELLS_LOW && run_cells <= CELLS_HIGH);
  wire run_held = !job_reg || run_start ||
      (run_op == job_op_reg && run_cells == job_cells_reg && run_no_out == job_no_out_reg);
  wire abort_in_window = !run_abort ||
      (job_reg && !run_start && !last_issue && !job_last_reg && !job_aborted_reg);
  wire last_in_window = !last_issue || (job_reg && !run_start && !job_last_reg && !job_aborted_reg);
  wire done_in_window = !beats_done || (job_reg && !run_start && (job_last_reg || job_aborted_reg));
