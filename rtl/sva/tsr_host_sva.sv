`include "tsr_defs.vh"

// Checkers of the host interface, bound into the units at the end of the file

// The three checkers and their binds are kept together in this one file.
/* verilator lint_off DECLFILENAME */

module tsr_apb_regs_sva (
    input clk,
    input rst_n,

    input [11:2] s_apb_paddr,
    input        s_apb_psel,
    input        s_apb_penable,
    input        s_apb_pwrite,
    input        s_apb_pwdata_bit0,
    input        s_apb_pready,
    input [31:0] s_apb_prdata,
    input        s_apb_pslverr,

    input job_push,
    input job_full,
    input abort_req,
    input stat_pop,
    input stat_empty,
    input irq,

    input [`TSR_IRQ_W-1:0] irq_status,
    input [`TSR_IRQ_W-1:0] irq_enable_reg
);

  wire        access = s_apb_psel && s_apb_penable;
  wire [11:0] offset = {s_apb_paddr[11:2], 2'b00};
  wire        mapped = (offset <= `TSR_REG_IRQ_ENABLE) && (offset != 12'h00C);

  // Reset
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("pready high in reset");

  a_pready_run :
  assert property (@(posedge clk) rst_n |-> s_apb_pready)
  else $error("pready low outside reset");

  a_irq_reset :
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("irq high in reset");

  // APB responses
  a_pslverr_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> s_apb_psel && s_apb_penable && s_apb_pready)
  else $error("pslverr outside an access phase");

  a_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !mapped |-> s_apb_pslverr && (s_apb_prdata == 32'd0))
  else $error("unmapped access without error or with read data");

  a_mapped :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && mapped && (offset != `TSR_REG_SUBMIT) |-> !s_apb_pslverr)
  else $error("error on a mapped register");

  // Submit
  a_push_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_push |-> access && s_apb_pwrite && (offset == `TSR_REG_SUBMIT) && !job_full && !s_apb_pslverr)
  else $error("job push outside an accepted submit");

  a_submit_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pwrite && (offset == `TSR_REG_SUBMIT) && job_full |-> s_apb_pslverr)
  else $error("submit to a full queue accepted");

  // Abort
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req |=> !abort_req)
  else $error("abort_req longer than one cycle");

  a_abort_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && s_apb_pwrite && (offset == `TSR_REG_ABORT) && s_apb_pwdata_bit0 |=> abort_req)
  else $error("abort write without abort_req");

  // Status read
  a_stat_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) stat_pop |-> !stat_empty)
  else $error("status pop while empty");

  a_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !s_apb_pwrite && (offset == `TSR_REG_STATUS) |->
      (stat_pop == !stat_empty) && (s_apb_prdata[`TSR_STAT_VALID] == !stat_empty))
  else $error("status read with wrong pop or VALID");

  a_status_pop_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_pop |-> access && !s_apb_pwrite && (offset == `TSR_REG_STATUS))
  else $error("status pop without a STATUS read");

  // Interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable_reg)
  ))
  else $error("irq does not follow the enabled causes");

endmodule

module tsr_job_queue_sva (
    input clk,
    input rst_n,

    input       push,
    input       full,
    input [2:0] count,
    input       load_valid,
    input       load_done,
    input       head_valid,
    input       head_loaded,
    input       head_marked,
    input       pop,
    input       any_unmarked,

    input [2:0] loaded_count_reg,
    input [2:0] marked_count_reg
);

  localparam [2:0] DEPTH = `TSR_JOBS;

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("job push to a full queue");

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("job pop of an empty queue");

  a_load_done_valid :
  assert property (@(posedge clk) disable iff (!rst_n) load_done |-> load_valid)
  else $error("load_done without load_valid");

  // Count
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count <= DEPTH) && (full == (count == DEPTH)) && (head_valid == (count != 3'd0)))
  else $error("job count, full and head_valid disagree");

  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) push && !full && !pop |=> count == $past(
      count
  ) + 3'd1)
  else $error("job count missed a push");

  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && head_valid && !(push && !full) |=> count == $past(
      count
  ) - 3'd1)
  else $error("job count missed a pop");

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((push && !full) == (pop && head_valid)) |=> count == $past(
      count
  ))
  else $error("job count changed without a push or pop");

  // Loaded and marked runs
  a_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      (loaded_count_reg <= count) && (marked_count_reg <= count))
  else $error("loaded or marked count above the job count");

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_loaded -> head_valid) && (head_marked -> head_valid) &&
      (any_unmarked -> head_valid) && (load_valid -> head_valid))
  else $error("entry flag without a job");

