`include "tsr_det_defs.vh"

// Checkers of the sequencer: handshakes, contexts, page order, slot ownership and tags
module tsr_det_seq_sva (
    input clk,
    input rst_n,

    input page_open,
    input page_close,
    input page_done,
    input page_done_ctx,
    input ctx_avail,
    input [`TSR_DET_CTXS-1:0] busy,
    input alloc_ctx,
    input [`TSR_DET_CTXS-1:0] closed,
    input input_open,
    input [`TSR_DET_CTXS*`TSR_DET_MODE_BITS-1:0] ctx_mode,
    input stripe_done,
    input raw_wr_ok,
    input fill_ctx,
    input [`TSR_DET_STRIPE_W-1:0] fill_stripe,

    input eq_ready,
    input eq_start,
    input eq_start_ctx,
    input [`TSR_DET_STRIPE_W-1:0] eq_start_stripe,
    input eq_start_last,
    input [1:0] eq_start_raw_slot_up,
    input [1:0] eq_start_raw_slot,
    input [1:0] eq_start_raw_slot_down,
    input [`TSR_DET_Z_SLOT_W-1:0] eq_start_z_slot,
    input eq_rd_done,
    input eq_wr_done,

    input [`TSR_DET_STAGES-1:0] stage_ready,
    input [`TSR_DET_STAGES-1:0] stage_start,
    input [`TSR_DET_STAGES-1:0] stage_start_ctx,
    input [`TSR_DET_STAGES*`TSR_DET_STRIPE_W-1:0] stage_start_stripe,
    input [`TSR_DET_STAGES-1:0] stage_start_last,
    input [`TSR_DET_STAGES*`TSR_DET_Z_SLOT_W-1:0] stage_start_z_slot,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot_up,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot_down,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_wr_slot,
    input [`TSR_DET_STAGES-1:0] stage_rd_done,
    input [`TSR_DET_STAGES-1:0] stage_wr_done,

    input out_ready,
    input out_start,
    input out_start_ctx,
    input [`TSR_DET_STRIPE_W-1:0] out_start_stripe,
    input out_start_last,
    input [`TSR_DET_S_W-1:0] out_start_ring,
    input [`TSR_DET_LLR_SLOT_W-1:0] out_start_slot,
    input out_rd_done,

    input [`TSR_DET_RAW_SLOTS*2-1:0] raw_state,
    input [`TSR_DET_RAW_SLOTS*2-1:0] raw_state_next,
    input [`TSR_DET_RAW_SLOTS-1:0] raw_ctx,
    input [`TSR_DET_RAW_SLOTS*`TSR_DET_STRIPE_W-1:0] raw_stripe,
    input [`TSR_DET_Z_SLOTS*2-1:0] z_state,
    input [`TSR_DET_Z_SLOTS*2-1:0] z_state_next,
    input [`TSR_DET_Z_SLOTS-1:0] z_ctx,
    input [`TSR_DET_Z_SLOTS*`TSR_DET_STRIPE_W-1:0] z_stripe,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOTS*2-1:0] llr_state,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOTS*2-1:0] llr_state_next,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOTS-1:0] llr_ctx,
    input [`TSR_DET_STAGES*`TSR_DET_LLR_SLOTS*`TSR_DET_STRIPE_W-1:0] llr_stripe
);

  localparam MB = `TSR_DET_MODE_BITS;
  localparam SW = `TSR_DET_STRIPE_W;
  localparam LS = `TSR_DET_LLR_SLOTS;
  localparam LW = `TSR_DET_LLR_SLOT_W;
  localparam ZW = `TSR_DET_Z_SLOT_W;
  localparam [1:0] FREE = 2'd0;
  localparam [1:0] WRITING = 2'd1;
  localparam [1:0] COMPLETE = 2'd2;
  localparam QUEUE_DEPTH = 4;

  // Units: 0 equalizer, 1 to 3 stages, 4 output
  wire [4:0] start = {out_start, stage_start, eq_start};
  wire [4:0] ready = {out_ready, stage_ready, eq_ready};
  wire [4:0] rd_done = {out_rd_done, stage_rd_done, eq_rd_done};
  wire [4:0] wr_done = {1'b0, stage_wr_done, eq_wr_done};
  wire [4:0] start_ctx = {out_start_ctx, stage_start_ctx, eq_start_ctx};

  function automatic int stages_of(input logic c);
    return ctx_mode[c*MB+`TSR_DET_MODE_S_LSB+:2];
  endfunction

  function automatic int stripes_of(input logic c);
    return (ctx_mode[c*MB+`TSR_DET_MODE_H_LSB+:11] + 3) / 4;
  endfunction

  // Stripes started and not yet done, per unit
  int rd_open[5];
  int wr_open[5];

  // Starts of every unit for each context's page
  int starts [5] [2];

  // Reader holds on every slot: rings 0 raw, 1 z, 2 to 4 LLR rings 1 to 3
  typedef struct {
    int ring[5];
    int slot[5];
    int n;
  } hold_t;
  hold_t hold_q[5][$];
  int holds[5][8];
  int releases[5][8];

  // Reads a slot's stripe still has to serve, set when the stripe is written
  int remaining[5][8];

  logic oldest_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int u = 0; u < 5; u++) begin
        rd_open[u]   <= 0;
        wr_open[u]   <= 0;
        starts[u][0] <= 0;
        starts[u][1] <= 0;
        hold_q[u].delete();
      end
      for (int r = 0; r < 5; r++) begin
        for (int s = 0; s < 8; s++) begin
          holds[r][s] <= 0;
          remaining[r][s] <= 0;
        end
      end
      oldest_ctx <= 1'b0;
    end else begin
      for (int u = 0; u < 5; u++) begin
        rd_open[u] <= rd_open[u] + start[u] - rd_done[u];
        wr_open[u] <= wr_open[u] + (start[u] && u < 4) - wr_done[u];
        if (start[u]) begin
          starts[u][start_ctx[u]] <= starts[u][start_ctx[u]] + 1;
        end
      end
      if (page_open) begin
        for (int u = 0; u < 5; u++) begin
          starts[u][alloc_ctx] <= 0;
        end
      end
      if (page_done) begin
        oldest_ctx <= !oldest_ctx;
      end

      // Holds taken at a start and given back at the matching rd_done
      for (int u = 0; u < 5; u++) begin
        if (rd_done[u] && hold_q[u].size() > 0) begin
          void'(hold_q[u].pop_front());
        end
      end
      if (eq_start) hold_q[0].push_back(eq_holds());
      for (int j = 0; j < 3; j++) begin
        if (stage_start[j]) hold_q[j+1].push_back(stage_holds(j));
      end
      if (out_start) hold_q[4].push_back(out_holds());
      for (int r = 0; r < 5; r++) begin
        for (int s = 0; s < 8; s++) begin
          holds[r][s] <= holds[r][s] + taken(r, s) - releases[r][s];
          remaining[r][s] <= remaining[r][s] - releases[r][s];
        end
      end
      for (int s = 0; s < 4; s++) begin
        if (stripe_done && raw_state[s*2+:2] == WRITING) begin
          remaining[0][s] <= neighbours(fill_ctx, fill_stripe);
        end
      end
      if (eq_start) begin
        remaining[1][eq_start_z_slot] <= stages_of(eq_start_ctx);
      end
      for (int j = 0; j < 3; j++) begin
        if (stage_start[j]) begin
          remaining[j+2][stage_start_wr_slot[j*LW+:LW]] <= stages_of(stage_start_ctx[j]) > j + 1 ?
              neighbours(stage_start_ctx[j], stage_start_stripe[j*SW+:SW]) : 1;
        end
      end
    end
  end

  // Stripes k - 1, k and k + 1 of the page each read stripe k
  function automatic int neighbours(input logic c, input int k);
    return (k > 0) + 1 + (k < stripes_of(c) - 1);
  endfunction

  function automatic hold_t eq_holds();
    hold_t h;
    h.n = 0;
    h.ring[h.n] = 0;
    h.slot[h.n++] = eq_start_raw_slot;
    if (eq_start_stripe != 0) begin
      h.ring[h.n]   = 0;
      h.slot[h.n++] = eq_start_raw_slot_up;
    end
    if (!eq_start_last) begin
      h.ring[h.n]   = 0;
      h.slot[h.n++] = eq_start_raw_slot_down;
    end
    return h;
  endfunction

  function automatic hold_t stage_holds(input int j);
    hold_t h;
    h.n = 0;
    h.ring[h.n] = 1;
    h.slot[h.n++] = stage_start_z_slot[j*ZW+:ZW];
    if (j > 0) begin
      h.ring[h.n]   = j + 1;
      h.slot[h.n++] = stage_start_prev_slot[j*LW+:LW];
      if (stage_start_stripe[j*SW+:SW] != 0) begin
        h.ring[h.n]   = j + 1;
        h.slot[h.n++] = stage_start_prev_slot_up[j*LW+:LW];
      end
      if (!stage_start_last[j]) begin
        h.ring[h.n]   = j + 1;
        h.slot[h.n++] = stage_start_prev_slot_down[j*LW+:LW];
      end
    end
    return h;
  endfunction

  function automatic hold_t out_holds();
    hold_t h;
    h.n = 1;
    h.ring[0] = out_start_ring + 1;
    h.slot[0] = out_start_slot;
    return h;
  endfunction

  function automatic int taken(input int r, input int s);
    hold_t h;
    int n = 0;
    if (eq_start) begin
      h = eq_holds();
      for (int i = 0; i < h.n; i++) n += (h.ring[i] == r && h.slot[i] == s);
    end
    for (int j = 0; j < 3; j++) begin
      if (stage_start[j]) begin
        h = stage_holds(j);
        for (int i = 0; i < h.n; i++) n += (h.ring[i] == r && h.slot[i] == s);
      end
    end
    if (out_start) begin
      h = out_holds();
      n += (h.ring[0] == r && h.slot[0] == s);
    end
    return n;
  endfunction

  // Holds given back in this cycle
  always_comb begin
    for (int r = 0; r < 5; r++) begin
      for (int s = 0; s < 8; s++) begin
        releases[r][s] = 0;
      end
    end
    for (int u = 0; u < 5; u++) begin
      if (rd_done[u] && hold_q[u].size() > 0) begin
        for (int i = 0; i < hold_q[u][0].n; i++) begin
          releases[hold_q[u][0].ring[i]][hold_q[u][0].slot[i]]++;
        end
      end
    end
  end

  // A slot is freed only once no reader holds it and every reader of its stripe has read it
  logic freed_while_held;
  logic freed_early;

  always_comb begin
    freed_early = 1'b0;
    for (int s = 0; s < 4; s++) begin
      if (raw_state[s*2+:2] == COMPLETE && raw_state_next[s*2+:2] == FREE &&
          remaining[0][s] != releases[0][s]) begin
        freed_early = 1'b1;
      end
    end
    for (int s = 0; s < 8; s++) begin
      if (z_state[s*2+:2] != FREE && z_state_next[s*2+:2] == FREE &&
          remaining[1][s] != releases[1][s]) begin
        freed_early = 1'b1;
      end
    end
    for (int j = 0; j < 3; j++) begin
      for (int s = 0; s < LS; s++) begin
        if (llr_state[(j*LS+s)*2+:2] != FREE && llr_state_next[(j*LS+s)*2+:2] == FREE &&
            remaining[j+2][s] != releases[j+2][s]) begin
          freed_early = 1'b1;
        end
      end
    end
  end

  a_freed_early :
  assert property (@(posedge clk) disable iff (!rst_n) !freed_early)
  else $error("a ring slot was released before every reader of its stripe had read it");

  always_comb begin
    freed_while_held = 1'b0;
    for (int s = 0; s < 4; s++) begin
      if (raw_state[s*2+:2] == COMPLETE && raw_state_next[s*2+:2] == FREE &&
          holds[0][s] != releases[0][s]) begin
        freed_while_held = 1'b1;
      end
    end
    for (int s = 0; s < 8; s++) begin
      if (z_state[s*2+:2] != FREE && z_state_next[s*2+:2] == FREE &&
          holds[1][s] != releases[1][s]) begin
        freed_while_held = 1'b1;
      end
    end
    for (int j = 0; j < 3; j++) begin
      for (int s = 0; s < LS; s++) begin
        if (llr_state[(j*LS+s)*2+:2] != FREE && llr_state_next[(j*LS+s)*2+:2] == FREE &&
            holds[j+2][s] != releases[j+2][s]) begin
          freed_while_held = 1'b1;
        end
      end
    end
  end

  a_freed_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) !freed_while_held)
  else $error("a ring slot was released while a reader still holds it");

  // Handshakes
  generate
    for (genvar u = 0; u < 5; u++) begin : g_unit
      a_start_ready :
      assert property (@(posedge clk) disable iff (!rst_n) start[u] |-> ready[u])
      else $error("unit %0d started while not ready", u);

      a_queue_room :
      assert property (@(posedge clk) disable iff (!rst_n) start[u] |-> rd_open[u] < QUEUE_DEPTH)
      else $error("unit %0d started with its queue full", u);

      a_rd_done_open :
      assert property (@(posedge clk) disable iff (!rst_n) rd_done[u] |-> rd_open[u] + start[u] > 0)
      else $error("unit %0d rd_done with no stripe open", u);

      a_wr_done_open :
      assert property (@(posedge clk) disable iff (!rst_n) wr_done[u] |-> wr_open[u] + start[u] > 0)
      else $error("unit %0d wr_done with no stripe open", u);

      // A stripe's last write never comes before its last read
      a_wr_after_rd :
      assert property (@(posedge clk) disable iff (!rst_n) u == 4 || wr_open[u] >= rd_open[u])
      else $error("unit %0d wr_done ahead of its rd_done", u);
    end
  endgenerate

  // Contexts and page order
  a_open_avail :
  assert property (@(posedge clk) disable iff (!rst_n) page_open |-> ctx_avail)
  else $error("page opened without a free context");

  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) page_close |-> input_open || page_open)
  else $error("page closed with no page open at the input");

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_done |-> page_done_ctx == oldest_ctx && busy[page_done_ctx] && closed[page_done_ctx])
  else $error("page done out of order, for a free context or before its close");

  // Every stripe passes every stage of its page once, and no stage past S
  function automatic logic counts_ok(input logic c);
    int want;
    counts_ok = 1'b1;
    for (int u = 0; u < 5; u++) begin
      want = (u == 0 || u == 4 || stages_of(c) >= u) ? stripes_of(c) : 0;
      if (starts[u][c] != want) counts_ok = 1'b0;
    end
  endfunction

  a_stripes_once :
  assert property (@(posedge clk) disable iff (!rst_n) page_done |-> counts_ok(page_done_ctx))
  else $error("a page left without each stripe passing each of its stages exactly once");

  generate
    for (genvar j = 0; j < 3; j++) begin : g_stage
      a_stage_in_page :
      assert property (@(posedge clk) disable iff (!rst_n) stage_start[j] |-> stages_of(
          stage_start_ctx[j]
      ) > j)
      else $error("stage %0d started on a page that ends before it", j + 1);

      a_stage_slot_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          stage_start[j] |-> llr_state[(j*LS+stage_start_wr_slot[j*LW+:LW])*2+:2] == FREE)
      else $error("stage %0d given a slot that is not free", j + 1);

      a_stage_z_tag :
      assert property (@(posedge clk) disable iff (!rst_n)
          stage_start[j] |-> z_state[stage_start_z_slot[j*ZW+:ZW]*2+:2] == COMPLETE &&
          z_ctx[stage_start_z_slot[j*ZW+:ZW]] == stage_start_ctx[j] &&
          z_stripe[stage_start_z_slot[j*ZW+:ZW]*SW+:SW] == stage_start_stripe[j*SW+:SW])
      else $error("stage %0d started on a z slot that does not hold its stripe", j + 1);

      if (j > 0) begin : g_prev
        wire [LW-1:0] up = stage_start_prev_slot_up[j*LW+:LW];
        wire [LW-1:0] mid = stage_start_prev_slot[j*LW+:LW];
        wire [LW-1:0] down = stage_start_prev_slot_down[j*LW+:LW];
        wire [SW-1:0] k = stage_start_stripe[j*SW+:SW];
        wire c = stage_start_ctx[j];

        a_prev_tags :
        assert property (@(posedge clk) disable iff (!rst_n)
            stage_start[j] |->
            llr_state[((j-1)*LS+mid)*2+:2] == COMPLETE && llr_ctx[(j-1)*LS+mid] == c &&
            llr_stripe[((j-1)*LS+mid)*SW+:SW] == k &&
            (k == 0 || (llr_state[((j-1)*LS+up)*2+:2] == COMPLETE &&
                        llr_ctx[(j-1)*LS+up] == c && llr_stripe[((j-1)*LS+up)*SW+:SW] == k - 1)) &&
            (stage_start_last[j] ||
             (llr_state[((j-1)*LS+down)*2+:2] == COMPLETE && llr_ctx[(j-1)*LS+down] == c &&
              llr_stripe[((j-1)*LS+down)*SW+:SW] == k + 1)))
        else $error("stage %0d started before the previous stage's stripes were complete", j + 1);
      end
    end
  endgenerate

  a_eq_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_start |-> z_state[eq_start_z_slot*2+:2] == FREE)
  else $error("equalizer given a z slot that is not free");

  a_eq_raw_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_start |->
      raw_state[eq_start_raw_slot*2+:2] == COMPLETE && raw_ctx[eq_start_raw_slot] == eq_start_ctx &&
      raw_stripe[eq_start_raw_slot*SW+:SW] == eq_start_stripe &&
      (eq_start_stripe == 0 || (raw_state[eq_start_raw_slot_up*2+:2] == COMPLETE &&
          raw_ctx[eq_start_raw_slot_up] == eq_start_ctx &&
          raw_stripe[eq_start_raw_slot_up*SW+:SW] == eq_start_stripe - 1)) &&
      (eq_start_last || (raw_state[eq_start_raw_slot_down*2+:2] == COMPLETE &&
          raw_ctx[eq_start_raw_slot_down] == eq_start_ctx &&
          raw_stripe[eq_start_raw_slot_down*SW+:SW] == eq_start_stripe + 1)))
  else $error("equalizer started before its raw slots were complete");

  a_out_tag :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> out_start_ring == stages_of(
      out_start_ctx
  ) && llr_state[((out_start_ring-1)*LS+out_start_slot)*2+:2] == COMPLETE &&
      llr_ctx[(out_start_ring-1)*LS+out_start_slot] == out_start_ctx &&
      llr_stripe[((out_start_ring-1)*LS+out_start_slot)*SW+:SW] == out_start_stripe)
  else $error("output started on a slot that does not hold its stripe");

  a_out_head :
  assert property (@(posedge clk) disable iff (!rst_n) out_start |-> out_start_ctx == oldest_ctx ||
      starts[4][oldest_ctx] == stripes_of(
      oldest_ctx
  ))
  else $error("output started on a page behind one not fully started");

  a_fill_free :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_done |-> raw_wr_ok)
  else $error("raw stripe completed in a slot not reserved for the input");

endmodule

bind tsr_det_seq tsr_det_seq_sva u_seq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .page_open(page_open),
    .page_close(page_close),
    .page_done(page_done),
    .page_done_ctx(page_done_ctx),
    .ctx_avail(ctx_avail),
    .busy(busy_reg),
    .alloc_ctx(alloc_ctx_reg),
    .closed(closed_reg),
    .input_open(input_open_reg),
    .ctx_mode(ctx_mode),
    .stripe_done(stripe_done),
    .raw_wr_ok(raw_wr_ok),
    .fill_ctx(fill_ctx_reg),
    .fill_stripe(fill_stripe_reg),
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
    .out_rd_done(out_rd_done),
    .raw_state(raw_state_reg),
    .raw_state_next(raw_state_next),
    .raw_ctx(raw_ctx_reg),
    .raw_stripe(raw_stripe_reg),
    .z_state(z_state_reg),
    .z_state_next(z_state_next),
    .z_ctx(z_ctx_reg),
    .z_stripe(z_stripe_reg),
    .llr_state(llr_state_reg),
    .llr_state_next(llr_state_next),
    .llr_ctx(llr_ctx_reg),
    .llr_stripe(llr_stripe_reg)
);
