// Formal model of one unit's started stripes, as the sequencer's handshake promises them

// A unit reads its started stripes one after the other and finishes their writes in the same
// order. We keep every started stripe until its write is done (its read, for the output), oldest
// at entry 0, with its page context and stripe, how many of its read ports name the watched slot
// and whether it writes the watched slot. The read head is entry count - reads, and only its
// ports can touch a RAM. We also keep the last stripe the unit started, until its page is done.
module tsr_fv_det_unit #(
    parameter SW = 3,
    parameter HAS_WR = 1
) (
    input clk,
    input rst_n,
    input start,
    input rd_done,
    input wr_done,
    input start_ctx,
    input [SW-1:0] start_stripe,
    input [1:0] start_holds,
    input start_writes,
    input page_done,
    input page_done_ctx,
    output [2:0] count,
    output [2:0] reads,
    output [3:0] entry_ctx,
    output [4*SW-1:0] entry_stripe,
    output [4*2-1:0] entry_holds,
    output [3:0] entry_writes,
    output [1:0] rd_index,
    output [1:0] head_holds,
    output held,
    output writing,
    output write_head,
    output write_done,
    output started,
    output started_ctx,
    output [SW-1:0] started_stripe
);

  localparam DEPTH = 4;

  reg [2:0] count_reg;
  reg [2:0] reads_reg;
  reg [DEPTH-1:0] ctx_reg;
  reg [DEPTH*SW-1:0] stripe_reg;
  reg [DEPTH*2-1:0] holds_reg;
  reg [DEPTH-1:0] writes_reg;
  reg started_reg;
  reg started_ctx_reg;
  reg [SW-1:0] started_stripe_reg;

  // The output has no write order, so its read done retires the entry
  wire retire = HAS_WR ? wr_done : rd_done;
  wire [2:0] head = count_reg - reads_reg;
  wire [2:0] kept = count_reg - {2'd0, retire};

  // Read done clears the ports of the read head, a retire shifts every entry down by one
  reg [DEPTH*2-1:0] holds_read;
  reg [DEPTH-1:0] ctx_next;
  reg [DEPTH*SW-1:0] stripe_next;
  reg [DEPTH*2-1:0] holds_next;
  reg [DEPTH-1:0] writes_next;

  integer e;

  always @(*) begin
    holds_read = holds_reg;
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (rd_done && head == e) begin
        holds_read[e*2+:2] = 2'd0;
      end
    end
    if (retire) begin
      ctx_next = {1'b0, ctx_reg[DEPTH-1:1]};
      stripe_next = {{SW{1'b0}}, stripe_reg[DEPTH*SW-1:SW]};
      holds_next = {2'd0, holds_read[DEPTH*2-1:2]};
      writes_next = {1'b0, writes_reg[DEPTH-1:1]};
    end else begin
      ctx_next = ctx_reg;
      stripe_next = stripe_reg;
      holds_next = holds_read;
      writes_next = writes_reg;
    end
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (start && kept == e) begin
        ctx_next[e] = start_ctx;
        stripe_next[e*SW+:SW] = start_stripe;
        holds_next[e*2+:2] = start_holds;
        writes_next[e] = start_writes;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 3'd0;
      reads_reg <= 3'd0;
      ctx_reg <= {DEPTH{1'b0}};
      stripe_reg <= {DEPTH * SW{1'b0}};
      holds_reg <= {DEPTH * 2{1'b0}};
      writes_reg <= {DEPTH{1'b0}};
      started_reg <= 1'b0;
      started_ctx_reg <= 1'b0;
      started_stripe_reg <= {SW{1'b0}};
    end else begin
      count_reg <= kept + {2'd0, start};
      reads_reg <= reads_reg - {2'd0, rd_done} + {2'd0, start};
      ctx_reg <= ctx_next;
      stripe_reg <= stripe_next;
      holds_reg <= holds_next;
      writes_reg <= writes_next;

      // Last started stripe, forgotten when its page is done
      if (start) begin
        started_reg <= 1'b1;
        started_ctx_reg <= start_ctx;
        started_stripe_reg <= start_stripe;
      end else if (page_done && page_done_ctx == started_ctx_reg) begin
        started_reg <= 1'b0;
      end
    end
  end

  assign count = count_reg;
  assign reads = reads_reg;
  assign entry_ctx = ctx_reg;
  assign entry_stripe = stripe_reg;
  assign entry_holds = holds_reg;
  assign entry_writes = writes_reg;
  assign rd_index = head[1:0];
  reg [1:0] holds_at_head;
  always @(*) begin
    holds_at_head = 2'd0;
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (reads_reg != 3'd0 && head[1:0] == e) holds_at_head = holds_reg[e*2+:2];
    end
  end

  assign head_holds = holds_at_head;
  assign held = holds_reg != {DEPTH * 2{1'b0}};
  assign writing = writes_reg != {DEPTH{1'b0}};
  assign write_head = count_reg != 3'd0 && writes_reg[0];
  assign write_done = wr_done && writes_reg[0];
  assign started = started_reg;
  assign started_ctx = started_ctx_reg;
  assign started_stripe = started_stripe_reg;

endmodule
