// Test-pattern syndromes, flip masks and flipped metrics for the 16 lanes
//
// At start we take the base syndromes and the LRBs, then work out each LRB's
// syndrome contribution alpha^(b + i m) through its exponent mod 63 and a
// power table. Lane L gets pattern l = 16 pass + L: the base syndromes XOR
// the contributions of the flipped LRBs, and the sum of their magnitudes.
// The loads are ready three cycles (PS_LAT) after start.
`include "tsr_defs.vh"

module tsr_pattern_syn (
    input clk,
    input rst_n,
    input [`TSR_IDX_W-1:0] mode_n,
    input [`TSR_R_W-1:0] mode_r,
    input [`TSR_P_W-1:0] mode_p,
    input start,
    input pass,
    input [`TSR_SYN_W-1:0] base_syn,
    input [`TSR_PMAX*`TSR_POS_W-1:0] lrb_pos,
    input [`TSR_PMAX*`TSR_MAG_W-1:0] lrb_mag,
    output load_valid,
    output [`TSR_LANES-1:0] load_lane_en,
    output [`TSR_LANES*`TSR_SYN_W-1:0] load_syn,
    output [`TSR_LANES*`TSR_METRIC_W-1:0] load_metric,
    output [`TSR_LANES*`TSR_PMAX-1:0] load_flips
);

  localparam BITS = `TSR_SYM_W;
  localparam LRBS = `TSR_PMAX;
  localparam LANES = `TSR_LANES;
  localparam RMAX = `TSR_RMAX;
  localparam SYN_W = `TSR_SYN_W;
  localparam MAG_W = `TSR_MAG_W;
  localparam POS_W = `TSR_POS_W;
  localparam BIT_W = `TSR_BIT_W;
  localparam METRIC_W = `TSR_METRIC_W;
  localparam SUM_W = `TSR_SUM_W;
  localparam EXP_W = 6;
  localparam RAW_W = 9;
  localparam [`TSR_P_W-1:0] P_SMALL = 3'd3;

  // alpha^e, with e = 63 giving alpha^0
  function [BITS-1:0] alpha_power;
    input [EXP_W-1:0] e;
    begin
      case (e)
        6'd0:  alpha_power = 6'h01;
        6'd1:  alpha_power = 6'h02;
        6'd2:  alpha_power = 6'h04;
        6'd3:  alpha_power = 6'h08;
        6'd4:  alpha_power = 6'h10;
        6'd5:  alpha_power = 6'h20;
        6'd6:  alpha_power = 6'h03;
        6'd7:  alpha_power = 6'h06;
        6'd8:  alpha_power = 6'h0c;
        6'd9:  alpha_power = 6'h18;
        6'd10: alpha_power = 6'h30;
        6'd11: alpha_power = 6'h23;
        6'd12: alpha_power = 6'h05;
        6'd13: alpha_power = 6'h0a;
        6'd14: alpha_power = 6'h14;
        6'd15: alpha_power = 6'h28;
        6'd16: alpha_power = 6'h13;
        6'd17: alpha_power = 6'h26;
        6'd18: alpha_power = 6'h0f;
        6'd19: alpha_power = 6'h1e;
        6'd20: alpha_power = 6'h3c;
        6'd21: alpha_power = 6'h3b;
        6'd22: alpha_power = 6'h35;
        6'd23: alpha_power = 6'h29;
        6'd24: alpha_power = 6'h11;
        6'd25: alpha_power = 6'h22;
        6'd26: alpha_power = 6'h07;
        6'd27: alpha_power = 6'h0e;
        6'd28: alpha_power = 6'h1c;
        6'd29: alpha_power = 6'h38;
        6'd30: alpha_power = 6'h33;
        6'd31: alpha_power = 6'h25;
        6'd32: alpha_power = 6'h09;
        6'd33: alpha_power = 6'h12;
        6'd34: alpha_power = 6'h24;
        6'd35: alpha_power = 6'h0b;
        6'd36: alpha_power = 6'h16;
        6'd37: alpha_power = 6'h2c;
        6'd38: alpha_power = 6'h1b;
        6'd39: alpha_power = 6'h36;
        6'd40: alpha_power = 6'h2f;
        6'd41: alpha_power = 6'h1d;
        6'd42: alpha_power = 6'h3a;
        6'd43: alpha_power = 6'h37;
        6'd44: alpha_power = 6'h2d;
        6'd45: alpha_power = 6'h19;
        6'd46: alpha_power = 6'h32;
        6'd47: alpha_power = 6'h27;
        6'd48: alpha_power = 6'h0d;
        6'd49: alpha_power = 6'h1a;
        6'd50: alpha_power = 6'h34;
        6'd51: alpha_power = 6'h2b;
        6'd52: alpha_power = 6'h15;
        6'd53: alpha_power = 6'h2a;
        6'd54: alpha_power = 6'h17;
        6'd55: alpha_power = 6'h2e;
        6'd56: alpha_power = 6'h1f;
        6'd57: alpha_power = 6'h3e;
        6'd58: alpha_power = 6'h3f;
        6'd59: alpha_power = 6'h3d;
        6'd60: alpha_power = 6'h39;
        6'd61: alpha_power = 6'h31;
        6'd62: alpha_power = 6'h21;
        6'd63: alpha_power = 6'h01;
      endcase
    end
  endfunction

  // Stage A: degrees m = n-1-j
  reg a_valid_reg;
  reg a_pass_reg;
  reg [`TSR_R_W-1:0] a_r_reg;
  reg [`TSR_P_W-1:0] a_p_reg;
  reg [SYN_W-1:0] a_base_reg;
  reg [LRBS*MAG_W-1:0] a_mag_reg;
  reg [BIT_W-1:0] a_bit_reg[0:LRBS-1];
  reg [EXP_W-1:0] a_degree_reg[0:LRBS-1];
  integer q;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      a_pass_reg <= pass;
      a_r_reg <= mode_r;
      a_p_reg <= mode_p;
      a_base_reg <= base_syn;
      a_mag_reg <= lrb_mag;
      for (q = 0; q < LRBS; q = q + 1) begin
        a_bit_reg[q] <= lrb_pos[POS_W*q+:BIT_W];
        a_degree_reg[q] <= mode_n - 6'd1 - lrb_pos[POS_W*q+BIT_W+:EXP_W];
      end
    end
  end

  // Stage B: exponents b + i m mod 63. Since 64 = 1 mod 63 the high bits fold
  // onto the low ones, and a fold of 64 or more is one step past 63.
  reg b_valid_reg;
  reg b_pass_reg;
  reg [RMAX:1] b_root_used_reg;
  reg [`TSR_P_W-1:0] b_p_reg;
  reg [SYN_W-1:0] b_base_reg;
  reg [LRBS*MAG_W-1:0] b_mag_reg;
  reg [EXP_W-1:0] b_exp_reg[0:LRBS*RMAX-1];
  wire [EXP_W-1:0] b_exp_next[0:LRBS*RMAX-1];

  genvar g;
  genvar root;
  generate
    for (g = 0; g < LRBS; g = g + 1) begin : g_lrb
      for (root = 1; root <= RMAX; root = root + 1) begin : g_root
        localparam [RAW_W-1:0] ROOT = root;
        wire [RAW_W-1:0] raw = ROOT * {3'd0, a_degree_reg[g]} + {6'd0, a_bit_reg[g]};
        wire [  EXP_W:0] fold = {1'b0, raw[EXP_W-1:0]} + {4'd0, raw[RAW_W-1:EXP_W]};
        assign b_exp_next[RMAX*g+root-1] = fold[EXP_W] ? fold[EXP_W-1:0] + 1'b1 : fold[EXP_W-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_pass_reg <= a_pass_reg;
      for (q = 1; q <= RMAX; q = q + 1) begin
        b_root_used_reg[q] <= (q <= a_r_reg);
      end
      b_p_reg <= a_p_reg;
      b_base_reg <= a_base_reg;
      b_mag_reg <= a_mag_reg;
      for (q = 0; q < LRBS * RMAX; q = q + 1) begin
        b_exp_reg[q] <= b_exp_next[q];
      end
    end
  end

  // Contributions, zero above r
  wire [SYN_W-1:0] contrib[0:LRBS-1];

  generate
    for (g = 0; g < LRBS; g = g + 1) begin : g_contrib
      for (root = 1; root <= RMAX; root = root + 1) begin : g_root
        assign contrib[g][BITS*root-1-:BITS] = b_root_used_reg[root] ? alpha_power(
            b_exp_reg[RMAX*g+root-1]
        ) : {BITS{1'b0}};
      end
    end
  endgenerate

  // Lane patterns
  reg [LANES*SYN_W-1:0] lane_syn;
  reg [LANES*SUM_W-1:0] lane_metric;
  reg [LRBS-1:0] flips;
  reg [SYN_W-1:0] syn;
  reg [SUM_W-1:0] metric;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      flips = {b_pass_reg, lane[3:0]};
      syn = b_base_reg;
      metric = {SUM_W{1'b0}};
      for (q = 0; q < LRBS; q = q + 1) begin
        if (flips[q]) begin
          syn = syn ^ contrib[q];
          metric = metric + {{(SUM_W - MAG_W) {1'b0}}, b_mag_reg[MAG_W*q+:MAG_W]};
        end
      end
      lane_syn[SYN_W*lane+:SYN_W] = syn;
      lane_metric[SUM_W*lane+:SUM_W] = metric;
    end
  end

  // Stage C: lane loads. Lanes without a pattern keep their registers.
  wire all_lanes = (b_p_reg != P_SMALL);
  wire [LANES-1:0] lane_en = {{(LANES / 2) {all_lanes}}, {(LANES / 2) {1'b1}}};
  reg load_valid_reg;
  reg load_pass_reg;
  reg load_all_lanes_reg;
  reg [LANES*SYN_W-1:0] load_syn_reg;
  reg [LANES*SUM_W-1:0] load_metric_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg <= 1'b0;
    end else begin
      load_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      load_pass_reg <= b_pass_reg;
      load_all_lanes_reg <= all_lanes;
    end
  end

  always @(posedge clk) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (b_valid_reg && lane_en[lane]) begin
        load_syn_reg[SYN_W*lane+:SYN_W] <= lane_syn[SYN_W*lane+:SYN_W];
        load_metric_reg[SUM_W*lane+:SUM_W] <= lane_metric[SUM_W*lane+:SUM_W];
      end
    end
  end

  // The flip mask of lane L is its pattern index, so only the pass bit is stored
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      localparam [3:0] LANE = l;
      assign load_flips[LRBS*l+:LRBS] = {load_pass_reg, LANE};
      assign load_metric[METRIC_W*l+:METRIC_W] = {
        {(METRIC_W - SUM_W) {1'b0}}, load_metric_reg[SUM_W*l+:SUM_W]
      };
    end
  endgenerate

  assign load_valid = load_valid_reg;
  assign load_lane_en = {{(LANES / 2) {load_all_lanes_reg}}, {(LANES / 2) {1'b1}}};
  assign load_syn = load_syn_reg;

endmodule
