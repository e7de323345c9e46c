`include "tsr_retry_defs.vh"

// APB4 registers of the retry engine. The host stages a job in JOB_CTRL, JOB_SCALE and
// JOB_CELLS, and a write of its tag to SUBMIT copies the whole job into a four-entry queue
// that the sequencer pops. Finished jobs come back through a four-entry status FIFO that
// STATUS reads pop. As in the read detector, the address is decoded in the setup phase into
// a one-hot select register, and writes, the submit and the STATUS pop act in the access phase.
module tsr_retry_apb_regs #(
    parameter SLOTS = 2
) (
    input clk,
    input rst_n,

    input  [`TSR_RETRY_ADDR_BITS-1:0] s_apb_paddr,
    input                             s_apb_psel,
    input                             s_apb_penable,
    input                             s_apb_pwrite,
    input  [                    31:0] s_apb_pwdata,
    input  [                     3:0] s_apb_pstrb,
    input  [                     2:0] s_apb_pprot,
    output                            s_apb_pready,
    output [                    31:0] s_apb_prdata,
    output                            s_apb_pslverr,

    output                            job_valid,
    output [ `TSR_RETRY_JOB_BITS-1:0] job_data,
    input                             job_pop,
    output [`TSR_RETRY_JOB_CNT_W-1:0] job_count,

    input                             status_push,
    input  [`TSR_RETRY_STAT_BITS-1:0] status_data,
    output                            status_full,

    output abort_req,
    output forgive_req,

    input [    SLOTS*`TSR_RETRY_K_W-1:0] slot_k,
    input [SLOTS*`TSR_RETRY_CELLS_W-1:0] slot_cells,
    input [       `TSR_RETRY_OWED_W-1:0] owed_count,

    output irq
);

  localparam ADDR_BITS = `TSR_RETRY_ADDR_BITS;
  localparam JOB_BITS = `TSR_RETRY_JOB_BITS;
  localparam STAT_BITS = `TSR_RETRY_STAT_BITS;
  localparam CAUSES = `TSR_RETRY_IRQ_CAUSES;
  localparam SLOTS_MAX = `TSR_RETRY_SLOTS_MAX;
  localparam TAG_W = `TSR_RETRY_TAG_W;
  localparam OP_W = `TSR_RETRY_OP_W;
  localparam SLOT_W = `TSR_RETRY_SLOT_W;
  localparam WEIGHT_W = `TSR_RETRY_WEIGHT_W;
  localparam GAIN_W = `TSR_RETRY_GAIN_W;
  localparam CELLS_W = `TSR_RETRY_CELLS_W;
  localparam K_W = `TSR_RETRY_K_W;
  localparam FLIPS_W = `TSR_RETRY_FLIPS_W;
  localparam MAG_W = `TSR_RETRY_MAG_W;
  localparam OWED_W = `TSR_RETRY_OWED_W;
  localparam JOB_CNT_W = `TSR_RETRY_JOB_CNT_W;
  localparam STAT_CNT_W = `TSR_RETRY_STAT_CNT_W;

  // Register select bits
  localparam SEL_ID = 0;
  localparam SEL_VERSION = 1;
  localparam SEL_JOB_CTRL = 2;
  localparam SEL_JOB_SCALE = 3;
  localparam SEL_JOB_CELLS = 4;
  localparam SEL_SUBMIT = 5;
  localparam SEL_STATUS = 6;
  localparam SEL_FLIPS = 7;
  localparam SEL_MAG = 8;
  localparam SEL_LEVEL = 9;
  localparam SEL_IRQ_ST = 10;
  localparam SEL_IRQ_EN = 11;
  localparam SEL_ABORT = 12;
  localparam SEL_FORGIVE = 13;
  localparam SEL_SLOT0 = 14;
  localparam SEL_W = SEL_SLOT0 + SLOTS_MAX;

  // Writable bits
  localparam [31:0] JOB_CTRL_MASK = 32'h0000_0133;
  localparam [31:0] JOB_SCALE_MASK = 32'h0000_FF3F;
  localparam [31:0] JOB_CELLS_MASK = 32'h0000_7FFF;

  // Legal job fields
  localparam [OP_W-1:0] OP_RESERVED = 2'd3;
  localparam integer SLOT_LIMIT = SLOTS;
  localparam [SLOT_W:0] SLOT_COUNT = SLOT_LIMIT[SLOT_W:0];
  localparam [CELLS_W-1:0] CELLS_MIN = `TSR_RETRY_CELLS_MIN;
  localparam [CELLS_W-1:0] CELLS_MAX = `TSR_RETRY_CELLS_MAX;

  localparam [CAUSES-1:0] STICKY_MASK = 4'b1110;

  // APB phases
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire write_access = access && s_apb_pwrite;
  wire read_access = access && !s_apb_pwrite;

  // Address decode
  reg [SEL_W-1:0] sel_decode;
  reg unmapped_decode;

  always @(*) begin
    sel_decode = {SEL_W{1'b0}};
    unmapped_decode = 1'b0;
    case ({
      s_apb_paddr[ADDR_BITS-1:2], 2'b00
    })
      `TSR_RETRY_REG_ID: sel_decode[SEL_ID] = 1'b1;
      `TSR_RETRY_REG_VERSION: sel_decode[SEL_VERSION] = 1'b1;
      `TSR_RETRY_REG_JOB_CTRL: sel_decode[SEL_JOB_CTRL] = 1'b1;
      `TSR_RETRY_REG_JOB_SCALE: sel_decode[SEL_JOB_SCALE] = 1'b1;
      `TSR_RETRY_REG_JOB_CELLS: sel_decode[SEL_JOB_CELLS] = 1'b1;
      `TSR_RETRY_REG_SUBMIT: sel_decode[SEL_SUBMIT] = 1'b1;
      `TSR_RETRY_REG_STATUS: sel_decode[SEL_STATUS] = 1'b1;
      `TSR_RETRY_REG_FLIPS: sel_decode[SEL_FLIPS] = 1'b1;
      `TSR_RETRY_REG_MAG: sel_decode[SEL_MAG] = 1'b1;
      `TSR_RETRY_REG_LEVEL: sel_decode[SEL_LEVEL] = 1'b1;
      `TSR_RETRY_REG_IRQ_ST: sel_decode[SEL_IRQ_ST] = 1'b1;
      `TSR_RETRY_REG_IRQ_EN: sel_decode[SEL_IRQ_EN] = 1'b1;
      `TSR_RETRY_REG_ABORT: sel_decode[SEL_ABORT] = 1'b1;
      `TSR_RETRY_REG_FORGIVE: sel_decode[SEL_FORGIVE] = 1'b1;
      `TSR_RETRY_REG_SLOT0: sel_decode[SEL_SLOT0] = 1'b1;
      `TSR_RETRY_REG_SLOT0 + 12'h004: sel_decode[SEL_SLOT0+1] = 1'b1;
      `TSR_RETRY_REG_SLOT0 + 12'h008: sel_decode[SEL_SLOT0+2] = 1'b1;
      `TSR_RETRY_REG_SLOT3: sel_decode[SEL_SLOT0+3] = 1'b1;
      default: unmapped_decode = 1'b1;
    endcase
  end

  // The select follows the bus without a reset and holds through a waiting access phase,
  // so a transfer set up during reset is taken in the first cycle after it.
  reg [SEL_W-1:0] sel_reg;
  reg unmapped_reg;

  always @(posedge clk) begin
    if (setup) begin
      sel_reg <= sel_decode;
      unmapped_reg <= unmapped_decode;
    end else if (!access) begin
      sel_reg <= {SEL_W{1'b0}};
      unmapped_reg <= 1'b0;
    end
  end

  wire [SEL_W-1:0] sel_write = sel_reg & {SEL_W{write_access}};

  // Byte enables
  wire [31:0] strb_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  // Staging registers
  reg [31:0] job_ctrl_reg;
  reg [31:0] job_scale_reg;
  reg [31:0] job_cells_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_ctrl_reg  <= `TSR_RETRY_JOB_CTRL_RESET;
      job_scale_reg <= `TSR_RETRY_JOB_SCALE_RESET;
      job_cells_reg <= `TSR_RETRY_JOB_CELLS_RESET;
    end else begin
      if (sel_write[SEL_JOB_CTRL]) begin
        job_ctrl_reg <= ((job_ctrl_reg & ~strb_mask) | (s_apb_pwdata & strb_mask)) & JOB_CTRL_MASK;
      end
      if (sel_write[SEL_JOB_SCALE]) begin
        job_scale_reg <= ((job_scale_reg & ~strb_mask) | (s_apb_pwdata & strb_mask)) &
            JOB_SCALE_MASK;
      end
      if (sel_write[SEL_JOB_CELLS]) begin
        job_cells_reg <= ((job_cells_reg & ~strb_mask) | (s_apb_pwdata & strb_mask)) &
            JOB_CELLS_MASK;
      end
    end
  end

  // Staged job fields
  wire [OP_W-1:0] stage_op = job_ctrl_reg[`TSR_RETRY_CTRL_OP_LSB+:OP_W];
  wire [SLOT_W-1:0] stage_slot = job_ctrl_reg[`TSR_RETRY_CTRL_SLOT_LSB+:SLOT_W];
  wire stage_no_out = job_ctrl_reg[`TSR_RETRY_CTRL_NO_OUT_BIT];
  wire [WEIGHT_W-1:0] stage_weight = job_scale_reg[`TSR_RETRY_SCALE_WEIGHT_LSB+:WEIGHT_W];
  wire [GAIN_W-1:0] stage_gain = job_scale_reg[`TSR_RETRY_SCALE_GAIN_LSB+:GAIN_W];
  wire [CELLS_W-1:0] stage_cells = job_cells_reg[CELLS_W-1:0];

  wire op_legal = stage_op != OP_RESERVED;
  wire slot_legal = {1'b0, stage_slot} < SLOT_COUNT;
  wire cells_legal = (stage_cells >= CELLS_MIN) && (stage_cells <= CELLS_MAX);
  wire stage_legal = op_legal && slot_legal && cells_legal;

  // Job as queued, with the tag of the SUBMIT write
  reg [JOB_BITS-1:0] submit_job;

  always @(*) begin
    submit_job = {JOB_BITS{1'b0}};
    submit_job[`TSR_RETRY_JOB_TAG_LSB+:TAG_W] = s_apb_pwdata[TAG_W-1:0];
    submit_job[`TSR_RETRY_JOB_OP_LSB+:OP_W] = stage_op;
    submit_job[`TSR_RETRY_JOB_SLOT_LSB+:SLOT_W] = stage_slot;
    submit_job[`TSR_RETRY_JOB_WEIGHT_LSB+:WEIGHT_W] = stage_weight;
    submit_job[`TSR_RETRY_JOB_GAIN_LSB+:GAIN_W] = stage_gain;
    submit_job[`TSR_RETRY_JOB_CELLS_LSB+:CELLS_W] = stage_cells;
    submit_job[`TSR_RETRY_JOB_NO_OUT_BIT] = stage_no_out;
  end

  // Submit, judged on the queue before a pop in the same cycle
  wire job_full;
  wire job_empty;
  wire submit = sel_write[SEL_SUBMIT];
  wire submit_overflow = submit && job_full;
  wire submit_mode_error = submit && !stage_legal;
  wire submit_refused = submit_overflow || submit_mode_error;
  wire job_push = submit && !submit_refused;

  tsr_retry_fifo #(
      .WIDTH(JOB_BITS),
      .PTR_W(2)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(job_push),
      .push_data(submit_job),
      .full(job_full),
      .pop(job_pop),
      .empty(job_empty),
      .head(job_data),
      .count(job_count)
  );

  assign job_valid = !job_empty;

  // Status FIFO
  wire status_empty;
  wire [STAT_BITS-1:0] status_head;
  wire [STAT_CNT_W-1:0] status_count;
  wire status_pop = read_access && sel_reg[SEL_STATUS] && !status_empty;

  tsr_retry_fifo #(
      .WIDTH(STAT_BITS),
      .PTR_W(2)
  ) u_status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(status_push),
      .push_data(status_data),
      .full(status_full),
      .pop(status_pop),
      .empty(status_empty),
      .head(status_head),
      .count(status_count)
  );

  wire status_pushed = status_push && !status_full;

  // Statistics of the last popped status
  reg [FLIPS_W-1:0] flips_reg;
  reg [MAG_W-1:0] mag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      flips_reg <= {FLIPS_W{1'b0}};
      mag_reg   <= {MAG_W{1'b0}};
    end else if (status_pop) begin
      flips_reg <= status_head[`TSR_RETRY_STAT_FLIPS_LSB+:FLIPS_W];
      mag_reg   <= status_head[`TSR_RETRY_STAT_MAG_LSB+:MAG_W];
    end
  end

  // Abort pulse, one cycle after the access phase
  reg abort_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_reg <= 1'b0;
    end else begin
      abort_reg <= sel_write[SEL_ABORT] && s_apb_pwdata[0];
    end
  end

  assign abort_req   = abort_reg;

  // FORGIVE is not registered. It must clear the owed count at the end of its own access phase,
  // where it can meet an abort resolved in the same cycle.
  assign forgive_req = sel_write[SEL_FORGIVE] && s_apb_pwdata[0];

  // Interrupt causes
  reg  [CAUSES-1:0] irq_sticky_reg;
  reg  [CAUSES-1:0] irq_enable_reg;

  wire [CAUSES-1:0] irq_set;
  wire [CAUSES-1:0] irq_clear;
  wire [CAUSES-1:0] irq_status;

  assign irq_set[`TSR_RETRY_IRQ_STATUS_AVAIL] = 1'b0;
  assign irq_set[`TSR_RETRY_IRQ_SUBMIT_OVF] = submit_overflow;
  assign irq_set[`TSR_RETRY_IRQ_LEN_ERR] = status_pushed &&
      status_data[`TSR_RETRY_STAT_LEN_ERR_BIT];
  assign irq_set[`TSR_RETRY_IRQ_MODE_ERR] = submit_mode_error ||
      (status_pushed && status_data[`TSR_RETRY_STAT_MODE_ERR_BIT]);

  assign irq_clear = s_apb_pwdata[CAUSES-1:0] & STICKY_MASK &
      {CAUSES{sel_write[SEL_IRQ_ST] && s_apb_pstrb[0]}};

  assign irq_status = (irq_sticky_reg & STICKY_MASK) |
      ({{(CAUSES - 1) {1'b0}}, !status_empty} << `TSR_RETRY_IRQ_STATUS_AVAIL);

  // A cause set in the cycle of its clear stays set
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_sticky_reg <= {CAUSES{1'b0}};
      irq_enable_reg <= {CAUSES{1'b0}};
    end else begin
      irq_sticky_reg <= ((irq_sticky_reg & ~irq_clear) | irq_set) & STICKY_MASK;
      if (sel_write[SEL_IRQ_EN] && s_apb_pstrb[0]) begin
        irq_enable_reg <= s_apb_pwdata[CAUSES-1:0];
      end
    end
  end

  // The line is an AND-OR of flops, as in the read detector. It is gated by rst_n because the
  // flops keep their old values until the first reset edge.
  assign irq = rst_n && |(irq_status & irq_enable_reg);

  // Slot registers; slots at or past SLOTS read 0
  wire [SLOTS_MAX*32-1:0] slot_words;

  genvar g;
  generate
    for (g = 0; g < SLOTS_MAX; g = g + 1) begin : g_slot_word
      if (g < SLOTS) begin : g_present
        assign slot_words[g*32+:32] =
            ({{(32 - K_W) {1'b0}}, slot_k[g*K_W+:K_W]} << `TSR_RETRY_SLOT_K_LSB) |
            ({{(32 - CELLS_W) {1'b0}}, slot_cells[g*CELLS_W+:CELLS_W]} <<
            `TSR_RETRY_SLOT_CELLS_LSB);
      end else begin : g_absent
        assign slot_words[g*32+:32] = 32'd0;
      end
    end
  endgenerate

  // STATUS word of the FIFO head
  reg [31:0] status_word;

  always @(*) begin
    status_word = 32'd0;
    if (!status_empty) begin
      status_word[`TSR_RETRY_STATUS_TAG_LSB+:TAG_W] = status_head[`TSR_RETRY_STAT_TAG_LSB+:TAG_W];
      status_word[`TSR_RETRY_STATUS_OP_LSB+:OP_W] = status_head[`TSR_RETRY_STAT_OP_LSB+:OP_W];
      status_word[`TSR_RETRY_STATUS_SLOT_LSB+:SLOT_W] =
          status_head[`TSR_RETRY_STAT_SLOT_LSB+:SLOT_W];
      status_word[`TSR_RETRY_STATUS_K_LSB+:K_W] = status_head[`TSR_RETRY_STAT_K_LSB+:K_W];
      status_word[`TSR_RETRY_STATUS_COMMITTED_BIT] = status_head[`TSR_RETRY_STAT_COMMITTED_BIT];
      status_word[`TSR_RETRY_STATUS_LEN_ERR_BIT] = status_head[`TSR_RETRY_STAT_LEN_ERR_BIT];
      status_word[`TSR_RETRY_STATUS_MODE_ERR_BIT] = status_head[`TSR_RETRY_STAT_MODE_ERR_BIT];
      status_word[`TSR_RETRY_STATUS_ABORTED_BIT] = status_head[`TSR_RETRY_STAT_ABORTED_BIT];
      status_word[`TSR_RETRY_STATUS_VALID_BIT] = 1'b1;
    end
  end

  // Read data
  wire [31:0] level_word =
      ({{(32 - JOB_CNT_W) {1'b0}}, job_count} << `TSR_RETRY_LEVEL_JOBS_LSB) |
      ({{(32 - STAT_CNT_W) {1'b0}}, status_count} << `TSR_RETRY_LEVEL_STATUS_LSB) |
      ({{(32 - OWED_W) {1'b0}}, owed_count} << `TSR_RETRY_LEVEL_OWED_LSB);

  reg [31:0] read_data;
  integer s;

  always @(*) begin
    read_data = 32'd0;
    if (sel_reg[SEL_ID]) read_data = read_data | `TSR_RETRY_ID_VALUE;
    if (sel_reg[SEL_VERSION]) read_data = read_data | `TSR_RETRY_VERSION_VALUE;
    if (sel_reg[SEL_JOB_CTRL]) read_data = read_data | job_ctrl_reg;
    if (sel_reg[SEL_JOB_SCALE]) read_data = read_data | job_scale_reg;
    if (sel_reg[SEL_JOB_CELLS]) read_data = read_data | job_cells_reg;
    if (sel_reg[SEL_STATUS]) read_data = read_data | status_word;
    if (sel_reg[SEL_FLIPS]) read_data = read_data | {{(32 - FLIPS_W) {1'b0}}, flips_reg};
    if (sel_reg[SEL_MAG]) read_data = read_data | {{(32 - MAG_W) {1'b0}}, mag_reg};
    if (sel_reg[SEL_LEVEL]) read_data = read_data | level_word;
    if (sel_reg[SEL_IRQ_ST]) read_data = read_data | {{(32 - CAUSES) {1'b0}}, irq_status};
    if (sel_reg[SEL_IRQ_EN]) read_data = read_data | {{(32 - CAUSES) {1'b0}}, irq_enable_reg};
    for (s = 0; s < SLOTS_MAX; s = s + 1) begin
      if (sel_reg[SEL_SLOT0+s]) read_data = read_data | slot_words[s*32+:32];
    end
  end

  assign s_apb_prdata  = read_data;
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access && (unmapped_reg || submit_refused);

  wire unused_inputs = &{1'b0, s_apb_pprot, s_apb_paddr[1:0]};

endmodule
