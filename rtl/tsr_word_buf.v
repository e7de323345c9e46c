// Engine word buffer: three slots of one word's R_in, held in flops
`include "tsr_defs.vh"

module tsr_word_buf (
    input clk,
    input wr_en,
    input [`TSR_SLOT_W-1:0] wr_slot,
    input [`TSR_IDX_W-1:0] wr_addr,
    input [`TSR_SOFT_SYM_W-1:0] wr_data,
    input rd0_en,
    input [`TSR_SLOT_W-1:0] rd0_slot,
    input [`TSR_IDX_W-1:0] rd0_addr,
    output [`TSR_SOFT_SYM_W-1:0] rd0_data,
    input rd1_en,
    input [`TSR_SLOT_W-1:0] rd1_slot,
    input [`TSR_IDX_W-1:0] rd1_addr,
    output [`TSR_SOFT_SYM_W-1:0] rd1_data
);

  localparam [`TSR_IDX_W-1:0] DEPTH = `TSR_NMAX;
  localparam WIDTH = `TSR_SOFT_SYM_W;

  reg [WIDTH-1:0] slot0_reg[0:DEPTH-1];
  reg [WIDTH-1:0] slot1_reg[0:DEPTH-1];
  reg [WIDTH-1:0] slot2_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd0_data_reg;
  reg [WIDTH-1:0] rd1_data_reg;

  wire wr_in_range = (wr_addr < DEPTH);

  // Writes
  always @(posedge clk) begin
    if (wr_en && wr_in_range) begin
      case (wr_slot)
        2'd0: slot0_reg[wr_addr] <= wr_data;
        2'd1: slot1_reg[wr_addr] <= wr_data;
        2'd2: slot2_reg[wr_addr] <= wr_data;
        default: ;
      endcase
    end
  end

  // Read ports
  function [WIDTH-1:0] read_entry;
    input [`TSR_SLOT_W-1:0] slot;
    input [`TSR_IDX_W-1:0] addr;
    begin
      read_entry = {WIDTH{1'b0}};
      if (addr < DEPTH) begin
        case (slot)
          2'd0: read_entry = slot0_reg[addr];
          2'd1: read_entry = slot1_reg[addr];
          2'd2: read_entry = slot2_reg[addr];
          default: read_entry = {WIDTH{1'b0}};
        endcase
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rd0_en) begin
      rd0_data_reg <= read_entry(rd0_slot, rd0_addr);
    end
  end

  always @(posedge clk) begin
    if (rd1_en) begin
      rd1_data_reg <= read_entry(rd1_slot, rd1_addr);
    end
  end

  assign rd0_data = rd0_data_reg;
  assign rd1_data = rd1_data_reg;

endmodule
