// Algebraic lane: locator of one test pattern, then its Chien search, Forney values and metric
//
// The locator solves a load in a few stages and holds its results. The sweep takes them at
// degree 0, LOC_LAT cycles after the load, so the next load can start while a sweep runs.
`include "tsr_defs.vh"

module tsr_alg_lane (
    input clk,
    input rst_n,
    input [`TSR_IDX_W-1:0] mode_n,
    input [`TSR_R_W-1:0] mode_r,
    input load_valid,
    input load_en,
    input [`TSR_SYN_W-1:0] load_syn,
    input [`TSR_METRIC_W-1:0] load_metric,
    input [`TSR_PMAX-1:0] load_flips,
    input sweep_valid,
    input [`TSR_IDX_W-1:0] sweep_deg,
    input [`TSR_MAG_SYM_W-1:0] sweep_mag,
    input [`TSR_PMAX*`TSR_SYM_W-1:0] sweep_lrb_hit,
    output result_valid,
    output result_ok,
    output [`TSR_METRIC_W-1:0] result_metric,
    output [`TSR_T_W-1:0] result_cnt,
    output [`TSR_TMAX*`TSR_SYM_W-1:0] result_deg,
    output [`TSR_TMAX*`TSR_SYM_W-1:0] result_val
);

  wire loc_en;
  wire [`TSR_IDX_W-1:0] loc_n;
  wire [`TSR_T_W-1:0] loc_degree;
  wire loc_ident_ok;
  wire [`TSR_SYM_W-1:0] loc_const;
  wire [`TSR_TMAX*`TSR_SYM_W-1:0] loc_lambda;
  wire [`TSR_TMAX*`TSR_SYM_W-1:0] loc_omega;
  wire [`TSR_METRIC_W-1:0] loc_metric;
  wire [`TSR_PMAX-1:0] loc_flips;

  tsr_locator u_locator (
      .clk(clk),
      .rst_n(rst_n),
      .mode_n(mode_n),
      .mode_r(mode_r),
      .load_valid(load_valid),
      .load_en(load_en),
      .load_syn(load_syn),
      .load_metric(load_metric),
      .load_flips(load_flips),
      .loc_en(loc_en),
      .loc_n(loc_n),
      .loc_degree(loc_degree),
      .loc_ident_ok(loc_ident_ok),
      .loc_const(loc_const),
      .loc_lambda(loc_lambda),
      .loc_omega(loc_omega),
      .loc_metric(loc_metric),
      .loc_flips(loc_flips)
  );

  tsr_lane_sweep u_sweep (
      .clk(clk),
      .rst_n(rst_n),
      .sweep_valid(sweep_valid),
      .sweep_deg(sweep_deg),
      .sweep_mag(sweep_mag),
      .sweep_lrb_hit(sweep_lrb_hit),
      .loc_en(loc_en),
      .loc_n(loc_n),
      .loc_degree(loc_degree),
      .loc_ident_ok(loc_ident_ok),
      .loc_const(loc_const),
      .loc_lambda(loc_lambda),
      .loc_omega(loc_omega),
      .loc_metric(loc_metric),
      .loc_flips(loc_flips),
      .result_valid(result_valid),
      .result_ok(result_ok),
      .result_metric(result_metric),
      .result_cnt(result_cnt),
      .result_deg(result_deg),
      .result_val(result_val)
  );

endmodule
