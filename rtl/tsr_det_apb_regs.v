`include "tsr_det_defs.vh"

// APB4 registers of the read detector: staging registers, the two-entry job queue,
// the four-entry status FIFO and the interrupt causes. As in the decoder, the address
// is decoded in the setup phase into a one-hot select register, and writes, the submit
// and the STATUS pop act in the access phase on the state of that cycle.
module tsr_det_apb_regs (
    input clk,
    input rst_n,

    input  [`TSR_DET_ADDR_W-1:0] s_apb_paddr,
    input                        s_apb_psel,
    input                        s_apb_penable,
    input                        s_apb_pwrite,
    input  [               31:0] s_apb_pwdata,
    input  [                3:0] s_apb_pstrb,
    input  [                2:0] s_apb_pprot,
    output                       s_apb_pready,
    output [               31:0] s_apb_prdata,
    output                       s_apb_pslverr,

    output                         job_valid,
    output [`TSR_DET_JOB_BITS-1:0] job_data,
    input                          job_pop,

    input                     status_push,
    input  [`TSR_DET_TAG_W:0] status_word,
    output                    status_full,

    input len_err_event,

    output [   `TSR_DET_JOB_CNT_W-1:0] job_count,
    output [`TSR_DET_STAT_LEVEL_W-1:0] status_count,

    output irq
);

  localparam TAG_W = `TSR_DET_TAG_W;
  localparam STAT_W = `TSR_DET_TAG_W + 1;
  localparam JOB_BITS = `TSR_DET_JOB_BITS;
  localparam MODE_BITS = `TSR_DET_MODE_BITS;
  localparam CAUSES = `TSR_DET_IRQ_CAUSES;
  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam S_W = `TSR_DET_S_W;

  // Register select bits
  localparam SEL_ID = 0;
  localparam SEL_VERSION = 1;
  localparam SEL_SHAPE = 2;
  localparam SEL_CTRL = 3;
  localparam SEL_EQ0 = 4;
  localparam SEL_TGT0 = 11;
  localparam SEL_WEIGHT1 = 14;
  localparam SEL_SUBMIT = 17;
  localparam SEL_STATUS = 18;
  localparam SEL_LEVEL = 19;
  localparam SEL_IRQ_ST = 20;
  localparam SEL_IRQ_EN = 21;
  localparam SEL_W = 22;

  localparam EQ_REGS = 7;
  localparam TGT_REGS = 3;
  localparam WEIGHT_REGS = 3;

  // Writable bits and reset values
  localparam [31:0] SHAPE_MASK = 32'h07FF_01FF;
  localparam [31:0] CTRL_MASK = 32'h0000_FF03;
  localparam [31:0] WEIGHT_MASK = 32'h0000_0FFF;
  localparam [31:0] LAST_TAP_MASK = 32'h0000_00FF;
  localparam [31:0] EQ_CENTRE_RESET = 32'h0000_0040;
  localparam [31:0] TGT_CENTRE_RESET = 32'h0000_0020;
  localparam EQ_CENTRE_REG = 3;
  localparam TGT_CENTRE_REG = 1;

  // Register fields
  localparam SHAPE_W_LSB = 0;
  localparam SHAPE_H_LSB = 16;
  localparam CTRL_S_LSB = 0;
  localparam CTRL_GAIN_LSB = 8;
  localparam LEVEL_JOBS_LSB = 0;
  localparam LEVEL_STATUS_LSB = 8;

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
      s_apb_paddr[`TSR_DET_ADDR_W-1:2], 2'b00
    })
      `TSR_DET_REG_ID: sel_decode[SEL_ID] = 1'b1;
      `TSR_DET_REG_VERSION: sel_decode[SEL_VERSION] = 1'b1;
      `TSR_DET_REG_SHAPE: sel_decode[SEL_SHAPE] = 1'b1;
      `TSR_DET_REG_CTRL: sel_decode[SEL_CTRL] = 1'b1;
      `TSR_DET_REG_EQ0: sel_decode[SEL_EQ0] = 1'b1;
      `TSR_DET_REG_EQ0 + 12'h004: sel_decode[SEL_EQ0+1] = 1'b1;
      `TSR_DET_REG_EQ0 + 12'h008: sel_decode[SEL_EQ0+2] = 1'b1;
      `TSR_DET_REG_EQ0 + 12'h00C: sel_decode[SEL_EQ0+3] = 1'b1;
      `TSR_DET_REG_EQ0 + 12'h010: sel_decode[SEL_EQ0+4] = 1'b1;
      `TSR_DET_REG_EQ0 + 12'h014: sel_decode[SEL_EQ0+5] = 1'b1;
      `TSR_DET_REG_EQ6: sel_decode[SEL_EQ0+6] = 1'b1;
      `TSR_DET_REG_TGT0: sel_decode[SEL_TGT0] = 1'b1;
      `TSR_DET_REG_TGT0 + 12'h004: sel_decode[SEL_TGT0+1] = 1'b1;
      `TSR_DET_REG_TGT2: sel_decode[SEL_TGT0+2] = 1'b1;
      `TSR_DET_REG_WEIGHT1: sel_decode[SEL_WEIGHT1] = 1'b1;
      `TSR_DET_REG_WEIGHT1 + 12'h004: sel_decode[SEL_WEIGHT1+1] = 1'b1;
      `TSR_DET_REG_WEIGHT3: sel_decode[SEL_WEIGHT1+2] = 1'b1;
      `TSR_DET_REG_SUBMIT: sel_decode[SEL_SUBMIT] = 1'b1;
      `TSR_DET_REG_STATUS: sel_decode[SEL_STATUS] = 1'b1;
      `TSR_DET_REG_LEVEL: sel_decode[SEL_LEVEL] = 1'b1;
      `TSR_DET_REG_IRQ_ST: sel_decode[SEL_IRQ_ST] = 1'b1;
      `TSR_DET_REG_IRQ_EN: sel_decode[SEL_IRQ_EN] = 1'b1;
      default: unmapped_decode = 1'b1;
    endcase
  end

  // The decode follows the bus without a reset and holds through a waiting access phase,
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
  reg [31:0] shape_reg;
  reg [31:0] ctrl_reg;
  reg [31:0] eq_reg[0:EQ_REGS-1];
  reg [31:0] tgt_reg[0:TGT_REGS-1];
  reg [31:0] weight_reg[0:WEIGHT_REGS-1];
  integer i;

  always @(posedge clk) begin
    if (!rst_n) begin
      shape_reg <= `TSR_DET_SHAPE_RESET;
      ctrl_reg  <= `TSR_DET_CTRL_RESET;
      for (i = 0; i < EQ_REGS; i = i + 1) begin
        eq_reg[i] <= (i == EQ_CENTRE_REG) ? EQ_CENTRE_RESET : 32'd0;
      end
      for (i = 0; i < TGT_REGS; i = i + 1) begin
        tgt_reg[i] <= (i == TGT_CENTRE_REG) ? TGT_CENTRE_RESET : 32'd0;
      end
      for (i = 0; i < WEIGHT_REGS; i = i + 1) begin
        weight_reg[i] <= `TSR_DET_WEIGHT_RESET;
      end
    end else begin
      if (sel_write[SEL_SHAPE]) begin
        shape_reg <= ((shape_reg & ~strb_mask) | (s_apb_pwdata & strb_mask)) & SHAPE_MASK;
      end
      if (sel_write[SEL_CTRL]) begin
        ctrl_reg <= ((ctrl_reg & ~strb_mask) | (s_apb_pwdata & strb_mask)) & CTRL_MASK;
      end
      for (i = 0; i < EQ_REGS; i = i + 1) begin
        if (sel_write[SEL_EQ0+i]) begin
          eq_reg[i] <= ((eq_reg[i] & ~strb_mask) | (s_apb_pwdata & strb_mask)) &
              ((i == EQ_REGS - 1) ? LAST_TAP_MASK : 32'hFFFF_FFFF);
        end
      end
      for (i = 0; i < TGT_REGS; i = i + 1) begin
        if (sel_write[SEL_TGT0+i]) begin
          tgt_reg[i] <= ((tgt_reg[i] & ~strb_mask) | (s_apb_pwdata & strb_mask)) &
              ((i == TGT_REGS - 1) ? LAST_TAP_MASK : 32'hFFFF_FFFF);
        end
      end
      for (i = 0; i < WEIGHT_REGS; i = i + 1) begin
        if (sel_write[SEL_WEIGHT1+i]) begin
          weight_reg[i] <= ((weight_reg[i] & ~strb_mask) | (s_apb_pwdata & strb_mask)) &
              WEIGHT_MASK;
        end
      end
    end
  end

  // Staged mode fields
  wire [W_W-1:0] mode_w = shape_reg[SHAPE_W_LSB+:W_W];
  wire [H_W-1:0] mode_h = shape_reg[SHAPE_H_LSB+:H_W];
  wire [S_W-1:0] mode_s = ctrl_reg[CTRL_S_LSB+:S_W];
  wire [`TSR_DET_GAIN_W-1:0] mode_gain = ctrl_reg[CTRL_GAIN_LSB+:`TSR_DET_GAIN_W];

  // Mode legality
  wire w_legal = (mode_w >= `TSR_DET_W_MIN) && (mode_w <= `TSR_DET_W_MAX);
  wire h_legal = (mode_h >= `TSR_DET_H_MIN) && (mode_h <= `TSR_DET_H_MAX);
  wire s_legal = (mode_s != {S_W{1'b0}});
  wire mode_legal = w_legal && h_legal && s_legal;

  // Packed mode of a job
  wire [MODE_BITS-1:0] push_mode = {
    weight_reg[2][`TSR_DET_WEIGHT_W-1:0],
    weight_reg[1][`TSR_DET_WEIGHT_W-1:0],
    weight_reg[0][`TSR_DET_WEIGHT_W-1:0],
    tgt_reg[2][`TSR_DET_TGT_TAP_W-1:0],
    tgt_reg[1],
    tgt_reg[0],
    eq_reg[6][`TSR_DET_EQ_TAP_W-1:0],
    eq_reg[5],
    eq_reg[4],
    eq_reg[3],
    eq_reg[2],
    eq_reg[1],
    eq_reg[0],
    mode_gain,
    mode_s,
    mode_h,
    mode_w
  };

  // Submit, judged on the queue before a pop in the same cycle
  wire job_full;
  wire job_empty;
  wire submit = sel_write[SEL_SUBMIT];
  wire submit_overflow = submit && job_full;
  wire submit_mode_error = submit && !mode_legal;
  wire submit_refused = submit_overflow || submit_mode_error;
  wire job_push = submit && !submit_refused;

  tsr_det_fifo #(
      .WIDTH  (JOB_BITS),
      .DEPTH  (`TSR_DET_JOBS),
      .PTR_W  (1),
      .COUNT_W(`TSR_DET_JOB_CNT_W)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(job_push),
      .push_data({s_apb_pwdata[TAG_W-1:0], push_mode}),
      .full(job_full),
      .pop(job_pop),
      .empty(job_empty),
      .head(job_data),
      .count(job_count)
  );

  assign job_valid = !job_empty;

  // Status FIFO
  wire status_empty;
  wire [STAT_W-1:0] status_head;
  wire status_read = read_access && sel_reg[SEL_STATUS];
  wire status_pop = status_read && !status_empty;

  tsr_det_fifo #(
      .WIDTH  (STAT_W),
      .DEPTH  (`TSR_DET_STATUS_DEPTH),
      .PTR_W  (2),
      .COUNT_W(`TSR_DET_STAT_LEVEL_W)
  ) u_status_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(status_push),
      .push_data(status_word),
      .full(status_full),
      .pop(status_pop),
      .empty(status_empty),
      .head(status_head),
      .count(status_count)
  );

  // Interrupt causes
  reg  [CAUSES-1:0] irq_sticky_reg;
  reg  [CAUSES-1:0] irq_enable_reg;

  wire [CAUSES-1:0] irq_set;
  wire [CAUSES-1:0] irq_clear;
  wire [CAUSES-1:0] irq_status;

  assign irq_set[`TSR_DET_IRQ_STATUS_AVAIL] = 1'b0;
  assign irq_set[`TSR_DET_IRQ_SUBMIT_OVF] = submit_overflow;
  assign irq_set[`TSR_DET_IRQ_LEN_ERR] = len_err_event;
  assign irq_set[`TSR_DET_IRQ_MODE_ERR] = submit_mode_error;

  assign irq_clear = s_apb_pwdata[CAUSES-1:0] & STICKY_MASK &
      {CAUSES{sel_write[SEL_IRQ_ST] && s_apb_pstrb[0]}};

  assign irq_status = (irq_sticky_reg & STICKY_MASK) |
      ({{(CAUSES - 1) {1'b0}}, !status_empty} << `TSR_DET_IRQ_STATUS_AVAIL);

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

  // The line is a small OR of flops, so it follows IRQ_ST and IRQ_EN in the same cycle.
  // It is gated by rst_n because the flops keep their old values in the first reset cycle.
  assign irq = rst_n && |(irq_status & irq_enable_reg);

  // Read data
  wire [31:0] status_read_word = status_empty ? 32'd0 : ((32'd1 << `TSR_DET_STAT_VALID_BIT) |
      ({31'd0, status_head[TAG_W]} << `TSR_DET_STAT_LEN_ERR_BIT) |
      {{(32 - TAG_W) {1'b0}}, status_head[TAG_W-1:0]});
  wire [31:0] level_word = ({{(32 - `TSR_DET_JOB_CNT_W) {1'b0}}, job_count} << LEVEL_JOBS_LSB) |
      ({{(32 - `TSR_DET_STAT_LEVEL_W) {1'b0}}, status_count} << LEVEL_STATUS_LSB);
  wire [31:0] irq_status_word = {{(32 - CAUSES) {1'b0}}, irq_status};
  wire [31:0] irq_enable_word = {{(32 - CAUSES) {1'b0}}, irq_enable_reg};

  reg [31:0] read_data;

  always @(*) begin
    read_data = 32'd0;
    if (sel_reg[SEL_ID]) read_data = read_data | `TSR_DET_ID_VALUE;
    if (sel_reg[SEL_VERSION]) read_data = read_data | `TSR_DET_VERSION_VALUE;
    if (sel_reg[SEL_SHAPE]) read_data = read_data | shape_reg;
    if (sel_reg[SEL_CTRL]) read_data = read_data | ctrl_reg;
    for (i = 0; i < EQ_REGS; i = i + 1) begin
      if (sel_reg[SEL_EQ0+i]) read_data = read_data | eq_reg[i];
    end
    for (i = 0; i < TGT_REGS; i = i + 1) begin
      if (sel_reg[SEL_TGT0+i]) read_data = read_data | tgt_reg[i];
    end
    for (i = 0; i < WEIGHT_REGS; i = i + 1) begin
      if (sel_reg[SEL_WEIGHT1+i]) read_data = read_data | weight_reg[i];
    end
    if (sel_reg[SEL_STATUS]) read_data = read_data | status_read_word;
    if (sel_reg[SEL_LEVEL]) read_data = read_data | level_word;
    if (sel_reg[SEL_IRQ_ST]) read_data = read_data | irq_status_word;
    if (sel_reg[SEL_IRQ_EN]) read_data = read_data | irq_enable_word;
  end

  assign s_apb_prdata  = read_data;
  assign s_apb_pready  = rst_n;
  assign s_apb_pslverr = access && (unmapped_reg || submit_refused);

  wire unused_inputs = &{1'b0, s_apb_pprot, s_apb_paddr[1:0]};

endmodule
