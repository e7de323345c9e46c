// Checker of the algebraic lane: valid results clear every syndrome, and the engine timing holds
`include "tsr_defs.vh"

module tsr_lane_sva (
    input clk,
    input rst_n,
    input [`TSR_R_W-1:0] mode_r,
    input load_valid,
    input load_en,
    input [`TSR_SYN_W-1:0] load_syn,
    input sweep_valid,
    input [`TSR_IDX_W-1:0] sweep_deg,
    input result_valid,
    input result_ok,
    input [`TSR_METRIC_W-1:0] result_metric,
    input [1:0] result_cnt,
    input [`TSR_TMAX*`TSR_SYM_W-1:0] result_deg,
    input [`TSR_TMAX*`TSR_SYM_W-1:0] result_val
);

  `include "tsr_gf.vh"

  localparam SYM_W = `TSR_SYM_W;
  localparam RMAX = `TSR_RMAX;
  localparam LOC_LAT = `TSR_LOC_LAT;
  localparam LANE_LAT = `TSR_LANE_LAT;
  localparam [`TSR_IDX_W-1:0] LAST_DEG = `TSR_NMAX - 1;

  // (a * b) mod 63 on exponents, a in 0..63
  function automatic logic [5:0] gf_exp_mul(input logic [5:0] a, input logic [2:0] b);
    logic [8:0] product;
    logic [8:0] folded;
    product = a * b;
    folded  = {3'd0, product[5:0]} + {6'd0, product[8:6]};
    if (folded >= 9'd63) folded = folded - 9'd63;
    return folded[5:0];
  endfunction

  // Loaded patterns waiting for their result
  // A load can arrive while the previous pattern still sweeps, so two can be outstanding.
  logic [`TSR_SYN_W-1:0] held_syn[2];
  logic [`TSR_R_W-1:0] held_r[2];
  logic held_en[2];
  logic [1:0] push_ptr;
  logic [1:0] pop_ptr;

  wire [1:0] pending = push_ptr - pop_ptr;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_ptr <= 2'd0;
      pop_ptr  <= 2'd0;
    end else begin
      if (load_valid) begin
        held_syn[push_ptr[0]] <= load_syn;
        held_r[push_ptr[0]] <= mode_r;
        held_en[push_ptr[0]] <= load_en;
        push_ptr <= push_ptr + 2'd1;
      end
      if (result_valid) begin
        pop_ptr <= pop_ptr + 2'd1;
      end
    end
  end

  // Loads and sweep ends of the last cycles, newest in bit 0
  logic [ LOC_LAT-1:0] load_history;
  logic [LANE_LAT-1:0] sweep_end_history;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_history <= '0;
      sweep_end_history <= '0;
    end else begin
      load_history <= {load_history[LOC_LAT-2:0], load_valid};
      sweep_end_history <= {sweep_end_history[LANE_LAT-2:0], sweep_valid && sweep_deg == LAST_DEG};
    end
  end

  wire [`TSR_SYN_W-1:0] oldest_syn = held_syn[pop_ptr[0]];
  wire [`TSR_R_W-1:0] oldest_r = held_r[pop_ptr[0]];
  wire oldest_en = held_en[pop_ptr[0]];

  // Largest v up to t with a nonsingular v x v Hankel matrix
  function automatic [1:0] locator_degree(input logic [5*SYM_W-1:0] syn,
                                          input logic [`TSR_R_W-1:0] r);
    logic [SYM_W-1:0] s1, s2, s3, s4, s5;
    logic [SYM_W-1:0] det2, det3;
    s1 = syn[0*SYM_W+:SYM_W];
    s2 = syn[1*SYM_W+:SYM_W];
    s3 = syn[2*SYM_W+:SYM_W];
    s4 = syn[3*SYM_W+:SYM_W];
    s5 = syn[4*SYM_W+:SYM_W];
    det2 = gf_mul(s1, s3) ^ gf_mul(s2, s2);
    det3 = gf_mul(s1, gf_mul(s3, s5) ^ gf_mul(s4, s4)) ^
        gf_mul(s2, gf_mul(s2, s5) ^ gf_mul(s3, s4)) ^ gf_mul(s3, gf_mul(s2, s4) ^ gf_mul(s3, s3));
    if (r >= 3'd7 && det3 != 6'd0) return 2'd3;
    if (r >= 3'd5 && det2 != 6'd0) return 2'd2;
    if (s1 != 6'd0) return 2'd1;
    return 2'd0;
  endfunction

  // S_i plus the corrections' contributions e_u alpha^(i m_u), zero for every i = 1..r
  function automatic bit syndromes_cleared(
      input logic [`TSR_SYN_W-1:0] syn, input logic [`TSR_R_W-1:0] r, input logic [1:0] count,
      input logic [`TSR_TMAX*SYM_W-1:0] degrees, input logic [`TSR_TMAX*SYM_W-1:0] values);
    logic [SYM_W-1:0] residual;
    for (int i = 1; i <= RMAX; i++) begin
      if (i <= r) begin
        residual = syn[SYM_W*(i-1)+:SYM_W];
        for (int u = 0; u < `TSR_TMAX; u++) begin
          if (u < count) begin
            residual ^= gf_mul(values[SYM_W*u+:SYM_W],
                               gf_alpha_pow(gf_exp_mul(degrees[SYM_W*u+:SYM_W], 3'(i))));
          end
        end
        if (residual != 6'd0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Results
  a_result_clears_syndromes :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result_ok |->
      syndromes_cleared(
      oldest_syn, oldest_r, result_cnt, result_deg, result_val
  ))
  else $error("lane result marked ok leaves nonzero syndromes");

  a_result_count_is_degree :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid && result_ok |-> result_cnt == locator_degree(
      oldest_syn[5*SYM_W-1:0], oldest_r
  ))
  else $error("lane result count %0d differs from the locator degree", result_cnt);

  a_disabled_lane_fails :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !oldest_en |-> !result_ok)
  else $error("lane loaded with load_en low reports result_ok");

  a_result_has_load :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> pending != 2'd0)
  else $error("lane result without a load");

  a_load_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_valid && !result_valid |-> pending != 2'd2)
  else $error("lane load with two patterns already waiting");

  a_result_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_valid && sweep_deg == LAST_DEG |-> ##LANE_LAT result_valid)
  else $error("lane result_valid missing LANE_LAT cycles after degree 62");

  a_result_only_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_valid |-> sweep_end_history[LANE_LAT-1])
  else $error("lane result_valid without a sweep ending LANE_LAT cycles before");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({result_valid, result_ok}))
  else $error("lane result_valid or result_ok unknown");

  a_result_fields_known :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && result_ok |-> !$isunknown(
      {result_metric, result_cnt, result_deg, result_val}
  ))
  else $error("lane result fields unknown on a valid result");

  a_result_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !result_valid && result_ok |-> $stable(
      {result_ok, result_metric, result_cnt, result_deg, result_val}
  ))
  else $error("lane result fields changed between results");

  // Engine timing
  a_sweep_follows_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    load_valid |-> ##LOC_LAT (sweep_valid && sweep_deg == 6'd0))
  else $error("lane sweep does not start LOC_LAT cycles after the load");

  a_sweep_has_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_valid && sweep_deg == 6'd0 |-> load_history[LOC_LAT-1])
  else $error("lane sweep without a load LOC_LAT cycles before");

  a_sweep_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_valid && sweep_deg != LAST_DEG |=>
      sweep_valid && sweep_deg == $past(
      sweep_deg
  ) + 6'd1)
  else $error("lane sweep degrees not consecutive");

  a_sweep_degree_range :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_valid |-> sweep_deg <= LAST_DEG)
  else $error("lane sweep degree above 62");

  a_load_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |=> !load_valid [* `TSR_NMAX - 1])
  else $error("lane loads closer than one sweep apart");

endmodule

bind tsr_alg_lane tsr_lane_sva u_lane_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mode_r(mode_r),
    .load_valid(load_valid),
    .load_en(load_en),
    .load_syn(load_syn),
    .sweep_valid(sweep_valid),
    .sweep_deg(sweep_deg),
    .result_valid(result_valid),
    .result_ok(result_ok),
    .result_metric(result_metric),
    .result_cnt(result_cnt),
    .result_deg(result_deg),
    .result_val(result_val)
);
