`include "tsr_defs.vh"

// One decoding engine: front end, word buffer, pattern syndromes, 16 algebraic lanes,
// candidate selector and soft-output unit, run as a word pipeline on a fixed schedule.
// Every step is started by a delayed pulse of the step before it (fe_done, load_valid,
// the end of the sweep, the selector's sel_valid), so the timing never depends on the
// data. At p = 5 the second pattern pass starts 63 cycles after the first, and its
// sweep follows the first one without a gap.
module tsr_engine (
    input clk,
    input rst_n,
    input [`TSR_IDX_W-1:0] mode_n,
    input [`TSR_R_W-1:0] mode_r,
    input [`TSR_P_W-1:0] mode_p,
    input mode_bypass_en,
    input [`TSR_THR_W-1:0] mode_thr,
    input [`TSR_BETA_W-1:0] beta,
    input in_valid,
    input in_first,
    input in_last,
    input [`TSR_IDX_W-1:0] in_word,
    input [`TSR_SOFT_SYM_W-1:0] in_rin,
    output wr_valid,
    output [`TSR_IDX_W-1:0] wr_word,
    output [`TSR_IDX_W-1:0] wr_sym,
    output [`TSR_SOFT_SYM_W-1:0] wr_ext,
    output [`TSR_SYM_W-1:0] wr_dec,
    output done,
    output failed,
    output busy
);

  localparam LANES = `TSR_LANES;
  localparam PMAX = `TSR_PMAX;
  localparam POS_W = `TSR_POS_W;
  localparam MAG_W = `TSR_MAG_W;
  localparam SOFT_W = `TSR_SOFT_W;
  localparam SYM_W = `TSR_SYM_W;
  localparam IDX_W = `TSR_IDX_W;
  localparam BIT_W = `TSR_BIT_W;
  localparam T_W = `TSR_T_W;
  localparam SLOTS = `TSR_SLOTS;
  localparam SLOT_W = `TSR_SLOT_W;
  localparam SYN_W = `TSR_SYN_W;
  localparam METRIC_W = `TSR_METRIC_W;
  localparam CORR_W = `TSR_TMAX * `TSR_SYM_W;
  localparam [IDX_W-1:0] LAST_DEGREE = `TSR_NMAX - 1;
  // The sweep address leaves two cycles ahead of the lanes' degree-0 cycle
  localparam READ_LEAD = 2;
  localparam ARM_DELAY = `TSR_LOC_LAT - READ_LEAD - 1;
  localparam [IDX_W-1:0] PASS1_WAIT = `TSR_II - 1;
  localparam FLIGHT_W = 3;

  // Front end
  wire wb_wr_en;
  wire [SLOT_W-1:0] wb_wr_slot;
  wire [IDX_W-1:0] wb_wr_addr;
  wire [`TSR_SOFT_SYM_W-1:0] wb_wr_data;
  wire fe_done;
  wire [SLOT_W-1:0] fe_slot;
  wire [IDX_W-1:0] fe_word;
  wire [SYN_W-1:0] fe_syn;
  wire [PMAX*POS_W-1:0] fe_lrb_pos;
  wire [PMAX*MAG_W-1:0] fe_lrb_mag;
  wire fe_bypass;

  tsr_front_end u_front_end (
      .clk(clk),
      .rst_n(rst_n),
      .mode_n(mode_n),
      .mode_r(mode_r),
      .mode_p(mode_p),
      .mode_bypass_en(mode_bypass_en),
      .mode_thr(mode_thr),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_last(in_last),
      .in_word(in_word),
      .in_rin(in_rin),
      .wb_wr_en(wb_wr_en),
      .wb_wr_slot(wb_wr_slot),
      .wb_wr_addr(wb_wr_addr),
      .wb_wr_data(wb_wr_data),
      .fe_done(fe_done),
      .fe_slot(fe_slot),
      .fe_word(fe_word),
      .fe_syn(fe_syn),
      .fe_lrb_pos(fe_lrb_pos),
      .fe_lrb_mag(fe_lrb_mag),
      .fe_bypass(fe_bypass)
  );

  // Word buffer
  wire sweep_rd_en;
  wire [SLOT_W-1:0] sweep_rd_slot;
  wire [IDX_W-1:0] sweep_rd_addr;
  wire [`TSR_SOFT_SYM_W-1:0] sweep_rd_data;
  wire soft_rd_en;
  wire [SLOT_W-1:0] soft_rd_slot;
  wire [IDX_W-1:0] soft_rd_addr;
  wire [`TSR_SOFT_SYM_W-1:0] soft_rd_data;

  tsr_word_buf u_word_buf (
      .clk(clk),
      .wr_en(wb_wr_en),
      .wr_slot(wb_wr_slot),
      .wr_addr(wb_wr_addr),
      .wr_data(wb_wr_data),
      .rd0_en(sweep_rd_en),
      .rd0_slot(sweep_rd_slot),
      .rd0_addr(sweep_rd_addr),
      .rd0_data(sweep_rd_data),
      .rd1_en(soft_rd_en),
      .rd1_slot(soft_rd_slot),
      .rd1_addr(soft_rd_addr),
      .rd1_data(soft_rd_data)
  );

  // Per-slot side information, written at fe_done
  reg [IDX_W-1:0] slot_word_reg[0:SLOTS-1];
  reg [PMAX*POS_W-1:0] slot_lrb_pos_reg[0:SLOTS-1];

  always @(posedge clk) begin
    if (fe_done) begin
      slot_word_reg[fe_slot] <= fe_word;
      slot_lrb_pos_reg[fe_slot] <= fe_lrb_pos;
    end
  end

  // Pattern passes
  reg pass1_pending_reg;
  reg [IDX_W-1:0] pass1_count_reg;
  reg pattern_pass_reg;
  reg [SLOT_W-1:0] pattern_slot_reg;
  reg pattern_bypass_reg;

  wire pass1_start = pass1_pending_reg && (pass1_count_reg == {IDX_W{1'b0}});
  wire pattern_start = fe_done || pass1_start;
  wire pattern_pass = pattern_start ? pass1_start : pattern_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass1_pending_reg <= 1'b0;
      pass1_count_reg   <= {IDX_W{1'b0}};
    end else if (fe_done) begin
      pass1_pending_reg <= (mode_p == `TSR_P_TWO_PASS);
      pass1_count_reg   <= PASS1_WAIT;
    end else if (pass1_pending_reg) begin
      if (pass1_start) begin
        pass1_pending_reg <= 1'b0;
      end else begin
        pass1_count_reg <= pass1_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (pattern_start) begin
      pattern_pass_reg   <= pass1_start;
      pattern_slot_reg   <= fe_slot;
      pattern_bypass_reg <= fe_bypass;
    end
  end

  wire load_valid;
  wire [LANES-1:0] load_lane_en;
  wire [LANES*SYN_W-1:0] load_syn;
  wire [LANES*METRIC_W-1:0] load_metric;
  wire [LANES*PMAX-1:0] load_flips;

  tsr_pattern_syn u_pattern_syn (
      .clk(clk),
      .rst_n(rst_n),
      .mode_n(mode_n),
      .mode_r(mode_r),
      .mode_p(mode_p),
      .start(pattern_start),
      .pass(pattern_pass),
      .base_syn(fe_syn),
      .lrb_pos(fe_lrb_pos),
      .lrb_mag(fe_lrb_mag),
      .load_valid(load_valid),
      .load_lane_en(load_lane_en),
      .load_syn(load_syn),
      .load_metric(load_metric),
      .load_flips(load_flips)
  );

  // A bypassed word keeps its pipeline slot with every lane idle
  wire [LANES-1:0] lane_load_en = load_lane_en & {LANES{!pattern_bypass_reg}};

  // Sweep timing: arm, read, magnitudes, lanes
  reg [ARM_DELAY-1:0] arm_delay_reg;
  reg read_active_reg;
  reg [IDX_W-1:0] read_deg_reg;
  reg [IDX_W-1:0] read_sym_reg;
  reg read_in_word_reg;
  reg [SLOT_W-1:0] read_slot_reg;
  reg read_pass_reg;
  reg read_bypass_reg;
  wire sweep_arm = arm_delay_reg[ARM_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      arm_delay_reg <= {ARM_DELAY{1'b0}};
      read_active_reg <= 1'b0;
      read_deg_reg <= {IDX_W{1'b0}};
      read_in_word_reg <= 1'b0;
    end else begin
      arm_delay_reg <= {arm_delay_reg[ARM_DELAY-2:0], load_valid};
      if (sweep_arm) begin
        read_active_reg <= 1'b1;
        read_deg_reg <= {IDX_W{1'b0}};
        read_in_word_reg <= 1'b1;
      end else if (read_active_reg) begin
        read_deg_reg <= read_deg_reg + 1'b1;
        if (read_sym_reg == {IDX_W{1'b0}}) begin
          read_in_word_reg <= 1'b0;
        end
        if (read_deg_reg == LAST_DEGREE) begin
          read_active_reg <= 1'b0;
        end
      end
    end
  end

  // The symbol counts down from n-1 beside the degree, to keep the subtract off the read path
  always @(posedge clk) begin
    if (sweep_arm) begin
      read_sym_reg <= mode_n - 1'b1;
    end else if (read_active_reg) begin
      read_sym_reg <= read_sym_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (sweep_arm) begin
      read_slot_reg   <= pattern_slot_reg;
      read_pass_reg   <= pattern_pass_reg;
      read_bypass_reg <= pattern_bypass_reg;
    end
  end

  // Degree m holds symbol j = n-1-m; degrees n..62 are the shortened region
  wire read_in_word = read_in_word_reg;
  wire [IDX_W-1:0] read_sym = read_sym_reg;
  reg [PMAX*POS_W-1:0] read_lrb_pos;

  // Slot 3 never occurs. It reads as slot 0, so the netlist matches simulation
  always @(*) begin
    case (read_slot_reg)
      2'd1: read_lrb_pos = slot_lrb_pos_reg[1];
      2'd2: read_lrb_pos = slot_lrb_pos_reg[2];
      default: read_lrb_pos = slot_lrb_pos_reg[0];
    endcase
  end

  assign sweep_rd_en   = read_active_reg && read_in_word;
  assign sweep_rd_slot = read_slot_reg;
  assign sweep_rd_addr = read_sym;

  reg [PMAX*SYM_W-1:0] read_hits;
  integer q;

  always @(*) begin
    for (q = 0; q < PMAX; q = q + 1) begin
      read_hits[q*SYM_W+:SYM_W] = {SYM_W{1'b0}};
      if (q < mode_p && read_in_word && read_lrb_pos[q*POS_W+BIT_W+:IDX_W] == read_sym) begin
        read_hits[q*SYM_W+:SYM_W] = {{(SYM_W - 1) {1'b0}}, 1'b1} << read_lrb_pos[q*POS_W+:BIT_W];
      end
    end
  end

  reg mag_valid_reg;
  reg mag_in_word_reg;
  reg [IDX_W-1:0] mag_deg_reg;
  reg [PMAX*SYM_W-1:0] mag_hits_reg;
  reg [SLOT_W-1:0] mag_slot_reg;
  reg mag_pass_reg;
  reg mag_bypass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mag_valid_reg <= 1'b0;
    end else begin
      mag_valid_reg <= read_active_reg;
    end
  end

  always @(posedge clk) begin
    if (read_active_reg) begin
      mag_in_word_reg <= read_in_word;
      mag_deg_reg <= read_deg_reg;
      mag_hits_reg <= read_hits;
      mag_slot_reg <= read_slot_reg;
      mag_pass_reg <= read_pass_reg;
      mag_bypass_reg <= read_bypass_reg;
    end
  end

  // The shortened degrees read no buffer entry, so their magnitudes are zeroed as in the lanes' own
  // vectors. A root there fails the lane, so the value never reaches a metric that is used.
  reg [`TSR_MAG_SYM_W-1:0] read_mag;
  reg [SOFT_W-1:0] soft_value;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < SYM_W; bit_index = bit_index + 1) begin
      soft_value = sweep_rd_data[bit_index*SOFT_W+:SOFT_W];
      if (soft_value[SOFT_W-1]) begin
        soft_value = -soft_value;
      end
      read_mag[bit_index*MAG_W+:MAG_W] = mag_in_word_reg ? soft_value[MAG_W-1:0] : {MAG_W{1'b0}};
    end
  end

  reg sweep_valid_reg;
  reg [IDX_W-1:0] sweep_deg_reg;
  reg [`TSR_MAG_SYM_W-1:0] sweep_mag_reg;
  reg [PMAX*SYM_W-1:0] sweep_lrb_hit_reg;
  reg [SLOT_W-1:0] sweep_slot_reg;
  reg sweep_pass_reg;
  reg sweep_bypass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_valid_reg <= 1'b0;
    end else begin
      sweep_valid_reg <= mag_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (mag_valid_reg) begin
      sweep_deg_reg <= mag_deg_reg;
      sweep_mag_reg <= read_mag;
      sweep_lrb_hit_reg <= mag_hits_reg;
      sweep_slot_reg <= mag_slot_reg;
      sweep_pass_reg <= mag_pass_reg;
      sweep_bypass_reg <= mag_bypass_reg;
    end
  end

  // Lanes
  // Only the bound checkers look at the lanes' own result_valid
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] lane_result_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES-1:0] lane_result_ok;
  wire [LANES*METRIC_W-1:0] lane_result_metric;
  wire [LANES*T_W-1:0] lane_result_cnt;
  wire [LANES*CORR_W-1:0] lane_result_deg;
  wire [LANES*CORR_W-1:0] lane_result_val;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      tsr_alg_lane u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .mode_n(mode_n),
          .mode_r(mode_r),
          .load_valid(load_valid),
          .load_en(lane_load_en[lane]),
          .load_syn(load_syn[lane*SYN_W+:SYN_W]),
          .load_metric(load_metric[lane*METRIC_W+:METRIC_W]),
          .load_flips(load_flips[lane*PMAX+:PMAX]),
          .sweep_valid(sweep_valid_reg),
          .sweep_deg(sweep_deg_reg),
          .sweep_mag(sweep_mag_reg),
          .sweep_lrb_hit(sweep_lrb_hit_reg),
          .result_valid(lane_result_valid[lane]),
          .result_ok(lane_result_ok[lane]),
          .result_metric(lane_result_metric[lane*METRIC_W+:METRIC_W]),
          .result_cnt(lane_result_cnt[lane*T_W+:T_W]),
          .result_deg(lane_result_deg[lane*CORR_W+:CORR_W]),
          .result_val(lane_result_val[lane*CORR_W+:CORR_W])
      );
    end
  endgenerate

  // Results LANE_LAT cycles after the degree-62 cycle, timed here so an idle lane
  // set (bypass) still produces the word's result step
  wire sweep_end = sweep_valid_reg && (sweep_deg_reg == LAST_DEGREE);
  reg [`TSR_LANE_LAT-1:0] result_delay_reg;
  reg [SLOT_W-1:0] result_slot_reg;
  reg result_pass_reg;
  reg result_bypass_reg;
  wire result_valid = result_delay_reg[`TSR_LANE_LAT-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      result_delay_reg <= {`TSR_LANE_LAT{1'b0}};
    end else begin
      result_delay_reg <= {result_delay_reg[`TSR_LANE_LAT-2:0], sweep_end};
    end
  end

  always @(posedge clk) begin
    if (sweep_end) begin
      result_slot_reg   <= sweep_slot_reg;
      result_pass_reg   <= sweep_pass_reg;
      result_bypass_reg <= sweep_bypass_reg;
    end
  end

  // Selection
  wire sel_valid;
  wire sel_buf;
  wire [SLOT_W-1:0] sel_slot;
  wire sel_bypass;
  wire sel_best_ok;
  wire [`TSR_PAT_W-1:0] sel_best_index;
  wire [METRIC_W-1:0] sel_best_metric;
  wire [T_W-1:0] sel_best_cnt;
  wire [CORR_W-1:0] sel_best_deg;
  wire [CORR_W-1:0] sel_best_val;
  wire list_buf;
  wire list_half;
  wire [LANES-1:0] list_ok;
  wire [LANES*METRIC_W-1:0] list_metric;
  wire [LANES*T_W-1:0] list_cnt;
  wire [LANES*CORR_W-1:0] list_deg;
  wire [LANES*CORR_W-1:0] list_val;

  tsr_cand_select u_cand_select (
      .clk(clk),
      .rst_n(rst_n),
      .mode_p(mode_p),
      .res_valid(result_valid),
      .res_pass(result_pass_reg),
      .res_slot(result_slot_reg),
      .res_bypass(result_bypass_reg),
      .res_ok(lane_result_ok),
      .res_metric(lane_result_metric),
      .res_cnt(lane_result_cnt),
      .res_deg(lane_result_deg),
      .res_val(lane_result_val),
      .sel_valid(sel_valid),
      .sel_buf(sel_buf),
      .sel_slot(sel_slot),
      .sel_bypass(sel_bypass),
      .sel_best_ok(sel_best_ok),
      .sel_best_index(sel_best_index),
      .sel_best_metric(sel_best_metric),
      .sel_best_cnt(sel_best_cnt),
      .sel_best_deg(sel_best_deg),
      .sel_best_val(sel_best_val),
      .rd_buf(list_buf),
      .rd_half(list_half),
      .rd_ok(list_ok),
      .rd_metric(list_metric),
      .rd_cnt(list_cnt),
      .rd_deg(list_deg),
      .rd_val(list_val)
  );

  // Soft output
  reg [IDX_W-1:0] sel_word;
  reg [PMAX*POS_W-1:0] sel_lrb_pos;

  always @(*) begin
    case (sel_slot)
      2'd1: begin
        sel_word = slot_word_reg[1];
        sel_lrb_pos = slot_lrb_pos_reg[1];
      end
      2'd2: begin
        sel_word = slot_word_reg[2];
        sel_lrb_pos = slot_lrb_pos_reg[2];
      end
      default: begin
        sel_word = slot_word_reg[0];
        sel_lrb_pos = slot_lrb_pos_reg[0];
      end
    endcase
  end

  tsr_soft_out u_soft_out (
      .clk(clk),
      .rst_n(rst_n),
      .mode_n(mode_n),
      .mode_p(mode_p),
      .beta(beta),
      .start(sel_valid),
      .start_buf(sel_buf),
      .start_slot(sel_slot),
      .start_bypass(sel_bypass),
      .start_word(sel_word),
      .start_lrb_pos(sel_lrb_pos),
      .start_best_ok(sel_best_ok),
      .start_best_index(sel_best_index),
      .start_best_metric(sel_best_metric),
      .start_best_cnt(sel_best_cnt),
      .start_best_deg(sel_best_deg),
      .start_best_val(sel_best_val),
      .list_buf(list_buf),
      .list_half(list_half),
      .list_ok(list_ok),
      .list_metric(list_metric),
      .list_cnt(list_cnt),
      .list_deg(list_deg),
      .list_val(list_val),
      .rd_en(soft_rd_en),
      .rd_slot(soft_rd_slot),
      .rd_addr(soft_rd_addr),
      .rd_data(soft_rd_data),
      .wr_valid(wr_valid),
      .wr_word(wr_word),
      .wr_sym(wr_sym),
      .wr_ext(wr_ext),
      .wr_dec(wr_dec),
      .done(done),
      .failed(failed)
  );

  // Words in flight, from in_first to done
  reg [FLIGHT_W-1:0] flight_reg;
  wire word_in = in_valid && in_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      flight_reg <= {FLIGHT_W{1'b0}};
    end else if (word_in && !done) begin
      flight_reg <= flight_reg + 1'b1;
    end else if (done && !word_in) begin
      flight_reg <= flight_reg - 1'b1;
    end
  end

  assign busy = (flight_reg != {FLIGHT_W{1'b0}});

endmodule
