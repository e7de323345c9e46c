// Least reliable bits of a word, kept as a sorted list of PMAX entries
//
// The six magnitudes of a symbol are sorted by a two-stage comparator
// network, then merged with the kept list in one compare-and-select level.
// Output slot q picks from the first q+1 entries of each list, using all
// kept-versus-new comparisons at once. Kept entries win magnitude ties
// because they come earlier in the stream.
`include "tsr_defs.vh"

module tsr_lrb_sorter (
    input clk,
    input rst_n,
    input in_valid,
    input in_first,
    input in_last,
    input [`TSR_IDX_W-1:0] in_sym,
    input [`TSR_MAG_SYM_W-1:0] in_mag,
    output lrb_valid,
    output [`TSR_PMAX*`TSR_POS_W-1:0] lrb_pos,
    output [`TSR_PMAX*`TSR_MAG_W-1:0] lrb_mag
);

  localparam BITS = `TSR_SYM_W;
  localparam KEEP = `TSR_PMAX;
  localparam MAG_W = `TSR_MAG_W;
  localparam BIT_W = `TSR_BIT_W;
  localparam POS_W = `TSR_POS_W;
  localparam KEY_W = MAG_W + BIT_W;

  // Network keys are {magnitude, bit}, unique within a symbol
  function [KEY_W-1:0] key_min;
    input [KEY_W-1:0] a;
    input [KEY_W-1:0] b;
    begin
      key_min = (a < b) ? a : b;
    end
  endfunction

  function [KEY_W-1:0] key_max;
    input [KEY_W-1:0] a;
    input [KEY_W-1:0] b;
    begin
      key_max = (a < b) ? b : a;
    end
  endfunction

  // Symbol keys
  wire [KEY_W-1:0] level0[0:BITS-1];

  genvar n;
  generate
    for (n = 0; n < BITS; n = n + 1) begin : g_key
      localparam [BIT_W-1:0] BIT = n;
      assign level0[n] = {in_mag[MAG_W*n+:MAG_W], BIT};
    end
  endgenerate

  // Network levels 1 to 3
  wire [KEY_W-1:0] level1[0:BITS-1];
  wire [KEY_W-1:0] level2[0:BITS-1];
  wire [KEY_W-1:0] level3[0:BITS-1];

  assign level1[0] = key_min(level0[0], level0[5]);
  assign level1[5] = key_max(level0[0], level0[5]);
  assign level1[1] = key_min(level0[1], level0[3]);
  assign level1[3] = key_max(level0[1], level0[3]);
  assign level1[2] = key_min(level0[2], level0[4]);
  assign level1[4] = key_max(level0[2], level0[4]);

  assign level2[0] = level1[0];
  assign level2[1] = key_min(level1[1], level1[2]);
  assign level2[2] = key_max(level1[1], level1[2]);
  assign level2[3] = key_min(level1[3], level1[4]);
  assign level2[4] = key_max(level1[3], level1[4]);
  assign level2[5] = level1[5];

  assign level3[0] = key_min(level2[0], level2[3]);
  assign level3[3] = key_max(level2[0], level2[3]);
  assign level3[1] = level2[1];
  assign level3[4] = level2[4];
  assign level3[2] = key_min(level2[2], level2[5]);
  assign level3[5] = key_max(level2[2], level2[5]);

  // Stage A
  reg a_valid_reg;
  reg a_first_reg;
  reg a_last_reg;
  reg [`TSR_IDX_W-1:0] a_sym_reg;
  reg [KEY_W-1:0] a_key_reg[0:BITS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      a_first_reg <= in_first;
      a_last_reg  <= in_last;
      a_sym_reg   <= in_sym;
    end
  end

  integer k;
  always @(posedge clk) begin
    if (in_valid) begin
      for (k = 0; k < BITS; k = k + 1) begin
        a_key_reg[k] <= level3[k];
      end
    end
  end

  // Network levels 4 and 5
  // Only the PMAX smallest new entries can reach the list
  wire [KEY_W-1:0] level4[0:KEEP-1];
  wire [KEY_W-1:0] level5[0:KEEP-1];

  assign level4[0] = key_min(a_key_reg[0], a_key_reg[1]);
  assign level4[1] = key_max(a_key_reg[0], a_key_reg[1]);
  assign level4[2] = key_min(a_key_reg[2], a_key_reg[3]);
  assign level4[3] = key_max(a_key_reg[2], a_key_reg[3]);
  assign level4[4] = key_min(a_key_reg[4], a_key_reg[5]);

  assign level5[0] = level4[0];
  assign level5[1] = key_min(level4[1], level4[2]);
  assign level5[2] = key_max(level4[1], level4[2]);
  assign level5[3] = key_min(level4[3], level4[4]);
  assign level5[4] = key_max(level4[3], level4[4]);

  // Stage B
  reg b_valid_reg;
  reg b_first_reg;
  reg b_last_reg;
  reg [`TSR_IDX_W-1:0] b_sym_reg;
  reg [KEY_W-1:0] b_key_reg[0:KEEP-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_first_reg <= a_first_reg;
      b_last_reg  <= a_last_reg;
      b_sym_reg   <= a_sym_reg;
      for (k = 0; k < KEEP; k = k + 1) begin
        b_key_reg[k] <= level5[k];
      end
    end
  end

  // New and kept entries
  reg [MAG_W-1:0] kept_mag_reg[0:KEEP-1];
  reg [POS_W-1:0] kept_pos_reg[0:KEEP-1];
  wire [MAG_W-1:0] new_mag[0:KEEP-1];
  wire [POS_W-1:0] new_pos[0:KEEP-1];

  genvar i;
  genvar j;
  generate
    for (j = 0; j < KEEP; j = j + 1) begin : g_new
      assign new_mag[j] = b_key_reg[j][KEY_W-1:BIT_W];
      assign new_pos[j] = {b_sym_reg, b_key_reg[j][BIT_W-1:0]};
    end
  endgenerate

  // All comparisons at once: new entry j goes ahead of kept entry i
  wire [KEEP-1:0] ahead[0:KEEP-1];

  generate
    for (i = 0; i < KEEP; i = i + 1) begin : g_cmp_kept
      for (j = 0; j < KEEP; j = j + 1) begin : g_cmp_new
        assign ahead[i][j] = (new_mag[j] < kept_mag_reg[i]);
      end
    end
  endgenerate

  // Kept entry i lands in slot i + (new entries ahead of it), new entry j
  // in slot j + (kept entries not behind it). Both counts are thermometer
  // codes, so one slot test is two comparison bits.
  wire [KEEP-1:0] take_kept[0:KEEP-1];
  wire [KEEP-1:0] take_new [0:KEEP-1];

  genvar q;
  generate
    for (q = 0; q < KEEP; q = q + 1) begin : g_slot
      for (i = 0; i < KEEP; i = i + 1) begin : g_take
        if (i > q) begin : g_none
          assign take_kept[q][i] = 1'b0;
          assign take_new[q][i]  = 1'b0;
        end else if (i == q) begin : g_head
          assign take_kept[q][i] = !ahead[i][0];
          assign take_new[q][i]  = ahead[0][i];
        end else begin : g_mid
          assign take_kept[q][i] = ahead[i][q-i-1] && !ahead[i][q-i];
          assign take_new[q][i]  = !ahead[q-i-1][i] && ahead[q-i][i];
        end
      end
    end
  endgenerate

  // Slot select
  reg [MAG_W-1:0] merge_mag[0:KEEP-1];
  reg [POS_W-1:0] merge_pos[0:KEEP-1];
  integer s;

  always @(*) begin
    for (k = 0; k < KEEP; k = k + 1) begin
      merge_mag[k] = {MAG_W{1'b0}};
      merge_pos[k] = {POS_W{1'b0}};
      for (s = 0; s < KEEP; s = s + 1) begin
        if (take_kept[k][s]) begin
          merge_mag[k] = merge_mag[k] | kept_mag_reg[s];
          merge_pos[k] = merge_pos[k] | kept_pos_reg[s];
        end
        if (take_new[k][s]) begin
          merge_mag[k] = merge_mag[k] | new_mag[s];
          merge_pos[k] = merge_pos[k] | new_pos[s];
        end
      end
    end
  end

  // The first symbol of a word starts the list afresh
  reg [MAG_W-1:0] list_mag[0:KEEP-1];
  reg [POS_W-1:0] list_pos[0:KEEP-1];

  always @(*) begin
    for (k = 0; k < KEEP; k = k + 1) begin
      list_mag[k] = b_first_reg ? new_mag[k] : merge_mag[k];
      list_pos[k] = b_first_reg ? new_pos[k] : merge_pos[k];
    end
  end

  // Kept list and result
  reg lrb_valid_reg;
  reg [`TSR_PMAX*`TSR_POS_W-1:0] lrb_pos_reg;
  reg [`TSR_PMAX*`TSR_MAG_W-1:0] lrb_mag_reg;

  always @(posedge clk) begin
    if (b_valid_reg) begin
      for (k = 0; k < KEEP; k = k + 1) begin
        kept_mag_reg[k] <= list_mag[k];
        kept_pos_reg[k] <= list_pos[k];
      end
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg && b_last_reg) begin
      for (k = 0; k < KEEP; k = k + 1) begin
        lrb_mag_reg[MAG_W*k+:MAG_W] <= list_mag[k];
        lrb_pos_reg[POS_W*k+:POS_W] <= list_pos[k];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lrb_valid_reg <= 1'b0;
    end else begin
      lrb_valid_reg <= b_valid_reg && b_last_reg;
    end
  end

  assign lrb_valid = lrb_valid_reg;
  assign lrb_pos   = lrb_pos_reg;
  assign lrb_mag   = lrb_mag_reg;

endmodule
