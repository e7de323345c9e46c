// Two-port RAM wrapper (one read, one write), flops or ASAP7 register files by shape
`include "tsr_defs.vh"

module tsr_ram_1r1w #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 36,
    parameter ADDR_W = 10
) (
    input clk,
    input rd_en,
    input [ADDR_W-1:0] rd_addr,
    output [WIDTH-1:0] rd_data,
    input wr_en,
    input [ADDR_W-1:0] wr_addr,
    input [WIDTH-1:0] wr_data
);

  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_reg[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else if (DEPTH == 1024 && WIDTH == 36) begin : g_regfile128x64
      localparam PARTS = 8;
      localparam PART_ADDR_W = 7;

      wire [PARTS*64-1:0] part_rd_data;
      reg [2:0] rd_part_reg;
      wire [2:0] rd_part = rd_addr[ADDR_W-1-:3];
      wire [2:0] wr_part = wr_addr[ADDR_W-1-:3];
      wire [63:0] part_wd = {{(64 - WIDTH) {1'b0}}, wr_data};

      genvar p;
      for (p = 0; p < PARTS; p = p + 1) begin : g_part
        fakeregfile_128x64 u_macro (
            .rclk(clk),
            .ren_in(rd_en && (rd_part == p)),
            .raddr_in(rd_addr[PART_ADDR_W-1:0]),
            .rdata_out(part_rd_data[p*64+:64]),
            .wclk(clk),
            .wen_in(wr_en && (wr_part == p)),
            .waddr_in(wr_addr[PART_ADDR_W-1:0]),
            .wdata_in(part_wd),
            .wmask_in({64{1'b1}})
        );
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_part_reg <= rd_part;
        end
      end

      assign rd_data = part_rd_data[rd_part_reg*64+:WIDTH];
    end else begin : g_unsupported
      // No macro fits this shape. The missing module stops elaboration here.
      tsr_ram_1r1w_shape_has_no_macro u_error ();
    end
  endgenerate

endmodule
