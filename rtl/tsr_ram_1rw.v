// Single-port RAM wrapper, flops or ASAP7 macros by shape
`include "tsr_defs.vh"

module tsr_ram_1rw #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 30,
    parameter ADDR_W = 10
) (
    input clk,
    input ce,
    input we,
    input [ADDR_W-1:0] addr,
    input [WIDTH-1:0] wr_data,
    output [WIDTH-1:0] rd_data
);

  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_reg[addr] <= wr_data;
          end else begin
            rd_data_reg <= mem_reg[addr];
          end
        end
      end

      assign rd_data = rd_data_reg;
    end else if (DEPTH == 1024 && WIDTH == 30) begin : g_ram256x32
      localparam PARTS = 4;
      localparam PART_ADDR_W = 8;

      wire [PARTS*32-1:0] part_rd_data;
      reg [1:0] rd_part_reg;
      wire [1:0] part = addr[ADDR_W-1-:2];

      genvar p;
      for (p = 0; p < PARTS; p = p + 1) begin : g_part
        wire [31:0] part_wd = {{(32 - WIDTH) {1'b0}}, wr_data};

        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(ce && (part == p)),
            .we_in(we),
            .addr_in(addr[PART_ADDR_W-1:0]),
            .wd_in(part_wd),
            .rd_out(part_rd_data[p*32+:32])
        );
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rd_part_reg <= part;
        end
      end

      assign rd_data = part_rd_data[rd_part_reg*32+:WIDTH];
    end else if (DEPTH == 1024 && WIDTH == 6) begin : g_ram512x8
      localparam PARTS = 2;
      localparam PART_ADDR_W = 9;

      wire [PARTS*8-1:0] part_rd_data;
      reg rd_part_reg;
      wire part = addr[ADDR_W-1];

      genvar p;
      for (p = 0; p < PARTS; p = p + 1) begin : g_part
        wire [7:0] part_wd = {{(8 - WIDTH) {1'b0}}, wr_data};

        fakeram_512x8 u_macro (
            .clk(clk),
            .ce_in(ce && (part == p)),
            .we_in(we),
            .addr_in(addr[PART_ADDR_W-1:0]),
            .wd_in(part_wd),
            .rd_out(part_rd_data[p*8+:8])
        );
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rd_part_reg <= part;
        end
      end

      assign rd_data = part_rd_data[rd_part_reg*8+:WIDTH];
    end else if (DEPTH == 128 && WIDTH == 64) begin : g_ram128x64
      fakeram7_128x64 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wr_data),
          .rd_out(rd_data)
      );
    end else if (DEPTH == 512 && WIDTH == 32) begin : g_ram512x32
      localparam PARTS = 2;
      localparam PART_ADDR_W = 8;

      wire [PARTS*32-1:0] part_rd_data;
      reg rd_part_reg;
      wire part = addr[ADDR_W-1];

      genvar p;
      for (p = 0; p < PARTS; p = p + 1) begin : g_part
        fakeram7_256x32 u_macro (
            .clk(clk),
            .ce_in(ce && (part == p)),
            .we_in(we),
            .addr_in(addr[PART_ADDR_W-1:0]),
            .wd_in(wr_data),
            .rd_out(part_rd_data[p*32+:32])
        );
      end

      always @(posedge clk) begin
        if (ce && !we) begin
          rd_part_reg <= part;
        end
      end

      assign rd_data = part_rd_data[rd_part_reg*32+:32];
    end else if (DEPTH == 128 && WIDTH == 40) begin : g_ram128x40
      // The macro's bits 63:40 are written as zero and never read
      wire [63:0] macro_rd_data;
      wire [63:0] macro_wr_data = {24'd0, wr_data};
      wire [23:0] unused_macro_rd_data = macro_rd_data[63:40];

      fakeram7_128x64 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(macro_wr_data),
          .rd_out(macro_rd_data)
      );

      assign rd_data = macro_rd_data[39:0];
    end else if (DEPTH == 2048 && WIDTH == 108) begin : g_ram2048x39
      // Three macros side by side with 36 bits in each; their top three bits are written 0
      localparam PARTS = 3;
      localparam PART_W = 36;

      wire [PARTS*39-1:0] part_rd_data;

      genvar p;
      for (p = 0; p < PARTS; p = p + 1) begin : g_part
        wire [38:0] part_wd = {3'd0, wr_data[p*PART_W+:PART_W]};
        wire [ 2:0] unused_part_rd_data = part_rd_data[p*39+PART_W+:3];

        fakeram7_2048x39 u_macro (
            .clk(clk),
            .ce_in(ce),
            .we_in(we),
            .addr_in(addr),
            .wd_in(part_wd),
            .rd_out(part_rd_data[p*39+:39])
        );

        assign rd_data[p*PART_W+:PART_W] = part_rd_data[p*39+:PART_W];
      end
    end else begin : g_unsupported
      // No macro fits this shape. The missing module stops elaboration here.
      tsr_ram_1rw_shape_has_no_macro u_error ();
    end
  endgenerate

endmodule