endmodule

module tsr_status_fifo_sva (
    input clk,
    input rst_n,

    input        push,
    input [31:0] push_data,
    input        full,
    input        pop,
    input        empty,
    input [31:0] head,
    input [ 3:0] level
);

  localparam [3:0] DEPTH = `TSR_STATUS_DEPTH;

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("status push while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("status pop while empty");

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (level <= DEPTH) && (empty == (level == 4'd0)) && (full == (level == DEPTH)))
  else $error("status level, empty and full disagree");

  a_level_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !full && !(pop && !empty) |=> level == $past(
      level
  ) + 4'd1)
  else $error("status level missed a push");

  a_level_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !empty && !(push && !full) |=> level == $past(
      level
  ) - 4'd1)
  else $error("status level missed a pop");

  a_level_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((push && !full) == (pop && !empty)) |=> level == $past(
      level
  ))
  else $error("status level changed without a push or pop");

  // Reference queue, entry 0 the oldest
  logic [31:0] model_reg[DEPTH];
  logic [3:0] model_count_reg;

  wire model_push = push && (model_count_reg != DEPTH);
  wire model_pop = pop && (model_count_reg != 4'd0);
  wire [3:0] count_popped = model_count_reg - 4'(model_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count_reg <= 4'd0;
    end else begin
      if (model_pop) begin
        for (int i = 0; i < int'(DEPTH) - 1; i++) model_reg[i] <= model_reg[i+1];
      end
      if (model_push) model_reg[count_popped[2:0]] <= push_data;
      model_count_reg <= count_popped + 4'(model_push);
    end
  end

  a_level :
  assert property (@(posedge clk) disable iff (!rst_n) level == model_count_reg)
  else $error("status level %0d, reference queue holds %0d", level, model_count_reg);

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (model_count_reg == DEPTH))
  else $error("status full flag differs from the reference queue");

  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (model_count_reg == 4'd0))
  else $error("status empty flag differs from the reference queue");

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model_count_reg != 4'd0) |-> head == model_reg[0])
  else $error("status head %h, reference queue head %h", head, model_reg[0]);

endmodule

bind tsr_apb_regs tsr_apb_regs_sva u_apb_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_paddr(s_apb_paddr[11:2]),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_pwdata_bit0(s_apb_pwdata[0]),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .job_push(job_push),
    .job_full(job_full),
    .abort_req(abort_req),
    .stat_pop(stat_pop),
    .stat_empty(stat_empty),
    .irq(irq),
    .irq_status(irq_status),
    .irq_enable_reg(irq_enable_reg)
);

bind tsr_job_queue tsr_job_queue_sva u_job_queue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .full(full),
    .count(count),
    .load_valid(load_valid),
    .load_done(load_done),
    .head_valid(head_valid),
    .head_loaded(head_loaded),
    .head_marked(head_marked),
    .pop(pop),
    .any_unmarked(any_unmarked),
    .loaded_count_reg(loaded_count_reg),
    .marked_count_reg(marked_count_reg)
);

bind tsr_status_fifo tsr_status_fifo_sva u_status_fifo_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .push_data(push_data),
    .full(full),
    .pop(pop),
    .empty(empty),
    .head(head),
    .level(level)
);

/* verilator lint_on DECLFILENAME */
