`include "tsr_defs.vh"

// Cross-syndrome accumulator. While a half-iteration writes its decisions, entry s collects the
// syndromes S_1 to S_7 of the other direction's word at position s by Horner's rule over the
// groups in dispatch order, S <- S alpha^(l c) + sum of D_e alpha^(l (c-1-e)) for c words.
// zero tells that every syndrome up to r is zero, four cycles after the last write.
module tsr_xsyn_acc #(
    parameter ENGINES = 4
) (
    input clk,
    input rst_n,
    input [`TSR_IDX_W-1:0] act_n,
    input [`TSR_R_W-1:0] act_r,
    input start,
    input [ENGINES-1:0] wr_valid,
    input [ENGINES*`TSR_IDX_W-1:0] wr_word,
    input [ENGINES*`TSR_IDX_W-1:0] wr_sym,
    input [ENGINES*`TSR_SYM_W-1:0] wr_dec,
    output zero
);

  `include "tsr_gf.vh"

  localparam SYM_W = `TSR_SYM_W;
  localparam SYN_W = `TSR_SYN_W;
  localparam IDX_W = `TSR_IDX_W;
  localparam R_W = `TSR_R_W;
  localparam SYNDROMES = `TSR_RMAX;
  localparam ENTRIES = `TSR_NMAX;
  localparam COUNT_W = $clog2(ENGINES + 1);

  // The engines of a group write in lockstep, so engine 0 gives the index for all of them.
  // act_n, wr_word and the other indices are only read by the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [IDX_W-1:0] unused_n = act_n;
  wire [ENGINES*IDX_W-1:0] unused_word = wr_word;
  wire [ENGINES*IDX_W-1:0] unused_sym = wr_sym;
  /* verilator lint_on UNUSEDSIGNAL */

  // alpha^x for a constant exponent below 63
  /* verilator lint_off UNUSEDSIGNAL */
  function [SYM_W-1:0] alpha_power;
    input integer exponent;
    reg [31:0] exponent_bits;
    begin
      exponent_bits = exponent;
      alpha_power   = gf_alpha_pow(exponent_bits[SYM_W-1:0]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Group size
  reg [COUNT_W-1:0] in_count;

  always @* begin : count_words
    integer e;
    in_count = {COUNT_W{1'b0}};
    for (e = 0; e < ENGINES; e = e + 1) begin
      in_count = in_count + {{(COUNT_W - 1) {1'b0}}, wr_valid[e]};
    end
  end

  // Group term for the group size
  // A partial group always uses the lowest engines, so c words sit on engines 0 to c-1.
  reg [SYN_W-1:0] in_term;

  always @* begin : group_term
    integer c;
    integer l;
    integer e;
    reg [SYM_W-1:0] sum;
    in_term = {SYN_W{1'b0}};
    for (c = 1; c <= ENGINES; c = c + 1) begin
      for (l = 1; l <= SYNDROMES; l = l + 1) begin
        sum = {SYM_W{1'b0}};
        for (e = 0; e < c; e = e + 1) begin
          sum = sum ^ gf_mul(wr_dec[e*SYM_W+:SYM_W], alpha_power(l * (c - 1 - e)));
        end
        if (in_count == c[COUNT_W-1:0]) in_term[(l-1)*SYM_W+:SYM_W] = sum;
      end
    end
  end

  // Input stage
  reg stage_valid_reg;
  reg [COUNT_W-1:0] stage_count_reg;
  reg [SYM_W-1:0] stage_index_reg;
  reg [SYN_W-1:0] stage_term_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
    end else begin
      stage_valid_reg <= wr_valid[0] && !start;
    end
  end

  always @(posedge clk) begin
    if (wr_valid[0]) begin
      stage_count_reg <= in_count;
      stage_index_reg <= wr_sym[IDX_W-1:0];
      stage_term_reg  <= in_term;
    end
  end

  // Entry update
  reg [SYN_W-1:0] syndrome_reg[0:ENTRIES-1];
  reg [SYN_W-1:0] stage_entry;

  // Index 63 is never written and reads as zero, so the read never leaves the array
  always @* begin : read_entry
    integer s;
    stage_entry = {SYN_W{1'b0}};
    for (s = 0; s < ENTRIES; s = s + 1) begin
      if (stage_index_reg == s[SYM_W-1:0]) stage_entry = syndrome_reg[s];
    end
  end
  reg [SYN_W-1:0] stage_scaled;

  always @* begin : scale_entry
    integer c;
    integer l;
    stage_scaled = {SYN_W{1'b0}};
    for (c = 1; c <= ENGINES; c = c + 1) begin
      for (l = 1; l <= SYNDROMES; l = l + 1) begin
        if (stage_count_reg == c[COUNT_W-1:0]) begin
          stage_scaled[(l-1)*SYM_W+:SYM_W] =
              gf_mul(stage_entry[(l-1)*SYM_W+:SYM_W], alpha_power(l * c));
        end
      end
    end
  end

  wire [SYN_W-1:0] entry_next = stage_scaled ^ stage_term_reg;

  always @(posedge clk) begin : update_entry
    integer s;
    if (start) begin
      for (s = 0; s < ENTRIES; s = s + 1) begin
        syndrome_reg[s] <= {SYN_W{1'b0}};
      end
    end else if (stage_valid_reg) begin
      syndrome_reg[stage_index_reg] <= entry_next;
    end
  end

  // Updated entry, kept for its flag
  reg update_valid_reg;
  reg [SYM_W-1:0] update_index_reg;
  reg [SYN_W-1:0] update_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= stage_valid_reg && !start;
    end
  end

  always @(posedge clk) begin
    if (stage_valid_reg) begin
      update_index_reg <= stage_index_reg;
      update_value_reg <= entry_next;
    end
  end

  // Syndromes above r do not count
  reg [SYN_W-1:0] syndrome_mask;

  always @* begin : mask_by_r
    integer l;
    for (l = 1; l <= SYNDROMES; l = l + 1) begin
      syndrome_mask[(l-1)*SYM_W+:SYM_W] = {SYM_W{act_r >= l[R_W-1:0]}};
    end
  end

  // Nonzero flag per entry
  reg [ENTRIES-1:0] nonzero_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      nonzero_reg <= {ENTRIES{1'b0}};
    end else if (update_valid_reg) begin
      nonzero_reg[update_index_reg] <= |(update_value_reg & syndrome_mask);
    end
  end

  reg zero_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      zero_reg <= 1'b1;
    end else begin
      zero_reg <= ~|nonzero_reg;
    end
  end

  assign zero = zero_reg;

endmodule
