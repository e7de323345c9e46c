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
    input [31:0] s_apb_pwdata,
    input [ 3:0] s_apb_pstrb,
    input        s_apb_pready,
    input [31:0] s_apb_prdata,
    input        s_apb_pslverr,

    input       job_push,
    input [2:0] job_count,
    input       abort_req,
    input       stat_pop,
    input       stat_empty,
    input [3:0] stat_level,
    input       len_err_event,
    input       irq
);

  // Offsets and values of the register table, kept apart from the design's own definitions
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_MODE = 12'h004;
  localparam [11:0] REG_VERSION = 12'h00C;
  localparam [11:0] REG_SUBMIT = 12'h028;
  localparam [11:0] REG_ABORT = 12'h02C;
  localparam [11:0] REG_STATUS = 12'h030;
  localparam [11:0] REG_IRQ_STATUS = 12'h038;
  localparam [11:0] REG_IRQ_ENABLE = 12'h03C;
  localparam [31:0] ID_VALUE = 32'h5453_5231;
  localparam [31:0] VERSION_VALUE = 32'h0000_0100;
  localparam [31:0] MODE_RESET = 32'h0108_473F;
  localparam [31:0] MODE_FIELDS = 32'h031F_773F;
  localparam [2:0] JOBS = 3'd4;

  wire read;
  wire write;
  wire [11:0] offset;
  wire [31:0] strobe_mask;
  wire submit;
  wire submit_taken;

  // Register map
  logic mapped;
  always_comb begin
    case (offset)
      12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020, 12'h024,
      12'h028, 12'h02C, 12'h030, 12'h034, 12'h038, 12'h03C:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // Staged mode and its legality
  logic [31:0] mode_q;
  always_ff @(posedge clk) begin
    if (!rst_n) mode_q <= MODE_RESET;
    else if (write && offset == REG_MODE)
      mode_q <= (mode_q & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
  end

  wire [5:0] mode_n = mode_q[5:0];
  wire [2:0] mode_r = mode_q[10:8];
  wire [2:0] mode_p = mode_q[14:12];
  wire [4:0] mode_cap = mode_q[20:16];
  wire mode_legal = (mode_n >= 6'd32) && (mode_r inside {3'd3, 3'd5, 3'd7}) &&
      (mode_p inside {3'd3, 3'd4, 3'd5}) && (mode_cap >= 5'd1) && (mode_cap <= 5'd16);

  // Abort request, one cycle after its write
  logic abort_q;
  always_ff @(posedge clk) begin
    if (!rst_n) abort_q <= 1'b0;
    else abort_q <= write && offset == REG_ABORT && s_apb_pwdata[0];
  end

  // Bus, responses, submit outcome and interrupt
  tsr_apb_sva #(
      .REG_SUBMIT(REG_SUBMIT),
      .REG_STATUS(REG_STATUS),
      .REG_IRQ_ST(REG_IRQ_STATUS),
      .REG_IRQ_EN(REG_IRQ_ENABLE),
      .IRQ_REGISTERED(1)
  ) u_apb_sva (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .mapped(mapped),
      .mode_legal(mode_legal),
      .queue_full(job_count == JOBS),
      .job_push(job_push),
      .status_avail(stat_level != 4'd0),
      .status_pop(stat_pop),
      .len_err_event(len_err_event),
      .irq(irq),
      .read(read),
      .write(write),
      .offset(offset),
      .strobe_mask(strobe_mask),
      .submit(submit),
      .submit_taken(submit_taken)
  );

  // Register reads
  a_identity_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && (offset == REG_ID || offset == REG_VERSION) |->
      s_apb_prdata == ((offset == REG_ID) ? ID_VALUE : VERSION_VALUE))
  else $error("identity register at %h read %h", $sampled(offset), $sampled(s_apb_prdata));

  a_mode_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && offset == REG_MODE |-> s_apb_prdata == (mode_q & MODE_FIELDS))
  else $error("MODE read %h, expected %h", $sampled(s_apb_prdata), $sampled(mode_q) & MODE_FIELDS);

  // Abort
  a_abort_request :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req == abort_q)
  else $error("abort_req does not follow the ABORT writes");

  // Status read
  a_stat_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) stat_pop |-> !stat_empty)
  else $error("status pop while empty");

  a_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && (offset == REG_STATUS) |->
      (stat_pop == !stat_empty) && (s_apb_prdata[`TSR_STAT_VALID] == !stat_empty))
  else $error("status read with wrong pop or VALID");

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
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .job_push(job_push),
    .job_count(job_count),
    .abort_req(abort_req),
    .stat_pop(stat_pop),
    .stat_empty(stat_empty),
    .stat_level(stat_level),
    .len_err_event(len_err_event),
    .irq(irq)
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
