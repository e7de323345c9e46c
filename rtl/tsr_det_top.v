// Top of the read detector: host interface, input, equalizer, three stages, output and
// the rings between them, all started by the sequencer.
`include "tsr_det_defs.vh"

module tsr_det_top (
    input clk,
    input rst_n,

    input [`TSR_DET_ADDR_W-1:0] s_apb_paddr,
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pwrite,
    input [31:0] s_apb_pwdata,
    input [3:0] s_apb_pstrb,
    input [2:0] s_apb_pprot,
    output s_apb_pready,
    output [31:0] s_apb_prdata,
    output s_apb_pslverr,

    input [`TSR_DET_RAW_WORD_W-1:0] s_axis_tdata,
    input s_axis_tvalid,
    output s_axis_tready,
    input s_axis_tlast,
    input s_axis_tuser,

    output [63:0] m_axis_tdata,
    output m_axis_tvalid,
    input m_axis_tready,
    output m_axis_tlast,
    output m_axis_tuser,

    output irq
);

  localparam STAGES = `TSR_DET_STAGES;
  localparam STRIPE_W = `TSR_DET_STRIPE_W;
  localparam MODE_W = `TSR_DET_CTXS * `TSR_DET_MODE_BITS;
  localparam RAW_PORTS = 2 * `TSR_DET_STRIPE_ROWS;
  localparam RAW_BANK_W = `TSR_DET_RAW_BANK_W;
  localparam RAW_ADDR_W = `TSR_DET_RAW_ADDR_W;
  localparam RAW_WORD_W = `TSR_DET_RAW_WORD_W;
  localparam Z_SLOT_W = `TSR_DET_Z_SLOT_W;
  localparam LLR_SLOT_W = `TSR_DET_LLR_SLOT_W;
  localparam COL_ADDR_W = `TSR_DET_COL_ADDR_W;
  localparam COL_WORD_W = `TSR_DET_COL_WORD_W;

  // Read ports of an LLR ring: k - 1, k and k + 1 for the next stage, then the output
  localparam NEXT_PORTS = 3;
  localparam LLR_PORTS = NEXT_PORTS + 1;

  // Host interface
  wire job_valid;
  wire [`TSR_DET_JOB_BITS-1:0] job_data;
  wire job_pop;
  wire status_push;
  wire [`TSR_DET_TAG_W:0] status_word;
  wire status_full;
  wire [`TSR_DET_JOB_CNT_W-1:0] job_count;
  wire [`TSR_DET_STAT_LEVEL_W-1:0] status_count;

  // Page contexts
  wire ctx_avail;
  wire page_open;
  wire page_close;
  wire page_len_err;
  wire [MODE_W-1:0] ctx_mode;
  wire [`TSR_DET_CTXS*`TSR_DET_TAG_W-1:0] ctx_tag;
  wire [`TSR_DET_CTXS-1:0] ctx_closed;
  wire [`TSR_DET_CTXS-1:0] ctx_len_err;
  wire page_done;
  wire page_done_ctx;

  // Raw ring
  wire [1:0] raw_wr_slot;
  wire raw_wr_ok;
  wire stripe_done;
  wire [1:0] raw_wr_en;
  wire [2*RAW_BANK_W-1:0] raw_wr_bank;
  wire [2*RAW_ADDR_W-1:0] raw_wr_addr;
  wire [2*RAW_WORD_W-1:0] raw_wr_data;
  wire [RAW_PORTS-1:0] raw_rd_en;
  wire [RAW_PORTS*RAW_BANK_W-1:0] raw_rd_bank;
  wire [RAW_PORTS*RAW_ADDR_W-1:0] raw_rd_addr;
  wire [RAW_PORTS*RAW_WORD_W-1:0] raw_rd_data;

  // Equalizer
  wire eq_ready;
  wire eq_start;
  wire eq_start_ctx;
  wire [STRIPE_W-1:0] eq_start_stripe;
  wire eq_start_last;
  wire [1:0] eq_start_raw_slot_up;
  wire [1:0] eq_start_raw_slot;
  wire [1:0] eq_start_raw_slot_down;
  wire [Z_SLOT_W-1:0] eq_start_z_slot;
  wire eq_rd_done;
  wire eq_wr_done;

  // z ring, read port s - 1 for stage s
  wire z_wr_en;
  wire [Z_SLOT_W-1:0] z_wr_slot;
  wire [COL_ADDR_W-1:0] z_wr_addr;
  wire [COL_WORD_W-1:0] z_wr_data;
  wire [STAGES-1:0] z_rd_en;
  wire [STAGES*Z_SLOT_W-1:0] z_rd_slot;
  wire [STAGES*COL_ADDR_W-1:0] z_rd_addr;
  wire [STAGES*COL_WORD_W-1:0] z_rd_data;

  // Stages
  wire [STAGES-1:0] stage_ready;
  wire [STAGES-1:0] stage_start;
  wire [STAGES-1:0] stage_start_ctx;
  wire [STAGES*STRIPE_W-1:0] stage_start_stripe;
  wire [STAGES-1:0] stage_start_last;
  wire [STAGES*Z_SLOT_W-1:0] stage_start_z_slot;
  wire [STAGES*LLR_SLOT_W-1:0] stage_start_prev_slot_up;
  wire [STAGES*LLR_SLOT_W-1:0] stage_start_prev_slot;
  wire [STAGES*LLR_SLOT_W-1:0] stage_start_prev_slot_down;
  wire [STAGES*LLR_SLOT_W-1:0] stage_start_wr_slot;
  wire [STAGES-1:0] stage_rd_done;
  wire [STAGES-1:0] stage_wr_done;

  // LLR rings, ring s at index s - 1
  wire [STAGES-1:0] llr_wr_en;
  wire [STAGES*LLR_SLOT_W-1:0] llr_wr_slot;
  wire [STAGES*COL_ADDR_W-1:0] llr_wr_addr;
  wire [STAGES*COL_WORD_W-1:0] llr_wr_data;
  wire [(STAGES-1)*NEXT_PORTS-1:0] next_rd_en;
  wire [(STAGES-1)*NEXT_PORTS*LLR_SLOT_W-1:0] next_rd_slot;
  wire [(STAGES-1)*NEXT_PORTS*COL_ADDR_W-1:0] next_rd_addr;
  wire [(STAGES-1)*NEXT_PORTS*COL_WORD_W-1:0] next_rd_data;

  // Output
  wire out_ready;
  wire out_start;
  wire out_start_ctx;
  wire [STRIPE_W-1:0] out_start_stripe;
  wire out_start_last;
  wire [`TSR_DET_S_W-1:0] out_start_ring;
  wire [LLR_SLOT_W-1:0] out_start_slot;
  wire out_rd_done;
  wire [STAGES-1:0] out_rd_en;
  wire [STAGES*LLR_SLOT_W-1:0] out_rd_slot;
  wire [STAGES*COL_ADDR_W-1:0] out_rd_addr;
  wire [STAGES*COL_WORD_W-1:0] out_rd_data;

  tsr_det_apb_regs u_apb_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .job_valid(job_valid),
      .job_data(job_data),
      .job_pop(job_pop),
      .status_push(status_push),
      .status_word(status_word),
      .status_full(status_full),
      .len_err_event(page_close && page_len_err),
      .job_count(job_count),
      .status_count(status_count),
      .irq(irq)
  );

  tsr_det_input u_input (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .job_valid(job_valid),
      .job_data(job_data),
      .job_pop(job_pop),
      .ctx_avail(ctx_avail),
      .page_open(page_open),
      .page_close(page_close),
      .page_len_err(page_len_err),
      .raw_wr_slot(raw_wr_slot),
      .raw_wr_ok(raw_wr_ok),
      .stripe_done(stripe_done),
      .raw_wr_en(raw_wr_en),
      .raw_wr_bank(raw_wr_bank),
      .raw_wr_addr(raw_wr_addr),
      .raw_wr_data(raw_wr_data)
  );

  // Raw ring: four slots of two banks, the slot buses carry the bank
  tsr_det_ring #(
      .SLOTS(`TSR_DET_RAW_BANKS),
      .SLOT_W(RAW_BANK_W),
      .DEPTH(`TSR_DET_RAW_DEPTH),
      .ADDR_W(RAW_ADDR_W),
      .WIDTH(RAW_WORD_W),
      .WR_PORTS(2),
      .RD_PORTS(RAW_PORTS)
  ) u_raw_ring (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(raw_rd_en),
      .rd_slot(raw_rd_bank),
      .rd_addr(raw_rd_addr),
      .rd_data(raw_rd_data),
      .wr_en(raw_wr_en),
      .wr_slot(raw_wr_bank),
      .wr_addr(raw_wr_addr),
      .wr_data(raw_wr_data)
  );

  tsr_det_equalizer u_equalizer (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_mode(ctx_mode),
      .ready(eq_ready),
      .start(eq_start),
      .start_ctx(eq_start_ctx),
      .start_stripe(eq_start_stripe),
      .start_last(eq_start_last),
      .start_raw_slot_up(eq_start_raw_slot_up),
      .start_raw_slot(eq_start_raw_slot),
      .start_raw_slot_down(eq_start_raw_slot_down),
      .start_z_slot(eq_start_z_slot),
      .rd_done(eq_rd_done),
      .wr_done(eq_wr_done),
      .raw_rd_en(raw_rd_en),
      .raw_rd_slot(raw_rd_bank),
      .raw_rd_addr(raw_rd_addr),
      .raw_rd_data(raw_rd_data),
      .z_wr_en(z_wr_en),
      .z_wr_slot(z_wr_slot),
      .z_wr_addr(z_wr_addr),
      .z_wr_data(z_wr_data)
  );

  tsr_det_ring #(
      .SLOTS(`TSR_DET_Z_SLOTS),
      .SLOT_W(Z_SLOT_W),
      .DEPTH(`TSR_DET_COL_DEPTH),
      .ADDR_W(COL_ADDR_W),
      .WIDTH(COL_WORD_W),
      .WR_PORTS(1),
      .RD_PORTS(STAGES)
  ) u_z_ring (
      .clk(clk),
      .rst_n(rst_n),
      .rd_en(z_rd_en),
      .rd_slot(z_rd_slot),
      .rd_addr(z_rd_addr),
      .rd_data(z_rd_data),
      .wr_en(z_wr_en),
      .wr_slot(z_wr_slot),
      .wr_addr(z_wr_addr),
      .wr_data(z_wr_data)
  );

  genvar s;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      wire [NEXT_PORTS-1:0] prev_rd_en;
      wire [NEXT_PORTS*LLR_SLOT_W-1:0] prev_rd_slot;
      wire [NEXT_PORTS*COL_ADDR_W-1:0] prev_rd_addr;
      wire [NEXT_PORTS*COL_WORD_W-1:0] prev_rd_data;

      tsr_det_stage #(
          .STAGE(s + 1)
      ) u_stage (
          .clk(clk),
          .rst_n(rst_n),
          .ctx_mode(ctx_mode),
          .ready(stage_ready[s]),
          .start(stage_start[s]),
          .start_ctx(stage_start_ctx[s]),
          .start_stripe(stage_start_stripe[s*STRIPE_W+:STRIPE_W]),
          .start_last(stage_start_last[s]),
          .start_z_slot(stage_start_z_slot[s*Z_SLOT_W+:Z_SLOT_W]),
          .start_prev_slot_up(stage_start_prev_slot_up[s*LLR_SLOT_W+:LLR_SLOT_W]),
          .start_prev_slot(stage_start_prev_slot[s*LLR_SLOT_W+:LLR_SLOT_W]),
          .start_prev_slot_down(stage_start_prev_slot_down[s*LLR_SLOT_W+:LLR_SLOT_W]),
          .start_wr_slot(stage_start_wr_slot[s*LLR_SLOT_W+:LLR_SLOT_W]),
          .rd_done(stage_rd_done[s]),
          .wr_done(stage_wr_done[s]),
          .z_rd_en(z_rd_en[s]),
          .z_rd_slot(z_rd_slot[s*Z_SLOT_W+:Z_SLOT_W]),
          .z_rd_addr(z_rd_addr[s*COL_ADDR_W+:COL_ADDR_W]),
          .z_rd_data(z_rd_data[s*COL_WORD_W+:COL_WORD_W]),
          .prev_rd_en(prev_rd_en),
          .prev_rd_slot(prev_rd_slot),
          .prev_rd_addr(prev_rd_addr),
          .prev_rd_data(prev_rd_data),
          .llr_wr_en(llr_wr_en[s]),
          .llr_wr_slot(llr_wr_slot[s*LLR_SLOT_W+:LLR_SLOT_W]),
          .llr_wr_addr(llr_wr_addr[s*COL_ADDR_W+:COL_ADDR_W]),
          .llr_wr_data(llr_wr_data[s*COL_WORD_W+:COL_WORD_W])
      );

      // Stage 1 reads no LLR ring
      if (s == 0) begin : g_first
        wire [NEXT_PORTS*(1+LLR_SLOT_W+COL_ADDR_W)-1:0] unused_prev_rd = {
          prev_rd_en, prev_rd_slot, prev_rd_addr
        };

        assign prev_rd_data = {NEXT_PORTS * COL_WORD_W{1'b0}};
      end else begin : g_later
        assign next_rd_en[(s-1)*NEXT_PORTS+:NEXT_PORTS] = prev_rd_en;
        assign next_rd_slot[(s-1)*NEXT_PORTS*LLR_SLOT_W+:NEXT_PORTS*LLR_SLOT_W] = prev_rd_slot;
        assign next_rd_addr[(s-1)*NEXT_PORTS*COL_ADDR_W+:NEXT_PORTS*COL_ADDR_W] = prev_rd_addr;
        assign prev_rd_data = next_rd_data[(s-1)*NEXT_PORTS*COL_WORD_W+:NEXT_PORTS*COL_WORD_W];
      end
    end

    // LLR rings; the last stage has no next stage, so only the output reads its ring
    for (s = 0; s < STAGES; s = s + 1) begin : g_llr_ring
      if (s < STAGES - 1) begin : g_shared
        wire [LLR_PORTS*COL_WORD_W-1:0] rd_data;

        tsr_det_ring #(
            .SLOTS(`TSR_DET_LLR_SLOTS),
            .SLOT_W(LLR_SLOT_W),
            .DEPTH(`TSR_DET_COL_DEPTH),
            .ADDR_W(COL_ADDR_W),
            .WIDTH(COL_WORD_W),
            .WR_PORTS(1),
            .RD_PORTS(LLR_PORTS)
        ) u_ring (
            .clk(clk),
            .rst_n(rst_n),
            .rd_en({out_rd_en[s], next_rd_en[s*NEXT_PORTS+:NEXT_PORTS]}),
            .rd_slot({
              out_rd_slot[s*LLR_SLOT_W+:LLR_SLOT_W],
              next_rd_slot[s*NEXT_PORTS*LLR_SLOT_W+:NEXT_PORTS*LLR_SLOT_W]
            }),
            .rd_addr({
              out_rd_addr[s*COL_ADDR_W+:COL_ADDR_W],
              next_rd_addr[s*NEXT_PORTS*COL_ADDR_W+:NEXT_PORTS*COL_ADDR_W]
            }),
            .rd_data(rd_data),
            .wr_en(llr_wr_en[s]),
            .wr_slot(llr_wr_slot[s*LLR_SLOT_W+:LLR_SLOT_W]),
            .wr_addr(llr_wr_addr[s*COL_ADDR_W+:COL_ADDR_W]),
            .wr_data(llr_wr_data[s*COL_WORD_W+:COL_WORD_W])
        );

        assign next_rd_data[s*NEXT_PORTS*COL_WORD_W+:NEXT_PORTS*COL_WORD_W] =
            rd_data[0+:NEXT_PORTS*COL_WORD_W];
        assign out_rd_data[s*COL_WORD_W+:COL_WORD_W] = rd_data[NEXT_PORTS*COL_WORD_W+:COL_WORD_W];
      end else begin : g_last
        tsr_det_ring #(
            .SLOTS(`TSR_DET_LLR_SLOTS),
            .SLOT_W(LLR_SLOT_W),
            .DEPTH(`TSR_DET_COL_DEPTH),
            .ADDR_W(COL_ADDR_W),
            .WIDTH(COL_WORD_W),
            .WR_PORTS(1),
            .RD_PORTS(1)
        ) u_ring (
            .clk(clk),
            .rst_n(rst_n),
            .rd_en(out_rd_en[s]),
            .rd_slot(out_rd_slot[s*LLR_SLOT_W+:LLR_SLOT_W]),
            .rd_addr(out_rd_addr[s*COL_ADDR_W+:COL_ADDR_W]),
            .rd_data(out_rd_data[s*COL_WORD_W+:COL_WORD_W]),
            .wr_en(llr_wr_en[s]),
            .wr_slot(llr_wr_slot[s*LLR_SLOT_W+:LLR_SLOT_W]),
            .wr_addr(llr_wr_addr[s*COL_ADDR_W+:COL_ADDR_W]),
            .wr_data(llr_wr_data[s*COL_WORD_W+:COL_WORD_W])
        );

      end
    end
  endgenerate

  tsr_det_output u_output (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_mode(ctx_mode),
      .ready(out_ready),
      .start(out_start),
      .start_ctx(out_start_ctx),
      .start_stripe(out_start_stripe),
      .start_last(out_start_last),
      .start_ring(out_start_ring),
      .start_slot(out_start_slot),
      .rd_done(out_rd_done),
      .llr_rd_en(out_rd_en),
      .llr_rd_slot(out_rd_slot),
      .llr_rd_addr(out_rd_addr),
      .llr_rd_data(out_rd_data),
      .ctx_tag(ctx_tag),
      .ctx_closed(ctx_closed),
      .ctx_len_err(ctx_len_err),
      .status_push(status_push),
      .status_word(status_word),
      .status_full(status_full),
      .page_done(page_done),
      .page_done_ctx(page_done_ctx),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser)
  );

  tsr_det_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .job_data(job_data),
      .page_open(page_open),
      .page_close(page_close),
      .page_len_err(page_len_err),
      .ctx_avail(ctx_avail),
      .ctx_mode(ctx_mode),
      .ctx_tag(ctx_tag),
      .ctx_closed(ctx_closed),
      .ctx_len_err(ctx_len_err),
      .page_done(page_done),
      .page_done_ctx(page_done_ctx),
      .raw_wr_slot(raw_wr_slot),
      .raw_wr_ok(raw_wr_ok),
      .stripe_done(stripe_done),
      .eq_ready(eq_ready),
      .eq_start(eq_start),
      .eq_start_ctx(eq_start_ctx),
      .eq_start_stripe(eq_start_stripe),
      .eq_start_last(eq_start_last),
      .eq_start_raw_slot_up(eq_start_raw_slot_up),
      .eq_start_raw_slot(eq_start_raw_slot),
      .eq_start_raw_slot_down(eq_start_raw_slot_down),
      .eq_start_z_slot(eq_start_z_slot),
      .eq_rd_done(eq_rd_done),
      .eq_wr_done(eq_wr_done),
      .stage_ready(stage_ready),
      .stage_start(stage_start),
      .stage_start_ctx(stage_start_ctx),
      .stage_start_stripe(stage_start_stripe),
      .stage_start_last(stage_start_last),
      .stage_start_z_slot(stage_start_z_slot),
      .stage_start_prev_slot_up(stage_start_prev_slot_up),
      .stage_start_prev_slot(stage_start_prev_slot),
      .stage_start_prev_slot_down(stage_start_prev_slot_down),
      .stage_start_wr_slot(stage_start_wr_slot),
      .stage_rd_done(stage_rd_done),
      .stage_wr_done(stage_wr_done),
      .out_ready(out_ready),
      .out_start(out_start),
      .out_start_ctx(out_start_ctx),
      .out_start_stripe(out_start_stripe),
      .out_start_last(out_start_last),
      .out_start_ring(out_start_ring),
      .out_start_slot(out_start_slot),
      .out_rd_done(out_rd_done)
  );

  wire [`TSR_DET_JOB_CNT_W+`TSR_DET_STAT_LEVEL_W-1:0] unused_counts = {job_count, status_count};

endmodule
