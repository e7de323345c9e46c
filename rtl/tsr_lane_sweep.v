// Chien search, Forney values and candidate metric of one lane over degrees 0 to 62
//
// Constant-multiplier registers step the scaled locator and evaluator terms by alpha^-u a
// degree. With X = alpha^m, the stage-2 sums are X^-1 Omega~(X^-1) and X^-1 Lambda~'(X^-1),
// so their ratio is the Forney value. The inverse is the 62nd power, taken over three stages,
// and the metric change of a root is accumulated onto the pattern's flip metric.
`include "tsr_defs.vh"

module tsr_lane_sweep (
    input clk,
    input rst_n,
    input sweep_valid,
    input [`TSR_IDX_W-1:0] sweep_deg,
    input [`TSR_MAG_SYM_W-1:0] sweep_mag,
    input [`TSR_PMAX*`TSR_SYM_W-1:0] sweep_lrb_hit,
    input loc_en,
    input [`TSR_IDX_W-1:0] loc_n,
    input [`TSR_T_W-1:0] loc_degree,
    input loc_ident_ok,
    input [`TSR_SYM_W-1:0] loc_const,
    input [`TSR_TMAX*`TSR_SYM_W-1:0] loc_lambda,
    input [`TSR_TMAX*`TSR_SYM_W-1:0] loc_omega,
    input [`TSR_METRIC_W-1:0] loc_metric,
    input [`TSR_PMAX-1:0] loc_flips,
    output result_valid,
    output result_ok,
    output [`TSR_METRIC_W-1:0] result_metric,
    output [`TSR_T_W-1:0] result_cnt,
    output [`TSR_TMAX*`TSR_SYM_W-1:0] result_deg,
    output [`TSR_TMAX*`TSR_SYM_W-1:0] result_val
);

  `include "tsr_gf.vh"

  localparam SYM_W = `TSR_SYM_W;
  localparam IDX_W = `TSR_IDX_W;
  localparam MAG_W = `TSR_MAG_W;
  localparam MAG_SYM_W = `TSR_MAG_SYM_W;
  localparam PMAX = `TSR_PMAX;
  localparam METRIC_W = `TSR_METRIC_W;
  localparam SUM_W = `TSR_SUM_W;
  localparam T_W = `TSR_T_W;
  localparam DEPTH = 7;
  localparam [IDX_W-1:0] LAST_DEG = `TSR_NMAX - 1;

  // alpha^-1, alpha^-2 and alpha^-3 for x^6 + x + 1
  localparam [SYM_W-1:0] ALPHA_INV1 = 6'h21;
  localparam [SYM_W-1:0] ALPHA_INV2 = 6'h31;
  localparam [SYM_W-1:0] ALPHA_INV3 = 6'h39;

  // Stage control
  wire sweep_first = sweep_valid && (sweep_deg == {IDX_W{1'b0}});
  wire sweep_last = sweep_valid && (sweep_deg == LAST_DEG);

  reg sweep_en_reg;
  reg [DEPTH-1:0] active_reg;
  reg [DEPTH-2:0] first_reg;
  reg [DEPTH-1:0] last_reg;

  wire sweep_en = sweep_first ? loc_en : sweep_en_reg;
  wire sweep_active = sweep_valid && sweep_en;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_en_reg <= 1'b0;
      active_reg <= {DEPTH{1'b0}};
      first_reg <= {(DEPTH - 1) {1'b0}};
      last_reg <= {DEPTH{1'b0}};
    end else begin
      if (sweep_first) begin
        sweep_en_reg <= loc_en;
      end
      active_reg <= {active_reg[DEPTH-2:0], sweep_active};
      first_reg  <= {first_reg[DEPTH-3:0], sweep_first};
      last_reg   <= {last_reg[DEPTH-2:0], sweep_last};
    end
  end

  // Sweep context
  // The locator's registers are rewritten by the next load while this sweep still runs, so
  // the flips and n are taken at degree 0 and held here for the rest of the sweep.
  reg [ PMAX-1:0] flips_reg;
  reg [IDX_W-1:0] n_reg;

  always @(posedge clk) begin
    if (sweep_first && loc_en) begin
      flips_reg <= loc_flips;
      n_reg <= loc_n;
    end
  end

  wire [PMAX-1:0] flips_now = sweep_first ? loc_flips : flips_reg;
  wire [IDX_W-1:0] n_now = sweep_first ? loc_n : n_reg;

  reg [SYM_W-1:0] flip_mask;
  integer q;

  always @(*) begin
    flip_mask = {SYM_W{1'b0}};
    for (q = 0; q < PMAX; q = q + 1) begin
      if (flips_now[q]) begin
        flip_mask = flip_mask | sweep_lrb_hit[SYM_W*q+:SYM_W];
      end
    end
  end

  // Stage 1: Chien terms
  reg [SYM_W-1:0] const_reg;
  reg [SYM_W-1:0] lambda1_reg;
  reg [SYM_W-1:0] lambda2_reg;
  reg [SYM_W-1:0] lambda3_reg;
  reg [SYM_W-1:0] omega0_reg;
  reg [SYM_W-1:0] omega1_reg;
  reg [SYM_W-1:0] omega2_reg;
  reg [IDX_W-1:0] deg1_reg;
  reg [MAG_SYM_W-1:0] mag1_reg;
  reg [SYM_W-1:0] flip1_reg;
  reg outside1_reg;

  always @(posedge clk) begin
    if (sweep_active) begin
      if (sweep_first) begin
        const_reg   <= loc_const;
        lambda1_reg <= loc_lambda[0*SYM_W+:SYM_W];
        lambda2_reg <= loc_lambda[1*SYM_W+:SYM_W];
        lambda3_reg <= loc_lambda[2*SYM_W+:SYM_W];
        omega0_reg  <= loc_omega[0*SYM_W+:SYM_W];
        omega1_reg  <= loc_omega[1*SYM_W+:SYM_W];
        omega2_reg  <= loc_omega[2*SYM_W+:SYM_W];
      end else begin
        lambda1_reg <= gf_mul(lambda1_reg, ALPHA_INV1);
        lambda2_reg <= gf_mul(lambda2_reg, ALPHA_INV2);
        lambda3_reg <= gf_mul(lambda3_reg, ALPHA_INV3);
        omega0_reg  <= gf_mul(omega0_reg, ALPHA_INV1);
        omega1_reg  <= gf_mul(omega1_reg, ALPHA_INV2);
        omega2_reg  <= gf_mul(omega2_reg, ALPHA_INV3);
      end
      deg1_reg <= sweep_deg;
      mag1_reg <= sweep_mag;
      flip1_reg <= flip_mask;
      outside1_reg <= (sweep_deg >= n_now);
    end
  end

  // Stage 2: locator, derivative and evaluator sums
  // The evaluator terms carry one extra alpha^-m, matching the odd part of the locator.
  reg root2_reg;
  reg [SYM_W-1:0] odd2_reg;
  reg [SYM_W-1:0] num2_reg;
  reg [IDX_W-1:0] deg2_reg;
  reg [MAG_SYM_W-1:0] mag2_reg;
  reg [SYM_W-1:0] flip2_reg;
  reg outside2_reg;

  always @(posedge clk) begin
    if (active_reg[0]) begin
      root2_reg <= ((const_reg ^ lambda1_reg ^ lambda2_reg ^ lambda3_reg) == 6'd0);
      odd2_reg <= lambda1_reg ^ lambda3_reg;
      num2_reg <= omega0_reg ^ omega1_reg ^ omega2_reg;
      deg2_reg <= deg1_reg;
      mag2_reg <= mag1_reg;
      flip2_reg <= flip1_reg;
      outside2_reg <= outside1_reg;
    end
  end

  // Stages 3 to 5: value = num * odd^(2+4+8+16+32)
  wire [SYM_W-1:0] odd_pow2 = gf_sq(odd2_reg);
  wire [SYM_W-1:0] odd_pow4 = gf_sq(odd_pow2);
  wire [SYM_W-1:0] odd_pow8 = gf_sq(odd_pow4);
  wire [SYM_W-1:0] odd_pow16 = gf_sq(odd_pow8);
  wire [SYM_W-1:0] odd_pow32 = gf_sq(odd_pow16);

  reg [SYM_W-1:0] part_a3_reg;
  reg [SYM_W-1:0] part_b3_reg;
  reg [SYM_W-1:0] part_c3_reg;
  reg root3_reg;
  reg [IDX_W-1:0] deg3_reg;
  reg [MAG_SYM_W-1:0] mag3_reg;
  reg [SYM_W-1:0] flip3_reg;
  reg outside3_reg;

  always @(posedge clk) begin
    if (active_reg[1]) begin
      part_a3_reg <= gf_mul(num2_reg, odd_pow2);
      part_b3_reg <= gf_mul(odd_pow4, odd_pow8);
      part_c3_reg <= gf_mul(odd_pow16, odd_pow32);
      root3_reg <= root2_reg;
      deg3_reg <= deg2_reg;
      mag3_reg <= mag2_reg;
      flip3_reg <= flip2_reg;
      outside3_reg <= outside2_reg;
    end
  end

  reg [SYM_W-1:0] part_ab4_reg;
  reg [SYM_W-1:0] part_c4_reg;
  reg root4_reg;
  reg [IDX_W-1:0] deg4_reg;
  reg [MAG_SYM_W-1:0] mag4_reg;
  reg [SYM_W-1:0] flip4_reg;
  reg outside4_reg;

  always @(posedge clk) begin
    if (active_reg[2]) begin
      part_ab4_reg <= gf_mul(part_a3_reg, part_b3_reg);
      part_c4_reg <= part_c3_reg;
      root4_reg <= root3_reg;
      deg4_reg <= deg3_reg;
      mag4_reg <= mag3_reg;
      flip4_reg <= flip3_reg;
      outside4_reg <= outside3_reg;
    end
  end

  reg [SYM_W-1:0] value5_reg;
  reg root5_reg;
  reg [IDX_W-1:0] deg5_reg;
  reg [MAG_SYM_W-1:0] mag5_reg;
  reg [SYM_W-1:0] flip5_reg;
  reg outside5_reg;

  always @(posedge clk) begin
    if (active_reg[3]) begin
      value5_reg <= gf_mul(part_ab4_reg, part_c4_reg);
      root5_reg <= root4_reg;
      deg5_reg <= deg4_reg;
      mag5_reg <= mag4_reg;
      flip5_reg <= flip4_reg;
      outside5_reg <= outside4_reg;
    end
  end

  // Stage 6: metric change
  // A corrected bit adds its magnitude, and one the pattern flipped is corrected back and
  // takes the magnitude off again.
  wire [SUM_W-1:0] gain_term[0:SYM_W-1];
  wire [SUM_W-1:0] loss_term[0:SYM_W-1];

  genvar b;
  generate
    for (b = 0; b < SYM_W; b = b + 1) begin : g_bit_change
      wire corrected = root5_reg && value5_reg[b];
      wire [SUM_W-1:0] magnitude = {{(SUM_W - MAG_W) {1'b0}}, mag5_reg[MAG_W*b+:MAG_W]};
      assign gain_term[b] = (corrected && !flip5_reg[b]) ? magnitude : {SUM_W{1'b0}};
      assign loss_term[b] = (corrected && flip5_reg[b]) ? magnitude : {SUM_W{1'b0}};
    end
  endgenerate

  wire [SUM_W-1:0] gain_next = (gain_term[0] + gain_term[1]) + (gain_term[2] + gain_term[3]) +
      (gain_term[4] + gain_term[5]);
  wire [SUM_W-1:0] loss_next = (loss_term[0] + loss_term[1]) + (loss_term[2] + loss_term[3]) +
      (loss_term[4] + loss_term[5]);

  reg [SUM_W-1:0] gain6_reg;
  reg [SUM_W-1:0] loss6_reg;
  reg [SYM_W-1:0] value6_reg;
  reg root6_reg;
  reg [IDX_W-1:0] deg6_reg;
  reg outside6_reg;

  always @(posedge clk) begin
    if (active_reg[4]) begin
      gain6_reg <= gain_next;
      loss6_reg <= loss_next;
      value6_reg <= value5_reg;
      root6_reg <= root5_reg;
      deg6_reg <= deg5_reg;
      outside6_reg <= outside5_reg;
    end
  end

  // Stage 7: accumulation over the sweep
  // The metric is kept modulo 2^10. The sum of a valid candidate lies in 0 to 713, so the
  // wrapped value is exact, and for an invalid one it is not reported.
  wire first6 = first_reg[5];

  reg [METRIC_W-1:0] metric_reg;
  reg [T_W-1:0] count_reg;
  reg outside_reg;
  reg [T_W-1:0] degree_reg;
  reg ident_ok_reg;
  reg [IDX_W+SYM_W-1:0] fix0_reg;
  reg [IDX_W+SYM_W-1:0] fix1_reg;
  reg [IDX_W+SYM_W-1:0] fix2_reg;

  wire [METRIC_W-1:0] metric_base = first6 ? loc_metric : metric_reg;
  wire [T_W-1:0] count_base = first6 ? {T_W{1'b0}} : count_reg;
  wire outside_base = first6 ? 1'b0 : outside_reg;
  wire [IDX_W+SYM_W-1:0] fix_entry = {deg6_reg, value6_reg};

  reg [IDX_W+SYM_W-1:0] fix0_next;
  reg [IDX_W+SYM_W-1:0] fix1_next;
  reg [IDX_W+SYM_W-1:0] fix2_next;

  always @(*) begin
    fix0_next = first6 ? {(IDX_W + SYM_W) {1'b0}} : fix0_reg;
    fix1_next = first6 ? {(IDX_W + SYM_W) {1'b0}} : fix1_reg;
    fix2_next = first6 ? {(IDX_W + SYM_W) {1'b0}} : fix2_reg;
    if (root6_reg) begin
      case (count_base)
        2'd0: fix0_next = fix_entry;
        2'd1: fix1_next = fix_entry;
        2'd2: fix2_next = fix_entry;
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    if (active_reg[5]) begin
      metric_reg <= metric_base + {{(METRIC_W - SUM_W) {1'b0}}, gain6_reg} -
          {{(METRIC_W - SUM_W) {1'b0}}, loss6_reg};
      count_reg <= count_base + {1'b0, root6_reg};
      outside_reg <= outside_base || (root6_reg && outside6_reg);
      fix0_reg <= fix0_next;
      fix1_reg <= fix1_next;
      fix2_reg <= fix2_next;
      if (first6) begin
        degree_reg   <= loc_degree;
        ident_ok_reg <= loc_ident_ok;
      end
    end
  end

  // Result
  wire last7 = last_reg[6];
  wire active7 = active_reg[6];
  wire pattern_ok = ident_ok_reg && !outside_reg && (count_reg == degree_reg);

  reg result_valid_reg;
  reg result_ok_reg;
  reg [METRIC_W-1:0] result_metric_reg;
  reg [T_W-1:0] result_cnt_reg;
  reg [`TSR_TMAX*SYM_W-1:0] result_deg_reg;
  reg [`TSR_TMAX*SYM_W-1:0] result_val_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_valid_reg <= 1'b0;
      result_ok_reg <= 1'b0;
    end else begin
      result_valid_reg <= last7;
      if (last7) begin
        result_ok_reg <= active7 && pattern_ok;
      end
    end
  end

  always @(posedge clk) begin
    if (last7 && active7) begin
      result_metric_reg <= metric_reg;
      result_cnt_reg <= count_reg;
      result_deg_reg <= {fix2_reg[SYM_W+:IDX_W], fix1_reg[SYM_W+:IDX_W], fix0_reg[SYM_W+:IDX_W]};
      result_val_reg <= {fix2_reg[0+:SYM_W], fix1_reg[0+:SYM_W], fix0_reg[0+:SYM_W]};
    end
  end

  assign result_valid = result_valid_reg;
  assign result_ok = result_ok_reg;
  assign result_metric = result_metric_reg;
  assign result_cnt = result_cnt_reg;
  assign result_deg = result_deg_reg;
  assign result_val = result_val_reg;

endmodule
