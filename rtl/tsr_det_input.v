`include "tsr_det_defs.vh"

// Input stream unit of the read detector. Every accepted beat is rotated so that its
// samples line up with the row's words, merged with the partial word left by the beat
// before, and the completed word is written into the raw ring slot of its stripe. A beat
// that ends a row can complete two words of it, and we then write the short tail word
// one cycle later from a pending register, because both words sit in the same bank.
// Early ends are zero-filled one beat a cycle, and a tuser beat inside a page is held
// until the old page is filled and a job and a context are free for the new one.
module tsr_det_input (
    input clk,
    input rst_n,

    input  [`TSR_DET_RAW_WORD_W-1:0] s_axis_tdata,
    input                            s_axis_tvalid,
    output                           s_axis_tready,
    input                            s_axis_tlast,
    input                            s_axis_tuser,

    input                          job_valid,
    input  [`TSR_DET_JOB_BITS-1:0] job_data,
    output                         job_pop,

    input  ctx_avail,
    output page_open,
    output page_close,
    output page_len_err,

    input  [1:0] raw_wr_slot,
    input        raw_wr_ok,
    output       stripe_done,

    output [                      1:0] raw_wr_en,
    output [2*`TSR_DET_RAW_BANK_W-1:0] raw_wr_bank,
    output [2*`TSR_DET_RAW_ADDR_W-1:0] raw_wr_addr,
    output [2*`TSR_DET_RAW_WORD_W-1:0] raw_wr_data
);

  localparam W_W = `TSR_DET_W_W;
  localparam H_W = `TSR_DET_H_W;
  localparam COL_W = `TSR_DET_COL_W;
  localparam WORD_W = `TSR_DET_WORD_W;
  localparam BANK_W = `TSR_DET_RAW_BANK_W;
  localparam ADDR_W = `TSR_DET_RAW_ADDR_W;
  localparam DATA_W = `TSR_DET_RAW_WORD_W;
  localparam LANES = 8;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PAGE = 3'd1;
  localparam [2:0] ST_ZERO = 3'd2;
  localparam [2:0] ST_LATE = 3'd3;
  localparam [2:0] ST_HELD = 3'd4;

  localparam [W_W-1:0] LANES_W = LANES;
  localparam [COL_W-1:0] LANES_COL = LANES;

  // Byte lanes to bit mask
  function [DATA_W-1:0] lane_mask;
    input [LANES-1:0] lanes;
    integer lane;
    begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        lane_mask[8*lane+:8] = {8{lanes[lane]}};
      end
    end
  endfunction

  // Lane p of the result takes lane p - amount of the beat, modulo eight
  function [DATA_W-1:0] rotate_lanes;
    input [DATA_W-1:0] data;
    input [2:0] amount;
    reg [2*DATA_W-1:0] doubled;
    begin
      doubled = {data, data};
      rotate_lanes = doubled[(DATA_W-8*amount)+:DATA_W];
    end
  endfunction

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg tready_reg;
  reg tready_next;

  // Page shape, loaded when a page opens
  reg [2:0] width_low_reg;
  reg [W_W-1:0] width_less8_reg;
  reg [WORD_W-1:0] last_word_reg;
  reg [LANES-1:0] tail_lanes_reg;
  reg [H_W-1:0] last_row_reg;

  // Position of the next beat's lane 0 and the partial word of that row
  reg [COL_W-1:0] col_reg;
  reg [H_W-1:0] row_reg;
  reg [DATA_W-1:0] partial_reg;

  // A tuser beat waiting for the old page to end
  reg [DATA_W-1:0] held_data_reg;
  reg held_last_reg;
  reg hold_pending_reg;

  // Raw slot of the stripe being filled
  reg [1:0] fill_slot_reg;
  reg fill_valid_reg;
  reg closing_reg;

  // Write ports, port 1 for the deferred tail word
  reg wr_main_en_reg;
  reg wr_main_last_reg;
  reg [BANK_W-1:0] wr_main_bank_reg;
  reg [ADDR_W-1:0] wr_main_addr_reg;
  reg [DATA_W-1:0] wr_main_data_reg;
  reg tail_pending_reg;
  reg wr_tail_en_reg;
  reg tail_last_reg;
  reg [BANK_W-1:0] tail_bank_reg;
  reg [ADDR_W-1:0] tail_addr_reg;
  reg [DATA_W-1:0] tail_data_reg;
  reg stripe_done_reg;

  // Page events
  reg page_open_reg;
  reg page_close_reg;
  reg page_len_err_reg;
  reg close_deferred_reg;

  // Reset wins over a transfer in the cycle rst_n falls
  assign s_axis_tready = tready_reg && rst_n;

  // The steps below leave rst_n out for timing: in the first reset cycle they can load only
  // datapath registers, which are reloaded before their next use.
  wire accept = s_axis_tvalid && tready_reg;

  // Steps of the row datapath: a page's first beat, a later beat, or a zero beat
  wire open_from_idle = (state_reg == ST_IDLE) && accept && s_axis_tuser;
  wire open_from_held = (state_reg == ST_HELD) && job_valid && ctx_avail && fill_valid_reg;
  wire open_now = open_from_idle || open_from_held;
  wire page_beat = (state_reg == ST_PAGE) && accept && !s_axis_tuser;
  wire zero_beat = (state_reg == ST_ZERO) && fill_valid_reg;
  wire step = open_now || page_beat || zero_beat;

  wire [DATA_W-1:0] beat_data = zero_beat ? {DATA_W{1'b0}} :
      (state_reg == ST_HELD) ? held_data_reg : s_axis_tdata;

  // Position of this beat. Between pages both position registers rest at zero, so a page's
  // first beat starts row 0 at lane 0 without a select on the open.
  wire [2:0] offset = col_reg[2:0];
  wire [WORD_W-1:0] word = col_reg[COL_W-1:3];

  // Row end inside this beat; W is at least 32, so a first beat never ends a row. The row
  // logic reads the position registers, which keeps s_axis_tuser off the counter paths.
  wire row_end_reached = col_reg >= width_less8_reg;
  wire row_end = !open_now && row_end_reached;
  wire split = row_end && (col_reg[COL_W-1:3] != last_word_reg);
  wire page_end_reached = row_end_reached && (row_reg == last_row_reg);
  wire page_end = row_end && page_end_reached;
  wire stripe_end = row_end && ((row_reg[1:0] == 2'd3) || (row_reg == last_row_reg));
  wire [2:0] next_offset = offset - width_low_reg;

  // Realignment
  wire [LANES-1:0] low_lanes = ~({LANES{1'b1}} << offset);
  wire [DATA_W-1:0] rotated = rotate_lanes(beat_data, offset);
  wire [DATA_W-1:0] rotated_next_row = rotate_lanes(beat_data, next_offset);
  wire [DATA_W-1:0] merged = (rotated & ~lane_mask(
      low_lanes
  )) | (partial_reg & lane_mask(
      low_lanes
  ));
  wire [DATA_W-1:0] tail_mask = lane_mask(tail_lanes_reg);
  wire [DATA_W-1:0] main_data = (row_end && !split) ? (merged & tail_mask) : merged;
  wire [DATA_W-1:0] tail_data = rotated & tail_mask;
  wire [BANK_W-1:0] bank = {fill_slot_reg, row_reg[0]};
  wire [ADDR_W-1:0] main_addr = {row_reg[1], word};
  wire [ADDR_W-1:0] tail_addr = {row_reg[1], word + 1'b1};

  // Shape of a new page's rows
  wire [W_W-1:0] job_width = job_data[`TSR_DET_MODE_W_LSB+:W_W];
  wire [W_W-1:0] job_width_less1 = job_width - 1'b1;
  wire [WORD_W-1:0] job_last_word = job_width_less1[W_W-1:3];
  wire [LANES-1:0] job_tail_lanes = (job_width[2:0] == 3'd0) ? {LANES{1'b1}} :
      ~({LANES{1'b1}} << job_width[2:0]);

  // Slot claim, only once the last stripe's done has been seen by the sequencer
  wire claim = !fill_valid_reg && !closing_reg && raw_wr_ok;
  wire fill_valid_next = claim || (fill_valid_reg && !(step && stripe_end));

  // Page close events
  reg close_event;
  reg close_error;
  reg hold_beat;

  always @(*) begin
    state_next  = state_reg;
    close_event = 1'b0;
    close_error = 1'b0;
    hold_beat   = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        if (open_from_idle) begin
          if (s_axis_tlast) begin
            close_event = 1'b1;
            close_error = 1'b1;
            state_next  = ST_ZERO;
          end else begin
            state_next = ST_PAGE;
          end
        end
      end
      ST_PAGE: begin
        if (accept && s_axis_tuser) begin
          close_event = 1'b1;
          close_error = 1'b1;
          hold_beat   = 1'b1;
          state_next  = ST_ZERO;
        end else if (page_beat && page_end) begin
          close_event = s_axis_tlast;
          state_next  = s_axis_tlast ? ST_IDLE : ST_LATE;
        end else if (page_beat && s_axis_tlast) begin
          close_event = 1'b1;
          close_error = 1'b1;
          state_next  = ST_ZERO;
        end
      end
      ST_ZERO: begin
        if (zero_beat && page_end) begin
          state_next = hold_pending_reg ? ST_HELD : ST_IDLE;
        end
      end
      ST_LATE: begin
        if (accept && (s_axis_tuser || s_axis_tlast)) begin
          close_event = 1'b1;
          close_error = 1'b1;
          hold_beat   = s_axis_tuser;
          state_next  = s_axis_tuser ? ST_HELD : ST_IDLE;
        end
      end
      ST_HELD: begin
        if (open_from_held) begin
          if (held_last_reg) begin
            close_event = 1'b1;
            close_error = 1'b1;
            state_next  = ST_ZERO;
          end else begin
            state_next = ST_PAGE;
          end
        end
      end
      default: state_next = ST_IDLE;
    endcase
  end

  // Ready for the next cycle; job_valid and ctx_avail change only after our own page_open
  always @(*) begin
    case (state_next)
      ST_IDLE: tready_next = job_valid && ctx_avail && fill_valid_next;
      ST_PAGE: tready_next = fill_valid_next;
      ST_LATE: tready_next = 1'b1;
      default: tready_next = 1'b0;
    endcase
  end

  // Control state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      tready_reg <= 1'b0;
      hold_pending_reg <= 1'b0;
      fill_valid_reg <= 1'b0;
      fill_slot_reg <= 2'd0;
      closing_reg <= 1'b0;
      col_reg <= {COL_W{1'b0}};
      row_reg <= {H_W{1'b0}};
      page_open_reg <= 1'b0;
      page_close_reg <= 1'b0;
      page_len_err_reg <= 1'b0;
      close_deferred_reg <= 1'b0;
    end else begin
      state_reg  <= state_next;
      tready_reg <= tready_next;

      // Cleared once the held state is reached, even if the page opens in its first cycle
      if (hold_beat) begin
        hold_pending_reg <= 1'b1;
      end else if (state_reg == ST_HELD) begin
        hold_pending_reg <= 1'b0;
      end

      fill_valid_reg <= fill_valid_next;
      if (claim) begin
        fill_slot_reg <= raw_wr_slot;
      end
      if (step && stripe_end) begin
        closing_reg <= 1'b1;
      end else if (stripe_done_reg) begin
        closing_reg <= 1'b0;
      end

      if (step) begin
        if (open_now) begin
          col_reg <= LANES_COL;
          row_reg <= {H_W{1'b0}};
        end else if (page_end_reached) begin
          col_reg <= {COL_W{1'b0}};
          row_reg <= {H_W{1'b0}};
        end else if (row_end_reached) begin
          col_reg <= {{(COL_W - 3) {1'b0}}, next_offset};
          row_reg <= row_reg + 1'b1;
        end else begin
          col_reg <= col_reg + LANES_W;
        end
      end

      // A page that opens and closes on one beat reports its close a cycle later
      page_open_reg <= open_now;
      page_close_reg <= (close_event && !open_now) || close_deferred_reg;
      page_len_err_reg <= (close_event && !open_now && close_error) || close_deferred_reg;
      close_deferred_reg <= close_event && open_now;
    end
  end

  // Datapath registers, loaded only on a step, an open or a held beat
  always @(posedge clk) begin
    if (step) begin
      partial_reg <= row_end ? rotated_next_row : rotated;
    end
    if (hold_beat) begin
      held_data_reg <= s_axis_tdata;
      held_last_reg <= s_axis_tlast;
    end
    if (open_now) begin
      width_low_reg <= job_width[2:0];
      width_less8_reg <= job_width - LANES_W;
      last_word_reg <= job_last_word;
      tail_lanes_reg <= job_tail_lanes;
      last_row_reg <= job_data[`TSR_DET_MODE_H_LSB+:H_W] - 1'b1;
    end
  end

  // Ring writes
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_main_en_reg   <= 1'b0;
      wr_main_last_reg <= 1'b0;
      tail_pending_reg <= 1'b0;
      wr_tail_en_reg   <= 1'b0;
      stripe_done_reg  <= 1'b0;
    end else begin
      wr_main_en_reg   <= step;
      wr_main_last_reg <= step && stripe_end && !split;
      tail_pending_reg <= step && split;
      wr_tail_en_reg   <= tail_pending_reg;
      stripe_done_reg  <= (wr_main_en_reg && wr_main_last_reg) || (wr_tail_en_reg && tail_last_reg);
    end
  end

  always @(posedge clk) begin
    if (step) begin
      wr_main_bank_reg <= bank;
      wr_main_addr_reg <= main_addr;
      wr_main_data_reg <= main_data;
    end
    if (step && split) begin
      tail_last_reg <= stripe_end;
      tail_bank_reg <= bank;
      tail_addr_reg <= tail_addr;
      tail_data_reg <= tail_data;
    end
  end

  assign raw_wr_en = {wr_tail_en_reg, wr_main_en_reg};
  assign raw_wr_bank = {tail_bank_reg, wr_main_bank_reg};
  assign raw_wr_addr = {tail_addr_reg, wr_main_addr_reg};
  assign raw_wr_data = {tail_data_reg, wr_main_data_reg};

  assign stripe_done = stripe_done_reg;
  assign job_pop = page_open_reg;
  assign page_open = page_open_reg;
  assign page_close = page_close_reg;
  assign page_len_err = page_len_err_reg;

  wire unused_job = &{1'b0, job_data, job_width_less1[2:0]};

endmodule
