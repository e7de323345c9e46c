// Engine checkers: word buffer, candidate metric, best candidate, write order and word spacing
`include "tsr_defs.vh"

module tsr_engine_sva (
    input logic clk,
    input logic rst_n,
    input logic [5:0] mode_n,
    input logic [2:0] mode_p,
    input logic in_valid,
    input logic in_first,
    input logic wb_wr_en,
    input logic [1:0] wb_wr_slot,
    input logic [5:0] wb_wr_addr,
    input logic [`TSR_SOFT_SYM_W-1:0] wb_wr_data,
    input logic fe_done,
    input logic [1:0] fe_slot,
    input logic [`TSR_PMAX*`TSR_POS_W-1:0] fe_lrb_pos,
    input logic soft_rd_en,
    input logic [1:0] soft_rd_slot,
    input logic [5:0] soft_rd_addr,
    input logic result_valid,
    input logic [1:0] result_slot,
    input logic result_pass,
    input logic result_bypass,
    input logic [`TSR_LANES-1:0] lane_result_valid,
    input logic [`TSR_LANES-1:0] lane_result_ok,
    input logic [`TSR_LANES*`TSR_METRIC_W-1:0] lane_result_metric,
    input logic [`TSR_LANES*2-1:0] lane_result_cnt,
    input logic [`TSR_LANES*`TSR_TMAX*`TSR_SYM_W-1:0] lane_result_deg,
    input logic [`TSR_LANES*`TSR_TMAX*`TSR_SYM_W-1:0] lane_result_val,
    input logic sel_valid,
    input logic sel_best_ok,
    input logic [`TSR_PAT_W-1:0] sel_best_index,
    input logic [`TSR_METRIC_W-1:0] sel_best_metric,
    input logic wr_valid,
    input logic [5:0] wr_word,
    input logic [5:0] wr_sym,
    input logic done,
    input logic failed,
    input logic busy
);

  localparam int LANES = `TSR_LANES;
  localparam int METRIC_W = `TSR_METRIC_W;
  localparam int SYM_W = `TSR_SYM_W;
  localparam int CORR_W = `TSR_TMAX * `TSR_SYM_W;
  localparam int DEPTH = `TSR_NMAX;
  localparam int PMAX = `TSR_PMAX;
  localparam int POS_W = `TSR_POS_W;
  localparam int SOFT_W = `TSR_SOFT_W;
  localparam int SELECT_LAT = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Word-buffer entries written and not yet read by the soft output
  logic [3*DEPTH-1:0] pending;

  function automatic int entry(input logic [1:0] slot, input logic [5:0] addr);
    return int'(slot) * DEPTH + int'(addr);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      if (soft_rd_en) pending[entry(soft_rd_slot, soft_rd_addr)] <= 1'b0;
      if (wb_wr_en) pending[entry(wb_wr_slot, wb_wr_addr)] <= 1'b1;
    end
  end

  a_entry_not_overwritten :
  assert property (wb_wr_en |-> !pending[entry(wb_wr_slot, wb_wr_addr)])
  else
    $error(
        "word buffer slot %0d entry %0d overwritten before the soft output read it",
        wb_wr_slot,
        wb_wr_addr
    );

  a_entry_read_once :
  assert property (soft_rd_en |-> pending[entry(soft_rd_slot, soft_rd_addr)])
  else
    $error(
        "soft output read slot %0d entry %0d, which holds no unread symbol",
        soft_rd_slot,
        soft_rd_addr
    );

  // Shadow copies of each slot's R_in and LRB positions
  logic [`TSR_SOFT_SYM_W-1:0] shadow_rin[3][DEPTH];
  logic [PMAX*POS_W-1:0] shadow_lrb_pos[3];

  always_ff @(posedge clk) begin
    if (wb_wr_en && wb_wr_slot != 2'd3 && int'(wb_wr_addr) < DEPTH) begin
      shadow_rin[wb_wr_slot][wb_wr_addr] <= wb_wr_data;
    end
    if (fe_done && fe_slot != 2'd3) shadow_lrb_pos[fe_slot] <= fe_lrb_pos;
  end

  function automatic int reliability(input logic [1:0] slot, input logic [5:0] sym,
                                     input logic [2:0] b);
    logic signed [SOFT_W-1:0] value;
    value = shadow_rin[slot][sym][b*SOFT_W+:SOFT_W];
    return (value < 0) ? -int'(value) : int'(value);
  endfunction

  // Sum of |R_in| over the bits where the candidate differs from Y0
  function automatic int spec_metric(input logic [1:0] slot, input logic [`TSR_PAT_W-1:0] pattern,
                                     input logic [2:0] p, input logic [5:0] n,
                                     input logic [1:0] cnt, input logic [CORR_W-1:0] deg,
                                     input logic [CORR_W-1:0] val);
    logic [PMAX*POS_W-1:0] lrb_pos;
    int sum;
    int sym;
    logic [SYM_W-1:0] change;
    logic corrected;
    lrb_pos = shadow_lrb_pos[slot];
    sum = 0;

    // Corrected symbols, less the flips they take back
    for (int u = 0; u < int'(cnt); u++) begin
      sym = int'(n) - 1 - int'(deg[u*SYM_W+:SYM_W]);
      if (sym >= 0) begin
        change = val[u*SYM_W+:SYM_W];
        for (int q = 0; q < int'(p); q++) begin
          if (pattern[q] && int'(lrb_pos[q*POS_W+3+:6]) == sym) begin
            change[lrb_pos[q*POS_W+:3]] ^= 1'b1;
          end
        end
        for (int b = 0; b < SYM_W; b++) begin
          if (change[b]) sum += reliability(slot, 6'(sym), 3'(b));
        end
      end
    end

    // Flips in symbols that are not corrected
    for (int q = 0; q < int'(p); q++) begin
      sym = int'(lrb_pos[q*POS_W+3+:6]);
      corrected = 1'b0;
      for (int u = 0; u < int'(cnt); u++) begin
        if (int'(n) - 1 - int'(deg[u*SYM_W+:SYM_W]) == sym) corrected = 1'b1;
      end
      if (pattern[q] && !corrected) sum += reliability(slot, 6'(sym), lrb_pos[q*POS_W+:3]);
    end
    return sum;
  endfunction

  // Every valid candidate carries its specified metric. The slot and pass come from the
  // engine's internal result_slot_reg and result_pass_reg, which travel beside the lanes.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_metric
    wire [`TSR_PAT_W-1:0] pattern = {result_pass, 4'(lane)};
    wire [METRIC_W-1:0] metric = lane_result_metric[lane*METRIC_W+:METRIC_W];
    wire [1:0] cnt = lane_result_cnt[lane*2+:2];
    wire [CORR_W-1:0] deg = lane_result_deg[lane*CORR_W+:CORR_W];
    wire [CORR_W-1:0] val = lane_result_val[lane*CORR_W+:CORR_W];

    int expected;

    always_comb expected = spec_metric(result_slot, pattern, mode_p, mode_n, cnt, deg, val);

    a_metric_as_specified :
    assert property (lane_result_valid[lane] && lane_result_ok[lane] |-> int'(metric) == expected)
    else
      $error(
          "slot %0d pattern %0d carries metric %0d, the specification gives %0d",
          result_slot,
          pattern,
          metric,
          expected
      );
  end

  // Reference best of one pass: least metric, lowest lane on ties
  logic pass_ok;
  logic [METRIC_W-1:0] pass_metric;
  logic [`TSR_PAT_W-1:0] pass_index;

  always_comb begin
    pass_ok = 1'b0;
    pass_metric = '0;
    pass_index = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (lane_result_ok[lane] &&
          (!pass_ok || lane_result_metric[lane*METRIC_W+:METRIC_W] <= pass_metric)) begin
        pass_ok = 1'b1;
        pass_metric = lane_result_metric[lane*METRIC_W+:METRIC_W];
        pass_index = {result_pass, 4'(lane)};
      end
    end
  end

  logic pass0_ok;
  logic [METRIC_W-1:0] pass0_metric;
  logic [`TSR_PAT_W-1:0] pass0_index;
  logic word_ok;
  logic [METRIC_W-1:0] word_metric;
  logic [`TSR_PAT_W-1:0] word_index;
  wire final_result = result_valid && (result_pass || mode_p != 3'd5);

  always_ff @(posedge clk) begin
    if (result_valid && !result_pass) begin
      pass0_ok <= pass_ok;
      pass0_metric <= pass_metric;
      pass0_index <= pass_index;
    end
    if (final_result) begin
      if (result_pass && pass0_ok && (!pass_ok || pass0_metric <= pass_metric)) begin
        word_ok <= 1'b1;
        word_metric <= pass0_metric;
        word_index <= pass0_index;
      end else begin
        word_ok <= pass_ok;
        word_metric <= pass_metric;
        word_index <= pass_index;
      end
    end
  end

  a_select_follows_result :
  assert property (final_result |-> ##SELECT_LAT sel_valid);

  a_select_only_after_result :
  assert property (sel_valid |-> $past(final_result, SELECT_LAT));

  a_best_is_least :
  assert property (sel_valid |-> sel_best_ok == word_ok &&
                   (!word_ok || (sel_best_metric == word_metric && sel_best_index == word_index)))
  else
    $error(
        "selected best ok %0d metric %0d index %0d, expected ok %0d metric %0d index %0d",
        sel_best_ok,
        sel_best_metric,
        sel_best_index,
        word_ok,
        word_metric,
        word_index
    );

  // Lanes in step with the engine's result timing, idle lanes never valid
  a_lane_timing :
  assert property (lane_result_valid[0] |-> result_valid);

  a_lane_reports :
  assert property (result_valid && !result_bypass |-> lane_result_valid[0]);

  a_bypass_lanes_idle :
  assert property (result_valid && result_bypass |-> lane_result_ok == '0);

  a_small_p_lanes_idle :
  assert property (result_valid && mode_p == 3'd3 |-> lane_result_ok[LANES-1:LANES/2] == '0);

  // Corrections of a valid candidate lie inside the word
  function automatic logic corrections_inside(input logic [LANES*2-1:0] cnt,
                                              input logic [LANES*CORR_W-1:0] deg,
                                              input logic [LANES-1:0] ok, input logic [5:0] n);
    corrections_inside = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int u = 0; u < `TSR_TMAX; u++) begin
        if (ok[lane] && u < cnt[lane*2+:2] && deg[lane*CORR_W+u*SYM_W+:SYM_W] >= n) begin
          corrections_inside = 1'b0;
        end
      end
    end
  endfunction

  a_corrections_inside :
  assert property (result_valid |-> corrections_inside(
      lane_result_cnt, lane_result_deg, lane_result_ok, mode_n
  ));

  // Writes run s = 0..n-1 once per word, done with the last one
  logic [5:0] expect_sym;
  logic [5:0] word_of_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_sym <= '0;
    end else if (wr_valid) begin
      expect_sym <= (wr_sym == mode_n - 6'd1) ? 6'd0 : wr_sym + 6'd1;
      if (wr_sym == 6'd0) word_of_write <= wr_word;
    end
  end

  a_write_order :
  assert property (wr_valid |-> wr_sym == expect_sym)
  else $error("write of symbol %0d, expected %0d", wr_sym, expect_sym);

  a_write_word :
  assert property (wr_valid && wr_sym != 6'd0 |-> wr_word == word_of_write);

  a_done_with_last :
  assert property (done == (wr_valid && wr_sym == mode_n - 6'd1));

  a_failed_with_done :
  assert property (failed |-> done);

  a_busy_while_writing :
  assert property (wr_valid |-> busy);

  // Words no closer than II
  logic [7:0] since_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_word <= 8'hff;
    end else if (in_valid && in_first) begin
      since_word <= 8'd1;
    end else if (since_word != 8'hff) begin
      since_word <= since_word + 8'd1;
    end
  end

  a_word_spacing :
  assert property (in_valid && in_first |-> since_word >= ((mode_p == 3'd5) ? 8'd126 : 8'(`TSR_II)))
  else $error("word started %0d cycles after the previous one", since_word);

endmodule

bind tsr_engine tsr_engine_sva u_engine_sva (
    .clk(clk),
    .rst_n(rst_n),
    .mode_n(mode_n),
    .mode_p(mode_p),
    .in_valid(in_valid),
    .in_first(in_first),
    .wb_wr_en(wb_wr_en),
    .wb_wr_slot(wb_wr_slot),
    .wb_wr_addr(wb_wr_addr),
    .wb_wr_data(wb_wr_data),
    .fe_done(fe_done),
    .fe_slot(fe_slot),
    .fe_lrb_pos(fe_lrb_pos),
    .soft_rd_en(soft_rd_en),
    .soft_rd_slot(soft_rd_slot),
    .soft_rd_addr(soft_rd_addr),
    .result_valid(result_valid),
    .result_slot(result_slot_reg),
    .result_pass(result_pass_reg),
    .result_bypass(result_bypass_reg),
    .lane_result_valid(lane_result_valid),
    .lane_result_ok(lane_result_ok),
    .lane_result_metric(lane_result_metric),
    .lane_result_cnt(lane_result_cnt),
    .lane_result_deg(lane_result_deg),
    .lane_result_val(lane_result_val),
    .sel_valid(sel_valid),
    .sel_best_ok(sel_best_ok),
    .sel_best_index(sel_best_index),
    .sel_best_metric(sel_best_metric),
    .wr_valid(wr_valid),
    .wr_word(wr_word),
    .wr_sym(wr_sym),
    .done(done),
    .failed(failed),
    .busy(busy)
);
