// Miter of the read detector's APB registers against a mutated copy on the same inputs
`include "tsr_det_defs.vh"

module tsr_fv_apb_equiv (
    input clk,
    input rst_n,

    input [`TSR_DET_ADDR_W-1:0] paddr,
    input                       psel,
    input                       penable,
    input                       pwrite,
    input [               31:0] pwdata,
    input [                3:0] pstrb,
    input [                2:0] pprot,

    input                    job_pop,
    input                    status_push,
    input [`TSR_DET_TAG_W:0] status_word,
    input                    len_err_event
);

  localparam JOB_BITS = `TSR_DET_JOB_BITS;

  // Original
  wire gold_pready;
  wire [31:0] gold_prdata;
  wire gold_pslverr;
  wire gold_job_valid;
  wire [JOB_BITS-1:0] gold_job_data;
  wire gold_status_full;
  wire [`TSR_DET_JOB_CNT_W-1:0] gold_job_count;
  wire [`TSR_DET_STAT_LEVEL_W-1:0] gold_status_count;
  wire gold_irq;

  tsr_det_apb_regs gold (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_pready(gold_pready),
      .s_apb_prdata(gold_prdata),
      .s_apb_pslverr(gold_pslverr),
      .job_valid(gold_job_valid),
      .job_data(gold_job_data),
      .job_pop(job_pop),
      .status_push(status_push),
      .status_word(status_word),
      .status_full(gold_status_full),
      .len_err_event(len_err_event),
      .job_count(gold_job_count),
      .status_count(gold_status_count),
      .irq(gold_irq)
  );

  // Mutant
  wire mutant_pready;
  wire [31:0] mutant_prdata;
  wire mutant_pslverr;
  wire mutant_job_valid;
  wire [JOB_BITS-1:0] mutant_job_data;
  wire mutant_status_full;
  wire [`TSR_DET_JOB_CNT_W-1:0] mutant_job_count;
  wire [`TSR_DET_STAT_LEVEL_W-1:0] mutant_status_count;
  wire mutant_irq;

  tsr_det_apb_regs_mutant mutant (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_pready(mutant_pready),
      .s_apb_prdata(mutant_prdata),
      .s_apb_pslverr(mutant_pslverr),
      .job_valid(mutant_job_valid),
      .job_data(mutant_job_data),
      .job_pop(job_pop),
      .status_push(status_push),
      .status_word(status_word),
      .status_full(mutant_status_full),
      .len_err_event(len_err_event),
      .job_count(mutant_job_count),
      .status_count(mutant_status_count),
      .irq(mutant_irq)
  );

  // The first cycle is a reset cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Previous bus cycle
  wire setup = psel && !penable;
  wire access = psel && penable;

  reg setup_last;
  reg access_last;
  reg waiting_last;
  reg [`TSR_DET_ADDR_W-1:0] paddr_last;
  reg pwrite_last;
  reg [31:0] pwdata_last;
  reg [3:0] pstrb_last;
  reg [2:0] pprot_last;

  always @(posedge clk) begin
    setup_last <= setup;
    access_last <= access;
    waiting_last <= access && !gold_pready;
    paddr_last <= paddr;
    pwrite_last <= pwrite;
    pwdata_last <= pwdata;
    pstrb_last <= pstrb;
    pprot_last <= pprot;
  end

  wire access_due = started && (setup_last || waiting_last);

  // APB master
  always @(*) begin
    if (!started) assume (!rst_n);
`ifndef NO_PROTOCOL
    if (access) assume (access_due);
    if (access_due) begin
      assume (access);
      assume (paddr == paddr_last);
      assume (pwrite == pwrite_last);
      assume (pwdata == pwdata_last);
      assume (pstrb == pstrb_last);
      assume (pprot == pprot_last);
    end
`endif
  end

  // Ports agree from the cycle after the first reset cycle. The queue entries are not reset
  // and start from different values in the two copies, so job_data is compared only while
  // job_valid is high. s_apb_prdata is compared in access phases, the only cycles in which
  // APB samples it, because the mutant drives other data in a cycle after an idle cycle.
  always @(*) begin
    if (started) begin
      a_pready: assert (mutant_pready == gold_pready);
      a_prdata: assert (!access || mutant_prdata == gold_prdata);
      a_pslverr: assert (mutant_pslverr == gold_pslverr);
      a_job_valid: assert (mutant_job_valid == gold_job_valid);
      a_job_data: assert (!gold_job_valid || mutant_job_data == gold_job_data);
      a_status_full: assert (mutant_status_full == gold_status_full);
      a_job_count: assert (mutant_job_count == gold_job_count);
      a_status_count: assert (mutant_status_count == gold_status_count);
      a_irq: assert (mutant_irq == gold_irq);
    end
  end

  // Lemmas for the induction: the two copies hold the same state, except the decode after an
  // idle cycle and the queue entries that hold no job
  wire idle_last = !setup_last && !access_last;

  function automatic live(input integer entry, input integer read_ptr, input integer count,
                          input integer depth);
    live = ((entry - read_ptr + depth) % depth) < count;
  endfunction

  integer k;
  always @(*) begin
    if (started) begin
      l_sel: assert (mutant.sel_reg == gold.sel_reg ||
                     (idle_last && gold.sel_reg == 22'd0 && mutant.sel_reg == {22{1'b1}}));
      l_unmapped: assert (mutant.unmapped_reg == gold.unmapped_reg);
      l_shape: assert (mutant.shape_reg == gold.shape_reg);
      l_ctrl: assert (mutant.ctrl_reg == gold.ctrl_reg);
      for (k = 0; k < 7; k = k + 1) assert (mutant.eq_reg[k] == gold.eq_reg[k]);
      for (k = 0; k < 3; k = k + 1) assert (mutant.tgt_reg[k] == gold.tgt_reg[k]);
      for (k = 0; k < 3; k = k + 1) assert (mutant.weight_reg[k] == gold.weight_reg[k]);
      l_sticky: assert (mutant.irq_sticky_reg == gold.irq_sticky_reg);
      l_enable: assert (mutant.irq_enable_reg == gold.irq_enable_reg);
      l_job_ptrs: assert (mutant.u_job_queue.write_ptr_reg == gold.u_job_queue.write_ptr_reg &&
                          mutant.u_job_queue.read_ptr_reg == gold.u_job_queue.read_ptr_reg &&
                          mutant.u_job_queue.count_reg == gold.u_job_queue.count_reg);
      l_job_count: assert (gold.u_job_queue.count_reg <= 2 &&
          gold.u_job_queue.write_ptr_reg == ((gold.u_job_queue.read_ptr_reg + gold.u_job_queue.count_reg) % 2));
      for (k = 0; k < 2; k = k + 1)
        assert (!live(k, gold.u_job_queue.read_ptr_reg, gold.u_job_queue.count_reg, 2) ||
                            mutant.u_job_queue.data_reg[k] == gold.u_job_queue.data_reg[k]);
      l_status_ptrs: assert (mutant.u_status_fifo.write_ptr_reg == gold.u_status_fifo.write_ptr_reg &&
                             mutant.u_status_fifo.read_ptr_reg == gold.u_status_fifo.read_ptr_reg &&
                             mutant.u_status_fifo.count_reg == gold.u_status_fifo.count_reg);
      l_status_count: assert (gold.u_status_fifo.count_reg <= 4 &&
          gold.u_status_fifo.write_ptr_reg == ((gold.u_status_fifo.read_ptr_reg + gold.u_status_fifo.count_reg) % 4));
      for (k = 0; k < 4; k = k + 1)
        assert (!live(k, gold.u_status_fifo.read_ptr_reg, gold.u_status_fifo.count_reg, 4) ||
                               mutant.u_status_fifo.data_reg[k] == gold.u_status_fifo.data_reg[k]);
    end
  end

  // Reachability
  always @(posedge clk) begin
    if (started && rst_n) begin
      c_read: cover (access && !pwrite && gold_prdata != 32'd0);
      c_submit: cover (gold_job_valid && gold_job_count == 2'd2);
      c_status_pop: cover (access && !pwrite && gold_prdata[31] && gold_status_count == 3'd4);
      c_reset_wait: cover (access && waiting_last);
    end
  end

endmodule
