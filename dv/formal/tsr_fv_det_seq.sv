// Formal harness of the detector's sequencer: ring ownership and bank freedom of one watched slot
`include "tsr_det_defs.vh"

// The units around the sequencer are abstract: each takes starts when it likes, reports
// rd_done and wr_done in start order and reads only the stripe at the head of its read order.
// We watch one slot of one ring (RING 0 raw, 1 z, 2 to 4 the LLR rings of stages 1 to 3), keep
// the stripe its writer put there and count the reads of that stripe. Because the slot is a
// free constant, every slot of the ring is covered.
module tsr_fv_det_seq #(
    parameter RING  = 0,
    parameter H_MAX = 32
) (
    input clk,
    input [2:0] watch_in,

    input page_open,
    input [`TSR_DET_H_W-1:0] job_h,
    input [`TSR_DET_S_W-1:0] job_s,
    input page_close,
    input page_len_err,
    input page_done,
    input stripe_done,

    input eq_ready,
    input eq_rd_done,
    input eq_wr_done,
    input [`TSR_DET_STAGES-1:0] stage_ready,
    input [`TSR_DET_STAGES-1:0] stage_rd_done,
    input [`TSR_DET_STAGES-1:0] stage_wr_done,
    input out_ready,
    input out_rd_done
);

  localparam SW = `TSR_DET_STRIPE_W;
  localparam ZW = `TSR_DET_Z_SLOT_W;
  localparam LW = `TSR_DET_LLR_SLOT_W;
  localparam STAGES = `TSR_DET_STAGES;
  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam SLOTS = RING == 0 ? `TSR_DET_RAW_SLOTS : RING == 1 ? `TSR_DET_Z_SLOTS :
      `TSR_DET_LLR_SLOTS;

  // Stage whose ring is watched (1 to 3), 0 for the raw and z rings
  localparam LLR_STAGE = RING >= 2 ? RING - 1 : 0;
  localparam WRITER = LLR_STAGE > 0 ? LLR_STAGE - 1 : 0;
  localparam NEXT = LLR_STAGE < STAGES ? LLR_STAGE : 0;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  reg [2:0] watch_reg;
  always @(posedge clk) begin
    if (!rst_n) watch_reg <= watch_in;
  end

  // Sequencer

  wire [`TSR_DET_JOB_BITS-1:0] job_data = {
    {(`TSR_DET_JOB_BITS - `TSR_DET_MODE_S_LSB - `TSR_DET_S_W) {1'b0}},
    job_s,
    job_h,
    {`TSR_DET_MODE_H_LSB{1'b0}}
  };

  reg oldest_reg;

  wire ctx_avail;
  wire [`TSR_DET_CTXS*MODE_BITS-1:0] ctx_mode;
  wire [`TSR_DET_CTXS*`TSR_DET_TAG_W-1:0] ctx_tag;
  wire [`TSR_DET_CTXS-1:0] ctx_closed;
  wire [`TSR_DET_CTXS-1:0] ctx_len_err;
  wire [1:0] raw_wr_slot;
  wire raw_wr_ok;
  wire eq_start;
  wire eq_start_ctx;
  wire [SW-1:0] eq_start_stripe;
  wire eq_start_last;
  wire [1:0] eq_start_raw_slot_up;
  wire [1:0] eq_start_raw_slot;
  wire [1:0] eq_start_raw_slot_down;
  wire [ZW-1:0] eq_start_z_slot;
  wire [STAGES-1:0] stage_start;
  wire [STAGES-1:0] stage_start_ctx;
  wire [STAGES*SW-1:0] stage_start_stripe;
  wire [STAGES-1:0] stage_start_last;
  wire [STAGES*ZW-1:0] stage_start_z_slot;
  wire [STAGES*LW-1:0] stage_start_prev_slot_up;
  wire [STAGES*LW-1:0] stage_start_prev_slot;
  wire [STAGES*LW-1:0] stage_start_prev_slot_down;
  wire [STAGES*LW-1:0] stage_start_wr_slot;
  wire out_start;
  wire out_start_ctx;
  wire [SW-1:0] out_start_stripe;
  wire out_start_last;
  wire [`TSR_DET_S_W-1:0] out_start_ring;
  wire [LW-1:0] out_start_slot;

  tsr_det_seq dut (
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
      .page_done_ctx(oldest_reg),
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

  // Pages as the input and the output see them

  reg alloc_reg;
  reg [1:0] busy_reg;
  reg [1:0] filled_reg;
  reg [1:0] sent_reg;
  reg [SW-1:0] last_reg[0:1];
  reg [`TSR_DET_S_W-1:0] stages_reg[0:1];
  reg input_open_reg;
  reg fill_ctx_reg;
  reg [SW-1:0] fill_stripe_reg;
  reg hold_reg;
  reg [1:0] hold_slot_reg;

  wire [`TSR_DET_H_W-1:0] job_h_minus_one = job_h - 1'b1;
  wire take = rst_n && !hold_reg && raw_wr_ok;
  wire fill_last = fill_stripe_reg == last_reg[fill_ctx_reg];

  // Units: 0 equalizer, 1 to 3 stages, 4 output
  wire [5*3-1:0] rd_count;
  wire [5*3-1:0] wr_count;
  wire [4:0] unit_head_ctx;
  wire [4:0] unit_head_last;
  wire [4:0] start = {out_start, stage_start, eq_start};
  wire [4:0] rd_done = {out_rd_done, stage_rd_done, eq_rd_done};
  wire [4:0] wr_done = {1'b0, stage_wr_done, eq_wr_done};
  wire [4:0] start_ctx = {out_start_ctx, stage_start_ctx, eq_start_ctx};
  wire [5*SW-1:0] start_stripe = {out_start_stripe, stage_start_stripe, eq_start_stripe};
  wire [4:0] start_last;
  wire [4:0] start_first;
  wire [5*SW-1:0] start_up;
  wire [5*SW-1:0] start_down;

  genvar u;
  generate
    for (u = 0; u < 5; u = u + 1) begin : g_start
      wire [SW-1:0] k = start_stripe[u*SW+:SW];
      assign start_last[u] = k == last_reg[start_ctx[u]];
      assign start_first[u] = k == {SW{1'b0}};
      assign start_up[u*SW+:SW] = k - 1'b1;
      assign start_down[u*SW+:SW] = k + 1'b1;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_reg <= 1'b0;
      oldest_reg <= 1'b0;
      busy_reg <= 2'b00;
      filled_reg <= 2'b00;
      sent_reg <= 2'b00;
      input_open_reg <= 1'b0;
      fill_ctx_reg <= 1'b0;
      fill_stripe_reg <= {SW{1'b0}};
      hold_reg <= 1'b0;
      hold_slot_reg <= 2'd0;
    end else begin
      if (page_open) begin
        alloc_reg <= !alloc_reg;
        busy_reg[alloc_reg] <= 1'b1;
        filled_reg[alloc_reg] <= 1'b0;
        sent_reg[alloc_reg] <= 1'b0;
        last_reg[alloc_reg] <= job_h_minus_one[SW+1:2];
        stages_reg[alloc_reg] <= job_s;
      end
      if (page_done) begin
        busy_reg[oldest_reg] <= 1'b0;
        oldest_reg <= !oldest_reg;
      end
      input_open_reg <= page_open ? !(page_close && !input_open_reg) :
          (page_close ? 1'b0 : input_open_reg);

      // The input takes the offered slot while it holds none and keeps it until stripe_done
      if (take) begin
        hold_reg <= 1'b1;
        hold_slot_reg <= raw_wr_slot;
      end else if (stripe_done) begin
        hold_reg <= 1'b0;
      end
      if (stripe_done) begin
        if (fill_last) begin
          filled_reg[fill_ctx_reg] <= 1'b1;
          fill_ctx_reg <= !fill_ctx_reg;
          fill_stripe_reg <= {SW{1'b0}};
        end else begin
          fill_stripe_reg <= fill_stripe_reg + 1'b1;
        end
      end

      // A page is sent once the output has read its last stripe
      if (out_rd_done && unit_head_last[4]) begin
        sent_reg[unit_head_ctx[4]] <= 1'b1;
      end
    end
  end

  // Unit contracts

  always @(*) begin
    if (rst_n) begin
      assume (!page_open || (!busy_reg[alloc_reg] && job_h >= `TSR_DET_H_MIN &&
          job_h <= H_MAX && job_s >= 2'd1));
      assume (!page_close || input_open_reg || page_open);
      assume (!stripe_done || (hold_reg && busy_reg[fill_ctx_reg] && !filled_reg[fill_ctx_reg]));
      assume (!page_done || (busy_reg[oldest_reg] && sent_reg[oldest_reg] &&
          ctx_closed[oldest_reg]));
    end
  end

  generate
    for (u = 0; u < 5; u = u + 1) begin : g_contract
      wire [2:0] reads = rd_count[u*3+:3];
      wire [2:0] writes = wr_count[u*3+:3];
      always @(*) begin
        if (rst_n) begin
          assume (!rd_done[u] || reads != 3'd0);
          assume (!wr_done[u] || writes > reads - {2'd0, rd_done[u]});
        end
      end
    end
  endgenerate

  // Watched slot: its readers and writer

  wire [2:0] x = watch_reg;

  // Ports of each start that name the watched slot, and the stripe each of them wants
  reg [5*2-1:0] start_holds;
  reg [4:0] start_writes;
  reg [4:0] bad_tag;

  reg content_valid_reg;
  reg content_complete_reg;
  reg content_ctx_reg;
  reg [SW-1:0] content_stripe_reg;
  reg [2:0] reads_reg;
  reg pending_ctx_reg;
  reg [SW-1:0] pending_stripe_reg;

  reg [2:0] expected_reads_reg;

  // One port of a start: names the watched slot, and whether the slot holds its stripe
  function port_hit;
    input used;
    input [2:0] slot;
    begin
      port_hit = used && slot == x;
    end
  endfunction

  function port_bad;
    input hit;
    input ctx;
    input [SW-1:0] stripe;
    begin
      port_bad = hit && !(content_complete_reg && content_ctx_reg == ctx &&
          content_stripe_reg == stripe);
    end
  endfunction

  reg [2:0] hit;

  always @(*) begin
    start_holds = {5 * 2{1'b0}};
    start_writes = 5'd0;
    bad_tag = 5'd0;
    hit = 3'd0;
    if (RING == 0) begin
      hit[0] = port_hit(eq_start && !start_first[0], {1'b0, eq_start_raw_slot_up});
      hit[1] = port_hit(eq_start, {1'b0, eq_start_raw_slot});
      hit[2] = port_hit(eq_start && !start_last[0], {1'b0, eq_start_raw_slot_down});
      start_holds[0+:2] = {1'b0, hit[0]} + {1'b0, hit[1]} + {1'b0, hit[2]};
      bad_tag[0] = port_bad(hit[0], eq_start_ctx, start_up[0+:SW]) ||
          port_bad(hit[1], eq_start_ctx, start_stripe[0+:SW]) ||
          port_bad(hit[2], eq_start_ctx, start_down[0+:SW]);
    end else if (RING == 1) begin
      start_writes[0] = eq_start && eq_start_z_slot == x;
      for (integer j = 1; j <= STAGES; j = j + 1) begin
        hit[0] = port_hit(stage_start[j-1], stage_start_z_slot[(j-1)*ZW+:ZW]);
        start_holds[j*2+:2] = {1'b0, hit[0]};
        bad_tag[j] = port_bad(hit[0], stage_start_ctx[j-1], start_stripe[j*SW+:SW]);
      end
    end else begin
      start_writes[LLR_STAGE] = stage_start[WRITER] && stage_start_wr_slot[WRITER*LW+:LW] == x;
      if (LLR_STAGE < STAGES) begin
        hit[0] = port_hit(stage_start[NEXT] && !start_first[NEXT+1],
                          stage_start_prev_slot_up[NEXT*LW+:LW]);
        hit[1] = port_hit(stage_start[NEXT], stage_start_prev_slot[NEXT*LW+:LW]);
        hit[2] = port_hit(stage_start[NEXT] && !start_last[NEXT+1],
                          stage_start_prev_slot_down[NEXT*LW+:LW]);
        start_holds[(NEXT+1)*2+:2] = {1'b0, hit[0]} + {1'b0, hit[1]} + {1'b0, hit[2]};
        bad_tag[NEXT+1] = port_bad(hit[0], stage_start_ctx[NEXT], start_up[(NEXT+1)*SW+:SW]) ||
            port_bad(hit[1], stage_start_ctx[NEXT], start_stripe[(NEXT+1)*SW+:SW]) ||
            port_bad(hit[2], stage_start_ctx[NEXT], start_down[(NEXT+1)*SW+:SW]);
      end
      start_holds[4*2+:2] = {1'b0, out_start && out_start_ring == LLR_STAGE && out_start_slot == x};
      bad_tag[4] = port_bad(start_holds[4*2], out_start_ctx, start_stripe[4*SW+:SW]);
    end
  end

  wire [4:0] unit_held;
  wire [4:0] unit_writing;
  wire [4:0] unit_write_head;
  wire [4:0] unit_write_done;
  wire [5*2-1:0] unit_head_holds;

  generate
    for (u = 0; u < 5; u = u + 1) begin : g_unit
      tsr_fv_det_unit unit (
          .clk(clk),
          .rst_n(rst_n),
          .start(start[u]),
          .rd_done(rd_done[u]),
          .wr_done(wr_done[u]),
          .start_holds(start_holds[u*2+:2]),
          .start_writes(start_writes[u]),
          .start_ctx(start_ctx[u]),
          .start_last(start_last[u]),
          .rd_count(rd_count[u*3+:3]),
          .wr_count(wr_count[u*3+:3]),
          .head_holds(unit_head_holds[u*2+:2]),
          .held(unit_held[u]),
          .writing(unit_writing[u]),
          .write_head(unit_write_head[u]),
          .write_done(unit_write_done[u]),
          .head_ctx(unit_head_ctx[u]),
          .head_last(unit_head_last[u])
      );
    end
  endgenerate

  // The writer of the watched slot: the input takes it, a unit is started on it
  wire write_begin = RING == 0 ? take && {1'b0, raw_wr_slot} == x : start_writes != 5'd0;
  wire write_end = RING == 0 ? stripe_done && {1'b0, hold_slot_reg} == x : unit_write_done != 5'd0;
  wire write_busy = RING == 0 ? hold_reg && {1'b0, hold_slot_reg} == x : unit_writing != 5'd0;
  wire write_active = RING == 0 ? write_busy : unit_write_head != 5'd0;
  wire begin_ctx = RING == 0 ? fill_ctx_reg : RING == 1 ? eq_start_ctx : stage_start_ctx[WRITER];
  wire [SW-1:0] begin_stripe = RING == 0 ? fill_stripe_reg :
      start_stripe[(RING == 1 ? 0 : LLR_STAGE)*SW+:SW];

  // Reads a stripe gets: its neighbours in the raw ring and in a ring a later stage reads, the
  // page's stages in the z ring, and the output alone in the ring of the page's last stage
  wire end_ctx = RING == 0 ? fill_ctx_reg : pending_ctx_reg;
  wire [SW-1:0] end_stripe = RING == 0 ? fill_stripe_reg : pending_stripe_reg;
  wire [1:0] end_stages = stages_reg[end_ctx];
  wire [2:0] neighbours = 3'd1 + {2'd0, end_stripe != {SW{1'b0}}} +
      {2'd0, end_stripe != last_reg[end_ctx]};
  wire [2:0] end_reads = RING == 0 ? neighbours : RING == 1 ? {1'b0, end_stages} :
      end_stages > LLR_STAGE ? neighbours : 3'd1;

  wire [2:0] start_reads = {1'b0, start_holds[0+:2]} + {1'b0, start_holds[2+:2]} +
      {1'b0, start_holds[4+:2]} + {1'b0, start_holds[6+:2]} + {1'b0, start_holds[8+:2]};

  always @(posedge clk) begin
    if (!rst_n) begin
      content_valid_reg <= 1'b0;
      content_complete_reg <= 1'b0;
      reads_reg <= 3'd0;
    end else begin
      if (write_begin) begin
        content_complete_reg <= 1'b0;
        pending_ctx_reg <= begin_ctx;
        pending_stripe_reg <= begin_stripe;
      end
      if (write_end) begin
        content_valid_reg <= 1'b1;
        content_complete_reg <= 1'b1;
        content_ctx_reg <= end_ctx;
        content_stripe_reg <= end_stripe;
        expected_reads_reg <= end_reads;
        reads_reg <= 3'd0;
      end else begin
        reads_reg <= reads_reg + start_reads;
      end
    end
  end

  // Properties

  wire [2:0] accesses = {1'b0, unit_head_holds[0+:2]} + {1'b0, unit_head_holds[2+:2]} +
      {1'b0, unit_head_holds[4+:2]} + {1'b0, unit_head_holds[6+:2]} +
      {1'b0, unit_head_holds[8+:2]} + {2'd0, write_active};

  always @(posedge clk) begin
    if (rst_n) begin
      // Ownership: a reader is started only on the complete stripe it wants
      a_read_complete : assert (bad_tag == 5'd0);

      // Ownership: the writer begins only on a slot no reader holds, after every read of the
      // stripe that was there, and never on a slot it is still writing
      a_write_unheld : assert (!write_begin || unit_held == 5'd0);
      a_write_all_read :
      assert (!write_begin || !content_complete_reg || reads_reg == expected_reads_reg);
      a_write_once : assert (!write_begin || !write_busy);

      // Bank freedom: one access a cycle on the slot's RAM port
      a_one_access : assert (accesses <= 3'd1);

      // Slots past the ring are never named
      a_in_ring : assert (x < SLOTS || (start_reads == 3'd0 && !write_begin));

      // Starts carry the right last flag, and the output reads the page's last ring
      a_start_last :
      assert ((start & (start_last ^ {out_start_last, stage_start_last, eq_start_last})) == 5'd0);
      a_write_page : assert (RING < 2 || !write_begin || stages_reg[begin_ctx] >= LLR_STAGE);
      a_out_ring : assert (!out_start || out_start_ring == stages_reg[out_start_ctx]);
    end
  end

  // Reachability: the slot is written again after all of its reads, and a reader of the second
  // context takes it
  always @(posedge clk) begin
    if (rst_n) begin
      c_reuse : cover (write_begin && content_complete_reg);
      c_read_ctx1 : cover (start_reads != 3'd0 && content_ctx_reg);
    end
  end

endmodule
