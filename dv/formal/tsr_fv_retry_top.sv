// Formal harness of the retry engine's top: buffer accesses at the store's pins
`include "tsr_retry_defs.vh"

// The whole top runs with a free APB host, a free stream source, a free m_axis_tready and resets
// at any time. The host writes only short pages (CELLS up to 40). In every cycle a buffer takes
// at most one access, its RAM wrapper is enabled exactly for that access, writes go only into
// the spare buffer of the map and reads never do.
module tsr_fv_retry_top #(
    parameter SLOTS = 2
) (
    input clk,
    input reset,

    input        apb_go,
    input [11:0] apb_addr,
    input        apb_write,
    input [31:0] apb_wdata,
    input [ 3:0] apb_strb,
    input [ 2:0] apb_prot,

    input [63:0] s_axis_tdata,
    input        s_axis_tvalid,
    input        s_axis_tlast,
    input        s_axis_tuser,
    input        m_axis_tready
);

  localparam BUFS = SLOTS + 1;
  localparam [31:0] CELLS_HIGH = 32'd40;

  // Reset in the first cycle and then whenever the free input asks for it, so that a reset can
  // meet a pass with writes still in the datapath
  reg started_reg = 1'b0;
  always @(posedge clk) started_reg <= 1'b1;
  wire rst_n = started_reg && !reset;

  // APB host: a setup phase, then an access phase with the same fields
  reg [1:0] phase_reg;
  reg [11:0] paddr_reg;
  reg pwrite_reg;
  reg [31:0] pwdata_reg;
  reg [3:0] pstrb_reg;
  reg [2:0] pprot_reg;
  reg cells_written_reg;

  wire apb_free = phase_reg != 2'd1;
  wire apb_start = apb_free && apb_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 2'd0;
      cells_written_reg <= 1'b0;
    end else begin
      phase_reg <= apb_start ? 2'd1 : (phase_reg == 2'd1 ? 2'd2 : 2'd0);
      if (apb_start && apb_write && apb_addr == `TSR_RETRY_REG_JOB_CELLS) begin
        cells_written_reg <= 1'b1;
      end
    end
    if (apb_start) begin
      paddr_reg  <= apb_addr;
      pwrite_reg <= apb_write;
      pwdata_reg <= apb_wdata;
      pstrb_reg  <= apb_strb;
      pprot_reg  <= apb_prot;
    end
  end

  // Short pages: CELLS is written whole, at most 40, before the first submit after a reset
  always @(*) begin
    if (rst_n && apb_start && apb_write) begin
      assume (apb_addr != `TSR_RETRY_REG_JOB_CELLS ||
          (apb_strb == 4'hF && apb_wdata <= CELLS_HIGH));
      assume (apb_addr != `TSR_RETRY_REG_SUBMIT || cells_written_reg);
    end
  end

  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire s_axis_tready;
  wire [63:0] m_axis_tdata;
  wire m_axis_tvalid;
  wire m_axis_tlast;
  wire m_axis_tuser;
  wire irq;

  tsr_retry_top #(
      .SLOTS(SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(paddr_reg),
      .s_apb_psel(phase_reg != 2'd0),
      .s_apb_penable(phase_reg == 2'd2),
      .s_apb_pwrite(pwrite_reg),
      .s_apb_pwdata(pwdata_reg),
      .s_apb_pstrb(pstrb_reg),
      .s_apb_pprot(pprot_reg),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tuser(s_axis_tuser),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .irq(irq)
  );

  // Store ports and the map
  wire rd_en = dut.u_store.rd_en;
  wire [2:0] rd_buf = dut.u_store.rd_buf;
  wire [10:0] rd_addr = dut.u_store.rd_addr;
  wire wr_en = dut.u_store.wr_en;
  wire [2:0] wr_buf = dut.u_store.wr_buf;
  wire [10:0] wr_addr = dut.u_store.wr_addr;
  wire [2:0] spare = dut.u_seq.spare_reg;

  always @(posedge clk) begin
    if (rst_n) begin
      a_read_range : assert (!rd_en || rd_buf < BUFS);
      a_write_range : assert (!wr_en || wr_buf < BUFS);
      a_one_access : assert (!(rd_en && wr_en) || rd_buf != wr_buf);
      a_write_spare : assert (!wr_en || wr_buf == spare);
      a_read_slot : assert (!rd_en || rd_buf != spare);
    end
  end

  // Buffer enables at the RAM wrappers
  reg [BUFS-1:0] read_select;
  reg [BUFS-1:0] write_select;
  integer b;

  always @(*) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      read_select[b]  = rd_en && rd_buf == b;
      write_select[b] = wr_en && wr_buf == b;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_buffer_enables :
      assert (dut.u_store.buf_ce == (read_select | write_select) &&
          dut.u_store.buf_write == write_select);
    end
  end

  // Reachability: every buffer written and read once the map has moved, a read of one slot in
  // the same cycle as a write of the spare, and a reset that meets a write
  always @(posedge clk) begin
    if (rst_n) begin
      c_write_moved : cover (wr_en && wr_buf == 3'd0);
      c_read_moved : cover (rd_en && rd_buf == SLOTS);
      c_read_write : cover (rd_en && wr_en);
    end
    if (started_reg) begin
      c_reset_write : cover (!rst_n && wr_en);
    end
  end

endmodule
