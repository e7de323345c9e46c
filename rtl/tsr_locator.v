// Direct-solution error locator of one lane, for t = 1 to 3
//
// We keep the locator scaled by its Hankel determinant D, Lambda~ = D + N1 x + N2 x^2 + N3 x^3,
// so no inversion is needed: the roots, the Newton identities and the Forney ratio do not change
// with the scale. Each stage register is written once per load and holds until the next load,
// at least 63 cycles later, so later stages read earlier ones directly and the sweep takes the
// results at degree 0.
`include "tsr_defs.vh"

module tsr_locator (
    input clk,
    input rst_n,
    input [`TSR_IDX_W-1:0] mode_n,
    input [`TSR_R_W-1:0] mode_r,
    input load_valid,
    input load_en,
    input [`TSR_SYN_W-1:0] load_syn,
    input [`TSR_METRIC_W-1:0] load_metric,
    input [`TSR_PMAX-1:0] load_flips,
    output loc_en,
    output [`TSR_IDX_W-1:0] loc_n,
    output [`TSR_T_W-1:0] loc_degree,
    output loc_ident_ok,
    output [`TSR_SYM_W-1:0] loc_const,
    output [`TSR_TMAX*`TSR_SYM_W-1:0] loc_lambda,
    output [`TSR_TMAX*`TSR_SYM_W-1:0] loc_omega,
    output [`TSR_METRIC_W-1:0] loc_metric,
    output [`TSR_PMAX-1:0] loc_flips
);

  `include "tsr_gf.vh"

  localparam SYM_W = `TSR_SYM_W;
  localparam RMAX = `TSR_RMAX;
  localparam STAGES = 4;

  // Load capture
  reg en_reg;
  reg [STAGES-1:0] active_reg;
  reg [`TSR_SYN_W-1:0] syn_reg;
  reg [`TSR_R_W-1:0] r_reg;
  reg [`TSR_IDX_W-1:0] n_reg;
  reg [`TSR_METRIC_W-1:0] metric_reg;
  reg [`TSR_PMAX-1:0] flips_reg;

  wire load_active = load_valid && load_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      en_reg <= 1'b0;
      active_reg <= {STAGES{1'b0}};
    end else begin
      if (load_valid) begin
        en_reg <= load_en;
      end
      active_reg <= {active_reg[STAGES-2:0], load_active};
    end
  end

  always @(posedge clk) begin
    if (load_active) begin
      syn_reg <= load_syn;
      r_reg <= mode_r;
      n_reg <= mode_n;
      metric_reg <= load_metric;
      flips_reg <= load_flips;
    end
  end

  wire [SYM_W-1:0] s1 = syn_reg[0*SYM_W+:SYM_W];
  wire [SYM_W-1:0] s2 = syn_reg[1*SYM_W+:SYM_W];
  wire [SYM_W-1:0] s3 = syn_reg[2*SYM_W+:SYM_W];
  wire [SYM_W-1:0] s4 = syn_reg[3*SYM_W+:SYM_W];
  wire [SYM_W-1:0] s5 = syn_reg[4*SYM_W+:SYM_W];
  wire [SYM_W-1:0] s6 = syn_reg[5*SYM_W+:SYM_W];

  // Cofactors of the 3x3 Hankel matrix
  // cof22 is also the 2x2 determinant, cof12 and cof02 the 2x2 numerators of L1 and L2.
  reg  [SYM_W-1:0] cof00_reg;
  reg  [SYM_W-1:0] cof01_reg;
  reg  [SYM_W-1:0] cof02_reg;
  reg  [SYM_W-1:0] cof11_reg;
  reg  [SYM_W-1:0] cof12_reg;
  reg  [SYM_W-1:0] cof22_reg;

  always @(posedge clk) begin
    if (active_reg[0]) begin
      cof00_reg <= gf_mul(s3, s5) ^ gf_sq(s4);
      cof01_reg <= gf_mul(s2, s5) ^ gf_mul(s3, s4);
      cof02_reg <= gf_mul(s2, s4) ^ gf_sq(s3);
      cof11_reg <= gf_mul(s1, s5) ^ gf_sq(s3);
      cof12_reg <= gf_mul(s1, s4) ^ gf_mul(s2, s3);
      cof22_reg <= gf_mul(s1, s3) ^ gf_sq(s2);
    end
  end

  // 3x3 determinant and Cramer numerators
  reg [SYM_W-1:0] det3_reg;
  reg [SYM_W-1:0] num31_reg;
  reg [SYM_W-1:0] num32_reg;
  reg [SYM_W-1:0] num33_reg;

  always @(posedge clk) begin
    if (active_reg[1]) begin
      det3_reg  <= gf_mul(s1, cof00_reg) ^ gf_mul(s2, cof01_reg) ^ gf_mul(s3, cof02_reg);
      num33_reg <= gf_mul(s4, cof00_reg) ^ gf_mul(s5, cof01_reg) ^ gf_mul(s6, cof02_reg);
      num32_reg <= gf_mul(s4, cof01_reg) ^ gf_mul(s5, cof11_reg) ^ gf_mul(s6, cof12_reg);
      num31_reg <= gf_mul(s4, cof02_reg) ^ gf_mul(s5, cof12_reg) ^ gf_mul(s6, cof22_reg);
    end
  end

  // Degree choice
  localparam T_W = `TSR_T_W;
  localparam [T_W-1:0] DEGREE_0 = 2'd0;
  localparam [T_W-1:0] DEGREE_1 = 2'd1;
  localparam [T_W-1:0] DEGREE_2 = 2'd2;
  localparam [T_W-1:0] DEGREE_3 = 2'd3;

  wire [  T_W-1:0] t_value = r_reg[2:1];

  reg  [  T_W-1:0] degree_next;
  reg  [SYM_W-1:0] const_next;
  reg  [SYM_W-1:0] lambda1_next;
  reg  [SYM_W-1:0] lambda2_next;
  reg  [SYM_W-1:0] lambda3_next;

  always @(*) begin
    degree_next  = DEGREE_0;
    const_next   = 6'd1;
    lambda1_next = 6'd0;
    lambda2_next = 6'd0;
    lambda3_next = 6'd0;
    if (t_value == 2'd3 && det3_reg != 6'd0) begin
      degree_next  = DEGREE_3;
      const_next   = det3_reg;
      lambda1_next = num31_reg;
      lambda2_next = num32_reg;
      lambda3_next = num33_reg;
    end else if (t_value >= 2'd2 && cof22_reg != 6'd0) begin
      degree_next  = DEGREE_2;
      const_next   = cof22_reg;
      lambda1_next = cof12_reg;
      lambda2_next = cof02_reg;
    end else if (s1 != 6'd0) begin
      degree_next  = DEGREE_1;
      const_next   = s1;
      lambda1_next = s2;
    end
  end

  reg [  T_W-1:0] degree_reg;
  reg [SYM_W-1:0] const_reg;
  reg [SYM_W-1:0] lambda1_reg;
  reg [SYM_W-1:0] lambda2_reg;
  reg [SYM_W-1:0] lambda3_reg;

  always @(posedge clk) begin
    if (active_reg[2]) begin
      degree_reg  <= degree_next;
      const_reg   <= const_next;
      lambda1_reg <= lambda1_next;
      lambda2_reg <= lambda2_next;
      lambda3_reg <= lambda3_next;
    end
  end

  // Newton identities and evaluator
  // Identity j holds when D S_j + N1 S_(j-1) + N2 S_(j-2) + N3 S_(j-3) is zero. It is checked
  // for j = v+1 to r. With v = 0 the locator is the constant 1, so this asks for S_j = 0.
  wire [SYM_W-1:0] syn_at[-2:RMAX];

  assign syn_at[-2] = 6'd0;
  assign syn_at[-1] = 6'd0;
  assign syn_at[0]  = 6'd0;

  genvar i;
  generate
    for (i = 1; i <= RMAX; i = i + 1) begin : g_syn_at
      assign syn_at[i] = syn_reg[SYM_W*(i-1)+:SYM_W];
    end
  endgenerate

  wire [SYM_W-1:0] residual[1:RMAX];
  wire [RMAX:1] ident_fail;

  generate
    for (i = 1; i <= RMAX; i = i + 1) begin : g_identity
      localparam [`TSR_R_W-1:0] J = i;
      wire checked = (J > {1'b0, degree_reg}) && (J <= r_reg);
      wire [SYM_W-1:0] term0 = gf_mul(const_reg, syn_at[i]);
      wire [SYM_W-1:0] term1 = gf_mul(lambda1_reg, syn_at[i-1]);
      wire [SYM_W-1:0] term2 = gf_mul(lambda2_reg, syn_at[i-2]);
      wire [SYM_W-1:0] term3 = gf_mul(lambda3_reg, syn_at[i-3]);
      assign residual[i]   = term0 ^ term1 ^ term2 ^ term3;
      assign ident_fail[i] = checked && (residual[i] != 6'd0);
    end
  endgenerate

  // Omega~ = S(x) Lambda~(x) mod x^v
  // Coefficient k of S(x) Lambda~(x) is the residual of identity k+1.
  reg ident_ok_reg;
  reg [SYM_W-1:0] omega0_reg;
  reg [SYM_W-1:0] omega1_reg;
  reg [SYM_W-1:0] omega2_reg;

  always @(posedge clk) begin
    if (active_reg[3]) begin
      ident_ok_reg <= ~|ident_fail;
      omega0_reg   <= residual[1];
      omega1_reg   <= (degree_reg >= DEGREE_2) ? residual[2] : 6'd0;
      omega2_reg   <= (degree_reg == DEGREE_3) ? residual[3] : 6'd0;
    end
  end

  assign loc_en = en_reg;
  assign loc_n = n_reg;
  assign loc_degree = degree_reg;
  assign loc_ident_ok = ident_ok_reg;
  assign loc_const = const_reg;
  assign loc_lambda = {lambda3_reg, lambda2_reg, lambda1_reg};
  assign loc_omega = {omega2_reg, omega1_reg, omega0_reg};
  assign loc_metric = metric_reg;
  assign loc_flips = flips_reg;

endmodule
