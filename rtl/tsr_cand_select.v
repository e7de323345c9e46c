`include "tsr_defs.vh"

// Candidate selector of an engine. We store the 16 lane results of each sweep pass as
// entries 16 * pass + lane of the word's candidate list and reduce them to the best
// valid candidate in a pipelined compare tree (16 to 8, 8 to 2, 2 to 1 and the pass
// merge). The left input of every node has the lower pattern index and wins on equal
// metrics. Two list buffers alternate per word, so the soft-output unit reads one while
// the other fills.
module tsr_cand_select (
    input clk,
    input rst_n,
    input [`TSR_P_W-1:0] mode_p,

    // lane results, one pass
    input res_valid,
    input res_pass,
    input [`TSR_SLOT_W-1:0] res_slot,
    input res_bypass,
    input [`TSR_LANES-1:0] res_ok,
    input [`TSR_LANES*`TSR_METRIC_W-1:0] res_metric,
    input [`TSR_LANES*`TSR_T_W-1:0] res_cnt,
    input [`TSR_LANES*`TSR_TMAX*`TSR_SYM_W-1:0] res_deg,
    input [`TSR_LANES*`TSR_TMAX*`TSR_SYM_W-1:0] res_val,

    // selected word
    output sel_valid,
    output sel_buf,
    output [`TSR_SLOT_W-1:0] sel_slot,
    output sel_bypass,
    output sel_best_ok,
    output [`TSR_PAT_W-1:0] sel_best_index,
    output [`TSR_METRIC_W-1:0] sel_best_metric,
    output [`TSR_T_W-1:0] sel_best_cnt,
    output [`TSR_TMAX*`TSR_SYM_W-1:0] sel_best_deg,
    output [`TSR_TMAX*`TSR_SYM_W-1:0] sel_best_val,

    // list read port, 16 entries of one half
    input rd_buf,
    input rd_half,
    output [`TSR_LANES-1:0] rd_ok,
    output [`TSR_LANES*`TSR_METRIC_W-1:0] rd_metric,
    output [`TSR_LANES*`TSR_T_W-1:0] rd_cnt,
    output [`TSR_LANES*`TSR_TMAX*`TSR_SYM_W-1:0] rd_deg,
    output [`TSR_LANES*`TSR_TMAX*`TSR_SYM_W-1:0] rd_val
);

  localparam LANES = `TSR_LANES;
  localparam METRIC_W = `TSR_METRIC_W;
  localparam PAT_W = `TSR_PAT_W;
  localparam T_W = `TSR_T_W;
  localparam SLOT_W = `TSR_SLOT_W;
  localparam CORR_W = `TSR_TMAX * `TSR_SYM_W;
  localparam ENTRIES = 2 * `TSR_CANDS;
  localparam ADDR_W = 6;

  // Tree node fields
  localparam NODE_VAL_LSB = 0;
  localparam NODE_DEG_LSB = NODE_VAL_LSB + CORR_W;
  localparam NODE_CNT_LSB = NODE_DEG_LSB + CORR_W;
  localparam NODE_INDEX_LSB = NODE_CNT_LSB + T_W;
  localparam NODE_METRIC_LSB = NODE_INDEX_LSB + PAT_W;
  localparam NODE_OK_BIT = NODE_METRIC_LSB + METRIC_W;
  localparam NODE_W = NODE_OK_BIT + 1;

  // The left node wins unless only the right one is valid or it has a smaller metric
  function [NODE_W-1:0] pick;
    input [NODE_W-1:0] left;
    input [NODE_W-1:0] right;
    reg left_wins;
    begin
      left_wins = left[NODE_OK_BIT] &&
          (!right[NODE_OK_BIT] ||
           left[NODE_METRIC_LSB+:METRIC_W] <= right[NODE_METRIC_LSB+:METRIC_W]);
      pick = left_wins ? left : right;
    end
  endfunction

  // Candidate list storage
  reg list_ok_reg[0:ENTRIES-1];
  reg [METRIC_W-1:0] list_metric_reg[0:ENTRIES-1];
  reg [T_W-1:0] list_cnt_reg[0:ENTRIES-1];
  reg [CORR_W-1:0] list_deg_reg[0:ENTRIES-1];
  reg [CORR_W-1:0] list_val_reg[0:ENTRIES-1];

  reg fill_buf_reg;
  reg level1_valid_reg;
  reg level1_pass_reg;
  reg level1_buf_reg;
  reg [SLOT_W-1:0] level1_slot_reg;
  reg level1_bypass_reg;
  reg [NODE_W-1:0] level1_node_reg[0:LANES/2-1];
  reg level2_valid_reg;
  reg level2_pass_reg;
  reg level2_buf_reg;
  reg [SLOT_W-1:0] level2_slot_reg;
  reg level2_bypass_reg;
  reg [NODE_W-1:0] level2_node_reg[0:1];
  reg [NODE_W-1:0] pass0_best_reg;
  reg sel_valid_reg;
  reg sel_buf_reg;
  reg [SLOT_W-1:0] sel_slot_reg;
  reg sel_bypass_reg;
  reg [NODE_W-1:0] sel_node_reg;

  wire two_pass = (mode_p == `TSR_P_TWO_PASS);
  wire write_buf = res_pass ? fill_buf_reg : ~fill_buf_reg;

  // Lane results as tree leaves
  reg [NODE_W-1:0] leaf[0:LANES-1];
  reg [NODE_W-1:0] pair[0:LANES/2-1];
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      leaf[lane] = {
        res_ok[lane],
        res_metric[lane*METRIC_W+:METRIC_W],
        res_pass,
        lane[PAT_W-2:0],
        res_cnt[lane*T_W+:T_W],
        res_deg[lane*CORR_W+:CORR_W],
        res_val[lane*CORR_W+:CORR_W]
      };
    end
    for (lane = 0; lane < LANES / 2; lane = lane + 1) begin
      pair[lane] = pick(leaf[2*lane], leaf[2*lane+1]);
    end
  end

  // List writes
  always @(posedge clk) begin
    if (res_valid) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        list_ok_reg[{write_buf, res_pass, lane[3:0]}] <= res_ok[lane];
        list_metric_reg[{write_buf, res_pass, lane[3:0]}] <= res_metric[lane*METRIC_W+:METRIC_W];
        list_cnt_reg[{write_buf, res_pass, lane[3:0]}] <= res_cnt[lane*T_W+:T_W];
        list_deg_reg[{write_buf, res_pass, lane[3:0]}] <= res_deg[lane*CORR_W+:CORR_W];
        list_val_reg[{write_buf, res_pass, lane[3:0]}] <= res_val[lane*CORR_W+:CORR_W];
      end
    end
  end

  // Pipeline control
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_buf_reg <= 1'b1;
      level1_valid_reg <= 1'b0;
      level2_valid_reg <= 1'b0;
      sel_valid_reg <= 1'b0;
    end else begin
      if (res_valid && !res_pass) begin
        fill_buf_reg <= ~fill_buf_reg;
      end
      level1_valid_reg <= res_valid;
      level2_valid_reg <= level1_valid_reg;
      sel_valid_reg <= level2_valid_reg && (level2_pass_reg || !two_pass);
    end
  end

  // Tree level 1: 16 to 8, one node level because the lane outputs arrive from afar
  always @(posedge clk) begin
    if (res_valid) begin
      level1_pass_reg <= res_pass;
      level1_buf_reg <= write_buf;
      level1_slot_reg <= res_slot;
      level1_bypass_reg <= res_bypass;
      for (lane = 0; lane < LANES / 2; lane = lane + 1) begin
        level1_node_reg[lane] <= pair[lane];
      end
    end
  end

  // Tree level 2: 8 to 2
  always @(posedge clk) begin
    if (level1_valid_reg) begin
      level2_pass_reg <= level1_pass_reg;
      level2_buf_reg <= level1_buf_reg;
      level2_slot_reg <= level1_slot_reg;
      level2_bypass_reg <= level1_bypass_reg;
      level2_node_reg[0] <= pick(
          pick(level1_node_reg[0], level1_node_reg[1]), pick(level1_node_reg[2], level1_node_reg[3])
      );
      level2_node_reg[1] <= pick(
          pick(level1_node_reg[4], level1_node_reg[5]), pick(level1_node_reg[6], level1_node_reg[7])
      );
    end
  end

  // Tree level 3: 2 to 1, then the pass merge with pass 0 on the left (lower indices)
  wire [NODE_W-1:0] pass_best = pick(level2_node_reg[0], level2_node_reg[1]);

  always @(posedge clk) begin
    if (level2_valid_reg && !level2_pass_reg) begin
      pass0_best_reg <= pass_best;
    end
  end

  always @(posedge clk) begin
    if (level2_valid_reg && (level2_pass_reg || !two_pass)) begin
      sel_buf_reg <= level2_buf_reg;
      sel_slot_reg <= level2_slot_reg;
      sel_bypass_reg <= level2_bypass_reg;
      sel_node_reg <= level2_pass_reg ? pick(pass0_best_reg, pass_best) : pass_best;
    end
  end

  assign sel_valid = sel_valid_reg;
  assign sel_buf = sel_buf_reg;
  assign sel_slot = sel_slot_reg;
  assign sel_bypass = sel_bypass_reg;
  assign sel_best_ok = sel_node_reg[NODE_OK_BIT];
  assign sel_best_index = sel_node_reg[NODE_INDEX_LSB+:PAT_W];
  assign sel_best_metric = sel_node_reg[NODE_METRIC_LSB+:METRIC_W];
  assign sel_best_cnt = sel_node_reg[NODE_CNT_LSB+:T_W];
  assign sel_best_deg = sel_node_reg[NODE_DEG_LSB+:CORR_W];
  assign sel_best_val = sel_node_reg[NODE_VAL_LSB+:CORR_W];

  // List read port
  genvar read_lane;
  generate
    for (read_lane = 0; read_lane < LANES; read_lane = read_lane + 1) begin : g_read
      wire [ADDR_W-1:0] read_addr = {rd_buf, rd_half, read_lane[3:0]};
      assign rd_ok[read_lane] = list_ok_reg[read_addr];
      assign rd_metric[read_lane*METRIC_W+:METRIC_W] = list_metric_reg[read_addr];
      assign rd_cnt[read_lane*T_W+:T_W] = list_cnt_reg[read_addr];
      assign rd_deg[read_lane*CORR_W+:CORR_W] = list_deg_reg[read_addr];
      assign rd_val[read_lane*CORR_W+:CORR_W] = list_val_reg[read_addr];
    end
  endgenerate

endmodule
