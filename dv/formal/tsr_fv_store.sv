// Formal harness of the frame store: bank freedom at the RAM ports
`include "tsr_defs.vh"

// We model every access the contract asks for (stream reads of a dispatched group, engine
// write-backs, input writes and output reads), count them per bank port and compare each
// RAM wrapper port with the one access it must carry. The wrappers are port-only models.
module tsr_fv_store #(
    parameter ENGINES = 4
) (
    input clk,
    input [1:0] smp_wr_en,
    input smp_wr_half,
    input [3:0] smp_wr_bank,
    input [19:0] smp_wr_addr,
    input disp_valid,
    input [`TSR_IDX_W-1:0] disp_group,
    input [ENGINES-1:0] disp_mask,
    input disp_cols,
    input disp_first,
    input disp_half,
    input [5:0] disp_n,
    input [ENGINES-1:0] eng_wr_valid,
    input [ENGINES*6-1:0] eng_wr_word,
    input [ENGINES*6-1:0] eng_wr_sym,
    input wr_cols,
    input wr_dec_half,
    input out_rd_en,
    input out_rd_half,
    input [5:0] out_rd_row,
    input [3:0] out_rd_colgrp
);

  localparam E = ENGINES;
  localparam BANKS = 4;
  localparam ADDR_W = `TSR_ADDR_W;
  localparam GROUP_SHIFT = (E == 4) ? 2 : (E == 2) ? 1 : 0;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  function [ADDR_W-1:0] element_addr;
    input cols;
    input [5:0] word;
    input [5:0] sym;
    begin
      if (cols) element_addr = sym * 16 + word / 4;
      else element_addr = word * 16 + sym / 4;
    end
  endfunction

  wire disp_busy;
  wire [E-1:0] eng_valid;
  wire eng_first;
  wire eng_last;
  wire [E*6-1:0] eng_word;
  wire [E*36-1:0] eng_rin;
  wire out_rd_valid;
  wire [23:0] out_rd_data;

  // Sample, W and decision values never reach a bank enable or address
  tsr_frame_store #(
      .ENGINES(E)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .smp_wr_en(smp_wr_en),
      .smp_wr_half(smp_wr_half),
      .smp_wr_bank(smp_wr_bank),
      .smp_wr_addr(smp_wr_addr),
      .smp_wr_data(60'd0),
      .disp_valid(disp_valid),
      .disp_group(disp_group),
      .disp_mask(disp_mask),
      .disp_cols(disp_cols),
      .disp_first(disp_first),
      .disp_half(disp_half),
      .disp_n(disp_n),
      .disp_alpha({`TSR_ALPHA_W{1'b0}}),
      .disp_busy(disp_busy),
      .eng_valid(eng_valid),
      .eng_first(eng_first),
      .eng_last(eng_last),
      .eng_word(eng_word),
      .eng_rin(eng_rin),
      .eng_wr_valid(eng_wr_valid),
      .eng_wr_word(eng_wr_word),
      .eng_wr_sym(eng_wr_sym),
      .eng_wr_ext({E * 36{1'b0}}),
      .eng_wr_dec({E * 6{1'b0}}),
      .wr_cols(wr_cols),
      .wr_dec_half(wr_dec_half),
      .out_rd_en(out_rd_en),
      .out_rd_half(out_rd_half),
      .out_rd_row(out_rd_row),
      .out_rd_colgrp(out_rd_colgrp),
      .out_rd_valid(out_rd_valid),
      .out_rd_data(out_rd_data)
  );

  // Stream of the dispatched group: symbol s is read s + 1 cycles after the dispatch
  reg stream_reg;
  reg [5:0] sym_reg;
  reg [5:0] n_reg;
  reg [5:0] group_reg;
  reg [E-1:0] mask_reg;
  reg cols_reg;
  reg first_reg;
  reg half_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_reg <= 1'b0;
      sym_reg <= 6'd0;
    end else if (disp_valid) begin
      stream_reg <= 1'b1;
      sym_reg <= 6'd0;
    end else if (stream_reg) begin
      stream_reg <= (sym_reg + 6'd1 != n_reg);
      sym_reg <= sym_reg + 6'd1;
    end
  end

  always @(posedge clk) begin
    if (disp_valid) begin
      n_reg <= disp_n;
      group_reg <= disp_group;
      mask_reg <= disp_mask;
      cols_reg <= disp_cols;
      first_reg <= disp_first;
      half_reg <= disp_half;
    end
  end

  // Write-back, registered once in the store
  reg [E-1:0] wb_valid_reg;
  reg [E*6-1:0] wb_word_reg;
  reg [E*6-1:0] wb_sym_reg;
  reg wb_cols_reg;
  reg wb_half_reg;

  always @(posedge clk) begin
    if (!rst_n) wb_valid_reg <= {E{1'b0}};
    else wb_valid_reg <= eng_wr_valid;
    wb_word_reg <= eng_wr_word;
    wb_sym_reg  <= eng_wr_sym;
    wb_cols_reg <= wr_cols;
    wb_half_reg <= wr_dec_half;
  end

  // Legal inputs
  integer engine;
  always @(*) begin
    if (rst_n) begin
      if (disp_valid) begin
        assume (!disp_busy);
        assume (disp_n >= `TSR_NMIN && disp_n <= `TSR_NMAX);
        assume (disp_mask != {E{1'b0}});
      end
      for (engine = 0; engine < E; engine = engine + 1) begin
        if (disp_valid && disp_mask[engine]) assume ((disp_group << GROUP_SHIFT) + engine < disp_n);
        if (eng_wr_valid[engine]) begin
          assume (eng_wr_sym[engine*6+:6] == eng_wr_sym[5:0]);
          assume (eng_wr_word[engine*6+:6] == (eng_wr_word[5:0] >> GROUP_SHIFT << GROUP_SHIFT) + engine);
          assume (eng_wr_word[engine*6+:6] < `TSR_NMAX && eng_wr_sym[engine*6+:6] < `TSR_NMAX);
        end
      end
      if (eng_wr_valid != {E{1'b0}}) assume (eng_wr_valid[0]);
      if (smp_wr_en[1]) assume (smp_wr_en[0] && (smp_wr_bank[1:0] != smp_wr_bank[3:2]));
      if (smp_wr_en != 2'b00 && stream_reg) assume (smp_wr_half != half_reg);
      if (out_rd_en && eng_wr_valid != {E{1'b0}}) assume (out_rd_half != wr_dec_half);
      if (out_rd_en && wb_valid_reg != {E{1'b0}}) assume (out_rd_half != wb_half_reg);
      assume (out_rd_row < `TSR_NMAX);
    end
  end

  // Accesses the contract asks for, per bank
  reg [BANKS*3-1:0] read_count;
  reg [BANKS*ADDR_W-1:0] read_addr;
  reg [BANKS*3-1:0] wb_count;
  reg [BANKS*ADDR_W-1:0] wb_addr;
  reg [5:0] word;
  reg [1:0] bank;

  always @(*) begin
    read_count = {BANKS * 3{1'b0}};
    read_addr = {BANKS * ADDR_W{1'b0}};
    wb_count = {BANKS * 3{1'b0}};
    wb_addr = {BANKS * ADDR_W{1'b0}};
    word = 6'd0;
    bank = 2'd0;
    for (engine = 0; engine < E; engine = engine + 1) begin
      if (stream_reg && mask_reg[engine]) begin
        word = (group_reg << GROUP_SHIFT) + engine;
        bank = word[1:0] + sym_reg[1:0];
        read_count[bank*3+:3] = read_count[bank*3+:3] + 3'd1;
        read_addr[bank*ADDR_W+:ADDR_W] = element_addr(cols_reg, word, sym_reg);
      end
      if (wb_valid_reg[engine]) begin
        word = wb_word_reg[engine*6+:6];
        bank = word[1:0] + wb_sym_reg[engine*6+1-:2];
        wb_count[bank*3+:3] = wb_count[bank*3+:3] + 3'd1;
        wb_addr[bank*ADDR_W+:ADDR_W] = element_addr(wb_cols_reg, word, wb_sym_reg[engine*6+:6]);
      end
    end
  end

  wire [ADDR_W-1:0] out_addr = out_rd_row * 16 + out_rd_colgrp;

  // Every bank port carries at most one access, and exactly the one asked for
  genvar h;
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire [2:0] reads = read_count[b*3+:3];
      wire [2:0] writes = wb_count[b*3+:3];
      wire [ADDR_W-1:0] raddr = read_addr[b*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] waddr = wb_addr[b*ADDR_W+:ADDR_W];

      wire ext_rd_en = dut.g_ext[b].u_ext.rd_en;
      wire [ADDR_W-1:0] ext_rd_addr = dut.g_ext[b].u_ext.rd_addr;
      wire ext_wr_en = dut.g_ext[b].u_ext.wr_en;
      wire [ADDR_W-1:0] ext_wr_addr = dut.g_ext[b].u_ext.wr_addr;

      always @(posedge clk) begin
        if (rst_n) begin
          a_one_stream_read : assert (reads <= 3'd1);
          a_one_write_back : assert (writes <= 3'd1);
          a_ext_read_port : assert (ext_rd_en == (reads != 3'd0 && !first_reg));
          a_ext_read_addr : assert (!ext_rd_en || ext_rd_addr == raddr);
          a_ext_write_port : assert (ext_wr_en == (writes != 3'd0));
          a_ext_write_addr : assert (!ext_wr_en || ext_wr_addr == waddr);
        end
      end

      for (h = 0; h < 2; h = h + 1) begin : g_half
        wire smp_ce = dut.g_half[h].g_bank[b].u_smp.ce;
        wire smp_we = dut.g_half[h].g_bank[b].u_smp.we;
        wire [ADDR_W-1:0] smp_addr = dut.g_half[h].g_bank[b].u_smp.addr;
        wire dec_ce = dut.g_half[h].g_bank[b].u_dec.ce;
        wire dec_we = dut.g_half[h].g_bank[b].u_dec.we;
        wire [ADDR_W-1:0] dec_addr = dut.g_half[h].g_bank[b].u_dec.addr;

        wire in0 = smp_wr_en[0] && (smp_wr_half == h) && (smp_wr_bank[1:0] == b);
        wire in1 = smp_wr_en[1] && (smp_wr_half == h) && (smp_wr_bank[3:2] == b);
        wire stream = (reads != 3'd0) && (half_reg == h);
        wire [2:0] smp_accesses = in0 + in1 + (stream ? reads : 3'd0);
        wire [ADDR_W-1:0] smp_expect = in0 ? smp_wr_addr[ADDR_W-1:0] :
            in1 ? smp_wr_addr[2*ADDR_W-1:ADDR_W] : raddr;

        wire wb = (writes != 3'd0) && (wb_half_reg == h);
        wire out = out_rd_en && (out_rd_half == h);
        wire [2:0] dec_accesses = (wb ? writes : 3'd0) + out;
        wire [ADDR_W-1:0] dec_expect = wb ? waddr : out_addr;

        always @(posedge clk) begin
          if (rst_n) begin
            a_smp_one_access : assert (smp_accesses <= 3'd1);
            a_smp_port : assert (smp_ce == (smp_accesses != 3'd0) && smp_we == (in0 || in1));
            a_smp_addr : assert (!smp_ce || smp_addr == smp_expect);
            a_dec_one_access : assert (dec_accesses <= 3'd1);
            a_dec_port : assert (dec_ce == (dec_accesses != 3'd0) && dec_we == wb);
            a_dec_addr : assert (!dec_ce || dec_addr == dec_expect);
          end
        end
      end
    end
  endgenerate

  // Reachability: every kind of access in one cycle
  always @(posedge clk) begin
    if (rst_n) begin
      c_all_ports : cover (stream_reg && !first_reg && mask_reg == {E{1'b1}} && wb_valid_reg == {E{1'b1}} &&
          out_rd_en && smp_wr_en == 2'b11);
      c_back_to_back : cover (disp_valid && stream_reg);
    end
  end

  // The store is busy while it streams, except in the last cycle, which can take the next dispatch
  always @(posedge clk) begin
    if (rst_n) a_busy_stream : assert (disp_busy == (stream_reg && (sym_reg + 6'd1 != n_reg)));
  end

endmodule
