`include "tsr_retry_defs.vh"

// Output stage of the retry engine. A beat that will reach the output takes a credit in the
// cycle it is issued, so it always finds room when the datapath hands it over a few cycles
// later. Beats wait in an eight-entry FIFO in front of the registered m_axis stage, and a beat
// that finds the FIFO empty and the stage free goes straight into the stage.
module tsr_retry_output (
    input clk,
    input rst_n,

    input                            issue_send,
    input                            in_valid,
    input  [`TSR_RETRY_LLR_BITS-1:0] in_data,
    input                            in_first,
    input                            in_last,
    output                           credit,

    output [`TSR_RETRY_BEAT_W-1:0] m_axis_tdata,
    output                         m_axis_tvalid,
    input                          m_axis_tready,
    output                         m_axis_tlast,
    output                         m_axis_tuser
);

  localparam LLR_BITS = `TSR_RETRY_LLR_BITS;
  localparam BEAT_W = `TSR_RETRY_BEAT_W;
  localparam ENTRY_W = LLR_BITS + 2;
  localparam PTR_W = 3;

  // Credits cover the FIFO entries and the output register
  localparam PLACES = (1 << PTR_W) + 1;
  localparam CREDIT_W = 4;
  localparam [CREDIT_W-1:0] CREDIT_RESET = PLACES;

  // Output register
  reg out_valid_reg;
  reg [LLR_BITS-1:0] out_data_reg;
  reg out_first_reg;
  reg out_last_reg;

  wire sent = m_axis_tvalid && m_axis_tready;
  wire out_free = !out_valid_reg || m_axis_tready;

  // FIFO, bypassed while it is empty
  wire fifo_full;
  wire fifo_empty;
  wire [ENTRY_W-1:0] fifo_head;
  wire [PTR_W:0] fifo_count;

  wire [ENTRY_W-1:0] in_entry = {in_first, in_last, in_data};
  wire bypass = in_valid && fifo_empty && out_free;
  wire fifo_push = in_valid && !bypass;
  wire fifo_pop = out_free && !fifo_empty;
  wire load = fifo_pop || bypass;
  wire [ENTRY_W-1:0] load_entry = fifo_empty ? in_entry : fifo_head;

  tsr_retry_fifo #(
      .WIDTH(ENTRY_W),
      .PTR_W(PTR_W)
  ) u_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(fifo_push),
      .push_data(in_entry),
      .full(fifo_full),
      .pop(fifo_pop),
      .empty(fifo_empty),
      .head(fifo_head),
      .count(fifo_count)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg <= load;
    end
  end

  // The marks are control outputs, so they are reset to be known while no beat is offered
  always @(posedge clk) begin
    if (!rst_n) begin
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else if (load) begin
      out_first_reg <= load_entry[ENTRY_W-1];
      out_last_reg  <= load_entry[ENTRY_W-2];
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_data_reg <= load_entry[LLR_BITS-1:0];
    end
  end

  // Places free and not promised. The credit is kept in its own flop, so the input's issue
  // logic sees a register and m_axis_tready reaches only the count.
  reg [CREDIT_W-1:0] credit_count_reg;
  reg credit_reg;

  wire [CREDIT_W-1:0] credit_count_next = credit_count_reg -
      {{(CREDIT_W - 1) {1'b0}}, issue_send} + {{(CREDIT_W - 1) {1'b0}}, sent};

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_count_reg <= CREDIT_RESET;
      credit_reg <= 1'b1;
    end else begin
      credit_count_reg <= credit_count_next;
      credit_reg <= credit_count_next != {CREDIT_W{1'b0}};
    end
  end

  assign credit = credit_reg;

  assign m_axis_tdata = {{(BEAT_W - LLR_BITS) {1'b0}}, out_data_reg};
  assign m_axis_tvalid = out_valid_reg && rst_n;
  assign m_axis_tlast = out_last_reg;
  assign m_axis_tuser = out_first_reg;

  wire unused_signals = &{1'b0, fifo_full, fifo_count};

endmodule
