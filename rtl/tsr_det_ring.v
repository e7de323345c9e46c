// Ring of single-port RAM slots shared by several read and write ports. Every port
// request becomes the chip enable of its own slot, and a read port's data comes back in
// the next cycle from the slot it named. The sequencer keeps ports apart, so a slot never
// sees two requests in one cycle; if it does, the lowest write port wins, then the lowest
// read port. Chip enables are held low in reset, because the units' request registers
// mean nothing until it has cleared them.
module tsr_det_ring #(
    parameter SLOTS = 8,
    parameter SLOT_W = 3,
    parameter DEPTH = 512,
    parameter ADDR_W = 9,
    parameter WIDTH = 32,
    parameter WR_PORTS = 1,
    parameter RD_PORTS = 1
) (
    input clk,
    input rst_n,
    input [RD_PORTS-1:0] rd_en,
    input [RD_PORTS*SLOT_W-1:0] rd_slot,
    input [RD_PORTS*ADDR_W-1:0] rd_addr,
    output [RD_PORTS*WIDTH-1:0] rd_data,
    input [WR_PORTS-1:0] wr_en,
    input [WR_PORTS*SLOT_W-1:0] wr_slot,
    input [WR_PORTS*ADDR_W-1:0] wr_addr,
    input [WR_PORTS*WIDTH-1:0] wr_data
);

  wire [SLOTS*WIDTH-1:0] slot_rd_data;

  genvar s;
  genvar p;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      reg slot_ce;
      reg slot_we;
      reg [ADDR_W-1:0] slot_addr;
      reg [WIDTH-1:0] slot_wr_data;
      integer i;

      // Request of this slot, writes ahead of reads
      always @(*) begin
        slot_ce = 1'b0;
        slot_we = 1'b0;
        slot_addr = {ADDR_W{1'b0}};
        slot_wr_data = {WIDTH{1'b0}};
        for (i = RD_PORTS - 1; i >= 0; i = i - 1) begin
          if (rd_en[i] && rd_slot[i*SLOT_W+:SLOT_W] == s) begin
            slot_ce   = 1'b1;
            slot_we   = 1'b0;
            slot_addr = rd_addr[i*ADDR_W+:ADDR_W];
          end
        end
        for (i = WR_PORTS - 1; i >= 0; i = i - 1) begin
          if (wr_en[i] && wr_slot[i*SLOT_W+:SLOT_W] == s) begin
            slot_ce = 1'b1;
            slot_we = 1'b1;
            slot_addr = wr_addr[i*ADDR_W+:ADDR_W];
            slot_wr_data = wr_data[i*WIDTH+:WIDTH];
          end
        end
      end

      tsr_ram_1rw #(
          .DEPTH (DEPTH),
          .WIDTH (WIDTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .ce(slot_ce && rst_n),
          .we(slot_we && rst_n),
          .addr(slot_addr),
          .wr_data(slot_wr_data),
          .rd_data(slot_rd_data[s*WIDTH+:WIDTH])
      );
    end

    // Read data from the slot each port named a cycle earlier
    for (p = 0; p < RD_PORTS; p = p + 1) begin : g_rd_port
      reg [SLOT_W-1:0] rd_slot_reg;
      reg [WIDTH-1:0] port_rd_data;
      integer j;

      always @(posedge clk) begin
        if (rd_en[p]) begin
          rd_slot_reg <= rd_slot[p*SLOT_W+:SLOT_W];
        end
      end

      always @(*) begin
        port_rd_data = {WIDTH{1'b0}};
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (rd_slot_reg == j[SLOT_W-1:0]) begin
            port_rd_data = slot_rd_data[j*WIDTH+:WIDTH];
          end
        end
      end

      assign rd_data[p*WIDTH+:WIDTH] = port_rd_data;
    end
  endgenerate

endmodule
