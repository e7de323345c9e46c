`include "tsr_defs.vh"

// APB4 register file: staging registers, job submit, abort, status read and
// interrupt causes. The address is decoded in the setup phase into a one-hot
// select register, so read data and error leave through flops and a mux with
// no path from paddr. Writes, the submit push and the status pop act in the
// access phase on the state of that cycle.
module tsr_apb_regs (
    input clk,
    input rst_n,

    input  [`TSR_APB_ADDR_W-1:0] s_apb_paddr,
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input  [`TSR_APB_DATA_W-1:0] s_apb_pwdata,
    input  [                3:0] s_apb_pstrb,
    input  [                2:0] s_apb_pprot,
    output                       s_apb_pready,
    output [`TSR_APB_DATA_W-1:0] s_apb_prdata,
    output                       s_apb_pslverr,

    output                      job_push,
    output [    `TSR_TAG_W-1:0] job_push_tag,
    output [   `TSR_MODE_W-1:0] job_push_mode,
    input                       job_full,
    input  [`TSR_JOB_CNT_W-1:0] job_count,

    output abort_req,

    output                         stat_pop,
    input                          stat_empty,
    input  [      `TSR_STAT_W-1:0] stat_head,
    input  [`TSR_STAT_LEVEL_W-1:0] stat_level,

    input decoding,
    input len_err_event,

    output irq
);

  // Register select bits
  localparam SEL_ID = 0;
  localparam SEL_MODE = 1;
  localparam SEL_BYPASS = 2;
  localparam SEL_ALPHA0 = 3;
  localparam SEL_ALPHA1 = 4;
  localparam SEL_BETA0 = 5;
  localparam SEL_BETA1 = 6;
  localparam SEL_BETA2 = 7;
  localparam SEL_BETA3 = 8;
  localparam SEL_SUBMIT = 9;
  localparam SEL_ABORT = 10;
  localparam SEL_STATUS = 11;
  localparam SEL_LEVEL = 12;
  localparam SEL_IRQ_STATUS = 13;
  localparam SEL_IRQ_ENABLE = 14;
  localparam SEL_VERSION = 15;
  localparam SEL_W = 16;

  // MODE register fields
  localparam MODE_N_LSB = 0;
  localparam MODE_R_LSB = 8;
  localparam MODE_P_LSB = 12;
  localparam MODE_CAP_LSB = 16;
  localparam MODE_ES_BIT = 24;
  localparam MODE_BYP_BIT = 25;
  localparam MODE_CAP_W = 5;
  localparam [31:0] MODE_MASK = 32'h031F_773F;
  localparam [31:0] MODE_RESET = 32'h0108_473F;

  localparam [31:0] BYPASS_MASK = 32'h0000_001F;
  localparam [31:0] BYPASS_RESET = 32'h0000_001F;
  localparam BETA_W = `TSR_BETA_W;
  localparam BETA_PER_REG = 4;
  localparam BETA_REGS = 4;

  // LEVEL register fields
  localparam LEVEL_JOBS_LSB = 0;
  localparam LEVEL_STATUS_LSB = 8;
  localparam LEVEL_DECODING_BIT = 16;

  localparam [`TSR_IRQ_W-1:0] IRQ_STICKY_MASK = 4'b1110;

  // APB phases
  wire             setup = s_apb_psel && !s_apb_penable;
  wire             access = s_apb_psel && s_apb_penable;
  wire             write_access = access && s_apb_pwrite;
  wire             read_access = access && !s_apb_pwrite;

  // Address decode
  reg  [SEL_W-1:0] sel_decode;
  reg              unmapped_decode;

  always @(*) begin
    sel_decode = {SEL_W{1'b0}};
    unmapped_decode = 1'b0;
    case ({
      s_apb_paddr[`TSR_APB_ADDR_W-1:2], 2'b00
    })
      `TSR_REG_ID: sel_decode[SEL_ID] = 1'b1;
      `TSR_REG_MODE: sel_decode[SEL_MODE] = 1'b1;
      `TSR_REG_BYPASS: sel_decode[SEL_BYPASS] = 1'b1;
      `TSR_REG_VERSION: sel_decode[SEL_VERSION] = 1'b1;
      `TSR_REG_ALPHA0: sel_decode[SEL_ALPHA0] = 1'b1;
      `TSR_REG_ALPHA1: sel_decode[SEL_ALPHA1] = 1'b1;
      `TSR_REG_BETA0: sel_decode[SEL_BETA0] = 1'b1;
      `TSR_REG_BETA1: sel_decode[SEL_BETA1] = 1'b1;
      `TSR_REG_BETA2: sel_decode[SEL_BETA2] = 1'b1;
      `TSR_REG_BETA3: sel_decode[SEL_BETA3] = 1'b1;
      `TSR_REG_SUBMIT: sel_decode[SEL_SUBMIT] = 1'b1;
      `TSR_REG_ABORT: sel_decode[SEL_ABORT] = 1'b1;
      `TSR_REG_STATUS: sel_decode[SEL_STATUS] = 1'b1;
      `TSR_REG_LEVEL: sel_decode[SEL_LEVEL] = 1'b1;
      `TSR_REG_IRQ_STATUS: sel_decode[SEL_IRQ_STATUS] = 1'b1;
      `TSR_REG_IRQ_ENABLE: sel_decode[SEL_IRQ_ENABLE] = 1'b1;
      default: unmapped_decode = 1'b1;
    endcase
  end

  // The decode follows the bus without a reset and holds through a waiting access phase,
  // so a transfer set up during reset is taken in the first cycle after it.
  reg [SEL_W-1:0] sel_reg;
  reg             unmapped_reg;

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
  reg [31:0] mode_reg;
  reg [31:0] bypass_reg;
  reg [31:0] alpha0_reg;
  reg [31:0] alpha1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg   <= MODE_RESET;
      bypass_reg <= BYPASS_RESET;
      alpha0_reg <= 32'd0;
      alpha1_reg <= 32'd0;
    end else begin
      if (sel_write[SEL_MODE]) begin
        mode_reg <= ((mode_reg & ~strb_mask) | (s_apb_pwdata & strb_mask)) & MODE_MASK;
      end
      if (sel_write[SEL_BYPASS]) begin
        bypass_reg <= ((bypass_reg & ~strb_mask) | (s_apb_pwdata & strb_mask)) & BYPASS_MASK;
      end
      if (sel_write[SEL_ALPHA0]) begin
        alpha0_reg <= (alpha0_reg & ~strb_mask) | (s_apb_pwdata & strb_mask);
      end
      if (sel_write[SEL_ALPHA1]) begin
        alpha1_reg <= (alpha1_reg & ~strb_mask) | (s_apb_pwdata & strb_mask);
      end
    end
  end

  // Beta table, one register byte per entry
  reg [`TSR_BETA_W*`TSR_HI_MAX-1:0] beta_reg;
  integer entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      beta_reg <= {(`TSR_BETA_W * `TSR_HI_MAX) {1'b0}};
    end else begin
      for (entry = 0; entry < `TSR_HI_MAX; entry = entry + 1) begin
        if (sel_write[SEL_BETA0+entry/BETA_PER_REG] && s_apb_pstrb[entry%BETA_PER_REG]) begin
          beta_reg[BETA_W*entry+:BETA_W] <= s_apb_pwdata[8*(entry%BETA_PER_REG)+:BETA_W];
        end
      end
    end
  end

  wire [31:0] beta_word[0:BETA_REGS-1];

  genvar i;
  generate
    for (i = 0; i < BETA_REGS; i = i + 1) begin : g_beta_word
      assign beta_word[i] = {
        3'd0,
        beta_reg[`TSR_BETA_W*(BETA_PER_REG*i+3)+:`TSR_BETA_W],
        3'd0,
        beta_reg[`TSR_BETA_W*(BETA_PER_REG*i+2)+:`TSR_BETA_W],
        3'd0,
        beta_reg[`TSR_BETA_W*(BETA_PER_REG*i+1)+:`TSR_BETA_W],
        3'd0,
        beta_reg[`TSR_BETA_W*(BETA_PER_REG*i)+:`TSR_BETA_W]
      };
    end
  endgenerate

  // Staged mode fields
  wire [`TSR_IDX_W-1:0] mode_n = mode_reg[MODE_N_LSB+:`TSR_IDX_W];
  wire [`TSR_R_W-1:0] mode_r = mode_reg[MODE_R_LSB+:`TSR_R_W];
  wire [`TSR_P_W-1:0] mode_p = mode_reg[MODE_P_LSB+:`TSR_P_W];
  wire [MODE_CAP_W-1:0] mode_cap = mode_reg[MODE_CAP_LSB+:MODE_CAP_W];
  wire mode_es = mode_reg[MODE_ES_BIT];
  wire mode_byp = mode_reg[MODE_BYP_BIT];

  // Mode legality
  wire n_legal = mode_n >= `TSR_NMIN;
  wire r_legal = (mode_r == 3'd3) || (mode_r == 3'd5) || (mode_r == 3'd7);
  wire p_legal = (mode_p == 3'd3) || (mode_p == 3'd4) || (mode_p == 3'd5);
  wire cap_legal = (mode_cap != 5'd0) && (mode_cap <= `TSR_HI_MAX);
  wire mode_legal = n_legal && r_legal && p_legal && cap_legal;

  // Job mode vector
  wire [`TSR_MODE_W-1:0] push_mode;

  assign push_mode[`TSR_MODE_N] = mode_n;
  assign push_mode[`TSR_MODE_R] = mode_r;
  assign push_mode[`TSR_MODE_P] = mode_p;
  assign push_mode[`TSR_MODE_CAP] = mode_cap;
  assign push_mode[`TSR_MODE_ES] = mode_es;
  assign push_mode[`TSR_MODE_BYP] = mode_byp;
  assign push_mode[`TSR_MODE_THR] = bypass_reg[`TSR_THR_W-1:0];
  assign push_mode[`TSR_MODE_ALPHA] = {alpha1_reg, alpha0_reg};
  assign push_mode[`TSR_MODE_BETA] = beta_reg;

  // Submit
  wire submit = sel_write[SEL_SUBMIT];
  wire submit_overflow = submit && job_full;
  wire submit_mode_error = submit && !mode_legal;
  wire submit_refused = submit_overflow || submit_mode_error;

  assign job_push = submit && !submit_refused;
  assign job_push_tag = s_apb_pwdata[`TSR_TAG_W-1:0];
  assign job_push_mode = push_mode;

  // Abort request
  reg abort_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_req_reg <= 1'b0;
    end else begin
      abort_req_reg <= sel_write[SEL_ABORT] && s_apb_pwdata[0];
    end
  end

  assign abort_req = abort_req_reg;

  // Status pop
  wire status_read = read_access && sel_reg[SEL_STATUS];

  assign stat_pop = status_read && !stat_empty;

  // Interrupt causes
  reg  [`TSR_IRQ_W-1:0] irq_sticky_reg;
  reg  [`TSR_IRQ_W-1:0] irq_enable_reg;
  reg                   irq_reg;

  wire [`TSR_IRQ_W-1:0] irq_set;
  wire [`TSR_IRQ_W-1:0] irq_clear;
  wire [`TSR_IRQ_W-1:0] irq_status;

  assign irq_set[`TSR_IRQ_STATUS] = 1'b0;
  assign irq_set[`TSR_IRQ_OVF] = submit_overflow;
  assign irq_set[`TSR_IRQ_LENERR] = len_err_event;
  assign irq_set[`TSR_IRQ_MODEERR] = submit_mode_error;

  assign irq_clear = s_apb_pwdata[`TSR_IRQ_W-1:0] & IRQ_STICKY_MASK &
      {`TSR_IRQ_W{sel_write[SEL_IRQ_STATUS] && s_apb_pstrb[0]}};

  assign irq_status = (irq_sticky_reg & IRQ_STICKY_MASK) |
      ({{(`TSR_IRQ_W - 1) {1'b0}}, !stat_empty} << `TSR_IRQ_STATUS);

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_sticky_reg <= {`TSR_IRQ_W{1'b0}};
      irq_enable_reg <= {`TSR_IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_sticky_reg <= ((irq_sticky_reg & ~irq_clear) | irq_set) & IRQ_STICKY_MASK;
      if (sel_write[SEL_IRQ_ENABLE] && s_apb_pstrb[0]) begin
        irq_enable_reg <= s_apb_pwdata[`TSR_IRQ_W-1:0];
      end
      irq_reg <= |(irq_status & irq_enable_reg);
    end
  end

  // The flop keeps its old value through the first reset cycle, so the output
  // is gated to stay low for the whole of reset.
  assign irq = irq_reg && rst_n;

  // Read data
  wire [31:0] status_word = stat_empty ? 32'd0 : (stat_head | (32'd1 << `TSR_STAT_VALID));
  wire [31:0] level_word = ({{(32 - `TSR_JOB_CNT_W) {1'b0}}, job_count} << LEVEL_JOBS_LSB) |
      ({{(32 - `TSR_STAT_LEVEL_W) {1'b0}}, stat_level} << LEVEL_STATUS_LSB) |
      ({31'd0, decoding} << LEVEL_DECODING_BIT);
  wire [31:0] irq_status_word = {{(32 - `TSR_IRQ_W) {1'b0}}, irq_status};
  wire [31:0] irq_enable_word = {{(32 - `TSR_IRQ_W) {1'b0}}, irq_enable_reg};

  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    if (sel_reg[SEL_ID]) read_data = read_data | `TSR_ID_VALUE;
    if (sel_reg[SEL_VERSION]) read_data = read_data | `TSR_VERSION_VALUE;
    if (sel_reg[SEL_MODE]) read_data = read_data | mode_reg;
    if (sel_reg[SEL_BYPASS]) read_data = read_data | bypass_reg;
    if (sel_reg[SEL_ALPHA0]) read_data = read_data | alpha0_reg;
    if (sel_reg[SEL_ALPHA1]) read_data = read_data | alpha1_reg;
    if (sel_reg[SEL_BETA0]) read_data = read_data | beta_word[0];
    if (sel_reg[SEL_BETA1]) read_data = read_data | beta_word[1];
    if (sel_reg[SEL_BETA2]) read_data = read_data | beta_word[2];
    if (sel_reg[SEL_BETA3]) read_data = read_data | beta_word[3];
    if (sel_reg[SEL_STATUS]) read_data = read_data | status_word;
    if (sel_reg[SEL_LEVEL]) read_data = read_data | level_word;
    if (sel_reg[SEL_IRQ_STATUS]) read_data = read_data | irq_status_word;
    if (sel_reg[SEL_IRQ_ENABLE]) read_data = read_data | irq_enable_word;
  end

  assign s_apb_prdata  = read_data;
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access && (unmapped_reg || submit_refused);

  wire unused_inputs = &{1'b0, s_apb_pprot, s_apb_paddr[1:0]};

endmodule
