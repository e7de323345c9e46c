// Formal model of one unit's started stripes, as the sequencer's handshake promises them

// A unit reads its started stripes one after the other and finishes their writes in the same
// order. We keep, for every stripe with reads outstanding, how many of its ports name the
// watched slot, and where the watched slot's write stands in the write order. The stripe at
// the head of the read order is the one being read, so only its ports can touch a RAM.
module tsr_fv_det_unit (
    input clk,
    input rst_n,
    input start,
    input rd_done,
    input wr_done,
    input [1:0] start_holds,
    input start_writes,
    input start_ctx,
    input start_last,
    output [2:0] rd_count,
    output [2:0] wr_count,
    output [1:0] head_holds,
    output held,
    output writing,
    output write_head,
    output write_done,
    output head_ctx,
    output head_last
);

  localparam DEPTH = 4;

  reg [2:0] rd_count_reg;
  reg [2:0] wr_count_reg;
  reg [DEPTH*2-1:0] holds_reg;
  reg [DEPTH-1:0] ctx_reg;
  reg [DEPTH-1:0] last_reg;
  reg writing_reg;
  reg [1:0] write_pos_reg;

  wire [2:0] rd_kept = rd_count_reg - {2'd0, rd_done};
  wire [2:0] wr_kept = wr_count_reg - {2'd0, wr_done};

  // Read order, entry 0 at the head
  wire [DEPTH*2-1:0] holds_popped = rd_done ? {2'b00, holds_reg[DEPTH*2-1:2]} : holds_reg;
  wire [DEPTH-1:0] ctx_popped = rd_done ? {1'b0, ctx_reg[DEPTH-1:1]} : ctx_reg;
  wire [DEPTH-1:0] last_popped = rd_done ? {1'b0, last_reg[DEPTH-1:1]} : last_reg;

  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_count_reg <= 3'd0;
      wr_count_reg <= 3'd0;
      holds_reg <= {DEPTH * 2{1'b0}};
      ctx_reg <= {DEPTH{1'b0}};
      last_reg <= {DEPTH{1'b0}};
      writing_reg <= 1'b0;
      write_pos_reg <= 2'd0;
    end else begin
      rd_count_reg <= rd_kept + {2'd0, start};
      wr_count_reg <= wr_kept + {2'd0, start};
      for (e = 0; e < DEPTH; e = e + 1) begin
        if (start && rd_kept == e) begin
          holds_reg[e*2+:2] <= start_holds;
          ctx_reg[e] <= start_ctx;
          last_reg[e] <= start_last;
        end else begin
          holds_reg[e*2+:2] <= holds_popped[e*2+:2];
          ctx_reg[e] <= ctx_popped[e];
          last_reg[e] <= last_popped[e];
        end
      end

      // Watched slot's write: its place in the write order
      if (start && start_writes) begin
        writing_reg   <= 1'b1;
        write_pos_reg <= wr_kept[1:0];
      end else if (write_done) begin
        writing_reg <= 1'b0;
      end else if (wr_done && writing_reg) begin
        write_pos_reg <= write_pos_reg - 2'd1;
      end
    end
  end

  assign rd_count = rd_count_reg;
  assign wr_count = wr_count_reg;
  assign head_holds = rd_count_reg != 3'd0 ? holds_reg[1:0] : 2'd0;
  assign held = holds_reg != {DEPTH * 2{1'b0}};
  assign writing = writing_reg;
  assign write_head = writing_reg && write_pos_reg == 2'd0;
  assign write_done = wr_done && writing_reg && write_pos_reg == 2'd0;
  assign head_ctx = ctx_reg[0];
  assign head_last = last_reg[0];

endmodule
