// APB register rules that the decoder's and the detector's host interfaces share
module tsr_apb_sva #(
    parameter [11:0] REG_SUBMIT = 12'h000,
    parameter [11:0] REG_STATUS = 12'h000,
    parameter [11:0] REG_IRQ_ST = 12'h000,
    parameter [11:0] REG_IRQ_EN = 12'h000,
    parameter IRQ_REGISTERED = 0
) (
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

    input mapped,
    input mode_legal,
    input queue_full,
    input job_push,
    input status_avail,
    input status_pop,
    input len_err_event,
    input irq,

    output        read,
    output        write,
    output [11:0] offset,
    output [31:0] strobe_mask,
    output        submit,
    output        submit_taken
);

  // Bus phases
  wire access = s_apb_psel && s_apb_penable;
  wire transfer = access && s_apb_pready;

  assign write = transfer && s_apb_pwrite;
  assign read = transfer && !s_apb_pwrite;
  assign offset = {s_apb_paddr[11:2], 2'b00};
  assign strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // Submit outcome
  assign submit = write && offset == REG_SUBMIT;
  assign submit_taken = submit && !queue_full && mode_legal;
  wire expected_error = !mapped || (submit && !submit_taken);

  // Interrupt causes and enables
  logic [3:0] sticky_q;
  logic [3:0] enable_q;
  logic irq_q;

  wire [3:0] cause_set = {submit && !mode_legal, len_err_event, submit && queue_full, 1'b0};
  wire [3:0] cause_clear =
      (write && offset == REG_IRQ_ST && s_apb_pstrb[0]) ? s_apb_pwdata[3:0] : 4'd0;
  wire [3:0] causes = {sticky_q[3:1], status_avail};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= 4'd0;
      enable_q <= 4'd0;
      irq_q <= 1'b0;
    end else begin
      sticky_q <= ((sticky_q & ~cause_clear) | cause_set) & 4'b1110;
      if (write && offset == REG_IRQ_EN && s_apb_pstrb[0]) enable_q <= s_apb_pwdata[3:0];
      irq_q <= |(causes & enable_q);
    end
  end

  // The decoder registers irq, and the detector drives it from the flops of this cycle
  wire irq_expected = IRQ_REGISTERED ? irq_q : |(causes & enable_q);

  // Transfers
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !irq)
  else $error("pready or irq high in reset");

  // The testbench releases rst_n at a clock edge, where disable iff already sees it high but the
  // sampled values are still those of reset. Checks of outputs that are not gated by reset
  // therefore also require the sampled rst_n.
  a_access_completes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && access |-> s_apb_pready)
  else $error("an access phase outside reset was held waiting");

  // Responses
  a_pslverr :
  assert property (@(posedge clk) disable iff (!rst_n) transfer |-> s_apb_pslverr == expected_error)
  else
    $error(
        "pslverr %b at offset %h, expected %b",
        $sampled(
            s_apb_pslverr
        ),
        $sampled(
            offset
        ),
        $sampled(
            expected_error
        )
    );

  a_unmapped_data :
  assert property (@(posedge clk) disable iff (!rst_n) read && !mapped |-> s_apb_prdata == 32'd0)
  else $error("read of unmapped offset %h returned %h", $sampled(offset), $sampled(s_apb_prdata));

  a_irq_registers_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read && (offset == REG_IRQ_ST || offset == REG_IRQ_EN) |->
      s_apb_prdata == {28'd0, (offset == REG_IRQ_ST) ? causes : enable_q})
  else $error("interrupt register at %h read %h", $sampled(offset), $sampled(s_apb_prdata));

  // Submit: a refused one pushes no job
  a_submit :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> job_push == submit_taken)
  else
    $error(
        "job push %b, expected %b with queue full %b and mode legal %b",
        $sampled(
            job_push
        ),
        $sampled(
            submit_taken
        ),
        $sampled(
            queue_full
        ),
        $sampled(
            mode_legal
        )
    );

  // Status pops come only from STATUS reads
  a_status_pop_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && status_pop |-> read && (offset == REG_STATUS))
  else $error("status pop without a STATUS read");

  // Interrupt: the OR of the enabled causes
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) irq == irq_expected)
  else $error("irq %b, expected %b", $sampled(irq), $sampled(irq_expected));

endmodule
