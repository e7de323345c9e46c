// Formal harness of the detector's sequencer: ring ownership and bank freedom of one watched slot
`include "tsr_det_defs.vh"

// The units around the sequencer are abstract: each takes starts when it likes, reports
// rd_done and wr_done in start order and reads only the stripe at the head of its read order.
// We watch one slot of one ring (RING 0 raw, 1 z, 2 to 4 the LLR rings of stages 1 to 3), keep
// the stripe its writer put there and count the reads of that stripe. Because the slot is a
// free constant, every slot of the ring is covered.
//
// The lemmas (l_) place every stripe the sequencer knows of on one order. A stripe's key is its
// page's age among the busy pages (0 older, 1 newer, 2 not yet opened) above its stripe index,
// so "started", "written" and "released" all become key compares against each unit's cursor
// and the oldest stripes in its read and write orders.
module tsr_fv_det_seq #(
    parameter RING = 0,
    parameter H_MAX = 32,
    parameter LEMMAS = 0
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
  localparam RAW_SLOTS = `TSR_DET_RAW_SLOTS;
  localparam Z_SLOTS = `TSR_DET_Z_SLOTS;
  localparam LLR_SLOTS = `TSR_DET_LLR_SLOTS;
  localparam SLOTS = RING == 0 ? RAW_SLOTS : RING == 1 ? Z_SLOTS : LLR_SLOTS;
  localparam S_LSB = `TSR_DET_MODE_S_LSB;

  // Stage whose ring is watched (1 to 3), 0 for the raw and z rings
  localparam LLR_STAGE = RING >= 2 ? RING - 1 : 0;
  localparam WRITER = LLR_STAGE > 0 ? LLR_STAGE - 1 : 0;
  localparam NEXT = LLR_STAGE < STAGES ? LLR_STAGE : 0;

  // Keys: page age above the stripe index
  localparam KW = SW + 2;
  localparam [KW-1:0] KEY_END = {2'd2, {SW{1'b0}}};

  localparam [1:0] FREE = 2'd0;
  localparam [1:0] WRITING = 2'd1;
  localparam [1:0] COMPLETE = 2'd2;

  localparam RD_W = ZW + 2 + 2 * LW;

  // Lemma groups, one bit each. LEMMAS holds the groups a task proves: a set of sequencer
  // groups, WATCH for the watched slot and the properties, ALL, or none for a bounded check.
  localparam PAGES = 1;
  localparam UNITS = 2;
  localparam ORDER = 4;
  localparam DECISIONS = 8;
  localparam RAW = 16;
  localparam Z = 32;
  localparam LLR = 64;
  localparam QUEUES = 128;
  localparam WATCH = 4096;
  localparam ALL = 8191;
  localparam NONE = 0;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  reg [2:0] watch_reg;
  always @(posedge clk) begin
    if (!rst_n) watch_reg <= watch_in;
  end

  // Sequencer

  wire [`TSR_DET_JOB_BITS-1:0] job_data = {
    {(`TSR_DET_JOB_BITS - S_LSB - `TSR_DET_S_W) {1'b0}}, job_s, job_h, {`TSR_DET_MODE_H_LSB{1'b0}}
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
  wire [4:0] start = {out_start, stage_start, eq_start};
  wire [4:0] rd_done = {out_rd_done, stage_rd_done, eq_rd_done};
  wire [4:0] wr_done = {1'b0, stage_wr_done, eq_wr_done};
  wire [4:0] start_ctx = {out_start_ctx, stage_start_ctx, eq_start_ctx};
  wire [5*SW-1:0] start_stripe = {out_start_stripe, stage_start_stripe, eq_start_stripe};
  wire [4:0] start_last;
  wire [4:0] start_first;
  wire [5*SW-1:0] start_up;
  wire [5*SW-1:0] start_down;

  wire [5*3-1:0] unit_count;
  wire [5*3-1:0] unit_reads;
  wire [5*4-1:0] unit_entry_ctx;
  wire [5*4*SW-1:0] unit_entry_stripe;
  wire [5*4*2-1:0] unit_entry_holds;
  wire [5*4-1:0] unit_entry_writes;
  wire [5*2-1:0] unit_rd_index;
  wire [5*2-1:0] unit_head_holds;
  wire [4:0] unit_held;
  wire [4:0] unit_writing;
  wire [4:0] unit_write_head;
  wire [4:0] unit_write_done;
  wire [4:0] unit_started;
  wire [4:0] unit_started_ctx;
  wire [5*SW-1:0] unit_started_stripe;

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

  // Output read head, for the page's last stripe
  wire [1:0] out_head_index = unit_rd_index[4*2+:2];
  wire out_head_ctx = unit_entry_ctx[4*4+out_head_index];
  reg [SW-1:0] out_head_stripe;
  always @(*) begin
    out_head_stripe = {SW{1'b0}};
    for (integer n = 0; n < 4; n = n + 1) begin
      if (out_head_index == n) out_head_stripe = unit_entry_stripe[(4*4+n)*SW+:SW];
    end
  end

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
      if (out_rd_done && out_head_stripe == last_reg[out_head_ctx]) begin
        sent_reg[out_head_ctx] <= 1'b1;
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
      wire [2:0] reads = unit_reads[u*3+:3];
      wire [2:0] writes = unit_count[u*3+:3];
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
  reg [2:0] expected_reads_reg;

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

  generate
    for (u = 0; u < 5; u = u + 1) begin : g_unit
      tsr_fv_det_unit #(
          .SW(SW),
          .HAS_WR(u < 4)
      ) unit (
          .clk(clk),
          .rst_n(rst_n),
          .start(start[u]),
          .rd_done(rd_done[u]),
          .wr_done(wr_done[u]),
          .start_ctx(start_ctx[u]),
          .start_stripe(start_stripe[u*SW+:SW]),
          .start_holds(start_holds[u*2+:2]),
          .start_writes(start_writes[u]),
          .page_done(page_done),
          .page_done_ctx(oldest_reg),
          .count(unit_count[u*3+:3]),
          .reads(unit_reads[u*3+:3]),
          .entry_ctx(unit_entry_ctx[u*4+:4]),
          .entry_stripe(unit_entry_stripe[u*4*SW+:4*SW]),
          .entry_holds(unit_entry_holds[u*8+:8]),
          .entry_writes(unit_entry_writes[u*4+:4]),
          .rd_index(unit_rd_index[u*2+:2]),
          .head_holds(unit_head_holds[u*2+:2]),
          .held(unit_held[u]),
          .writing(unit_writing[u]),
          .write_head(unit_write_head[u]),
          .write_done(unit_write_done[u]),
          .started(unit_started[u]),
          .started_ctx(unit_started_ctx[u]),
          .started_stripe(unit_started_stripe[u*SW+:SW])
      );
    end
  endgenerate

  // The writer of the watched slot: the input takes it, a unit is started on it
  wire write_begin = RING == 0 ? take && {1'b0, raw_wr_slot} == x : start_writes != 5'd0;
  wire write_end = RING == 0 ? stripe_done && {1'b0, hold_slot_reg} == x : unit_write_done != 5'd0;
  wire write_busy = RING == 0 ? hold_reg && {1'b0, hold_slot_reg} == x : unit_writing != 5'd0;
  wire write_active = RING == 0 ? write_busy : unit_write_head != 5'd0;

  wire begin_ctx = RING == 0 ? fill_ctx_reg : RING == 1 ? eq_start_ctx : stage_start_ctx[WRITER];

  // The stripe a write puts in the slot: the input's, or the oldest of the writer's write order
  localparam WRITER_UNIT = RING == 1 ? 0 : LLR_STAGE;
  wire end_ctx = RING == 0 ? fill_ctx_reg : unit_entry_ctx[WRITER_UNIT*4];
  wire [SW-1:0] end_stripe = RING == 0 ? fill_stripe_reg : unit_entry_stripe[WRITER_UNIT*4*SW+:SW];

  // Reads a stripe gets: its neighbours in the raw ring and in a ring a later stage reads, the
  // page's stages in the z ring, and the output alone in the ring of the page's last stage
  function automatic [2:0] reads_needed;
    input c;
    input [SW-1:0] k;
    reg [2:0] neighbours;
    begin
      neighbours = 3'd1 + {2'd0, k != {SW{1'b0}}} + {2'd0, k != last_reg[c]};
      reads_needed = RING == 0 ? neighbours : RING == 1 ? {1'b0, stages_reg[c]} :
          stages_reg[c] > LLR_STAGE ? neighbours : 3'd1;
    end
  endfunction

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
      end
      if (write_end) begin
        content_valid_reg <= 1'b1;
        content_complete_reg <= 1'b1;
        content_ctx_reg <= end_ctx;
        content_stripe_reg <= end_stripe;
        expected_reads_reg <= reads_needed(end_ctx, end_stripe);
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

  always @(*) begin
    if (rst_n && ((LEMMAS & WATCH) != 0 || LEMMAS == NONE)) begin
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

  // Lemmas

  // Every lemma belongs to one group. A task asserts the groups in LEMMAS and assumes every other
  // sequencer lemma one cycle back, so the groups are proven together by induction and no task
  // assumes what it proves in the cycle it proves it. The ring tasks (WATCH) assume every
  // sequencer lemma, which the order tasks prove, and prove the watched slot and the properties.
`define FV_LEMMA(GROUP, LABEL, OK) \
  reg LABEL``_held = 1'b1; \
  always @(posedge clk) LABEL``_held <= !rst_n || (OK); \
  always @(*) begin \
    if (rst_n) begin \
      if ((LEMMAS & (GROUP)) != 0) begin \
        LABEL : assert (OK); \
      end else if (LEMMAS == WATCH) begin \
        assume (OK); \
      end else if (LEMMAS != NONE && (GROUP) != WATCH) begin \
        assume (LABEL``_held); \
      end \
    end \
  end

  // Page age among the busy pages, and the key of a stripe
  function automatic [1:0] page_age;
    input c;
    begin
      page_age = !busy_reg[c] ? 2'd2 : (c != alloc_reg && busy_reg[alloc_reg]) ? 2'd1 : 2'd0;
    end
  endfunction

  function automatic [KW-1:0] key;
    input c;
    input [SW-1:0] k;
    begin
      key = {page_age(c), k};
    end
  endfunction

  // Selects by a variable index, written as loops so that no select can fall outside its vector
  function automatic [SW-1:0] stripe_at;
    input [4*SW-1:0] stripes;
    input [1:0] index;
    integer n;
    begin
      stripe_at = {SW{1'b0}};
      for (n = 0; n < 4; n = n + 1) begin
        if (index == n) stripe_at = stripes[n*SW+:SW];
      end
    end
  endfunction

  function automatic [KW-1:0] key_at;
    input [5*KW-1:0] keys;
    input [2:0] index;
    integer n;
    begin
      key_at = KEY_END;
      for (n = 0; n < 5; n = n + 1) begin
        if (index == n) key_at = keys[n*KW+:KW];
      end
    end
  endfunction

  // Unit positions: the cursor, the oldest stripe still to be read and still to be written, and
  // the stripe below which the unit has released the slots it reads by position
  wire [5*KW-1:0] cursor_key;
  wire [5*KW-1:0] read_key;
  wire [5*KW-1:0] write_key;
  wire [5*KW-1:0] release_key;

  wire fill_active = busy_reg[fill_ctx_reg] && !filled_reg[fill_ctx_reg];
  wire [KW-1:0] fill_key = fill_active ? key(fill_ctx_reg, fill_stripe_reg) : KEY_END;

  generate
    for (u = 0; u < 5; u = u + 1) begin : g_key
      wire valid = dut.cursor_valid[u];
      wire ctx = dut.cursor_ctx[u];
      wire [SW-1:0] stripe = dut.cursor_stripe_reg[u*SW+:SW];
      wire [2:0] count = unit_count[u*3+:3];
      wire [2:0] reads = unit_reads[u*3+:3];
      wire [1:0] head = unit_rd_index[u*2+:2];
      wire [3:0] ectx = unit_entry_ctx[u*4+:4];
      wire [4*SW-1:0] estripe = unit_entry_stripe[u*4*SW+:4*SW];
      wire read_ctx = reads != 3'd0 ? ectx[head] : ctx;
      wire [SW-1:0] read_stripe = reads != 3'd0 ? stripe_at(estripe, head) :
          (valid ? stripe : {SW{1'b0}});

      assign cursor_key[u*KW+:KW] = valid ? key(ctx, stripe) : KEY_END;
      assign read_key[u*KW+:KW] = reads != 3'd0 ? key(ectx[head], stripe_at(estripe, head)) :
          cursor_key[u*KW+:KW];
      assign write_key[u*KW+:KW] = count != 3'd0 ? key(ectx[0], estripe[0+:SW]) :
          cursor_key[u*KW+:KW];
      assign release_key[u*KW+:KW] = read_stripe != {SW{1'b0}} ?
          key(read_ctx, read_stripe - 1'b1) : read_key[u*KW+:KW];
    end
  endgenerate

  // Slot states and tags of the sequencer
  function automatic [1:0] raw_state;
    input [1:0] i;
    integer n;
    begin
      raw_state = FREE;
      for (n = 0; n < RAW_SLOTS; n = n + 1) begin
        if (i == n) raw_state = dut.raw_state_reg[n*2+:2];
      end
    end
  endfunction

  function automatic raw_has;
    input [1:0] i;
    input c;
    input [SW-1:0] k;
    integer n;
    begin
      raw_has = 1'b0;
      for (n = 0; n < RAW_SLOTS; n = n + 1) begin
        if (i == n) begin
          raw_has = dut.raw_state_reg[n*2+:2] == COMPLETE && dut.raw_ctx_reg[n] == c &&
              dut.raw_stripe_reg[n*SW+:SW] == k;
        end
      end
    end
  endfunction

  function automatic [1:0] z_state;
    input [ZW-1:0] i;
    integer n;
    begin
      z_state = FREE;
      for (n = 0; n < Z_SLOTS; n = n + 1) begin
        if (i == n) z_state = dut.z_state_reg[n*2+:2];
      end
    end
  endfunction

  function automatic z_tag;
    input [ZW-1:0] i;
    input c;
    input [SW-1:0] k;
    integer n;
    begin
      z_tag = 1'b0;
      for (n = 0; n < Z_SLOTS; n = n + 1) begin
        if (i == n) z_tag = dut.z_ctx_reg[n] == c && dut.z_stripe_reg[n*SW+:SW] == k;
      end
    end
  endfunction

  function automatic z_reader;
    input [ZW-1:0] i;
    input integer stage;
    integer n;
    begin
      z_reader = 1'b0;
      for (n = 0; n < Z_SLOTS; n = n + 1) begin
        if (i == n) z_reader = dut.z_readers_reg[n*STAGES+stage-1];
      end
    end
  endfunction

  // LLR ring r is the ring of stage r + 1
  function automatic [1:0] llr_state;
    input [1:0] r;
    input [LW-1:0] i;
    integer m;
    integer n;
    begin
      llr_state = FREE;
      for (m = 0; m < STAGES; m = m + 1) begin
        for (n = 0; n < LLR_SLOTS; n = n + 1) begin
          if (r == m && i == n) llr_state = dut.llr_state_reg[(m*LLR_SLOTS+n)*2+:2];
        end
      end
    end
  endfunction

  function automatic llr_tag;
    input [1:0] r;
    input [LW-1:0] i;
    input c;
    input [SW-1:0] k;
    integer m;
    integer n;
    begin
      llr_tag = 1'b0;
      for (m = 0; m < STAGES; m = m + 1) begin
        for (n = 0; n < LLR_SLOTS; n = n + 1) begin
          if (r == m && i == n) begin
            llr_tag = dut.llr_ctx_reg[m*LLR_SLOTS+n] == c &&
                dut.llr_stripe_reg[(m*LLR_SLOTS+n)*SW+:SW] == k;
          end
        end
      end
    end
  endfunction

  // Pages, contexts and the fill

  wire ok_pages = dut.busy_reg == busy_reg && dut.alloc_ctx_reg == alloc_reg &&
      dut.open_seq_reg[0] == alloc_reg && (!busy_reg[alloc_reg] || busy_reg[!alloc_reg]) &&
      oldest_reg == (busy_reg[!alloc_reg] && !busy_reg[alloc_reg] ? !alloc_reg : alloc_reg);
  wire ok_fill = dut.fill_ctx_reg == fill_ctx_reg && dut.fill_stripe_reg == fill_stripe_reg &&
      (fill_active ? fill_stripe_reg <= last_reg[fill_ctx_reg] :
      (fill_stripe_reg == {SW{1'b0}} && fill_ctx_reg == alloc_reg));
  wire ok_hold = !hold_reg || (hold_slot_reg == dut.fill_slot_reg &&
      raw_state(dut.fill_slot_reg) == WRITING);

  `FV_LEMMA(PAGES, l_pages, ok_pages)
  `FV_LEMMA(PAGES, l_fill, ok_fill)
  `FV_LEMMA(PAGES, l_hold, ok_hold)

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_page_lemma
      wire ok_page = !busy_reg[c] || (dut.last_stripe_reg[c] == last_reg[c] &&
          dut.mode_reg[c][S_LSB+:`TSR_DET_S_W] == stages_reg[c] && stages_reg[c] != 2'd0);
      wire ok_filled = !busy_reg[c] || filled_reg[c] == (key(c, last_reg[c]) < fill_key);
      wire ok_sent = !busy_reg[c] || sent_reg[c] == (key(c, last_reg[c]) < read_key[4*KW+:KW]);

      `FV_LEMMA(PAGES, l_page, ok_page)
      `FV_LEMMA(PAGES, l_filled, ok_filled)
      `FV_LEMMA(PAGES, l_sent, ok_sent)

      // The output reads a stripe only once the page's last stage has written it
      wire [KW:0] out_bound = key(c, last_reg[c]) + 1'b1;
      wire [KW-1:0] last_write = key_at(write_key, {1'b0, stages_reg[c]});
      wire ok_order_out = !busy_reg[c] || cursor_key[4*KW+:KW] <= key(c, {SW{1'b0}}) ||
          {1'b0, last_write} >= out_bound || last_write >= cursor_key[4*KW+:KW];

      `FV_LEMMA(ORDER, l_order_out, ok_order_out)

      // A unit past a page it works on has started the page's last stripe
      for (u = 0; u < 5; u = u + 1) begin : g_passed
        wire ok_passed = !busy_reg[c] || !(u == 0 || u == 4 || stages_reg[c] >= u) ||
            cursor_key[u*KW+:KW] <= key(c, last_reg[c]) || (unit_started[u] &&
            key(unit_started_ctx[u], unit_started_stripe[u*SW+:SW]) >= key(c, last_reg[c]));

        `FV_LEMMA(UNITS, l_passed, ok_passed)
      end
    end
  endgenerate

  // Cursors, the started stripes of every unit and the sequencer's queues
  genvar e;
  generate
    for (u = 0; u < 5; u = u + 1) begin : g_unit_lemma
      wire [1:0] distance = dut.open_seq_reg - dut.cursor_seq_reg[u*2+:2];
      wire valid = dut.cursor_valid[u];
      wire ctx = dut.cursor_ctx[u];
      wire [SW-1:0] stripe = dut.cursor_stripe_reg[u*SW+:SW];
      wire [2:0] count = unit_count[u*3+:3];
      wire [2:0] reads = unit_reads[u*3+:3];
      wire [2:0] head = count - reads;
      wire [3:0] ectx = unit_entry_ctx[u*4+:4];
      wire [4*SW-1:0] estripe = unit_entry_stripe[u*4*SW+:4*SW];
      wire [7:0] eholds = unit_entry_holds[u*8+:8];
      wire [3:0] ewrites = unit_entry_writes[u*4+:4];
      wire started = unit_started[u];
      wire sctx = unit_started_ctx[u];
      wire [SW-1:0] sstripe = unit_started_stripe[u*SW+:SW];
      wire slast = sstripe == last_reg[sctx];
      wire [1:0] newest = count[1:0] - 2'd1;
      wire [1:0] rd_head = dut.g_queue[u].rd_head_reg;
      wire [1:0] wr_head = dut.g_queue[u].wr_head_reg;
      wire [4*RD_W-1:0] rd_data = dut.g_queue[u].rd_data_reg;
      wire [4*LW-1:0] wr_data = dut.g_queue[u].wr_data_reg;

      wire ok_cursor = ((distance == 2'd0 && !valid && stripe == {SW{1'b0}}) ||
          (distance == 2'd1 && busy_reg[!alloc_reg]) ||
          (distance == 2'd2 && busy_reg[alloc_reg])) &&
          (!valid || stripe <= last_reg[ctx]) &&
          (u == 0 || u == 4 || !valid || stages_reg[ctx] >= u || stripe == {SW{1'b0}});
      wire ok_count = reads <= count && count <= 3'd4 && (u < 4 || reads == count) &&
          dut.g_queue[u].rd_count_reg == reads &&
          dut.g_queue[u].rd_tail_reg == rd_head + reads[1:0] &&
          dut.g_queue[u].wr_count_reg == (u < 4 ? count : 3'd0) &&
          dut.g_queue[u].wr_tail_reg == wr_head + (u < 4 ? count[1:0] : 2'd0);
      wire ok_started = (!started || (busy_reg[sctx] && sstripe <= last_reg[sctx] &&
          (u == 0 || u == 4 || stages_reg[sctx] >= u))) &&
          (count == 3'd0 || (started && sctx == ectx[newest] &&
          sstripe == stripe_at(estripe, newest))) &&
          (!started || slast || (valid && ctx == sctx && stripe == sstripe + 1'b1)) &&
          (!started || !slast || (stripe == {SW{1'b0}} &&
          cursor_key[u*KW+:KW] > key(sctx, sstripe))) &&
          (started || (count == 3'd0 && stripe == {SW{1'b0}}));

      `FV_LEMMA(PAGES, l_cursor, ok_cursor)
      `FV_LEMMA(UNITS, l_count, ok_count)
      `FV_LEMMA(UNITS, l_started, ok_started)

      for (e = 0; e < 4; e = e + 1) begin : g_entry
        wire ec = ectx[e];
        wire [SW-1:0] ek = estripe[e*SW+:SW];
        wire [SW-1:0] nk = estripe[(e+1)%4*SW+:SW];
        wire nc = ectx[(e+1)%4];
        wire [2:0] list = head + e[2:0];
        wire lc = ectx[list[1:0]];
        wire [SW-1:0] lk = stripe_at(estripe, list[1:0]);
        wire [1:0] rd_slot = rd_head + e[1:0];
        wire [1:0] wr_slot = wr_head + e[1:0];
        reg [RD_W-1:0] rd;
        reg [LW-1:0] wr;
        always @(*) begin
          rd = {RD_W{1'b0}};
          wr = {LW{1'b0}};
          for (integer n = 0; n < 4; n = n + 1) begin
            if (rd_slot == n) rd = rd_data[n*RD_W+:RD_W];
            if (wr_slot == n) wr = wr_data[n*LW+:LW];
          end
        end
        wire [ZW-1:0] rd_z = rd[RD_W-1-:ZW];
        wire [LW-1:0] rd_prev = rd[LW+:LW];
        wire [LW-1:0] rd_prev_up = rd[0+:LW];

        wire ok_entry = (e >= count || (busy_reg[ec] && ek <= last_reg[ec] &&
            (u == 0 || u == 4 || stages_reg[ec] >= u))) &&
            (e + 1 >= count || (key(nc, nk) > key(ec, ek) && (ek != last_reg[ec] ?
            (nc == ec && nk == ek + 1'b1) : (nc != ec && nk == {SW{1'b0}}))));

        `FV_LEMMA(UNITS, l_entry, ok_entry)

        // Read entries: the slots of the stripe's read ports
        wire ok_read;
        if (u == 0) begin : g_eq
          assign ok_read = e >= reads || (rd[5] == (lk == {SW{1'b0}}) &&
              rd[4] == (lk == last_reg[lc]) && raw_has(rd[3:2], lc, lk) &&
              (lk == {SW{1'b0}} || raw_has(rd[1:0], lc, lk - 1'b1)));
        end else if (u < 4) begin : g_stage
          assign ok_read = e >= reads || (rd_z < Z_SLOTS && z_state(rd_z) == COMPLETE &&
              z_tag(rd_z, lc, lk) && z_reader(rd_z, u) &&
              rd[2*LW+1] == (lk == {SW{1'b0}}) && rd[2*LW] == (lk == last_reg[lc]) &&
              (u == 1 || (rd_prev < LLR_SLOTS && llr_state(u - 2, rd_prev) == COMPLETE &&
              llr_tag(u - 2, rd_prev, lc, lk) && (lk == {SW{1'b0}} ||
              (rd_prev_up < LLR_SLOTS && llr_state(u - 2, rd_prev_up) == COMPLETE &&
              llr_tag(u - 2, rd_prev_up, lc, lk - 1'b1))))));
        end else begin : g_out
          assign ok_read = e >= reads || (rd[LW+:2] == stages_reg[lc] && rd[0+:LW] < LLR_SLOTS &&
              llr_state(stages_reg[lc] - 2'd1, rd[0+:LW]) == COMPLETE &&
              llr_tag(stages_reg[lc] - 2'd1, rd[0+:LW], lc, lk));
        end

        // Write entries: the slot each stripe is written to
        wire ok_write = e >= count || u == 4 || (u == 0 ?
            (wr < Z_SLOTS && z_state(wr) == WRITING && z_tag(wr, ec, ek)) :
            (wr < LLR_SLOTS && llr_state(u - 1, wr) == WRITING && llr_tag(u - 1, wr, ec, ek)));

        `FV_LEMMA(QUEUES << u, l_read, ok_read)
        `FV_LEMMA(QUEUES << u, l_write, ok_write)

        // The watched slot's ports and write, nothing past the entries in use
        wire ok_watch_write = (RING >= 1 && u == WRITER_UNIT ? (e >= count || ewrites[e] == (wr == x)) :
            !ewrites[e]) && (e < count || (eholds[e*2+:2] == 2'd0 && !ewrites[e])) &&
            (e >= head || eholds[e*2+:2] == 2'd0);

        `FV_LEMMA(WATCH, l_watch_write, ok_watch_write)
      end
    end
  endgenerate

  // Every unit starts a stripe only once the unit before it has finished it

  wire eq_started = unit_started[0];
  wire eq_sctx = unit_started_ctx[0];
  wire [SW-1:0] eq_sstripe = unit_started_stripe[0+:SW];

  wire ok_order_fill = !eq_started || (key(eq_sctx, eq_sstripe) < fill_key &&
      (eq_sstripe == last_reg[eq_sctx] || key(eq_sctx, eq_sstripe + 1'b1) < fill_key));
  wire ok_order_eq = !unit_started[1] ||
      key(unit_started_ctx[1], unit_started_stripe[SW+:SW]) < write_key[0+:KW];

  `FV_LEMMA(ORDER, l_order_fill, ok_order_fill)
  `FV_LEMMA(ORDER, l_order_eq, ok_order_eq)

  generate
    for (u = 2; u < 4; u = u + 1) begin : g_order_stage
      wire started = unit_started[u];
      wire sctx = unit_started_ctx[u];
      wire [SW-1:0] sstripe = unit_started_stripe[u*SW+:SW];
      wire [KW-1:0] upstream = write_key[(u-1)*KW+:KW];
      wire ok_order_stage = !started || (key(sctx, sstripe) < upstream &&
          (sstripe == last_reg[sctx] || key(sctx, sstripe + 1'b1) < upstream));

      `FV_LEMMA(ORDER, l_order_stage, ok_order_stage)
    end
  endgenerate

  // Slot decisions held for the start in the next cycle

  wire ok_go_eq = !dut.go_reg[0] || (dut.condition[0] &&
      dut.eq_raw_slots_reg[2+:2] == dut.eq_raw_slots[2+:2] &&
      (dut.cursor_first[0] || dut.eq_raw_slots_reg[0+:2] == dut.eq_raw_slots[0+:2]) &&
      (dut.cursor_last[0] || dut.eq_raw_slots_reg[4+:2] == dut.eq_raw_slots[4+:2]) &&
      dut.eq_z_slot_reg < Z_SLOTS && z_state(dut.eq_z_slot_reg) == FREE);
  wire ok_go_out = !dut.go_reg[4] || (dut.condition[4] && dut.out_slot_reg == dut.out_slot);

  `FV_LEMMA(DECISIONS, l_go_eq, ok_go_eq)
  `FV_LEMMA(DECISIONS, l_go_out, ok_go_out)

  generate
    for (u = 1; u < 4; u = u + 1) begin : g_go_stage
      wire [LW-1:0] wr_slot = dut.stage_wr_slot_reg[(u-1)*LW+:LW];
      wire [3*LW-1:0] prev_reg = dut.stage_prev_slots_reg[(u-1)*3*LW+:3*LW];
      wire [3*LW-1:0] prev = dut.stage_prev_slots[(u-1)*3*LW+:3*LW];
      wire ok_go_stage = !dut.go_reg[u] || (dut.condition[u] &&
          dut.stage_z_slot_reg[(u-1)*ZW+:ZW] == dut.stage_z_slot[(u-1)*ZW+:ZW] &&
          (u == 1 || (prev_reg[LW+:LW] == prev[LW+:LW] &&
          (dut.cursor_first[u] || prev_reg[0+:LW] == prev[0+:LW]) &&
          (dut.cursor_last[u] || prev_reg[2*LW+:LW] == prev[2*LW+:LW]))) &&
          wr_slot < LLR_SLOTS && llr_state(u - 1, wr_slot) == FREE);

      `FV_LEMMA(DECISIONS, l_go_stage, ok_go_stage)
    end
  endgenerate

  // Ring slots: what every state means for its stripe
  genvar i;
  genvar i2;
  generate
    for (i = 0; i < RAW_SLOTS; i = i + 1) begin : g_raw_lemma
      wire [1:0] state = dut.raw_state_reg[i*2+:2];
      wire ctx = dut.raw_ctx_reg[i];
      wire [SW-1:0] stripe = dut.raw_stripe_reg[i*SW+:SW];
      wire ok_raw_slot = state != 2'd3 && (state != WRITING || dut.fill_slot_reg == i) &&
          (state != COMPLETE || (busy_reg[ctx] && stripe <= last_reg[ctx] &&
          release_key[0+:KW] <= key(ctx, stripe) && key(ctx, stripe) < fill_key));

      `FV_LEMMA(RAW, l_raw_slot, ok_raw_slot)

      for (i2 = i + 1; i2 < RAW_SLOTS; i2 = i2 + 1) begin : g_pair
        wire ok_raw_unique = state != COMPLETE || dut.raw_state_reg[i2*2+:2] != COMPLETE ||
            ctx != dut.raw_ctx_reg[i2] || stripe != dut.raw_stripe_reg[i2*SW+:SW];

        `FV_LEMMA(RAW, l_raw_unique, ok_raw_unique)
      end
    end

    for (i = 0; i < Z_SLOTS; i = i + 1) begin : g_z_lemma
      wire [1:0] state = dut.z_state_reg[i*2+:2];
      wire ctx = dut.z_ctx_reg[i];
      wire [SW-1:0] stripe = dut.z_stripe_reg[i*SW+:SW];
      wire [KW-1:0] slot_key = key(ctx, stripe);
      wire [STAGES-1:0] readers = dut.z_readers_reg[i*STAGES+:STAGES];
      wire [STAGES-1:0] unread;
      for (u = 1; u <= STAGES; u = u + 1) begin : g_reader
        assign unread[u-1] = stages_reg[ctx] >= u && slot_key >= read_key[u*KW+:KW];
      end
      wire ok_z_slot = state != 2'd3 && (state != FREE || readers == {STAGES{1'b0}}) &&
          (state == FREE || (busy_reg[ctx] && stripe <= last_reg[ctx] && readers == unread)) &&
          (state != WRITING || (write_key[0+:KW] <= slot_key && slot_key < cursor_key[0+:KW])) &&
          (state != COMPLETE || (slot_key < write_key[0+:KW] && readers != {STAGES{1'b0}}));

      `FV_LEMMA(Z, l_z_slot, ok_z_slot)

      for (i2 = i + 1; i2 < Z_SLOTS; i2 = i2 + 1) begin : g_pair
        wire ok_z_unique = state == FREE || dut.z_state_reg[i2*2+:2] == FREE ||
            ctx != dut.z_ctx_reg[i2] || stripe != dut.z_stripe_reg[i2*SW+:SW];

        `FV_LEMMA(Z, l_z_unique, ok_z_unique)
      end
    end

    for (u = 1; u <= STAGES; u = u + 1) begin : g_llr_lemma
      for (i = 0; i < LLR_SLOTS; i = i + 1) begin : g_slot
        localparam I = (u - 1) * LLR_SLOTS + i;
        wire [1:0] state = dut.llr_state_reg[I*2+:2];
        wire ctx = dut.llr_ctx_reg[I];
        wire [SW-1:0] stripe = dut.llr_stripe_reg[I*SW+:SW];
        wire [KW-1:0] slot_key = key(ctx, stripe);
        wire [KW-1:0] released = stages_reg[ctx] > u ? release_key[(u+1)%5*KW+:KW] :
            read_key[4*KW+:KW];
        wire ok_llr_slot = state != 2'd3 && (state == FREE || (busy_reg[ctx] &&
            stripe <= last_reg[ctx] && stages_reg[ctx] >= u)) &&
            (state != WRITING || (write_key[u*KW+:KW] <= slot_key &&
            slot_key < cursor_key[u*KW+:KW])) &&
            (state != COMPLETE || (slot_key < write_key[u*KW+:KW] && released <= slot_key));

        `FV_LEMMA(LLR, l_llr_slot, ok_llr_slot)

        for (i2 = i + 1; i2 < LLR_SLOTS; i2 = i2 + 1) begin : g_pair
          localparam I2 = (u - 1) * LLR_SLOTS + i2;
          wire ok_llr_unique = state == FREE || dut.llr_state_reg[I2*2+:2] == FREE ||
              ctx != dut.llr_ctx_reg[I2] || stripe != dut.llr_stripe_reg[I2*SW+:SW];

          `FV_LEMMA(LLR, l_llr_unique, ok_llr_unique)
        end
      end
    end
  endgenerate

  // The watched slot, as the sequencer holds it

  wire in_ring = x < SLOTS;
  reg [1:0] x_state;
  reg x_ctx;
  reg [SW-1:0] x_stripe;
  always @(*) begin
    x_state = FREE;
    x_ctx = 1'b0;
    x_stripe = {SW{1'b0}};
    for (integer n = 0; n < SLOTS; n = n + 1) begin
      if (x == n) begin
        if (RING == 0) begin
          x_state = dut.raw_state_reg[n*2+:2];
          x_ctx = dut.raw_ctx_reg[n];
          x_stripe = dut.raw_stripe_reg[n*SW+:SW];
        end else if (RING == 1) begin
          x_state = dut.z_state_reg[n*2+:2];
          x_ctx = dut.z_ctx_reg[n];
          x_stripe = dut.z_stripe_reg[n*SW+:SW];
        end else begin
          x_state = dut.llr_state_reg[((LLR_STAGE-1)*LLR_SLOTS+n)*2+:2];
          x_ctx = dut.llr_ctx_reg[(LLR_STAGE-1)*LLR_SLOTS+n];
          x_stripe = dut.llr_stripe_reg[((LLR_STAGE-1)*LLR_SLOTS+n)*SW+:SW];
        end
      end
    end
  end
  wire x_last = x_stripe == last_reg[x_ctx];
  wire x_first = x_stripe == {SW{1'b0}};

  // Reads of the slot's stripe started by a cursor at a key: its neighbours or the stripe alone
  function automatic [2:0] neighbours_before;
    input [KW-1:0] cursor;
    begin
      neighbours_before = {2'd0, !x_first && key(x_ctx, x_stripe - 1'b1) < cursor} +
          {2'd0, key(x_ctx, x_stripe) < cursor} +
          {2'd0, !x_last && key(x_ctx, x_stripe + 1'b1) < cursor};
    end
  endfunction

  reg [2:0] x_reads;
  always @(*) begin
    x_reads = 3'd0;
    if (RING == 0) begin
      x_reads = neighbours_before(cursor_key[0+:KW]);
    end else if (RING == 1) begin
      for (integer j = 1; j <= STAGES; j = j + 1) begin
        x_reads = x_reads + {2'd0, stages_reg[x_ctx] >= j &&
            key(x_ctx, x_stripe) < cursor_key[j*KW+:KW]};
      end
    end else if (stages_reg[x_ctx] > LLR_STAGE) begin
      x_reads = neighbours_before(cursor_key[(LLR_STAGE+1)%5*KW+:KW]);
    end else begin
      x_reads = {2'd0, key(x_ctx, x_stripe) < cursor_key[4*KW+:KW]};
    end
  end

  // Ports of a unit's started stripe that name the watched slot
  function automatic [1:0] ports_on_x;
    input integer unit;
    input c;
    input [SW-1:0] k;
    reg same;
    reg [1:0] neighbours;
    begin
      same = c == x_ctx && x_state == COMPLETE;
      neighbours = {1'b0, k != {SW{1'b0}} && k - 1'b1 == x_stripe} + {1'b0, k == x_stripe} +
          {1'b0, k != last_reg[c] && k + 1'b1 == x_stripe};
      if (RING == 0) begin
        ports_on_x = unit == 0 && same ? neighbours : 2'd0;
      end else if (RING == 1) begin
        ports_on_x = {1'b0, unit >= 1 && unit <= STAGES && same && k == x_stripe};
      end else if (unit == LLR_STAGE + 1 && unit <= STAGES) begin
        ports_on_x = same ? neighbours : 2'd0;
      end else begin
        ports_on_x = {1'b0, unit == 4 && same && k == x_stripe &&
            stages_reg[x_ctx] == LLR_STAGE};
      end
    end
  endfunction

  wire ok_watch_out = in_ring || (!content_valid_reg && !content_complete_reg && !write_busy &&
      unit_held == 5'd0);
  wire ok_watch_complete = x_state != COMPLETE || (content_complete_reg &&
      content_ctx_reg == x_ctx && content_stripe_reg == x_stripe &&
      expected_reads_reg == reads_needed(x_ctx, x_stripe) && reads_reg == x_reads && !write_busy);
  wire ok_watch_writing = x_state != WRITING || (RING == 0 ? (write_busy ?
      !content_complete_reg : (!content_complete_reg || reads_reg == expected_reads_reg)) :
      (write_busy && !content_complete_reg));
  wire ok_watch_free = x_state != FREE || (!write_busy && unit_held == 5'd0 &&
      (!content_complete_reg || reads_reg == expected_reads_reg));
  wire ok_watch_valid = !content_complete_reg || content_valid_reg;

  `FV_LEMMA(WATCH, l_watch_out, ok_watch_out)
  `FV_LEMMA(WATCH, l_watch_complete, ok_watch_complete)
  `FV_LEMMA(WATCH, l_watch_writing, ok_watch_writing)
  `FV_LEMMA(WATCH, l_watch_free, ok_watch_free)
  `FV_LEMMA(WATCH, l_watch_valid, ok_watch_valid)

  generate
    for (u = 0; u < 5; u = u + 1) begin : g_watch_unit
      wire [2:0] count = unit_count[u*3+:3];
      wire [2:0] head = count - unit_reads[u*3+:3];
      for (e = 0; e < 4; e = e + 1) begin : g_entry
        wire ec = unit_entry_ctx[u*4+e];
        wire [SW-1:0] ek = unit_entry_stripe[(u*4+e)*SW+:SW];
        wire ok_watch_holds = e >= count || e < head ||
            unit_entry_holds[(u*4+e)*2+:2] == ports_on_x(u, ec, ek);

        `FV_LEMMA(WATCH, l_watch_holds, ok_watch_holds)
      end
    end
  endgenerate
  // Reachability: the slot is written again after all of its reads, a reader of the second
  // context takes it, and a reader takes it while both pages are open
  always @(posedge clk) begin
    if (rst_n) begin
      c_reuse : cover (write_begin && content_complete_reg);
      c_read_ctx1 : cover (start_reads != 3'd0 && content_ctx_reg);
      c_both_pages : cover (start_reads != 3'd0 && busy_reg == 2'b11);
    end
  end

endmodule
