// LLR monitor bound into every detector stage: each ring write against the model's dump
module tb_det_stage_monitor #(
    parameter int STAGE = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        start_ctx,
    input logic [ 7:0] start_stripe,
    input logic        start_last,
    input logic [ 2:0] start_wr_slot,
    input logic        wr_done,
    input logic        llr_wr_en,
    input logic [ 2:0] llr_wr_slot,
    input logic [ 8:0] llr_wr_addr,
    input logic [31:0] llr_wr_data
);
  import tb_pkg::*;
  import tb_det_pkg::*;

  localparam int Rows = 4;

  int unsigned my_phase = 0;
  int unsigned order[$];
  int unsigned next_page = 0;
  int ctx_page[2];
  int ctx_stripe[2];
  int slot_page[8];
  int slot_stripe[8];
  longint pending[$];
  bit written[longint];
  int unsigned columns_written[int];
  int unsigned writes_checked = 0;
  int unsigned mismatches = 0;
  bit loaded = 1'b0;

  initial begin
    tb_det_pkg::stage_monitors++;
    forever begin
      @(tb_det_pkg::finish_event);
      finish();
    end
  end

  function automatic void restart();
    stage_pages(my_phase, STAGE, order);
    next_page  = 0;
    ctx_page   = '{-1, -1};
    ctx_stripe = '{-1, -1};
    foreach (slot_page[i]) slot_page[i] = -1;
    pending.delete();
  endfunction

  function automatic int unsigned stripes_of(int unsigned page);
    return (pages[page].height + Rows - 1) / Rows;
  endfunction

  always @(posedge clk) begin
    if (!loaded || tb_det_pkg::phase != my_phase) begin
      my_phase = tb_det_pkg::phase;
      loaded   = 1'b1;
      restart();
    end
    if (rst_n && start) begin
      // Stripe starts of one context come in order, from stripe 0 of its next page.
      if (start_stripe == 0) begin
        if (next_page >= order.size())
          fail($sformatf("stage %0d started a page past the case's pages", STAGE));
        else begin
          ctx_page[start_ctx] = order[next_page];
          next_page++;
        end
      end else if (ctx_page[start_ctx] < 0 || start_stripe != ctx_stripe[start_ctx] + 1) begin
        fail($sformatf(
             "stage %0d: start of stripe %0d in context %0d after stripe %0d",
             STAGE,
             start_stripe,
             start_ctx,
             ctx_stripe[start_ctx]
             ));
      end
      ctx_stripe[start_ctx] = start_stripe;
      if (ctx_page[start_ctx] >= 0) begin
        if (start_last !== (start_stripe == stripes_of(ctx_page[start_ctx]) - 1))
          fail($sformatf(
               "stage %0d: stripe %0d of page %0d with start_last %b",
               STAGE,
               start_stripe,
               ctx_page[start_ctx],
               start_last
               ));
        slot_page[start_wr_slot]   = ctx_page[start_ctx];
        slot_stripe[start_wr_slot] = start_stripe;
      end
      pending.push_back(ctx_page[start_ctx] < 0 ? -1 : stripe_key(ctx_page[start_ctx], STAGE, start_stripe));
    end

    // wr_done comes in start order and marks the stripe's LLR slot complete.
    if (rst_n && wr_done) begin
      if (pending.size() == 0) fail($sformatf("stage %0d wr_done at cycle %0d with no stripe started", STAGE, tb_pkg::cycle));
      else begin
        if (pending[0] >= 0) llr_complete[pending[0]] = tb_pkg::cycle;
        void'(pending.pop_front());
      end
    end

    if (rst_n && llr_wr_en) check_write();
  end

  task automatic check_write();
    int page;
    int stripe;
    int row;
    longint key;
    byte seen;
    byte wanted;

    page   = slot_page[llr_wr_slot];
    stripe = slot_stripe[llr_wr_slot];
    if (page < 0) begin
      fail($sformatf("stage %0d wrote LLR slot %0d, which no start gave it", STAGE, llr_wr_slot));
      return;
    end
    if (llr_wr_addr >= pages[page].width) begin
      fail($sformatf(
           "stage %0d wrote column %0d of page %0d, W = %0d",
           STAGE,
           llr_wr_addr,
           page,
           pages[page].width
           ));
      return;
    end
    key = (longint'(page) * 256 + stripe) * 512 + llr_wr_addr;
    if (written.exists(key))
      fail($sformatf(
           "stage %0d wrote column %0d of stripe %0d of page %0d twice",
           STAGE,
           llr_wr_addr,
           stripe,
           page
           ));
    written[key] = 1'b1;
    if (!columns_written.exists(page)) columns_written[page] = 0;
    columns_written[page]++;
    for (int i = 0; i < Rows; i++) begin
      row = stripe * Rows + i;
      if (row >= pages[page].height) continue;
      seen   = llr_wr_data[8*i+:8];
      wanted = expected_llr(page, STAGE, row, llr_wr_addr);
      if (seen !== wanted) begin
        mismatches++;
        fail($sformatf(
             "stage %0d LLR of page %0d cell (%0d, %0d): seen %0d, expected %0d",
             STAGE,
             page,
             row,
             llr_wr_addr,
             seen,
             wanted
             ));
      end
    end
    writes_checked++;
    tb_det_pkg::llr_writes_checked++;
  endtask

  // Every finished page of the last phase passed this stage exactly once, column by column.
  function automatic void finish();
    int unsigned wanted;
    foreach (order[i]) begin
      if (!page_finished.exists(order[i])) continue;
      wanted = stripes_of(order[i]) * pages[order[i]].width;
      if (!columns_written.exists(order[i]) || columns_written[order[i]] != wanted)
        fail($sformatf(
             "stage %0d wrote %0d stripe columns of page %0d, expected %0d",
             STAGE,
             columns_written.exists(
                 order[i]
             ) ? columns_written[order[i]] : 0,
             order[i],
             wanted
             ));
    end
  endfunction

endmodule

bind tsr_det_stage tb_det_stage_monitor #(
    .STAGE(STAGE)
) u_tb_llr_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .start_ctx(start_ctx),
    .start_stripe(start_stripe),
    .start_last(start_last),
    .start_wr_slot(start_wr_slot),
    .wr_done(wr_done),
    .llr_wr_en(llr_wr_en),
    .llr_wr_slot(llr_wr_slot),
    .llr_wr_addr(llr_wr_addr),
    .llr_wr_data(llr_wr_data)
);
