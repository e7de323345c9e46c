// Frame store: the sample, extrinsic and decision buffers, each split into four banks
// with the diagonal skew, and the streams between them and the engines. A dispatched
// group is read one stream index a cycle, rotated onto the engines and turned into
// R_in = sat(R + floor((alpha W + 8) / 16)) over three register stages. Engine
// write-back and the output unit's reads go straight to their banks.
`include "tsr_defs.vh"

module tsr_frame_store #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n,
    input [1:0] smp_wr_en,
    input smp_wr_half,
    input [2*`TSR_BANK_W-1:0] smp_wr_bank,
    input [2*`TSR_ADDR_W-1:0] smp_wr_addr,
    input [2*`TSR_SMP_SYM_W-1:0] smp_wr_data,
    input disp_valid,
    input [`TSR_IDX_W-1:0] disp_group,
    input [ENGINES-1:0] disp_mask,
    input disp_cols,
    input disp_first,
    input disp_half,
    input [`TSR_IDX_W-1:0] disp_n,
    input [`TSR_ALPHA_W-1:0] disp_alpha,
    output disp_busy,
    output [ENGINES-1:0] eng_valid,
    output eng_first,
    output eng_last,
    output [ENGINES*`TSR_IDX_W-1:0] eng_word,
    output [ENGINES*`TSR_SOFT_SYM_W-1:0] eng_rin,
    input [ENGINES-1:0] eng_wr_valid,
    input [ENGINES*`TSR_IDX_W-1:0] eng_wr_word,
    input [ENGINES*`TSR_IDX_W-1:0] eng_wr_sym,
    input [ENGINES*`TSR_SOFT_SYM_W-1:0] eng_wr_ext,
    input [ENGINES*`TSR_SYM_W-1:0] eng_wr_dec,
    input wr_cols,
    input wr_dec_half,
    input out_rd_en,
    input out_rd_half,
    input [`TSR_IDX_W-1:0] out_rd_row,
    input [`TSR_OUT_GRP_W-1:0] out_rd_colgrp,
    output out_rd_valid,
    output [`TSR_OUT_SYMS*`TSR_SYM_W-1:0] out_rd_data
);

  localparam E = ENGINES;
  localparam BANKS = `TSR_BANKS;
  localparam BANK_W = `TSR_BANK_W;
  localparam ADDR_W = `TSR_ADDR_W;
  localparam DEPTH = `TSR_DEPTH;
  localparam IDX_W = `TSR_IDX_W;
  localparam BITS = `TSR_SYM_W;
  localparam SAMPLE_W = `TSR_SAMPLE_W;
  localparam SOFT_W = `TSR_SOFT_W;
  localparam ALPHA_W = `TSR_ALPHA_W;
  localparam SMP_W = `TSR_SMP_SYM_W;
  localparam EXT_W = `TSR_SOFT_SYM_W;
  localparam DEC_W = `TSR_SYM_W;
  localparam GROUP_SHIFT = (E == 4) ? 2 : (E == 2) ? 1 : 0;

  localparam [IDX_W-1:0] ONE = 1;

  // Element address of a word's symbol
  function [ADDR_W-1:0] element_addr;
    input cols;
    input [IDX_W-1:0] word;
    input [IDX_W-1:0] sym;
    begin
      if (cols) begin
        element_addr = {sym, word[IDX_W-1:BANK_W]};
      end else begin
        element_addr = {word, sym[IDX_W-1:BANK_W]};
      end
    end
  endfunction

  // One soft input value, clamped to -31..31
  function [SOFT_W-1:0] soft_input;
    input [SAMPLE_W-1:0] sample;
    input [SOFT_W-1:0] ext;
    input [ALPHA_W-1:0] alpha;
    reg signed [11:0] product;
    reg signed [11:0] rounded;
    reg signed [11:0] sum;
    begin
      product = $signed({1'b0, alpha}) * $signed(ext);
      rounded = (product + 12'sd8) >>> 4;
      sum = $signed({{(12 - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample}) + rounded;
      if (sum > 12'sd31) begin
        soft_input = 6'd31;
      end else if (sum < -12'sd31) begin
        soft_input = 6'b100001;
      end else begin
        soft_input = sum[SOFT_W-1:0];
      end
    end
  endfunction

  // Group stream control

  reg busy_reg;
  reg [IDX_W-1:0] sidx_reg;
  reg [IDX_W-1:0] n_last_reg;
  reg [IDX_W-1:0] base_reg;
  reg [E-1:0] mask_reg;
  reg cols_reg;
  reg first_reg;
  reg half_reg;
  reg [ALPHA_W-1:0] alpha_reg;

  wire stream_last = (sidx_reg == n_last_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      sidx_reg <= {IDX_W{1'b0}};
    end else if (disp_valid) begin
      busy_reg <= 1'b1;
      sidx_reg <= {IDX_W{1'b0}};
    end else if (busy_reg) begin
      busy_reg <= !stream_last;
      sidx_reg <= sidx_reg + ONE;
    end
  end

  always @(posedge clk) begin
    if (disp_valid) begin
      n_last_reg <= disp_n - ONE;
      base_reg   <= disp_group << GROUP_SHIFT;
      mask_reg   <= disp_mask;
      cols_reg   <= disp_cols;
      first_reg  <= disp_first;
      half_reg   <= disp_half;
      alpha_reg  <= disp_alpha;
    end
  end

  // A dispatch in the last stream cycle is taken, because every later stage keeps its own copy
  assign disp_busy = busy_reg && !stream_last;

  // Read issue: engine e's element sits in bank (w + s) mod 4

  wire [E*BANK_W-1:0] issue_bank;
  wire [E*ADDR_W-1:0] issue_addr;

  genvar e;
  generate
    for (e = 0; e < E; e = e + 1) begin : g_issue
      wire [IDX_W-1:0] word = base_reg + e;
      assign issue_bank[e*BANK_W+:BANK_W] = word[BANK_W-1:0] + sidx_reg[BANK_W-1:0];
      assign issue_addr[e*ADDR_W+:ADDR_W] = element_addr(cols_reg, word, sidx_reg);
    end
  endgenerate

  reg [BANKS-1:0] rd_bank_en;
  reg [BANKS*ADDR_W-1:0] rd_bank_addr;
  integer rd_bank_i;
  integer rd_eng_i;

  always @(*) begin
    rd_bank_en   = {BANKS{1'b0}};
    rd_bank_addr = {BANKS * ADDR_W{1'b0}};
    for (rd_bank_i = 0; rd_bank_i < BANKS; rd_bank_i = rd_bank_i + 1) begin
      for (rd_eng_i = 0; rd_eng_i < E; rd_eng_i = rd_eng_i + 1) begin
        if (busy_reg && mask_reg[rd_eng_i] &&
            (issue_bank[rd_eng_i*BANK_W+:BANK_W] == rd_bank_i[BANK_W-1:0])) begin
          rd_bank_en[rd_bank_i] = 1'b1;
          rd_bank_addr[rd_bank_i*ADDR_W+:ADDR_W] = rd_bank_addr[rd_bank_i*ADDR_W+:ADDR_W] |
              issue_addr[rd_eng_i*ADDR_W+:ADDR_W];
        end
      end
    end
  end

  wire [BANKS-1:0] ext_rd_en = first_reg ? {BANKS{1'b0}} : rd_bank_en;

  // Stream pipeline: RAM output, registered samples and W, registered R_in

  reg p1_valid_reg;
  reg p1_first_reg;
  reg p1_last_reg;
  reg p1_wzero_reg;
  reg p1_half_reg;
  reg [E-1:0] p1_mask_reg;
  reg [IDX_W-1:0] p1_base_reg;
  reg [E*BANK_W-1:0] p1_bank_reg;
  reg [ALPHA_W-1:0] p1_alpha_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= busy_reg;
    end
  end

  always @(posedge clk) begin
    if (busy_reg) begin
      p1_first_reg <= (sidx_reg == {IDX_W{1'b0}});
      p1_last_reg  <= stream_last;
      p1_wzero_reg <= first_reg;
      p1_half_reg  <= half_reg;
      p1_mask_reg  <= mask_reg;
      p1_base_reg  <= base_reg;
      p1_bank_reg  <= issue_bank;
      p1_alpha_reg <= alpha_reg;
    end
  end

  wire [2*BANKS*SMP_W-1:0] smp_rd_data;
  wire [BANKS*EXT_W-1:0] ext_rd_data;

  reg p2_valid_reg;
  reg p2_first_reg;
  reg p2_last_reg;
  reg [E-1:0] p2_mask_reg;
  reg [IDX_W-1:0] p2_base_reg;
  reg [ALPHA_W-1:0] p2_alpha_reg;
  reg [E*SMP_W-1:0] p2_smp_reg;
  reg [E*EXT_W-1:0] p2_ext_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p2_valid_reg <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
    end
  end

  generate
    for (e = 0; e < E; e = e + 1) begin : g_rotate
      wire [BANK_W-1:0] bank = p1_bank_reg[e*BANK_W+:BANK_W];
      wire [ SMP_W-1:0] smp = smp_rd_data[{p1_half_reg, bank}*SMP_W+:SMP_W];
      wire [ EXT_W-1:0] ext = ext_rd_data[bank*EXT_W+:EXT_W];

      always @(posedge clk) begin
        if (p1_valid_reg) begin
          p2_smp_reg[e*SMP_W+:SMP_W] <= smp;
          p2_ext_reg[e*EXT_W+:EXT_W] <= p1_wzero_reg ? {EXT_W{1'b0}} : ext;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_first_reg <= p1_first_reg;
      p2_last_reg  <= p1_last_reg;
      p2_mask_reg  <= p1_mask_reg;
      p2_base_reg  <= p1_base_reg;
      p2_alpha_reg <= p1_alpha_reg;
    end
  end

  reg [E-1:0] eng_valid_reg;
  reg eng_first_reg;
  reg eng_last_reg;
  reg [E*IDX_W-1:0] eng_word_reg;
  reg [E*EXT_W-1:0] eng_rin_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_valid_reg <= {E{1'b0}};
    end else begin
      eng_valid_reg <= p2_valid_reg ? p2_mask_reg : {E{1'b0}};
    end
  end

  generate
    for (e = 0; e < E; e = e + 1) begin : g_rin
      genvar b;
      for (b = 0; b < BITS; b = b + 1) begin : g_bit
        always @(posedge clk) begin
          if (p2_valid_reg) begin
            eng_rin_reg[e*EXT_W+b*SOFT_W+:SOFT_W] <= soft_input(
                p2_smp_reg[e*SMP_W+b*SAMPLE_W+:SAMPLE_W],
                p2_ext_reg[e*EXT_W+b*SOFT_W+:SOFT_W],
                p2_alpha_reg
            );
          end
        end
      end

      always @(posedge clk) begin
        if (p2_valid_reg) begin
          eng_word_reg[e*IDX_W+:IDX_W] <= p2_base_reg + e;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (p2_valid_reg) begin
      eng_first_reg <= p2_first_reg;
      eng_last_reg  <= p2_last_reg;
    end
  end

  assign eng_valid = eng_valid_reg;
  assign eng_first = eng_first_reg;
  assign eng_last  = eng_last_reg;
  assign eng_word  = eng_word_reg;
  assign eng_rin   = eng_rin_reg;

  // Engine write-back, registered once, then rotated onto the banks

  reg [E-1:0] wb_valid_reg;
  reg [E*IDX_W-1:0] wb_word_reg;
  reg [E*IDX_W-1:0] wb_sym_reg;
  reg [E*EXT_W-1:0] wb_ext_reg;
  reg [E*DEC_W-1:0] wb_dec_reg;
  reg wb_cols_reg;
  reg wb_half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= {E{1'b0}};
    end else begin
      wb_valid_reg <= eng_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (|eng_wr_valid) begin
      wb_word_reg <= eng_wr_word;
      wb_sym_reg  <= eng_wr_sym;
      wb_ext_reg  <= eng_wr_ext;
      wb_dec_reg  <= eng_wr_dec;
      wb_cols_reg <= wr_cols;
      wb_half_reg <= wr_dec_half;
    end
  end

  wire [E*BANK_W-1:0] wb_bank;
  wire [E*ADDR_W-1:0] wb_addr;

  generate
    for (e = 0; e < E; e = e + 1) begin : g_wb
      wire [IDX_W-1:0] word = wb_word_reg[e*IDX_W+:IDX_W];
      wire [IDX_W-1:0] sym = wb_sym_reg[e*IDX_W+:IDX_W];
      assign wb_bank[e*BANK_W+:BANK_W] = word[BANK_W-1:0] + sym[BANK_W-1:0];
      assign wb_addr[e*ADDR_W+:ADDR_W] = element_addr(wb_cols_reg, word, sym);
    end
  endgenerate

  reg [BANKS-1:0] wr_bank_en;
  reg [BANKS*ADDR_W-1:0] wr_bank_addr;
  reg [BANKS*EXT_W-1:0] wr_bank_ext;
  reg [BANKS*DEC_W-1:0] wr_bank_dec;
  integer wr_bank_i;
  integer wr_eng_i;

  always @(*) begin
    wr_bank_en   = {BANKS{1'b0}};
    wr_bank_addr = {BANKS * ADDR_W{1'b0}};
    wr_bank_ext  = {BANKS * EXT_W{1'b0}};
    wr_bank_dec  = {BANKS * DEC_W{1'b0}};
    for (wr_bank_i = 0; wr_bank_i < BANKS; wr_bank_i = wr_bank_i + 1) begin
      for (wr_eng_i = 0; wr_eng_i < E; wr_eng_i = wr_eng_i + 1) begin
        if (wb_valid_reg[wr_eng_i] &&
            (wb_bank[wr_eng_i*BANK_W+:BANK_W] == wr_bank_i[BANK_W-1:0])) begin
          wr_bank_en[wr_bank_i] = 1'b1;
          wr_bank_addr[wr_bank_i*ADDR_W+:ADDR_W] = wr_bank_addr[wr_bank_i*ADDR_W+:ADDR_W] |
              wb_addr[wr_eng_i*ADDR_W+:ADDR_W];
          wr_bank_ext[wr_bank_i*EXT_W+:EXT_W] = wr_bank_ext[wr_bank_i*EXT_W+:EXT_W] |
              wb_ext_reg[wr_eng_i*EXT_W+:EXT_W];
          wr_bank_dec[wr_bank_i*DEC_W+:DEC_W] = wr_bank_dec[wr_bank_i*DEC_W+:DEC_W] |
              wb_dec_reg[wr_eng_i*DEC_W+:DEC_W];
        end
      end
    end
  end

  // Output reads: columns 4c..4c+3 of row i share one address, column 4c+e in bank (i + e) mod 4

  wire [ADDR_W-1:0] out_addr = {out_rd_row, out_rd_colgrp};
  wire [2*BANKS*DEC_W-1:0] dec_rd_data;

  reg out_p1_valid_reg;
  reg out_p1_half_reg;
  reg [BANK_W-1:0] out_p1_rot_reg;
  reg out_valid_reg;
  reg [BANKS*DEC_W-1:0] out_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_p1_valid_reg <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      out_p1_valid_reg <= out_rd_en;
      out_valid_reg <= out_p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (out_rd_en) begin
      out_p1_half_reg <= out_rd_half;
      out_p1_rot_reg  <= out_rd_row[BANK_W-1:0];
    end
  end

  generate
    for (e = 0; e < BANKS; e = e + 1) begin : g_unrotate
      wire [BANK_W-1:0] bank = out_p1_rot_reg + e;

      always @(posedge clk) begin
        if (out_p1_valid_reg) begin
          out_data_reg[e*DEC_W+:DEC_W] <= dec_rd_data[{out_p1_half_reg, bank}*DEC_W+:DEC_W];
        end
      end
    end
  endgenerate

  assign out_rd_valid = out_valid_reg;
  assign out_rd_data  = out_data_reg;

  // Banks

  wire [2*BANKS-1:0] smp_ce;
  wire [2*BANKS-1:0] smp_we;
  wire [2*BANKS-1:0] dec_ce;
  wire [2*BANKS-1:0] dec_we;

  genvar h;
  genvar b;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        // Sample bank: input writes to the fill half, stream reads from the decode half
        wire wr0 = smp_wr_en[0] && (smp_wr_half == h) && (smp_wr_bank[0+:BANK_W] == b);
        wire wr1 = smp_wr_en[1] && (smp_wr_half == h) && (smp_wr_bank[BANK_W+:BANK_W] == b);
        wire smp_rd = rd_bank_en[b] && (half_reg == h);
        wire [ADDR_W-1:0] smp_addr = wr0 ? smp_wr_addr[ADDR_W-1:0] :
            wr1 ? smp_wr_addr[2*ADDR_W-1:ADDR_W] : rd_bank_addr[b*ADDR_W+:ADDR_W];
        wire [SMP_W-1:0] smp_data = wr0 ? smp_wr_data[SMP_W-1:0] : smp_wr_data[2*SMP_W-1:SMP_W];

        assign smp_we[h*BANKS+b] = wr0 || wr1;
        assign smp_ce[h*BANKS+b] = wr0 || wr1 || smp_rd;

        tsr_ram_1rw #(
            .DEPTH (DEPTH),
            .WIDTH (SMP_W),
            .ADDR_W(ADDR_W)
        ) u_smp (
            .clk(clk),
            .ce(smp_ce[h*BANKS+b]),
            .we(smp_we[h*BANKS+b]),
            .addr(smp_addr),
            .wr_data(smp_data),
            .rd_data(smp_rd_data[(h*BANKS+b)*SMP_W+:SMP_W])
        );

        // Decision bank: engines write the decode half, the output reads the completed one
        wire dec_wr = wr_bank_en[b] && (wb_half_reg == h);
        wire dec_rd = out_rd_en && (out_rd_half == h);

        assign dec_we[h*BANKS+b] = dec_wr;
        assign dec_ce[h*BANKS+b] = dec_wr || dec_rd;

        tsr_ram_1rw #(
            .DEPTH (DEPTH),
            .WIDTH (DEC_W),
            .ADDR_W(ADDR_W)
        ) u_dec (
            .clk(clk),
            .ce(dec_ce[h*BANKS+b]),
            .we(dec_we[h*BANKS+b]),
            .addr(dec_wr ? wr_bank_addr[b*ADDR_W+:ADDR_W] : out_addr),
            .wr_data(wr_bank_dec[b*DEC_W+:DEC_W]),
            .rd_data(dec_rd_data[(h*BANKS+b)*DEC_W+:DEC_W])
        );
      end
    end

    for (b = 0; b < BANKS; b = b + 1) begin : g_ext
      tsr_ram_1r1w #(
          .DEPTH (DEPTH),
          .WIDTH (EXT_W),
          .ADDR_W(ADDR_W)
      ) u_ext (
          .clk(clk),
          .rd_en(ext_rd_en[b]),
          .rd_addr(rd_bank_addr[b*ADDR_W+:ADDR_W]),
          .rd_data(ext_rd_data[b*EXT_W+:EXT_W]),
          .wr_en(wr_bank_en[b]),
          .wr_addr(wr_bank_addr[b*ADDR_W+:ADDR_W]),
          .wr_data(wr_bank_ext[b*EXT_W+:EXT_W])
      );
    end
  endgenerate

endmodule
