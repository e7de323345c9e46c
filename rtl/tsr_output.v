// Output unit: sends each completed decision half as packed information symbols and a
// status beat, one frame record at a time, halves in strict alternation from half 0.
// Reads of four symbols go out one a cycle while the bit accumulator has room, and
// full 64-bit beats leave through a two-entry register slice, so m_axis_tready only
// enables registers. The status word is pushed in the cycle after the status beat
// transfers, and an aborted record only pushes its status.
`include "tsr_defs.vh"

module tsr_output (
    input clk,
    input rst_n,
    input [1:0] rec_valid,
    input [2*`TSR_REC_W-1:0] rec,
    output rec_release,
    output rec_release_half,
    output out_rd_en,
    output out_rd_half,
    output [`TSR_IDX_W-1:0] out_rd_row,
    output [`TSR_OUT_GRP_W-1:0] out_rd_colgrp,
    input out_rd_valid,
    input [`TSR_OUT_SYMS*`TSR_SYM_W-1:0] out_rd_data,
    output stat_push,
    output [`TSR_STAT_W-1:0] stat_data,
    input stat_full,
    output [`TSR_BEAT_W-1:0] m_axis_tdata,
    output m_axis_tvalid,
    input m_axis_tready,
    output m_axis_tlast,
    output m_axis_tuser
);

  localparam REC_W = `TSR_REC_W;
  localparam IDX_W = `TSR_IDX_W;
  localparam SYM_W = `TSR_SYM_W;
  localparam STAT_W = `TSR_STAT_W;
  localparam BEAT_W = `TSR_BEAT_W;
  localparam READ_SYMS = `TSR_OUT_SYMS;
  localparam READ_W = READ_SYMS * SYM_W;
  localparam GRP_W = `TSR_OUT_GRP_W;
  localparam CNT_W = 8;
  // The accumulator holds a beat's backlog, the two reads in flight and one more, so
  // reads can go out every cycle while the decision to read ignores m_axis_tready.
  localparam ACC_W = 160;

  localparam [CNT_W-1:0] BEAT_BITS = BEAT_W;
  localparam [CNT_W-1:0] ROOM = ACC_W - READ_W;
  localparam [IDX_W-1:0] ONE = 1;

  function [CNT_W-1:0] symbol_bits;
    input [2:0] syms;
    begin
      symbol_bits = {4'd0, syms, 1'b0} + {3'd0, syms, 2'b00};
    end
  endfunction

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_DATA = 3'd1;
  localparam [STATE_W-1:0] ST_STATUS = 3'd2;
  localparam [STATE_W-1:0] ST_SENT = 3'd3;
  localparam [STATE_W-1:0] ST_ABORT = 3'd4;

  reg [STATE_W-1:0] state_reg;
  reg half_reg;
  reg [IDX_W-1:0] k_reg;
  reg [IDX_W-1:0] n_reg;
  reg [STAT_W-1:0] status_reg;

  // Record of the current half
  wire [REC_W-1:0] head_rec = half_reg ? rec[2*REC_W-1:REC_W] : rec[REC_W-1:0];
  wire head_valid = rec_valid[half_reg];

  reg [STAT_W-1:0] head_status;

  always @(*) begin
    head_status = {STAT_W{1'b0}};
    head_status[`TSR_STAT_TAG] = head_rec[`TSR_REC_TAG];
    head_status[`TSR_STAT_HI] = head_rec[`TSR_REC_HI];
    head_status[`TSR_STAT_CONV] = head_rec[`TSR_REC_CONV];
    head_status[`TSR_STAT_ABORT] = head_rec[`TSR_REC_ABORT];
    head_status[`TSR_STAT_LENERR] = head_rec[`TSR_REC_LENERR];
    head_status[`TSR_STAT_FAIL] = head_rec[`TSR_REC_FAIL];
    head_status[`TSR_STAT_VALID] = 1'b1;
  end

  // Read sequence: rows 0..k-1, column groups 0..(k-1)/4

  reg [IDX_W-1:0] row_reg;
  reg [GRP_W-1:0] grp_reg;
  reg reads_done_reg;
  reg [CNT_W-1:0] res_reg;

  wire [IDX_W-1:0] k_last = k_reg - ONE;
  wire [GRP_W-1:0] grp_last = k_last[IDX_W-1:2];
  wire at_grp_last = (grp_reg == grp_last);
  wire at_row_last = (row_reg == k_last);
  wire [2:0] read_syms = at_grp_last ? {1'b0, k_last[1:0]} + 3'd1 : 3'd4;

  // Bit accumulator

  reg [ACC_W-1:0] acc_reg;
  reg [CNT_W-1:0] acc_cnt_reg;
  reg rd_p1_valid_reg;
  reg rd_p2_valid_reg;
  reg [2:0] rd_p1_syms_reg;
  reg [2:0] rd_p2_syms_reg;

  // Register slice: the output register and a skid entry behind it
  reg [BEAT_W-1:0] tdata_reg;
  reg tvalid_reg;
  reg tlast_reg;
  reg [BEAT_W-1:0] skid_data_reg;
  reg skid_valid_reg;
  reg skid_last_reg;

  wire slot_free = !skid_valid_reg;
  wire reads_idle = reads_done_reg && !rd_p1_valid_reg && !rd_p2_valid_reg;
  wire in_data = (state_reg == ST_DATA);
  wire emit_full = in_data && slot_free && (acc_cnt_reg >= BEAT_BITS);
  wire emit_flush = in_data && slot_free && reads_idle && (acc_cnt_reg != 0) &&
      (acc_cnt_reg < BEAT_BITS);
  wire emit = emit_full || emit_flush;
  wire [CNT_W-1:0] emit_bits = emit_full ? BEAT_BITS : emit_flush ? acc_cnt_reg : {CNT_W{1'b0}};

  wire [CNT_W-1:0] res_after_emit = res_reg - emit_bits;
  wire issue = in_data && !reads_done_reg && (res_reg <= ROOM);
  wire [CNT_W-1:0] issue_bits = issue ? symbol_bits(read_syms) : {CNT_W{1'b0}};

  // Symbols past the end of the row read as zero
  reg [READ_W-1:0] arrive_data;
  integer sym_i;

  always @(*) begin
    for (sym_i = 0; sym_i < READ_SYMS; sym_i = sym_i + 1) begin
      arrive_data[sym_i*SYM_W+:SYM_W] = (sym_i < rd_p2_syms_reg) ?
          out_rd_data[sym_i*SYM_W+:SYM_W] : {SYM_W{1'b0}};
    end
  end

  wire [CNT_W-1:0] arrive_bits = out_rd_valid ? symbol_bits(rd_p2_syms_reg) : {CNT_W{1'b0}};
  wire [ACC_W-1:0] acc_kept = emit ? acc_reg >> BEAT_W : acc_reg;
  wire [CNT_W-1:0] cnt_kept = acc_cnt_reg - emit_bits;
  wire [ACC_W-1:0] acc_arrive = {{(ACC_W - READ_W) {1'b0}}, arrive_data} << cnt_kept;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_reg <= {ACC_W{1'b0}};
      acc_cnt_reg <= {CNT_W{1'b0}};
      res_reg <= {CNT_W{1'b0}};
      rd_p1_valid_reg <= 1'b0;
      rd_p2_valid_reg <= 1'b0;
    end else begin
      acc_reg <= out_rd_valid ? acc_kept | acc_arrive : acc_kept;
      acc_cnt_reg <= cnt_kept + arrive_bits;
      res_reg <= res_after_emit + issue_bits;
      rd_p1_valid_reg <= issue;
      rd_p2_valid_reg <= rd_p1_valid_reg;
    end
  end

  always @(posedge clk) begin
    rd_p1_syms_reg <= read_syms;
    rd_p2_syms_reg <= rd_p1_syms_reg;
  end

  // Frame sequence. The status push waits for the cycle after the status beat
  // transfers, so m_axis_tready reaches only a flop here.

  reg  status_sent_reg;

  wire status_load = (state_reg == ST_STATUS) && slot_free && !stat_full;
  wire status_sent = (state_reg == ST_SENT) && status_sent_reg;
  wire abort_push = (state_reg == ST_ABORT) && !stat_full;
  wire record_done = status_sent || abort_push;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      half_reg <= 1'b0;
      row_reg <= {IDX_W{1'b0}};
      grp_reg <= {GRP_W{1'b0}};
      reads_done_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          row_reg <= {IDX_W{1'b0}};
          grp_reg <= {GRP_W{1'b0}};
          reads_done_reg <= 1'b0;
          if (head_valid) begin
            state_reg <= head_rec[`TSR_REC_ABORT] ? ST_ABORT : ST_DATA;
          end
        end

        ST_DATA: begin
          if (issue) begin
            if (at_grp_last) begin
              grp_reg <= {GRP_W{1'b0}};
              row_reg <= row_reg + ONE;
              reads_done_reg <= at_row_last;
            end else begin
              grp_reg <= grp_reg + 1'b1;
            end
          end
          if (reads_idle && (acc_cnt_reg == 0)) begin
            state_reg <= ST_STATUS;
          end
        end

        ST_STATUS: begin
          if (status_load) begin
            state_reg <= ST_SENT;
          end
        end

        ST_SENT: begin
          if (status_sent) begin
            state_reg <= ST_IDLE;
            half_reg  <= !half_reg;
          end
        end

        ST_ABORT: begin
          if (abort_push) begin
            state_reg <= ST_IDLE;
            half_reg  <= !half_reg;
          end
        end

        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE) begin
      k_reg <= head_rec[`TSR_REC_K];
      n_reg <= head_rec[`TSR_REC_N];
      status_reg <= head_status;
    end
  end

  // Output register slice. A beat enters the output register when it is free and the
  // skid entry when it is not, and slot_free depends only on the skid entry, so a beat
  // can follow in every cycle while m_axis_tready is high.
  reg [BEAT_W-1:0] status_beat;

  always @(*) begin
    status_beat = {BEAT_W{1'b0}};
    status_beat[`TSR_BEAT_STAT] = status_reg;
    status_beat[`TSR_BEAT_N] = n_reg;
    status_beat[`TSR_BEAT_K] = k_reg;
  end

  wire push = emit || status_load;
  wire [BEAT_W-1:0] push_data = emit ? acc_reg[BEAT_W-1:0] : status_beat;
  wire out_free = !tvalid_reg || m_axis_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg <= 1'b0;
      tlast_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      status_sent_reg <= 1'b0;
    end else begin
      if (out_free) begin
        tvalid_reg <= skid_valid_reg || push;
        skid_valid_reg <= 1'b0;
      end else if (push) begin
        skid_valid_reg <= 1'b1;
      end
      if (out_free && (skid_valid_reg || push)) begin
        tlast_reg <= skid_valid_reg ? skid_last_reg : !emit;
      end
      status_sent_reg <= tvalid_reg && tlast_reg && m_axis_tready;
    end
  end

  always @(posedge clk) begin
    if (out_free && (skid_valid_reg || push)) begin
      tdata_reg <= skid_valid_reg ? skid_data_reg : push_data;
    end
    if (!out_free && push) begin
      skid_data_reg <= push_data;
      skid_last_reg <= !emit;
    end
  end

  // Reset wins over a transfer in the cycle rst_n falls
  assign m_axis_tvalid = tvalid_reg && rst_n;
  assign m_axis_tdata = tdata_reg;
  assign m_axis_tlast = tlast_reg;
  assign m_axis_tuser = tlast_reg;

  assign out_rd_en = issue;
  assign out_rd_half = half_reg;
  assign out_rd_row = row_reg;
  assign out_rd_colgrp = grp_reg;

  assign stat_push = record_done;
  assign stat_data = status_reg;
  assign rec_release = record_done;
  assign rec_release_half = half_reg;

endmodule
