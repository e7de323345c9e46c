`include "tsr_det_defs.vh"

// Checkers of the read detector's registers, job queue and status FIFO, bound at the end of the file
/* verilator lint_off DECLFILENAME */

module tsr_det_apb_regs_sva (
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
    input       job_pop,
    input       job_valid,
    input [1:0] job_count,
    input       status_push,
    input       status_pop,
    input       status_full,
    input [2:0] status_count,
    input       len_err_event,
    input       irq
);

  // Offsets and fields of the register table, kept apart from the design's own definitions
  localparam [11:0] REG_SHAPE = 12'h008;
  localparam [11:0] REG_CTRL = 12'h00C;
  localparam [11:0] REG_SUBMIT = 12'h050;
  localparam [11:0] REG_STATUS = 12'h054;
  localparam [11:0] REG_LEVEL = 12'h058;
  localparam [11:0] REG_IRQ_ST = 12'h05C;
  localparam [11:0] REG_IRQ_EN = 12'h060;
  localparam [31:0] SHAPE_RESET = 32'h003F_017A;
  localparam [31:0] CTRL_RESET = 32'h0000_1003;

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
      12'h028, 12'h030, 12'h034, 12'h038, 12'h040, 12'h044, 12'h048, 12'h050, 12'h054, 12'h058,
      12'h05C, 12'h060:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  // Staged shape and control, and the legality of a submit
  logic [31:0] shape_q;
  logic [31:0] ctrl_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shape_q <= SHAPE_RESET;
      ctrl_q  <= CTRL_RESET;
    end else begin
      if (write && offset == REG_SHAPE)
        shape_q <= (shape_q & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
      if (write && offset == REG_CTRL)
        ctrl_q <= (ctrl_q & ~strobe_mask) | (s_apb_pwdata & strobe_mask);
    end
  end

  wire [8:0] mode_w = shape_q[8:0];
  wire [10:0] mode_h = shape_q[26:16];
  wire [1:0] mode_s = ctrl_q[1:0];
  wire mode_legal = (mode_w >= 9'd32) && (mode_w <= 9'd384) && (mode_h >= 11'd4) &&
      (mode_h <= 11'd1024) && (mode_s != 2'd0);

  // Bus, responses, submit outcome and interrupt
  tsr_apb_sva #(
      .REG_SUBMIT(REG_SUBMIT),
      .REG_STATUS(REG_STATUS),
      .REG_IRQ_ST(REG_IRQ_ST),
      .REG_IRQ_EN(REG_IRQ_EN),
      .IRQ_REGISTERED(0)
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
      .queue_full(job_count == 2'd2),
      .job_push(job_push),
      .status_avail(status_count != 3'd0),
      .status_pop(status_pop),
      .len_err_event(len_err_event),
      .irq(irq),
      .read(read),
      .write(write),
      .offset(offset),
      .strobe_mask(strobe_mask),
      .submit(submit),
      .submit_taken(submit_taken)
  );

  // Reads of the write-only and level registers
  a_submit_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && offset == REG_SUBMIT |-> s_apb_prdata == 32'd0)
  else $error("SUBMIT read %h", s_apb_prdata);

  a_level_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && offset == REG_LEVEL |-> s_apb_prdata == {21'd0, status_count, 6'd0, job_count})
  else
    $error(
        "LEVEL read %h with %0d jobs and %0d status words", s_apb_prdata, job_count, status_count
    );

  // A refused submit leaves the queue alone
  a_refused_submit :
  assert property (@(posedge clk) disable iff (!rst_n)
      submit && !submit_taken && !job_pop |=> job_count == $past(
      job_count
  ))
  else $error("a refused submit changed the job count");

  a_job_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid == (job_count != 2'd0))
  else $error("job_valid disagrees with the job count");

  // Status read
  a_status_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && offset == REG_STATUS |->
      (status_pop == (status_count != 3'd0)) && (s_apb_prdata[31] == (status_count != 3'd0)) &&
      ((status_count != 3'd0) || s_apb_prdata == 32'd0))
  else $error("STATUS read with wrong pop, VALID or data");

  a_status_full :
  assert property (@(posedge clk) disable iff (!rst_n) status_full == (status_count == 3'd4))
  else $error("status full %b with %0d words", $sampled(status_full), $sampled(status_count));

  a_status_push_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_push && !status_pop |=> status_count == $past(
      status_count
  ) + 3'd1)
  else $error("a status push was lost");

endmodule

bind tsr_det_apb_regs tsr_det_apb_regs_sva u_apb_regs_sva (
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
    .job_pop(job_pop),
    .job_valid(job_valid),
    .job_count(job_count),
    .status_push(status_push),
    .status_pop(status_pop),
    .status_full(status_full),
    .status_count(status_count),
    .len_err_event(len_err_event),
    .irq(irq)
);
