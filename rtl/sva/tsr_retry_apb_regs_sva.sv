`include "tsr_retry_defs.vh"

// Checkers of the retry engine's registers, job queue and status FIFO, bound at the end of the file
module tsr_retry_apb_regs_sva #(
    parameter SLOTS = 2
) (
    input clk,
    input rst_n,

    input [11:2] s_apb_paddr,
    input        s_apb_psel,
    input        s_apb_penable,
    input        s_apb_pwrite,
    input [31:0] s_apb_pwdata,
    input [ 3:0] s_apb_pstrb,
    input        s_apb_pready,
    input [31:0] s_apb_prdata,
    input        s_apb_pslverr,

    input                            job_valid,
    input [ `TSR_RETRY_JOB_BITS-1:0] job_data,
    input                            job_pop,
    input [`TSR_RETRY_JOB_CNT_W-1:0] job_count,
    input                            job_push,

    input                            status_push,
    input [`TSR_RETRY_STAT_BITS-1:0] status_data,
    input                            status_full,
    input                            status_pop,

    input abort_req,
    input forgive_req,

    input [    SLOTS*`TSR_RETRY_K_W-1:0] slot_k,
    input [SLOTS*`TSR_RETRY_CELLS_W-1:0] slot_cells,
    input [       `TSR_RETRY_OWED_W-1:0] owed_count,

    input irq
);

  localparam JOB_BITS = `TSR_RETRY_JOB_BITS;
  localparam STAT_BITS = `TSR_RETRY_STAT_BITS;

  // Offsets, reset values and writable bits of the register table, kept apart from the design's
  // own definitions
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_VERSION = 12'h004;
  localparam [11:0] REG_JOB_CTRL = 12'h008;
  localparam [11:0] REG_JOB_SCALE = 12'h00C;
  localparam [11:0] REG_JOB_CELLS = 12'h010;
  localparam [11:0] REG_SUBMIT = 12'h014;
  localparam [11:0] REG_STATUS = 12'h018;
  localparam [11:0] REG_FLIPS = 12'h01C;
  localparam [11:0] REG_MAG = 12'h020;
  localparam [11:0] REG_LEVEL = 12'h024;
  localparam [11:0] REG_IRQ_ST = 12'h028;
  localparam [11:0] REG_IRQ_EN = 12'h02C;
  localparam [11:0] REG_ABORT = 12'h030;
  localparam [11:0] REG_FORGIVE = 12'h034;
  localparam [11:0] REG_SLOT0 = 12'h040;
  localparam [11:0] REG_SLOT3 = 12'h04C;
  localparam [31:0] ID_VALUE = 32'h5453_4331;
  localparam [31:0] VERSION_VALUE = 32'h0000_0100;
  localparam [31:0] JOB_SCALE_RESET = 32'h0000_8010;
  localparam [31:0] JOB_CELLS_RESET = 32'h0000_5D06;
  localparam [31:0] JOB_CTRL_MASK = 32'h0000_0133;
  localparam [31:0] JOB_SCALE_MASK = 32'h0000_FF3F;
  localparam [31:0] JOB_CELLS_MASK = 32'h0000_7FFF;

  // Bus phases
  wire access = s_apb_psel && s_apb_penable;
  wire transfer = access && s_apb_pready;
  wire write = transfer && s_apb_pwrite;
  wire read = transfer && !s_apb_pwrite;
  wire [11:0] offset = {s_apb_paddr, 2'b00};
  wire [31:0] strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };

  wire mapped = (offset <= REG_FORGIVE) || (offset >= REG_SLOT0 && offset <= REG_SLOT3);

  // Staged job
  logic [31:0] ctrl_q;
  logic [31:0] scale_q;
  logic [31:0] cells_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_q  <= 32'd0;
      scale_q <= JOB_SCALE_RESET;
      cells_q <= JOB_CELLS_RESET;
    end else begin
      if (write && offset == REG_JOB_CTRL)
        ctrl_q <= ((ctrl_q & ~strobe_mask) | (s_apb_pwdata & strobe_mask)) & JOB_CTRL_MASK;
      if (write && offset == REG_JOB_SCALE)
        scale_q <= ((scale_q & ~strobe_mask) | (s_apb_pwdata & strobe_mask)) & JOB_SCALE_MASK;
      if (write && offset == REG_JOB_CELLS)
        cells_q <= ((cells_q & ~strobe_mask) | (s_apb_pwdata & strobe_mask)) & JOB_CELLS_MASK;
    end
  end

  wire [1:0] stage_op = ctrl_q[1:0];
  wire [1:0] stage_slot = ctrl_q[5:4];
  wire [14:0] stage_cells = cells_q[14:0];
  wire stage_legal = (stage_op != 2'd3) && (32'(stage_slot) < SLOTS) &&
      (stage_cells >= 15'd12) && (stage_cells <= 15'd24576);

  logic [JOB_BITS-1:0] submit_job;
  always_comb begin
    submit_job = '0;
    submit_job[`TSR_RETRY_JOB_TAG_LSB+:8] = s_apb_pwdata[7:0];
    submit_job[`TSR_RETRY_JOB_OP_LSB+:2] = stage_op;
    submit_job[`TSR_RETRY_JOB_SLOT_LSB+:2] = stage_slot;
    submit_job[`TSR_RETRY_JOB_WEIGHT_LSB+:6] = scale_q[5:0];
    submit_job[`TSR_RETRY_JOB_GAIN_LSB+:8] = scale_q[15:8];
    submit_job[`TSR_RETRY_JOB_CELLS_LSB+:15] = stage_cells;
    submit_job[`TSR_RETRY_JOB_NO_OUT_BIT] = ctrl_q[8];
  end

  // Job queue, judged before a pop in the same cycle
  logic [JOB_BITS-1:0] jobs_q[4];
  logic [2:0] job_wr_q;
  logic [2:0] job_rd_q;
  wire [2:0] jobs_held = job_wr_q - job_rd_q;
  wire queue_full = jobs_held == 3'd4;
  wire submit = write && offset == REG_SUBMIT;
  wire submit_taken = submit && !queue_full && stage_legal;
  wire job_taken = job_pop && jobs_held != 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_wr_q <= '0;
      job_rd_q <= '0;
    end else begin
      if (submit_taken) begin
        jobs_q[job_wr_q[1:0]] <= submit_job;
        job_wr_q <= job_wr_q + 3'd1;
      end
      if (job_taken) job_rd_q <= job_rd_q + 3'd1;
    end
  end

  // Status FIFO and the statistics of the last pop
  logic [STAT_BITS-1:0] statuses_q[4];
  logic [2:0] status_wr_q;
  logic [2:0] status_rd_q;
  logic [14:0] flips_q;
  logic [18:0] mag_q;
  wire [2:0] statuses_held = status_wr_q - status_rd_q;
  wire [STAT_BITS-1:0] status_head = statuses_q[status_rd_q[1:0]];
  wire status_read = read && offset == REG_STATUS;
  wire status_taken = status_read && statuses_held != 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_wr_q <= '0;
      status_rd_q <= '0;
      flips_q <= '0;
      mag_q <= '0;
    end else begin
      if (status_push && statuses_held != 3'd4) begin
        statuses_q[status_wr_q[1:0]] <= status_data;
        status_wr_q <= status_wr_q + 3'd1;
      end
      if (status_taken) begin
        status_rd_q <= status_rd_q + 3'd1;
        flips_q <= status_head[`TSR_RETRY_STAT_FLIPS_LSB+:15];
        mag_q <= status_head[`TSR_RETRY_STAT_MAG_LSB+:19];
      end
    end
  end

  wire [31:0] status_word = (statuses_held == 3'd0) ? 32'd0 : {
    1'b1,
    3'd0,
    status_head[`TSR_RETRY_STAT_ABORTED_BIT],
    status_head[`TSR_RETRY_STAT_MODE_ERR_BIT],
    status_head[`TSR_RETRY_STAT_LEN_ERR_BIT],
    status_head[`TSR_RETRY_STAT_COMMITTED_BIT],
    3'd0,
    status_head[`TSR_RETRY_STAT_K_LSB+:5],
    2'd0,
    status_head[`TSR_RETRY_STAT_SLOT_LSB+:2],
    2'd0,
    status_head[`TSR_RETRY_STAT_OP_LSB+:2],
    status_head[`TSR_RETRY_STAT_TAG_LSB+:8]
  };

  // Interrupt causes: status available, submit overflow, length error, mode error
  logic [3:0] sticky_q;
  logic [3:0] enable_q;
  wire status_in = status_push && statuses_held != 3'd4;
  wire [3:0] cause_set = {
    (submit && !stage_legal) || (status_in && status_data[`TSR_RETRY_STAT_MODE_ERR_BIT]),
    status_in && status_data[`TSR_RETRY_STAT_LEN_ERR_BIT],
    submit && queue_full,
    1'b0
  };
  wire [3:0] cause_clear =
      (write && offset == REG_IRQ_ST && s_apb_pstrb[0]) ? s_apb_pwdata[3:0] : 4'd0;
  wire [3:0] causes = {sticky_q[3:1], statuses_held != 3'd0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= '0;
      enable_q <= '0;
    end else begin
      sticky_q <= ((sticky_q & ~cause_clear) | cause_set) & 4'b1110;
      if (write && offset == REG_IRQ_EN && s_apb_pstrb[0]) enable_q <= s_apb_pwdata[3:0];
    end
  end

  // Abort follows its write by one cycle, forgive comes with its write
  logic abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) abort_q <= 1'b0;
    else abort_q <= write && offset == REG_ABORT && s_apb_pwdata[0];
  end

  wire forgive_now = write && offset == REG_FORGIVE && s_apb_pwdata[0];

  // Read data of every offset
  logic [31:0] read_expected;
  int slot;

  always_comb begin
    read_expected = 32'd0;
    slot = (int'(offset) - int'(REG_SLOT0)) / 4;
    case (offset)
      REG_ID: read_expected = ID_VALUE;
      REG_VERSION: read_expected = VERSION_VALUE;
      REG_JOB_CTRL: read_expected = ctrl_q;
      REG_JOB_SCALE: read_expected = scale_q;
      REG_JOB_CELLS: read_expected = cells_q;
      REG_STATUS: read_expected = status_word;
      REG_FLIPS: read_expected = {17'd0, flips_q};
      REG_MAG: read_expected = {13'd0, mag_q};
      REG_LEVEL: read_expected = {8'd0, owed_count, 5'd0, statuses_held, 5'd0, jobs_held};
      REG_IRQ_ST: read_expected = {28'd0, causes};
      REG_IRQ_EN: read_expected = {28'd0, enable_q};
      default: begin
        if (offset >= REG_SLOT0 && offset <= REG_SLOT3 && slot < SLOTS) begin
          read_expected = {
            1'b0, slot_cells[slot*`TSR_RETRY_CELLS_W+:15], 11'd0, slot_k[slot*`TSR_RETRY_K_W+:5]
          };
        end
      end
    endcase
  end

  wire expected_error = !mapped || (submit && !submit_taken);

  // Reset and transfers
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready && !irq)
  else $error("pready or irq high in reset");

  // The testbench releases rst_n at a clock edge, where disable iff already sees it high but the
  // sampled values are still those of reset, so every check also requires the sampled rst_n.
  a_access_completes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && access |-> s_apb_pready)
  else $error("an access phase outside reset was held waiting");

  // Responses
  a_pslverr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && transfer |-> s_apb_pslverr == expected_error)
  else
    $error(
        "pslverr %b at offset %h, expected %b",
        $sampled(
            s_apb_pslverr
        ),
        $sampled(
            offset
        ),
        $sampled(
            expected_error
        )
    );

  a_pslverr_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_apb_pslverr |-> access)
  else $error("pslverr outside an access phase");

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && read |-> s_apb_prdata == read_expected)
  else
    $error(
        "read of offset %h gave %h, expected %h",
        $sampled(
            offset
        ),
        $sampled(
            s_apb_prdata
        ),
        $sampled(
            read_expected
        )
    );

  // Submit taken or refused, and the queue's contents
  a_submit :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> job_push == submit_taken)
  else
    $error(
        "job push %b, expected %b with %0d jobs queued and legal fields %b",
        $sampled(
            job_push
        ),
        $sampled(
            submit_taken
        ),
        $sampled(
            jobs_held
        ),
        $sampled(
            stage_legal
        )
    );

  a_job_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> job_count == jobs_held && job_valid == (jobs_held != 3'd0))
  else
    $error(
        "job count %0d and valid %b, expected %0d",
        $sampled(
            job_count
        ),
        $sampled(
            job_valid
        ),
        $sampled(
            jobs_held
        )
    );

  a_job_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && job_valid |-> job_data == jobs_q[job_rd_q[1:0]])
  else $error("queue head %h, expected %h", $sampled(job_data), $sampled(jobs_q[job_rd_q[1:0]]));

  a_job_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && job_pop |-> job_valid)
  else $error("job popped from an empty queue");

  // Status FIFO
  a_status_push :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && status_push |-> !status_full)
  else $error("status pushed into a full FIFO");

  a_status_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> status_full == (statuses_held == 3'd4))
  else $error("status full %b with %0d statuses", $sampled(status_full), $sampled(statuses_held));

  a_status_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> status_pop == status_taken)
  else $error("status pop %b, expected %b", $sampled(status_pop), $sampled(status_taken));

  // Abort and forgive
  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> abort_req == abort_q)
  else $error("abort_req %b, expected %b", $sampled(abort_req), $sampled(abort_q));

  a_forgive :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> forgive_req == forgive_now)
  else $error("forgive_req %b, expected %b", $sampled(forgive_req), $sampled(forgive_now));

  // Interrupt: the OR of the enabled causes, from the flops of this cycle
  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> irq == |(causes & enable_q))
  else
    $error(
        "irq %b with causes %b and enables %b", $sampled(irq), $sampled(causes), $sampled(enable_q)
    );

endmodule

bind tsr_retry_apb_regs tsr_retry_apb_regs_sva #(
    .SLOTS(SLOTS)
) u_apb_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_paddr(s_apb_paddr[11:2]),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_pready(s_apb_pready),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .job_valid(job_valid),
    .job_data(job_data),
    .job_pop(job_pop),
    .job_count(job_count),
    .job_push(job_push),
    .status_push(status_push),
    .status_data(status_data),
    .status_full(status_full),
    .status_pop(status_pop),
    .abort_req(abort_req),
    .forgive_req(forgive_req),
    .slot_k(slot_k),
    .slot_cells(slot_cells),
    .owed_count(owed_count),
    .irq(irq)
);
