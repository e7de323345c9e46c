// Sequencer of the read detector: page contexts, ring slot states and stripe starts.
// Every ring slot carries a state and the (context, stripe) tag of the stripe in it, and
// every unit walks the pages in order with a cursor, so a start is the lookup of the
// slots its stripe needs. Starts are decided from registered state and issued in the next
// cycle, and every start is queued until the unit's dones come back to release or
// complete its slots.
`include "tsr_det_defs.vh"

module tsr_det_seq (
    input clk,
    input rst_n,

    // Page contexts
    input [`TSR_DET_JOB_BITS-1:0] job_data,
    input page_open,
    input page_close,
    input page_len_err,
    output ctx_avail,
    output [`TSR_DET_CTXS*`TSR_DET_MODE_BITS-1:0] ctx_mode,
    output [`TSR_DET_CTXS*`TSR_DET_TAG_W-1:0] ctx_tag,
    output [`TSR_DET_CTXS-1:0] ctx_closed,
    output [`TSR_DET_CTXS-1:0] ctx_len_err,
    input page_done,
    input page_done_ctx,

    // Raw ring fill
    output [1:0] raw_wr_slot,
    output raw_wr_ok,
    input stripe_done,

    // Equalizer
    input eq_ready,
    output eq_start,
    output eq_start_ctx,
    output [`TSR_DET_STRIPE_W-1:0] eq_start_stripe,
    output eq_start_last,
    output [1:0] eq_start_raw_slot_up,
    output [1:0] eq_start_raw_slot,
    output [1:0] eq_start_raw_slot_down,
    output [`TSR_DET_Z_SLOT_W-1:0] eq_start_z_slot,
    input eq_rd_done,
    input eq_wr_done,

    // Stages, stage s at index s - 1
    input [`TSR_DET_STAGES-1:0] stage_ready,
    output [`TSR_DET_STAGES-1:0] stage_start,
    output [`TSR_DET_STAGES-1:0] stage_start_ctx,
    output [`TSR_DET_STAGES*`TSR_DET_STRIPE_W-1:0] stage_start_stripe,
    output [`TSR_DET_STAGES-1:0] stage_start_last,
    output [`TSR_DET_STAGES*`TSR_DET_Z_SLOT_W-1:0] stage_start_z_slot,
    output [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot_up,
    output [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot,
    output [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot_down,
    output [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_wr_slot,
    input [`TSR_DET_STAGES-1:0] stage_rd_done,
    input [`TSR_DET_STAGES-1:0] stage_wr_done,

    // Output
    input out_ready,
    output out_start,
    output out_start_ctx,
    output [`TSR_DET_STRIPE_W-1:0] out_start_stripe,
    output out_start_last,
    output [`TSR_DET_S_W-1:0] out_start_ring,
    output [`TSR_DET_LLR_SLOT_W-1:0] out_start_slot,
    input out_rd_done
);

  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam TAG_W = `TSR_DET_TAG_W;
  localparam STRIPE_W = `TSR_DET_STRIPE_W;
  localparam STAGES = `TSR_DET_STAGES;
  localparam S_W = `TSR_DET_S_W;
  localparam H_W = `TSR_DET_H_W;
  localparam RAW_SLOTS = `TSR_DET_RAW_SLOTS;
  localparam Z_SLOTS = `TSR_DET_Z_SLOTS;
  localparam Z_SLOT_W = `TSR_DET_Z_SLOT_W;
  localparam LLR_SLOTS = `TSR_DET_LLR_SLOTS;
  localparam LLR_SLOT_W = `TSR_DET_LLR_SLOT_W;

  // Units with a cursor: equalizer, the stages, output
  localparam UNITS = STAGES + 2;
  localparam UNIT_EQ = 0;
  localparam UNIT_OUT = STAGES + 1;

  // Page sequence numbers modulo 4 tell an opened page from the one after it
  localparam SEQ_W = 2;

  // Slot states
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_WRITING = 2'd1;
  localparam [1:0] SLOT_COMPLETE = 2'd2;

  // Queues of started stripes awaiting their dones
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_PTR_W = 2;

  localparam EQ_RD_W = 6;
  localparam EQ_WR_W = Z_SLOT_W;
  localparam STAGE_RD_W = Z_SLOT_W + 2 + 2 * LLR_SLOT_W;
  localparam STAGE_WR_W = LLR_SLOT_W;
  localparam OUT_RD_W = S_W + LLR_SLOT_W;

  localparam [STRIPE_W-1:0] STRIPE_ONE = 1;
  localparam [H_W-1:0] H_ONE = 1;

  integer i;
  integer j;
  genvar s;

  // Page contexts

  reg [`TSR_DET_CTXS-1:0] busy_reg;
  reg alloc_ctx_reg;
  reg input_ctx_reg;
  reg input_open_reg;
  reg [SEQ_W-1:0] open_seq_reg;
  reg [MODE_BITS-1:0] mode_reg[0:`TSR_DET_CTXS-1];
  reg [TAG_W-1:0] tag_reg[0:`TSR_DET_CTXS-1];
  reg [STRIPE_W-1:0] last_stripe_reg[0:`TSR_DET_CTXS-1];
  reg [`TSR_DET_CTXS-1:0] closed_reg;
  reg [`TSR_DET_CTXS-1:0] len_err_reg;

  wire [H_W-1:0] job_h = job_data[`TSR_DET_MODE_H_LSB+:H_W];
  wire [H_W-1:0] job_h_minus_one = job_h - H_ONE;
  wire [STRIPE_W-1:0] job_last_stripe = job_h_minus_one[STRIPE_W+1:2];
  wire [H_W-STRIPE_W-1:0] unused_job_h_bits = {
    job_h_minus_one[H_W-1:STRIPE_W+2], job_h_minus_one[1:0]
  };
  wire close_ctx = input_open_reg ? input_ctx_reg : alloc_ctx_reg;

  // A close and an open in one cycle close the page that was open before, if any
  wire input_open_next = page_open ? !(page_close && !input_open_reg) :
      (page_close ? 1'b0 : input_open_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {`TSR_DET_CTXS{1'b0}};
      alloc_ctx_reg <= 1'b0;
      input_ctx_reg <= 1'b0;
      input_open_reg <= 1'b0;
      open_seq_reg <= {SEQ_W{1'b0}};
      closed_reg <= {`TSR_DET_CTXS{1'b0}};
      len_err_reg <= {`TSR_DET_CTXS{1'b0}};
    end else begin
      if (page_open) begin
        busy_reg[alloc_ctx_reg] <= 1'b1;
        closed_reg[alloc_ctx_reg] <= 1'b0;
        len_err_reg[alloc_ctx_reg] <= 1'b0;
        alloc_ctx_reg <= !alloc_ctx_reg;
        input_ctx_reg <= alloc_ctx_reg;
        open_seq_reg <= open_seq_reg + 1'b1;
      end
      if (page_close) begin
        closed_reg[close_ctx]  <= 1'b1;
        len_err_reg[close_ctx] <= page_len_err;
      end
      if (page_done) begin
        busy_reg[page_done_ctx] <= 1'b0;
      end
      input_open_reg <= input_open_next;
    end
  end

  // Mode, tag and last stripe of a page, loaded only when it opens
  always @(posedge clk) begin
    if (page_open) begin
      mode_reg[alloc_ctx_reg] <= job_data[MODE_BITS-1:0];
      tag_reg[alloc_ctx_reg] <= job_data[MODE_BITS+:TAG_W];
      last_stripe_reg[alloc_ctx_reg] <= job_last_stripe;
    end
  end

  assign ctx_avail = !busy_reg[alloc_ctx_reg];
  assign ctx_mode = {mode_reg[1], mode_reg[0]};
  assign ctx_tag = {tag_reg[1], tag_reg[0]};
  assign ctx_closed = closed_reg;
  assign ctx_len_err = len_err_reg;

  // Unit cursors: the next stripe each unit takes

  reg [UNITS*SEQ_W-1:0] cursor_seq_reg;
  reg [UNITS*STRIPE_W-1:0] cursor_stripe_reg;

  wire [UNITS-1:0] cursor_valid;
  wire [UNITS-1:0] cursor_ctx;
  wire [UNITS-1:0] cursor_first;
  wire [UNITS-1:0] cursor_last;
  wire [UNITS*S_W-1:0] cursor_stages;
  wire [UNITS*STRIPE_W-1:0] cursor_up;
  wire [UNITS*STRIPE_W-1:0] cursor_down;

  generate
    for (s = 0; s < UNITS; s = s + 1) begin : g_cursor
      wire ctx = cursor_seq_reg[s*SEQ_W];
      wire [STRIPE_W-1:0] stripe = cursor_stripe_reg[s*STRIPE_W+:STRIPE_W];
      wire [STRIPE_W-1:0] last_stripe = last_stripe_reg[ctx];

      assign cursor_valid[s] = cursor_seq_reg[s*SEQ_W+:SEQ_W] != open_seq_reg;
      assign cursor_ctx[s] = ctx;
      assign cursor_first[s] = stripe == {STRIPE_W{1'b0}};
      assign cursor_last[s] = stripe == last_stripe;
      assign cursor_stages[s*S_W+:S_W] = mode_reg[ctx][`TSR_DET_MODE_S_LSB+:S_W];
      assign cursor_up[s*STRIPE_W+:STRIPE_W] = stripe - STRIPE_ONE;
      assign cursor_down[s*STRIPE_W+:STRIPE_W] = stripe + STRIPE_ONE;
    end
  endgenerate

  // Ring slot states and tags

  reg [RAW_SLOTS*2-1:0] raw_state_reg;
  reg [RAW_SLOTS-1:0] raw_ctx_reg;
  reg [RAW_SLOTS*STRIPE_W-1:0] raw_stripe_reg;

  reg [Z_SLOTS*2-1:0] z_state_reg;
  reg [Z_SLOTS-1:0] z_ctx_reg;
  reg [Z_SLOTS*STRIPE_W-1:0] z_stripe_reg;
  reg [Z_SLOTS*STAGES-1:0] z_readers_reg;

  reg [STAGES*LLR_SLOTS*2-1:0] llr_state_reg;
  reg [STAGES*LLR_SLOTS-1:0] llr_ctx_reg;
  reg [STAGES*LLR_SLOTS*STRIPE_W-1:0] llr_stripe_reg;

  // Raw ring fill: slots in ring order, reserved for the input while free
  reg [1:0] fill_slot_reg;
  reg fill_ctx_reg;
  reg [STRIPE_W-1:0] fill_stripe_reg;

  wire fill_last = fill_stripe_reg == last_stripe_reg[fill_ctx_reg];

  assign raw_wr_slot = fill_slot_reg;
  assign raw_wr_ok   = raw_state_reg[fill_slot_reg*2+:2] == SLOT_WRITING;

  // Slot lookups

  // Equalizer: raw slots of stripes k - 1, k and k + 1 of its page
  reg [2:0] eq_raw_hit;
  reg [5:0] eq_raw_slots;

  always @(*) begin
    eq_raw_hit   = 3'b000;
    eq_raw_slots = 6'd0;
    for (i = 0; i < RAW_SLOTS; i = i + 1) begin
      if (raw_state_reg[i*2+:2] == SLOT_COMPLETE && raw_ctx_reg[i] == cursor_ctx[UNIT_EQ]) begin
        if (raw_stripe_reg[i*STRIPE_W+:STRIPE_W] == cursor_up[UNIT_EQ*STRIPE_W+:STRIPE_W]) begin
          eq_raw_hit[0] = 1'b1;
          eq_raw_slots[0+:2] = i[1:0];
        end
        if (raw_stripe_reg[i*STRIPE_W+:STRIPE_W] ==
            cursor_stripe_reg[UNIT_EQ*STRIPE_W+:STRIPE_W]) begin
          eq_raw_hit[1] = 1'b1;
          eq_raw_slots[2+:2] = i[1:0];
        end
        if (raw_stripe_reg[i*STRIPE_W+:STRIPE_W] == cursor_down[UNIT_EQ*STRIPE_W+:STRIPE_W]) begin
          eq_raw_hit[2] = 1'b1;
          eq_raw_slots[4+:2] = i[1:0];
        end
      end
    end
  end

  // First free slot of the z ring and of every LLR ring
  reg z_free_any;
  reg [Z_SLOT_W-1:0] z_free_slot;
  reg [STAGES-1:0] llr_free_any;
  reg [STAGES*LLR_SLOT_W-1:0] llr_free_slot;

  always @(*) begin
    z_free_any  = 1'b0;
    z_free_slot = {Z_SLOT_W{1'b0}};
    for (i = Z_SLOTS - 1; i >= 0; i = i - 1) begin
      if (z_state_reg[i*2+:2] == SLOT_FREE) begin
        z_free_any  = 1'b1;
        z_free_slot = i[Z_SLOT_W-1:0];
      end
    end
    llr_free_any  = {STAGES{1'b0}};
    llr_free_slot = {STAGES * LLR_SLOT_W{1'b0}};
    for (j = 0; j < STAGES; j = j + 1) begin
      for (i = LLR_SLOTS - 1; i >= 0; i = i - 1) begin
        if (llr_state_reg[(j*LLR_SLOTS+i)*2+:2] == SLOT_FREE) begin
          llr_free_any[j] = 1'b1;
          llr_free_slot[j*LLR_SLOT_W+:LLR_SLOT_W] = i[LLR_SLOT_W-1:0];
        end
      end
    end
  end

  // Stages: z of stripe k, and the previous ring's stripes k - 1, k and k + 1
  reg [STAGES-1:0] stage_z_hit;
  reg [STAGES*Z_SLOT_W-1:0] stage_z_slot;
  reg [STAGES*3-1:0] stage_prev_hit;
  reg [STAGES*3*LLR_SLOT_W-1:0] stage_prev_slots;

  always @(*) begin
    stage_z_hit = {STAGES{1'b0}};
    stage_z_slot = {STAGES * Z_SLOT_W{1'b0}};
    stage_prev_hit = {STAGES * 3{1'b0}};
    stage_prev_slots = {STAGES * 3 * LLR_SLOT_W{1'b0}};
    for (j = 0; j < STAGES; j = j + 1) begin
      for (i = 0; i < Z_SLOTS; i = i + 1) begin
        if (z_state_reg[i*2+:2] == SLOT_COMPLETE && z_ctx_reg[i] == cursor_ctx[j+1] &&
            z_stripe_reg[i*STRIPE_W+:STRIPE_W] == cursor_stripe_reg[(j+1)*STRIPE_W+:STRIPE_W]) begin
          stage_z_hit[j] = 1'b1;
          stage_z_slot[j*Z_SLOT_W+:Z_SLOT_W] = i[Z_SLOT_W-1:0];
        end
      end
      if (j > 0) begin
        for (i = 0; i < LLR_SLOTS; i = i + 1) begin
          if (llr_state_reg[((j-1)*LLR_SLOTS+i)*2+:2] == SLOT_COMPLETE &&
              llr_ctx_reg[(j-1)*LLR_SLOTS+i] == cursor_ctx[j+1]) begin
            if (llr_stripe_reg[((j-1)*LLR_SLOTS+i)*STRIPE_W+:STRIPE_W] ==
                cursor_up[(j+1)*STRIPE_W+:STRIPE_W]) begin
              stage_prev_hit[j*3] = 1'b1;
              stage_prev_slots[(j*3)*LLR_SLOT_W+:LLR_SLOT_W] = i[LLR_SLOT_W-1:0];
            end
            if (llr_stripe_reg[((j-1)*LLR_SLOTS+i)*STRIPE_W+:STRIPE_W] ==
                cursor_stripe_reg[(j+1)*STRIPE_W+:STRIPE_W]) begin
              stage_prev_hit[j*3+1] = 1'b1;
              stage_prev_slots[(j*3+1)*LLR_SLOT_W+:LLR_SLOT_W] = i[LLR_SLOT_W-1:0];
            end
            if (llr_stripe_reg[((j-1)*LLR_SLOTS+i)*STRIPE_W+:STRIPE_W] ==
                cursor_down[(j+1)*STRIPE_W+:STRIPE_W]) begin
              stage_prev_hit[j*3+2] = 1'b1;
              stage_prev_slots[(j*3+2)*LLR_SLOT_W+:LLR_SLOT_W] = i[LLR_SLOT_W-1:0];
            end
          end
        end
      end
    end
  end

  // Output: stripe k in the ring of its page's last stage
  reg [S_W-1:0] out_ring;
  reg out_hit;
  reg [LLR_SLOT_W-1:0] out_slot;

  always @(*) begin
    out_ring = cursor_stages[UNIT_OUT*S_W+:S_W];
    out_hit  = 1'b0;
    out_slot = {LLR_SLOT_W{1'b0}};
    for (j = 0; j < STAGES; j = j + 1) begin
      for (i = 0; i < LLR_SLOTS; i = i + 1) begin
        if (out_ring == j[S_W-1:0] + 1'b1 && llr_state_reg[(j*LLR_SLOTS+i)*2+:2] == SLOT_COMPLETE &&
            llr_ctx_reg[j*LLR_SLOTS+i] == cursor_ctx[UNIT_OUT] &&
            llr_stripe_reg[(j*LLR_SLOTS+i)*STRIPE_W+:STRIPE_W] ==
            cursor_stripe_reg[UNIT_OUT*STRIPE_W+:STRIPE_W]) begin
          out_hit  = 1'b1;
          out_slot = i[LLR_SLOT_W-1:0];
        end
      end
    end
  end

  // Queues of started stripes

  wire [UNITS-1:0] start;
  wire [UNITS-1:0] rd_queue_room;
  wire [UNITS-1:0] wr_queue_room;
  wire [UNITS-1:0] rd_pop;
  wire [UNITS-1:0] wr_pop;

  reg [EQ_RD_W-1:0] eq_rd_entry;
  reg [EQ_WR_W-1:0] eq_wr_entry;
  reg [STAGES*STAGE_RD_W-1:0] stage_rd_entry;
  reg [STAGES*STAGE_WR_W-1:0] stage_wr_entry;
  reg [OUT_RD_W-1:0] out_rd_entry;

  wire [EQ_RD_W-1:0] eq_rd_head;
  wire [EQ_WR_W-1:0] eq_wr_head;
  wire [STAGES*STAGE_RD_W-1:0] stage_rd_head;
  wire [STAGES*STAGE_WR_W-1:0] stage_wr_head;
  wire [OUT_RD_W-1:0] out_rd_head;

  wire [UNITS*STAGE_RD_W-1:0] rd_entry = {
    {(STAGE_RD_W - OUT_RD_W) {1'b0}},
    out_rd_entry,
    stage_rd_entry,
    {(STAGE_RD_W - EQ_RD_W) {1'b0}},
    eq_rd_entry
  };
  wire [UNITS*STAGE_WR_W-1:0] wr_entry = {
    {STAGE_WR_W{1'b0}}, stage_wr_entry, {(STAGE_WR_W - EQ_WR_W) {1'b0}}, eq_wr_entry
  };
  wire [UNITS*STAGE_RD_W-1:0] rd_head;
  wire [UNITS*STAGE_WR_W-1:0] wr_head;

  assign rd_pop = {out_rd_done, stage_rd_done, eq_rd_done};
  assign wr_pop = {1'b0, stage_wr_done, eq_wr_done};

  generate
    for (s = 0; s < UNITS; s = s + 1) begin : g_queue
      reg [QUEUE_DEPTH*STAGE_RD_W-1:0] rd_data_reg;
      reg [QUEUE_PTR_W-1:0] rd_head_reg;
      reg [QUEUE_PTR_W-1:0] rd_tail_reg;
      reg [QUEUE_PTR_W:0] rd_count_reg;
      reg [QUEUE_DEPTH*STAGE_WR_W-1:0] wr_data_reg;
      reg [QUEUE_PTR_W-1:0] wr_head_reg;
      reg [QUEUE_PTR_W-1:0] wr_tail_reg;
      reg [QUEUE_PTR_W:0] wr_count_reg;

      // The output writes no ring, so only its read queue is used
      wire has_wr = s != UNIT_OUT;

      always @(posedge clk) begin
        if (!rst_n) begin
          rd_head_reg  <= {QUEUE_PTR_W{1'b0}};
          rd_tail_reg  <= {QUEUE_PTR_W{1'b0}};
          rd_count_reg <= {(QUEUE_PTR_W + 1) {1'b0}};
          wr_head_reg  <= {QUEUE_PTR_W{1'b0}};
          wr_tail_reg  <= {QUEUE_PTR_W{1'b0}};
          wr_count_reg <= {(QUEUE_PTR_W + 1) {1'b0}};
        end else begin
          if (start[s]) begin
            rd_tail_reg <= rd_tail_reg + 1'b1;
          end
          if (rd_pop[s]) begin
            rd_head_reg <= rd_head_reg + 1'b1;
          end
          rd_count_reg <= rd_count_reg + {{QUEUE_PTR_W{1'b0}}, start[s]} -
              {{QUEUE_PTR_W{1'b0}}, rd_pop[s]};
          if (start[s] && has_wr) begin
            wr_tail_reg <= wr_tail_reg + 1'b1;
          end
          if (wr_pop[s]) begin
            wr_head_reg <= wr_head_reg + 1'b1;
          end
          wr_count_reg <= wr_count_reg + {{QUEUE_PTR_W{1'b0}}, start[s] && has_wr} -
              {{QUEUE_PTR_W{1'b0}}, wr_pop[s]};
        end
      end

      always @(posedge clk) begin
        if (start[s]) begin
          rd_data_reg[rd_tail_reg*STAGE_RD_W+:STAGE_RD_W] <= rd_entry[s*STAGE_RD_W+:STAGE_RD_W];
          wr_data_reg[wr_tail_reg*STAGE_WR_W+:STAGE_WR_W] <= wr_entry[s*STAGE_WR_W+:STAGE_WR_W];
        end
      end

      assign rd_head[s*STAGE_RD_W+:STAGE_RD_W] = rd_data_reg[rd_head_reg*STAGE_RD_W+:STAGE_RD_W];
      assign wr_head[s*STAGE_WR_W+:STAGE_WR_W] = wr_data_reg[wr_head_reg*STAGE_WR_W+:STAGE_WR_W];
      assign rd_queue_room[s] = rd_count_reg != QUEUE_DEPTH;
      assign wr_queue_room[s] = wr_count_reg != QUEUE_DEPTH;
    end
  endgenerate

  wire [UNITS*STAGE_RD_W-1:0] unused_rd_head = rd_head;
  wire [UNITS*STAGE_WR_W-1:0] unused_wr_head = wr_head;

  assign eq_rd_head = rd_head[UNIT_EQ*STAGE_RD_W+:EQ_RD_W];
  assign eq_wr_head = wr_head[UNIT_EQ*STAGE_WR_W+:EQ_WR_W];
  assign stage_rd_head = rd_head[STAGE_RD_W+:STAGES*STAGE_RD_W];
  assign stage_wr_head = wr_head[STAGE_WR_W+:STAGES*STAGE_WR_W];
  assign out_rd_head = rd_head[UNIT_OUT*STAGE_RD_W+:OUT_RD_W];

  // Start decisions

  reg [UNITS-1:0] go_reg;
  reg [UNITS-1:0] condition;
  reg [STAGES-1:0] skip;

  // Slots picked with a decision, used by the start in the next cycle
  reg [5:0] eq_raw_slots_reg;
  reg [Z_SLOT_W-1:0] eq_z_slot_reg;
  reg [STAGES*Z_SLOT_W-1:0] stage_z_slot_reg;
  reg [STAGES*3*LLR_SLOT_W-1:0] stage_prev_slots_reg;
  reg [STAGES*LLR_SLOT_W-1:0] stage_wr_slot_reg;
  reg [LLR_SLOT_W-1:0] out_slot_reg;

  always @(*) begin
    condition[UNIT_EQ] = cursor_valid[UNIT_EQ] && eq_raw_hit[1] &&
        (cursor_first[UNIT_EQ] || eq_raw_hit[0]) && (cursor_last[UNIT_EQ] || eq_raw_hit[2]) &&
        z_free_any && rd_queue_room[UNIT_EQ] && wr_queue_room[UNIT_EQ];

    for (j = 0; j < STAGES; j = j + 1) begin
      skip[j] = cursor_valid[j+1] && cursor_stages[(j+1)*S_W+:S_W] <= j[S_W-1:0];
      condition[j+1] = cursor_valid[j+1] && !skip[j] && stage_z_hit[j] &&
          (j == 0 || ((cursor_first[j+1] || stage_prev_hit[j*3]) && stage_prev_hit[j*3+1] &&
          (cursor_last[j+1] || stage_prev_hit[j*3+2]))) &&
          llr_free_any[j] && rd_queue_room[j+1] && wr_queue_room[j+1];
    end

    condition[UNIT_OUT] = cursor_valid[UNIT_OUT] && out_hit && rd_queue_room[UNIT_OUT];
  end

  assign start = go_reg & {out_ready, stage_ready, eq_ready};

  always @(posedge clk) begin
    if (!rst_n) begin
      go_reg <= {UNITS{1'b0}};
    end else begin
      go_reg <= condition & ~start;
    end
  end

  always @(posedge clk) begin
    if (condition[UNIT_EQ]) begin
      eq_raw_slots_reg <= eq_raw_slots;
      eq_z_slot_reg <= z_free_slot;
    end
    for (j = 0; j < STAGES; j = j + 1) begin
      if (condition[j+1]) begin
        stage_z_slot_reg[j*Z_SLOT_W+:Z_SLOT_W] <= stage_z_slot[j*Z_SLOT_W+:Z_SLOT_W];
        stage_prev_slots_reg[j*3*LLR_SLOT_W+:3*LLR_SLOT_W] <=
            stage_prev_slots[j*3*LLR_SLOT_W+:3*LLR_SLOT_W];
        stage_wr_slot_reg[j*LLR_SLOT_W+:LLR_SLOT_W] <= llr_free_slot[j*LLR_SLOT_W+:LLR_SLOT_W];
      end
    end
    if (condition[UNIT_OUT]) begin
      out_slot_reg <= out_slot;
    end
  end

  wire [UNITS-1:0] cursor_skip = {1'b0, skip, 1'b0};

  // Cursors step on a start and jump to the next page after its last stripe or a skip
  always @(posedge clk) begin
    if (!rst_n) begin
      cursor_seq_reg <= {UNITS * SEQ_W{1'b0}};
      cursor_stripe_reg <= {UNITS * STRIPE_W{1'b0}};
    end else begin
      for (j = 0; j < UNITS; j = j + 1) begin
        if ((start[j] && cursor_last[j]) || cursor_skip[j]) begin
          cursor_seq_reg[j*SEQ_W+:SEQ_W] <= cursor_seq_reg[j*SEQ_W+:SEQ_W] + 1'b1;
          cursor_stripe_reg[j*STRIPE_W+:STRIPE_W] <= {STRIPE_W{1'b0}};
        end else if (start[j]) begin
          cursor_stripe_reg[j*STRIPE_W+:STRIPE_W] <= cursor_down[j*STRIPE_W+:STRIPE_W];
        end
      end
    end
  end

  // Start ports
  assign eq_start = start[UNIT_EQ];
  assign eq_start_ctx = cursor_ctx[UNIT_EQ];
  assign eq_start_stripe = cursor_stripe_reg[UNIT_EQ*STRIPE_W+:STRIPE_W];
  assign eq_start_last = cursor_last[UNIT_EQ];
  assign eq_start_raw_slot_up = eq_raw_slots_reg[0+:2];
  assign eq_start_raw_slot = eq_raw_slots_reg[2+:2];
  assign eq_start_raw_slot_down = eq_raw_slots_reg[4+:2];
  assign eq_start_z_slot = eq_z_slot_reg;

  assign stage_start = start[STAGES:1];
  assign stage_start_ctx = cursor_ctx[STAGES:1];
  assign stage_start_stripe = cursor_stripe_reg[STRIPE_W+:STAGES*STRIPE_W];
  assign stage_start_last = cursor_last[STAGES:1];
  assign stage_start_z_slot = stage_z_slot_reg;
  assign stage_start_wr_slot = stage_wr_slot_reg;

  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage_port
      assign stage_start_prev_slot_up[s*LLR_SLOT_W+:LLR_SLOT_W] =
          stage_prev_slots_reg[(s*3)*LLR_SLOT_W+:LLR_SLOT_W];
      assign stage_start_prev_slot[s*LLR_SLOT_W+:LLR_SLOT_W] =
          stage_prev_slots_reg[(s*3+1)*LLR_SLOT_W+:LLR_SLOT_W];
      assign stage_start_prev_slot_down[s*LLR_SLOT_W+:LLR_SLOT_W] =
          stage_prev_slots_reg[(s*3+2)*LLR_SLOT_W+:LLR_SLOT_W];
    end
  endgenerate

  assign out_start = start[UNIT_OUT];
  assign out_start_ctx = cursor_ctx[UNIT_OUT];
  assign out_start_stripe = cursor_stripe_reg[UNIT_OUT*STRIPE_W+:STRIPE_W];
  assign out_start_last = cursor_last[UNIT_OUT];
  assign out_start_ring = out_ring;
  assign out_start_slot = out_slot_reg;

  // Queue entries of a start
  always @(*) begin
    eq_rd_entry = {
      cursor_first[UNIT_EQ], cursor_last[UNIT_EQ], eq_raw_slots_reg[2+:2], eq_raw_slots_reg[0+:2]
    };
    eq_wr_entry = eq_z_slot_reg;
    for (j = 0; j < STAGES; j = j + 1) begin
      stage_rd_entry[j*STAGE_RD_W+:STAGE_RD_W] = {
        stage_z_slot_reg[j*Z_SLOT_W+:Z_SLOT_W],
        cursor_first[j+1],
        cursor_last[j+1],
        stage_prev_slots_reg[(j*3+1)*LLR_SLOT_W+:LLR_SLOT_W],
        stage_prev_slots_reg[(j*3)*LLR_SLOT_W+:LLR_SLOT_W]
      };
      stage_wr_entry[j*STAGE_WR_W+:STAGE_WR_W] = stage_wr_slot_reg[j*LLR_SLOT_W+:LLR_SLOT_W];
    end
    out_rd_entry = {out_ring, out_slot_reg};
  end

  // Slot state updates

  reg [RAW_SLOTS*2-1:0] raw_state_next;
  reg [Z_SLOTS*2-1:0] z_state_next;
  reg [Z_SLOTS*STAGES-1:0] z_readers_next;
  reg [STAGES*LLR_SLOTS*2-1:0] llr_state_next;
  reg [Z_SLOTS*STAGES-1:0] z_read_clear;
  reg [STAGES*LLR_SLOTS-1:0] next_stage_release;

  // Head entries of the read queues, by field
  wire eq_head_first = eq_rd_head[5];
  wire eq_head_last = eq_rd_head[4];
  wire [1:0] eq_head_slot = eq_rd_head[2+:2];
  wire [1:0] eq_head_slot_up = eq_rd_head[0+:2];

  wire [Z_SLOT_W-1:0] eq_head_z_slot = eq_wr_head;

  always @(*) begin
    raw_state_next = raw_state_reg;
    z_state_next   = z_state_reg;
    z_readers_next = z_readers_reg;
    llr_state_next = llr_state_reg;

    // Raw ring: reserve the fill slot, complete it, release behind the equalizer
    for (i = 0; i < RAW_SLOTS; i = i + 1) begin
      if (fill_slot_reg == i[1:0] && raw_state_reg[i*2+:2] == SLOT_FREE) begin
        raw_state_next[i*2+:2] = SLOT_WRITING;
      end
      if (fill_slot_reg == i[1:0] && stripe_done) begin
        raw_state_next[i*2+:2] = SLOT_COMPLETE;
      end
      if (eq_rd_done && ((!eq_head_first && eq_head_slot_up == i[1:0]) ||
                         (eq_head_last && eq_head_slot == i[1:0]))) begin
        raw_state_next[i*2+:2] = SLOT_FREE;
      end
    end

    // z ring: the equalizer writes, and the page's stages read until none is left
    for (i = 0; i < Z_SLOTS; i = i + 1) begin
      if (eq_start && eq_z_slot_reg == i[Z_SLOT_W-1:0]) begin
        z_state_next[i*2+:2] = SLOT_WRITING;
        for (j = 0; j < STAGES; j = j + 1) begin
          z_readers_next[i*STAGES+j] = cursor_stages[UNIT_EQ*S_W+:S_W] > j[S_W-1:0];
        end
      end
      if (eq_wr_done && eq_head_z_slot == i[Z_SLOT_W-1:0]) begin
        z_state_next[i*2+:2] = SLOT_COMPLETE;
      end
      for (j = 0; j < STAGES; j = j + 1) begin
        z_read_clear[i*STAGES+j] = stage_rd_done[j] &&
            stage_rd_head[j*STAGE_RD_W+STAGE_RD_W-Z_SLOT_W+:Z_SLOT_W] == i[Z_SLOT_W-1:0];
      end
      if (z_read_clear[i*STAGES+:STAGES] != {STAGES{1'b0}}) begin
        z_readers_next[i*STAGES+:STAGES] = z_readers_reg[i*STAGES+:STAGES] &
            ~z_read_clear[i*STAGES+:STAGES];
        if (z_readers_next[i*STAGES+:STAGES] == {STAGES{1'b0}}) begin
          z_state_next[i*2+:2] = SLOT_FREE;
        end
      end
    end

    // LLR rings: written by their stage, released by the next stage or the output
    for (j = 0; j < STAGES; j = j + 1) begin
      for (i = 0; i < LLR_SLOTS; i = i + 1) begin
        if (stage_start[j] &&
            stage_wr_slot_reg[j*LLR_SLOT_W+:LLR_SLOT_W] == i[LLR_SLOT_W-1:0]) begin
          llr_state_next[(j*LLR_SLOTS+i)*2+:2] = SLOT_WRITING;
        end
        if (stage_wr_done[j] && stage_wr_head[j*STAGE_WR_W+:STAGE_WR_W] == i[LLR_SLOT_W-1:0]) begin
          llr_state_next[(j*LLR_SLOTS+i)*2+:2] = SLOT_COMPLETE;
        end
        if (j < STAGES - 1 && next_stage_release[j*LLR_SLOTS+i]) begin
          llr_state_next[(j*LLR_SLOTS+i)*2+:2] = SLOT_FREE;
        end
        if (out_rd_done && out_rd_head[LLR_SLOT_W+:S_W] == j[S_W-1:0] + 1'b1 &&
            out_rd_head[0+:LLR_SLOT_W] == i[LLR_SLOT_W-1:0]) begin
          llr_state_next[(j*LLR_SLOTS+i)*2+:2] = SLOT_FREE;
        end
      end
    end
  end

  // Slots of ring s released by stage s + 1: stripe k - 1, and stripe k too at the last stripe
  always @(*) begin
    next_stage_release = {STAGES * LLR_SLOTS{1'b0}};
    for (j = 1; j < STAGES; j = j + 1) begin
      for (i = 0; i < LLR_SLOTS; i = i + 1) begin
        next_stage_release[(j-1)*LLR_SLOTS+i] = stage_rd_done[j] && (
            (!stage_rd_head[j*STAGE_RD_W+2*LLR_SLOT_W+1] &&
             stage_rd_head[j*STAGE_RD_W+:LLR_SLOT_W] == i[LLR_SLOT_W-1:0]) ||
            (stage_rd_head[j*STAGE_RD_W+2*LLR_SLOT_W] &&
             stage_rd_head[j*STAGE_RD_W+LLR_SLOT_W+:LLR_SLOT_W] == i[LLR_SLOT_W-1:0]));
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_state_reg <= {RAW_SLOTS * 2{1'b0}};
      z_state_reg <= {Z_SLOTS * 2{1'b0}};
      z_readers_reg <= {Z_SLOTS * STAGES{1'b0}};
      llr_state_reg <= {STAGES * LLR_SLOTS * 2{1'b0}};
      fill_slot_reg <= 2'd0;
      fill_ctx_reg <= 1'b0;
      fill_stripe_reg <= {STRIPE_W{1'b0}};
    end else begin
      raw_state_reg <= raw_state_next;
      z_state_reg   <= z_state_next;
      z_readers_reg <= z_readers_next;
      llr_state_reg <= llr_state_next;
      if (stripe_done) begin
        fill_slot_reg <= fill_slot_reg + 1'b1;
        if (fill_last) begin
          fill_ctx_reg <= !fill_ctx_reg;
          fill_stripe_reg <= {STRIPE_W{1'b0}};
        end else begin
          fill_stripe_reg <= fill_stripe_reg + STRIPE_ONE;
        end
      end
    end
  end

  // Tags, written with the slot's stripe
  always @(posedge clk) begin
    for (i = 0; i < RAW_SLOTS; i = i + 1) begin
      if (stripe_done && fill_slot_reg == i[1:0]) begin
        raw_ctx_reg[i] <= fill_ctx_reg;
        raw_stripe_reg[i*STRIPE_W+:STRIPE_W] <= fill_stripe_reg;
      end
    end
    for (i = 0; i < Z_SLOTS; i = i + 1) begin
      if (eq_start && eq_z_slot_reg == i[Z_SLOT_W-1:0]) begin
        z_ctx_reg[i] <= cursor_ctx[UNIT_EQ];
        z_stripe_reg[i*STRIPE_W+:STRIPE_W] <= cursor_stripe_reg[UNIT_EQ*STRIPE_W+:STRIPE_W];
      end
    end
    for (j = 0; j < STAGES; j = j + 1) begin
      for (i = 0; i < LLR_SLOTS; i = i + 1) begin
        if (stage_start[j] &&
            stage_wr_slot_reg[j*LLR_SLOT_W+:LLR_SLOT_W] == i[LLR_SLOT_W-1:0]) begin
          llr_ctx_reg[j*LLR_SLOTS+i] <= cursor_ctx[j+1];
          llr_stripe_reg[(j*LLR_SLOTS+i)*STRIPE_W+:STRIPE_W] <=
              cursor_stripe_reg[(j+1)*STRIPE_W+:STRIPE_W];
        end
      end
    end
  end

endmodule
