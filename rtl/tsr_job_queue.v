`include "tsr_defs.vh"

// Four-entry job queue between the registers, the input and the scheduler.
// Entries are loaded and marked strictly oldest first, so the loaded and the
// marked entries are each a run from the head and we keep them as counts: the
// load side is the entry loaded_count places behind the head, and the mark
// target is the entry marked_count places behind it.
module tsr_job_queue (
    input clk,
    input rst_n,

    input                       push,
    input  [    `TSR_TAG_W-1:0] push_tag,
    input  [   `TSR_MODE_W-1:0] push_mode,
    output                      full,
    output [`TSR_JOB_CNT_W-1:0] count,

    output                  load_valid,
    output [`TSR_IDX_W-1:0] load_n,
    output                  load_marked,
    input                   load_done,
    input                   load_len_err,
    input                   load_dropped,
    input                   load_half,

    output                   head_valid,
    output                   head_loaded,
    output                   head_marked,
    output                   head_len_err,
    output                   head_dropped,
    output                   head_half,
    output [ `TSR_TAG_W-1:0] head_tag,
    output [`TSR_MODE_W-1:0] head_mode,
    input                    pop,

    input  mark_oldest,
    output any_unmarked
);

  localparam PTR_W = 2;
  localparam COUNT_W = `TSR_JOB_CNT_W;
  localparam [COUNT_W-1:0] DEPTH = `TSR_JOBS;

  reg [`TSR_TAG_W-1:0] tag_reg[0:`TSR_JOBS-1];
  reg [`TSR_MODE_W-1:0] mode_reg[0:`TSR_JOBS-1];
  reg [`TSR_JOBS-1:0] len_err_reg;
  reg [`TSR_JOBS-1:0] dropped_reg;
  reg [`TSR_JOBS-1:0] half_reg;

  reg [PTR_W-1:0] head_ptr_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] loaded_count_reg;
  reg [COUNT_W-1:0] marked_count_reg;

  // Entry positions
  wire [PTR_W-1:0] tail_ptr = head_ptr_reg + count_reg[PTR_W-1:0];
  wire [PTR_W-1:0] load_ptr = head_ptr_reg + loaded_count_reg[PTR_W-1:0];

  // Accepted operations
  wire push_do = push && (count_reg != DEPTH);
  wire pop_do = pop && (count_reg != {COUNT_W{1'b0}});
  wire load_do = load_done && (loaded_count_reg < count_reg);
  wire head_was_marked = marked_count_reg != {COUNT_W{1'b0}};

  // An unloaded head popped in the cycle it finishes loading leaves no loaded
  // entry behind it.
  wire pop_loaded = pop_do && ((loaded_count_reg != {COUNT_W{1'b0}}) || load_do);

  // Mark target. When the head is popped unmarked, the next entry takes its
  // place as the oldest unmarked one.
  wire pop_skips_head = pop_do && !head_was_marked;
  wire [COUNT_W-1:0] mark_age = pop_skips_head ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : marked_count_reg;
  wire mark_do = mark_oldest && (mark_age < count_reg);

  // Counters
  wire [COUNT_W-1:0] count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push_do} -
      {{(COUNT_W - 1) {1'b0}}, pop_do};
  wire [COUNT_W-1:0] loaded_count_next = loaded_count_reg + {{(COUNT_W - 1) {1'b0}}, load_do} -
      {{(COUNT_W - 1) {1'b0}}, pop_loaded};
  wire [COUNT_W-1:0] marked_count_next = marked_count_reg + {{(COUNT_W - 1) {1'b0}}, mark_do} -
      {{(COUNT_W - 1) {1'b0}}, pop_do && head_was_marked};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      loaded_count_reg <= {COUNT_W{1'b0}};
      marked_count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (pop_do) begin
        head_ptr_reg <= head_ptr_reg + 1'b1;
      end
      count_reg <= count_next;
      loaded_count_reg <= loaded_count_next;
      marked_count_reg <= marked_count_next;
    end
  end

  // Entry contents
  always @(posedge clk) begin
    if (push_do) begin
      tag_reg[tail_ptr]  <= push_tag;
      mode_reg[tail_ptr] <= push_mode;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      len_err_reg <= {`TSR_JOBS{1'b0}};
      dropped_reg <= {`TSR_JOBS{1'b0}};
      half_reg <= {`TSR_JOBS{1'b0}};
    end else begin
      if (push_do) begin
        len_err_reg[tail_ptr] <= 1'b0;
        dropped_reg[tail_ptr] <= 1'b0;
        half_reg[tail_ptr] <= 1'b0;
      end
      if (load_do) begin
        len_err_reg[load_ptr] <= load_len_err;
        dropped_reg[load_ptr] <= load_dropped;
        half_reg[load_ptr] <= load_half;
      end
    end
  end

  // Queue state
  assign full = count_reg == DEPTH;
  assign count = count_reg;
  assign any_unmarked = marked_count_reg < count_reg;

  // Load side
  assign load_valid = loaded_count_reg < count_reg;
  assign load_n = mode_reg[load_ptr][`TSR_MODE_N];
  assign load_marked = marked_count_reg > loaded_count_reg;

  // Head side
  assign head_valid = count_reg != {COUNT_W{1'b0}};
  assign head_loaded = loaded_count_reg != {COUNT_W{1'b0}};
  assign head_marked = head_was_marked;
  assign head_len_err = len_err_reg[head_ptr_reg];
  assign head_dropped = dropped_reg[head_ptr_reg];
  assign head_half = half_reg[head_ptr_reg];
  assign head_tag = tag_reg[head_ptr_reg];
  assign head_mode = mode_reg[head_ptr_reg];

endmodule
