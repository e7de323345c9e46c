// Checkers of the single-port RAM wrapper and of the frame store's use of it
`include "tsr_defs.vh"

// Both checkers share this file
/* verilator lint_off DECLFILENAME */

module tsr_ram_1rw_sva #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 30,
    parameter ADDR_W = 10
) (
    input clk,
    input ce,
    input we,
    input [ADDR_W-1:0] addr,
    input [WIDTH-1:0] wr_data,
    input [WIDTH-1:0] rd_data
);

  // Port rules
  a_write_in_access :
  assert property (@(posedge clk) we |-> ce)
  else $error("write enable without chip enable drops the write");

  a_access_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}))
  else $error("access with an unknown write enable or address");

  a_addr_range :
  assert property (@(posedge clk) ce |-> addr < DEPTH)
  else $error("address %0d outside the %0d entries", $sampled(addr), DEPTH);

  // Reference memory
  // The RAM is never reset, so neither is the reference, and only entries written since time
  // zero are compared.
  logic [WIDTH-1:0] memory[DEPTH];
  logic [DEPTH-1:0] written;
  logic [WIDTH-1:0] read_value;
  logic read_known;

  initial begin
    written = '0;
    read_known = 1'b0;
  end

  always @(posedge clk) begin
    if (ce === 1'b1 && !$isunknown({we, addr}) && addr < DEPTH) begin
      if (we) begin
        memory[addr]  <= wr_data;
        written[addr] <= 1'b1;
      end else begin
        read_value <= memory[addr];
        read_known <= written[addr];
      end
    end
  end

  // Read data appears the cycle after the read and holds until the next one
  a_read_data :
  assert property (@(posedge clk) read_known |-> rd_data === read_value)
  else
    $error("read data %h, the reference memory holds %h", $sampled(rd_data), $sampled(read_value));

endmodule

// Sample and decision banks of the frame store: each bank is one RAM port, enabled only for an
// access that the input, the engine stream, the write-back or the output asks for, and never
// asked for a read and a write in the same cycle.
module tsr_frame_store_ram_sva (
    input clk,
    input rst_n,
    input [1:0] smp_wr_en,
    input smp_wr_half,
    input [3:0] smp_wr_bank,
    input [3:0] rd_bank_en,
    input half_reg,
    input [3:0] wr_bank_en,
    input wb_half_reg,
    input out_rd_en,
    input out_rd_half,
    input [7:0] smp_ce,
    input [7:0] smp_we,
    input [7:0] dec_ce,
    input [7:0] dec_we
);

  localparam BANKS = 4;

  generate
    for (genvar h = 0; h < 2; h++) begin : g_half
      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        localparam int PORT = h * BANKS + b;

        // Requests
        wire input_write = (smp_wr_en[0] && smp_wr_half == h && smp_wr_bank[1:0] == b) ||
            (smp_wr_en[1] && smp_wr_half == h && smp_wr_bank[3:2] == b);
        wire stream_read = rd_bank_en[b] && half_reg == h;
        wire write_back = wr_bank_en[b] && wb_half_reg == h;
        wire output_read = out_rd_en && out_rd_half == h;

        // Sample bank
        a_sample_ce_real :
        assert property (@(posedge clk) disable iff (!rst_n)
            smp_ce[PORT] |-> input_write || stream_read)
        else $error("sample bank %0d of half %0d enabled without an access", b, h);

        a_sample_one_kind :
        assert property (@(posedge clk) disable iff (!rst_n) !(input_write && stream_read))
        else $error("sample bank %0d of half %0d asked for a read and a write", b, h);

        a_sample_we :
        assert property (@(posedge clk) disable iff (!rst_n) smp_we[PORT] == input_write)
        else $error("sample bank %0d of half %0d write enable differs from the input", b, h);

        // Decision bank
        a_decision_ce_real :
        assert property (@(posedge clk) disable iff (!rst_n)
            dec_ce[PORT] |-> write_back || output_read)
        else $error("decision bank %0d of half %0d enabled without an access", b, h);

        a_decision_one_kind :
        assert property (@(posedge clk) disable iff (!rst_n) !(write_back && output_read))
        else $error("decision bank %0d of half %0d asked for a read and a write", b, h);

        a_decision_we :
        assert property (@(posedge clk) disable iff (!rst_n) dec_we[PORT] == write_back)
        else $error("decision bank %0d of half %0d write enable differs from the write-back", b, h);
      end
    end
  endgenerate

endmodule

/* verilator lint_on DECLFILENAME */

bind tsr_ram_1rw tsr_ram_1rw_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_ram_1rw_sva (
    .clk(clk),
    .ce(ce),
    .we(we),
    .addr(addr),
    .wr_data(wr_data),
    .rd_data(rd_data)
);

bind tsr_frame_store tsr_frame_store_ram_sva u_frame_store_ram_sva (
    .clk(clk),
    .rst_n(rst_n),
    .smp_wr_en(smp_wr_en),
    .smp_wr_half(smp_wr_half),
    .smp_wr_bank(smp_wr_bank),
    .rd_bank_en(rd_bank_en),
    .half_reg(half_reg),
    .wr_bank_en(wr_bank_en),
    .wb_half_reg(wb_half_reg),
    .out_rd_en(out_rd_en),
    .out_rd_half(out_rd_half),
    .smp_ce(smp_ce),
    .smp_we(smp_we),
    .dec_ce(dec_ce),
    .dec_we(dec_we)
);
