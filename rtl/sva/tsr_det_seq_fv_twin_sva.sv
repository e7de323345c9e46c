`include "tsr_det_defs.vh"

// Ring ownership and bank freedom of every ring slot, the simulation twin of the sequencer proof
module tsr_det_seq_fv_twin_sva (
    input logic clk,
    input logic rst_n,

    input logic page_open,
    input logic alloc_ctx,
    input logic [`TSR_DET_JOB_BITS-1:0] job_data,
    input logic page_done,
    input logic page_done_ctx,
    input logic [`TSR_DET_CTXS-1:0] ctx_closed,

    input logic [1:0] raw_wr_slot,
    input logic raw_wr_ok,
    input logic stripe_done,

    input logic eq_start,
    input logic eq_start_ctx,
    input logic [`TSR_DET_STRIPE_W-1:0] eq_start_stripe,
    input logic [1:0] eq_start_raw_slot_up,
    input logic [1:0] eq_start_raw_slot,
    input logic [1:0] eq_start_raw_slot_down,
    input logic [`TSR_DET_Z_SLOT_W-1:0] eq_start_z_slot,
    input logic eq_rd_done,
    input logic eq_wr_done,

    input logic [`TSR_DET_STAGES-1:0] stage_start,
    input logic [`TSR_DET_STAGES-1:0] stage_start_ctx,
    input logic [`TSR_DET_STAGES*`TSR_DET_STRIPE_W-1:0] stage_start_stripe,
    input logic [`TSR_DET_STAGES*`TSR_DET_Z_SLOT_W-1:0] stage_start_z_slot,
    input logic [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot_up,
    input logic [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot,
    input logic [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_prev_slot_down,
    input logic [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] stage_start_wr_slot,
    input logic [`TSR_DET_STAGES-1:0] stage_rd_done,
    input logic [`TSR_DET_STAGES-1:0] stage_wr_done,

    input logic out_start,
    input logic out_start_ctx,
    input logic [`TSR_DET_STRIPE_W-1:0] out_start_stripe,
    input logic [`TSR_DET_S_W-1:0] out_start_ring,
    input logic [`TSR_DET_LLR_SLOT_W-1:0] out_start_slot,
    input logic out_rd_done,

    // Ring ports
    input logic [1:0] raw_wr_en,
    input logic [2*`TSR_DET_RAW_BANK_W-1:0] raw_wr_bank,
    input logic [2*`TSR_DET_STRIPE_ROWS-1:0] raw_rd_en,
    input logic [2*`TSR_DET_STRIPE_ROWS*`TSR_DET_RAW_BANK_W-1:0] raw_rd_bank,
    input logic z_wr_en,
    input logic [`TSR_DET_Z_SLOT_W-1:0] z_wr_slot,
    input logic [`TSR_DET_STAGES-1:0] z_rd_en,
    input logic [`TSR_DET_STAGES*`TSR_DET_Z_SLOT_W-1:0] z_rd_slot,
    input logic [`TSR_DET_STAGES-1:0] llr_wr_en,
    input logic [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] llr_wr_slot,
    input logic [(`TSR_DET_STAGES-1)*3-1:0] next_rd_en,
    input logic [(`TSR_DET_STAGES-1)*3*`TSR_DET_LLR_SLOT_W-1:0] next_rd_slot,
    input logic [`TSR_DET_STAGES-1:0] out_rd_en,
    input logic [`TSR_DET_STAGES*`TSR_DET_LLR_SLOT_W-1:0] out_rd_slot
);

  localparam int SW = `TSR_DET_STRIPE_W;
  localparam int ZW = `TSR_DET_Z_SLOT_W;
  localparam int LW = `TSR_DET_LLR_SLOT_W;
  localparam int BW = `TSR_DET_RAW_BANK_W;
  localparam int UNITS = 5;
  localparam int RINGS = 5;
  localparam int NO_UNIT = UNITS;
  localparam int INPUT = UNITS;

  // Rings: 0 raw, 1 z, 2 to 4 the LLR rings of stages 1 to 3
  localparam int SLOTS[RINGS] = '{4, 8, 5, 5, 5};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A read port of a started stripe: the slot and the stripe it must hold
  typedef struct {
    int   ring;
    int   slot;
    logic ctx;
    int   stripe;
  } port_t;

  typedef struct {
    port_t port[4];
    int n;
    logic ctx;
    logic last;
  } entry_t;

  // Pages
  int last_stripe[2];
  int stages[2];
  logic [1:0] busy;
  logic [1:0] filled;
  logic [1:0] sent;
  logic fill_ctx;
  int fill_stripe;
  logic hold;
  int hold_slot;

  // Units: read order with the ports of every started stripe, and write order with the slot
  entry_t rd_q[UNITS][$];
  int wr_q[UNITS][$];

  // Slot contents
  logic complete[RINGS][8];
  logic writing[RINGS][8];
  logic content_ctx[RINGS][8];
  int content_stripe[RINGS][8];
  int reads[RINGS][8];
  int expected[RINGS][8];

  function automatic int mode_h();
    return job_data[`TSR_DET_MODE_H_LSB+:`TSR_DET_H_W];
  endfunction

  function automatic void add_port(inout entry_t e, input int ring, input int slot, input logic c,
                                   input int stripe);
    e.port[e.n].ring = ring;
    e.port[e.n].slot = slot;
    e.port[e.n].ctx = c;
    e.port[e.n].stripe = stripe;
    e.n++;
  endfunction

  // Ports of a start of unit u in this cycle
  function automatic entry_t start_entry(input int u);
    entry_t e;
    logic c;
    int k;
    e.n = 0;
    if (u == 0) begin
      c = eq_start_ctx;
      k = eq_start_stripe;
      if (k > 0) add_port(e, 0, eq_start_raw_slot_up, c, k - 1);
      add_port(e, 0, eq_start_raw_slot, c, k);
      if (k < last_stripe[c]) add_port(e, 0, eq_start_raw_slot_down, c, k + 1);
    end else if (u < 4) begin
      c = stage_start_ctx[u-1];
      k = stage_start_stripe[(u-1)*SW+:SW];
      add_port(e, 1, stage_start_z_slot[(u-1)*ZW+:ZW], c, k);
      if (u > 1) begin
        if (k > 0) add_port(e, u, stage_start_prev_slot_up[(u-1)*LW+:LW], c, k - 1);
        add_port(e, u, stage_start_prev_slot[(u-1)*LW+:LW], c, k);
        if (k < last_stripe[c]) add_port(e, u, stage_start_prev_slot_down[(u-1)*LW+:LW], c, k + 1);
      end
    end else begin
      c = out_start_ctx;
      k = out_start_stripe;
      add_port(e, out_start_ring + 1, out_start_slot, c, k);
    end
    e.ctx  = c;
    e.last = k == last_stripe[c];
    return e;
  endfunction

  wire [UNITS-1:0] start = {out_start, stage_start, eq_start};
  wire [UNITS-1:0] rd_done = {out_rd_done, stage_rd_done, eq_rd_done};
  wire [UNITS-1:0] wr_done = {1'b0, stage_wr_done, eq_wr_done};
  wire take = !hold && raw_wr_ok;

  // Events of this cycle
  logic bad_tag;
  logic write_held;
  logic write_unread;
  logic write_twice;
  logic two_access;
  logic stray_read;
  logic stray_write;
  int holders[RINGS][8];
  int head_holds[RINGS][8];

  // Ring and slot of a writer start, -1 for none
  function automatic int write_ring(input int u);
    return u == 0 ? 1 : (u < 4 ? u + 1 : -1);
  endfunction

  function automatic int write_slot(input int u);
    return u == 0 ? eq_start_z_slot : stage_start_wr_slot[(u-1)*LW+:LW];
  endfunction

  // Is slot s of ring r among the ports of the stripe unit u reads now
  function automatic logic head_reads(input int u, input int r, input int s);
    if (rd_q[u].size() == 0) return 1'b0;
    for (int i = 0; i < rd_q[u][0].n; i++) begin
      if (rd_q[u][0].port[i].ring == r && rd_q[u][0].port[i].slot == s) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_comb begin
    entry_t e;
    int r;
    int s;
    bad_tag = 1'b0;
    write_held = 1'b0;
    write_unread = 1'b0;
    write_twice = 1'b0;
    two_access = 1'b0;
    stray_read = 1'b0;
    stray_write = 1'b0;
    for (int i = 0; i < RINGS; i++) begin
      for (int j = 0; j < 8; j++) begin
        holders[i][j] = 0;
        head_holds[i][j] = 0;
      end
    end
    for (int u = 0; u < UNITS; u++) begin
      for (int q = 0; q < rd_q[u].size(); q++) begin
        for (int i = 0; i < rd_q[u][q].n; i++) begin
          holders[rd_q[u][q].port[i].ring][rd_q[u][q].port[i].slot]++;
          if (q == 0) head_holds[rd_q[u][q].port[i].ring][rd_q[u][q].port[i].slot]++;
        end
      end
    end

    // Readers take only the complete stripe they want
    for (int u = 0; u < UNITS; u++) begin
      if (start[u]) begin
        e = start_entry(u);
        for (int i = 0; i < e.n; i++) begin
          r = e.port[i].ring;
          s = e.port[i].slot;
          if (!complete[r][s] || content_ctx[r][s] != e.port[i].ctx ||
              content_stripe[r][s] != e.port[i].stripe) begin
            bad_tag = 1'b1;
          end
        end
      end
    end

    // Writers take only a slot nobody holds, after every read of its stripe
    for (int u = 0; u < 4; u++) begin
      if (start[u]) begin
        r = write_ring(u);
        s = write_slot(u);
        if (holders[r][s] != 0) write_held = 1'b1;
        if (complete[r][s] && reads[r][s] != expected[r][s]) write_unread = 1'b1;
        if (writing[r][s]) write_twice = 1'b1;
      end
    end
    if (take) begin
      if (holders[0][raw_wr_slot] != 0) write_held = 1'b1;
      if (complete[0][raw_wr_slot] && reads[0][raw_wr_slot] != expected[0][raw_wr_slot]) begin
        write_unread = 1'b1;
      end
      if (writing[0][raw_wr_slot]) write_twice = 1'b1;
    end

    // One reader or writer at a slot's RAM port in a cycle
    for (int i = 0; i < RINGS; i++) begin
      for (int j = 0; j < SLOTS[i]; j++) begin
        if (head_holds[i][j] + (i == 0 ? (hold && hold_slot == j) :
            (i == 1 ? (wr_q[0].size() > 0 && wr_q[0][0] == j) :
            (wr_q[i-1].size() > 0 && wr_q[i-1][0] == j))) > 1) begin
          two_access = 1'b1;
        end
      end
    end

    // Every ring access comes from the stripe a unit reads or writes now
    for (int p = 0; p < 2 * `TSR_DET_STRIPE_ROWS; p++) begin
      if (raw_rd_en[p] && !head_reads(0, 0, raw_rd_bank[p*BW+1+:BW-1])) stray_read = 1'b1;
    end
    for (int j = 0; j < 3; j++) begin
      if (z_rd_en[j] && !head_reads(j + 1, 1, z_rd_slot[j*ZW+:ZW])) stray_read = 1'b1;
      if (out_rd_en[j] && !head_reads(4, j + 2, out_rd_slot[j*LW+:LW])) stray_read = 1'b1;
    end
    for (int j = 0; j < 2; j++) begin
      for (int p = 0; p < 3; p++) begin
        if (next_rd_en[j*3+p] && !head_reads(j + 2, j + 2, next_rd_slot[(j*3+p)*LW+:LW])) begin
          stray_read = 1'b1;
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (raw_wr_en[p] && !(hold && raw_wr_bank[p*BW+1+:BW-1] == hold_slot)) stray_write = 1'b1;
    end
    if (z_wr_en && !(wr_q[0].size() > 0 && wr_q[0][0] == z_wr_slot)) stray_write = 1'b1;
    for (int j = 0; j < 3; j++) begin
      if (llr_wr_en[j] && !(wr_q[j+1].size() > 0 && wr_q[j+1][0] == llr_wr_slot[j*LW+:LW])) begin
        stray_write = 1'b1;
      end
    end
  end

  // Model state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 2'b00;
      filled <= 2'b00;
      sent <= 2'b00;
      fill_ctx <= 1'b0;
      fill_stripe <= 0;
      hold <= 1'b0;
      for (int u = 0; u < UNITS; u++) begin
        rd_q[u].delete();
        wr_q[u].delete();
      end
      for (int i = 0; i < RINGS; i++) begin
        for (int j = 0; j < 8; j++) begin
          complete[i][j] <= 1'b0;
          writing[i][j] <= 1'b0;
          reads[i][j] <= 0;
        end
      end
    end else begin
      if (page_open) begin
        busy[alloc_ctx] <= 1'b1;
        filled[alloc_ctx] <= 1'b0;
        sent[alloc_ctx] <= 1'b0;
        last_stripe[alloc_ctx] <= (mode_h() - 1) / 4;
        stages[alloc_ctx] <= job_data[`TSR_DET_MODE_S_LSB+:`TSR_DET_S_W];
      end
      if (page_done) busy[page_done_ctx] <= 1'b0;

      // Input fill
      if (take) begin
        hold <= 1'b1;
        hold_slot <= raw_wr_slot;
        writing[0][raw_wr_slot] <= 1'b1;
        complete[0][raw_wr_slot] <= 1'b0;
      end else if (stripe_done) begin
        hold <= 1'b0;
      end
      if (stripe_done) begin
        writing[0][hold_slot] <= 1'b0;
        complete[0][hold_slot] <= 1'b1;
        content_ctx[0][hold_slot] <= fill_ctx;
        content_stripe[0][hold_slot] <= fill_stripe;
        reads[0][hold_slot] <= 0;
        expected[0][hold_slot] <= (fill_stripe > 0) + 1 + (fill_stripe < last_stripe[fill_ctx]);
        if (fill_stripe == last_stripe[fill_ctx]) begin
          filled[fill_ctx] <= 1'b1;
          fill_ctx <= !fill_ctx;
          fill_stripe <= 0;
        end else begin
          fill_stripe <= fill_stripe + 1;
        end
      end

      // Reads counted at the start that takes them
      for (int u = 0; u < UNITS; u++) begin
        if (start[u]) begin
          entry_t e;
          e = start_entry(u);
          for (int i = 0; i < e.n; i++) reads[e.port[i].ring][e.port[i].slot]++;
        end
      end

      // Unit queues and writes
      for (int u = 0; u < UNITS; u++) begin
        if (rd_done[u] && rd_q[u].size() > 0) begin
          if (u == 4 && rd_q[u][0].last) sent[rd_q[u][0].ctx] <= 1'b1;
          void'(rd_q[u].pop_front());
        end
        if (wr_done[u] && wr_q[u].size() > 0) begin
          int   r;
          int   s;
          logic c;
          int   k;
          r = write_ring(u);
          s = wr_q[u][0];
          c = content_ctx[r][s];
          k = content_stripe[r][s];
          writing[r][s] <= 1'b0;
          complete[r][s] <= 1'b1;
          reads[r][s] <= 0;
          if (u == 0) expected[r][s] <= stages[c];
          else if (stages[c] > u) expected[r][s] <= (k > 0) + 1 + (k < last_stripe[c]);
          else expected[r][s] <= 1;
          void'(wr_q[u].pop_front());
        end
        if (start[u]) begin
          rd_q[u].push_back(start_entry(u));
          if (u < 4) begin
            int r;
            int s;
            r = write_ring(u);
            s = write_slot(u);
            wr_q[u].push_back(s);
            writing[r][s] <= 1'b1;
            complete[r][s] <= 1'b0;
            content_ctx[r][s] <= u == 0 ? eq_start_ctx : stage_start_ctx[u-1];
            content_stripe[r][s] <= u == 0 ? eq_start_stripe : stage_start_stripe[(u-1)*SW+:SW];
          end
        end
      end
    end
  end

  a_read_complete :
  assert property (!bad_tag)
  else $error("a unit was started on a ring slot that does not hold its complete stripe");

  a_write_unheld :
  assert property (!write_held)
  else $error("a ring slot was given to its writer while a reader holds it");

  a_write_all_read :
  assert property (!write_unread)
  else $error("a ring slot was given to its writer before every read of its stripe");

  a_write_once :
  assert property (!write_twice)
  else $error("a ring slot was given to its writer while its last write was pending");

  a_one_access :
  assert property (!two_access)
  else $error("two units may reach one ring slot in a cycle");

  // The proof's unit model: reads only from the stripe at the head, writes only to the slot at
  // the head of the write order, and stripe_done and page_done only where the model allows them
  a_head_reads :
  assert property (!stray_read)
  else $error("a unit read a ring slot outside the stripe it is reading");

  a_head_writes :
  assert property (!stray_write)
  else $error("a unit wrote a ring slot outside the stripe it is writing");

  a_stripe_done_model :
  assert property (stripe_done |-> hold && busy[fill_ctx] && !filled[fill_ctx])
  else $error("stripe_done outside the input model of the proof");

  a_page_done_model :
  assert property (page_done |-> busy[page_done_ctx] && sent[page_done_ctx] &&
      ctx_closed[page_done_ctx])
  else $error("page_done before the output read the page's last stripe");

endmodule

bind tsr_det_top tsr_det_seq_fv_twin_sva u_seq_fv_twin_sva (
    .clk(clk),
    .rst_n(rst_n),
    .page_open(page_open),
    .alloc_ctx(u_seq.alloc_ctx_reg),
    .job_data(job_data),
    .page_done(page_done),
    .page_done_ctx(page_done_ctx),
    .ctx_closed(ctx_closed),
    .raw_wr_slot(raw_wr_slot),
    .raw_wr_ok(raw_wr_ok),
    .stripe_done(stripe_done),
    .eq_start(eq_start),
    .eq_start_ctx(eq_start_ctx),
    .eq_start_stripe(eq_start_stripe),
    .eq_start_raw_slot_up(eq_start_raw_slot_up),
    .eq_start_raw_slot(eq_start_raw_slot),
    .eq_start_raw_slot_down(eq_start_raw_slot_down),
    .eq_start_z_slot(eq_start_z_slot),
    .eq_rd_done(eq_rd_done),
    .eq_wr_done(eq_wr_done),
    .stage_start(stage_start),
    .stage_start_ctx(stage_start_ctx),
    .stage_start_stripe(stage_start_stripe),
    .stage_start_z_slot(stage_start_z_slot),
    .stage_start_prev_slot_up(stage_start_prev_slot_up),
    .stage_start_prev_slot(stage_start_prev_slot),
    .stage_start_prev_slot_down(stage_start_prev_slot_down),
    .stage_start_wr_slot(stage_start_wr_slot),
    .stage_rd_done(stage_rd_done),
    .stage_wr_done(stage_wr_done),
    .out_start(out_start),
    .out_start_ctx(out_start_ctx),
    .out_start_stripe(out_start_stripe),
    .out_start_ring(out_start_ring),
    .out_start_slot(out_start_slot),
    .out_rd_done(out_rd_done),
    .raw_wr_en(raw_wr_en),
    .raw_wr_bank(raw_wr_bank),
    .raw_rd_en(raw_rd_en),
    .raw_rd_bank(raw_rd_bank),
    .z_wr_en(z_wr_en),
    .z_wr_slot(z_wr_slot),
    .z_rd_en(z_rd_en),
    .z_rd_slot(z_rd_slot),
    .llr_wr_en(llr_wr_en),
    .llr_wr_slot(llr_wr_slot),
    .next_rd_en(next_rd_en),
    .next_rd_slot(next_rd_slot),
    .out_rd_en(out_rd_en),
    .out_rd_slot(out_rd_slot)
);
