// Input stream unit: loads a frame's samples into the fill half of the sample buffer.
// A beat with tuser opens the frame of the job at the load side of the queue, and every
// accepted beat writes its two symbols through one register stage into the banks, so a
// frame can follow the previous one after a single idle cycle. An early tlast zero-fills
// the rest of the frame two symbols a cycle, a late one drops beats up to tlast, and a
// marked job's frame is consumed without writes. A tuser beat inside a frame closes it
// like an early tlast and is held until it can open the next frame.
`include "tsr_defs.vh"

module tsr_input (
    input clk,
    input rst_n,
    input [`TSR_BEAT_W-1:0] s_axis_tdata,
    input s_axis_tvalid,
    output s_axis_tready,
    input s_axis_tlast,
    input s_axis_tuser,
    input job_valid,
    input [`TSR_IDX_W-1:0] job_n,
    input job_marked,
    output load_done,
    output load_len_err,
    output load_dropped,
    output load_half,
    input fill_free,
    input fill_half,
    output [1:0] smp_wr_en,
    output smp_wr_half,
    output [2*`TSR_BANK_W-1:0] smp_wr_bank,
    output [2*`TSR_ADDR_W-1:0] smp_wr_addr,
    output [2*`TSR_SMP_SYM_W-1:0] smp_wr_data,
    output len_err_event
);

  localparam IDX_W = `TSR_IDX_W;
  localparam SYM_W = `TSR_SMP_SYM_W;
  localparam BANK_W = `TSR_BANK_W;
  localparam ADDR_W = `TSR_ADDR_W;
  localparam BEAT_W = `TSR_BEAT_W;

  localparam [IDX_W-1:0] ONE = 1;
  localparam [IDX_W-1:0] TWO = 2;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_FILL = 2'd2;
  localparam [1:0] ST_SKIP = 2'd3;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg tready_reg;
  reg tready_next;
  reg take_reg;
  reg take_next;
  reg held_reg;
  reg held_next;
  reg held_last_reg;
  reg [2*SYM_W-1:0] held_data_reg;
  reg [IDX_W-1:0] n_last_reg;
  reg half_reg;
  reg drop_reg;
  reg drop_next;
  reg [IDX_W-1:0] row_reg;
  reg [IDX_W-1:0] row_next;
  reg [IDX_W-1:0] col_reg;
  reg [IDX_W-1:0] col_next;

  // Bits 63:60 of a beat carry nothing
  wire unused_tdata = &{1'b0, s_axis_tdata[BEAT_W-1:2*SYM_W]};

  // Reset wins over a transfer in the cycle rst_n falls
  assign s_axis_tready = tready_reg && rst_n;

  wire accept = s_axis_tvalid && s_axis_tready;
  wire in_frame = (state_reg == ST_LOAD) || (state_reg == ST_SKIP);
  wire close_user = in_frame && accept && s_axis_tuser;

  // The beat being taken: from the port, or the held one, which only opens a frame
  wire [2*SYM_W-1:0] beat_data = held_reg ? held_data_reg : s_axis_tdata[2*SYM_W-1:0];
  wire beat_last = held_reg ? held_last_reg : s_axis_tlast;
  wire open_frame = (state_reg == ST_IDLE) && (take_reg || (accept && s_axis_tuser));

  // Positions of the pair
  wire [IDX_W-1:0] n_before_last = n_last_reg - ONE;
  wire col_at_last = (col_reg == n_last_reg);
  wire col_before_last = (col_reg == n_before_last);
  wire row_at_last = (row_reg == n_last_reg);
  wire [IDX_W-1:0] row1 = col_at_last ? row_reg + ONE : row_reg;
  wire [IDX_W-1:0] col1 = col_at_last ? {IDX_W{1'b0}} : col_reg + ONE;
  wire sym0_final = row_at_last && col_at_last;
  wire sym1_final = row_at_last && col_before_last;
  wire pair_final = sym0_final || sym1_final;

  wire [IDX_W-1:0] row_after = (col_at_last || col_before_last) ? row_reg + ONE : row_reg;
  wire [IDX_W-1:0] col_after = col_at_last ? ONE : col_before_last ? {IDX_W{1'b0}} : col_reg + TWO;

  // Writes
  wire write_beat = (accept || take_reg) && !close_user && !(open_frame ? job_marked : drop_reg) &&
      (open_frame || (state_reg == ST_LOAD));
  wire write_fill = (state_reg == ST_FILL);
  wire write_pair = write_beat || write_fill;

  // Write stage. The pair is registered once, so no input port reaches a RAM pin in the
  // cycle it arrives. load_done stays with the last request, a cycle ahead of its write,
  // which is safe because the stream reads a frame no earlier than three cycles later.
  reg [1:0] wr_en_reg;
  reg wr_half_reg;
  reg [2*BANK_W-1:0] wr_bank_reg;
  reg [2*ADDR_W-1:0] wr_addr_reg;
  reg [2*SYM_W-1:0] wr_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_en_reg <= 2'b00;
    end else begin
      wr_en_reg <= {write_pair && !sym0_final, write_pair};
    end
  end

  always @(posedge clk) begin
    if (write_pair) begin
      wr_half_reg <= half_reg;
      wr_bank_reg[0+:BANK_W] <= row_reg[BANK_W-1:0] + col_reg[BANK_W-1:0];
      wr_bank_reg[BANK_W+:BANK_W] <= row1[BANK_W-1:0] + col1[BANK_W-1:0];
      wr_addr_reg[0+:ADDR_W] <= {row_reg, col_reg[IDX_W-1:BANK_W]};
      wr_addr_reg[ADDR_W+:ADDR_W] <= {row1, col1[IDX_W-1:BANK_W]};
      wr_data_reg <= write_fill ? {2 * SYM_W{1'b0}} : beat_data;
    end
  end

  assign smp_wr_en   = wr_en_reg;
  assign smp_wr_half = wr_half_reg;
  assign smp_wr_bank = wr_bank_reg;
  assign smp_wr_addr = wr_addr_reg;
  assign smp_wr_data = wr_data_reg;

  // Frame end
  reg done;
  reg done_len_err;

  always @(*) begin
    state_next = state_reg;
    tready_next = tready_reg;
    take_next = 1'b0;
    held_next = held_reg;
    drop_next = drop_reg;
    row_next = row_reg;
    col_next = col_reg;
    done = 1'b0;
    done_len_err = 1'b0;

    case (state_reg)
      ST_IDLE: begin
        tready_next = job_valid && (fill_free || job_marked) && !held_reg;
        take_next   = job_valid && (fill_free || job_marked) && held_reg;
        if (open_frame) begin
          drop_next = job_marked;
          row_next = row_after;
          col_next = col_after;
          tready_next = !beat_last;
          take_next = 1'b0;
          held_next = 1'b0;
          if (!beat_last) begin
            state_next = ST_LOAD;
          end else if (job_marked) begin
            done = 1'b1;
            done_len_err = 1'b1;
          end else begin
            state_next = ST_FILL;
          end
        end
      end

      ST_LOAD: begin
        if (accept && !s_axis_tuser) begin
          row_next = row_after;
          col_next = col_after;
          tready_next = !s_axis_tlast;
          if (s_axis_tlast && (pair_final || drop_reg)) begin
            done = 1'b1;
            done_len_err = !pair_final;
          end else if (s_axis_tlast) begin
            state_next = ST_FILL;
          end else if (pair_final) begin
            state_next = ST_SKIP;
          end
        end
      end

      ST_FILL: begin
        row_next = row_after;
        col_next = col_after;
        if (pair_final) begin
          done = 1'b1;
          done_len_err = 1'b1;
        end
      end

      ST_SKIP: begin
        if (accept && s_axis_tlast) begin
          tready_next = 1'b0;
          done = 1'b1;
          done_len_err = 1'b1;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    // A tuser beat ends the open frame as an early tlast would, without its own pair
    if (close_user) begin
      tready_next = 1'b0;
      held_next   = 1'b1;
      if ((state_reg == ST_LOAD) && !drop_reg) begin
        state_next = ST_FILL;
      end else begin
        done = 1'b1;
        done_len_err = 1'b1;
      end
    end

    if (done) begin
      state_next = ST_IDLE;
      row_next   = {IDX_W{1'b0}};
      col_next   = {IDX_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      tready_reg <= 1'b0;
      take_reg <= 1'b0;
      held_reg <= 1'b0;
      drop_reg <= 1'b0;
      row_reg <= {IDX_W{1'b0}};
      col_reg <= {IDX_W{1'b0}};
      n_last_reg <= {IDX_W{1'b0}};
      half_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      tready_reg <= tready_next;
      take_reg <= take_next;
      held_reg <= held_next;
      drop_reg <= drop_next;
      row_reg <= row_next;
      col_reg <= col_next;
      // Geometry follows the waiting job until its frame opens
      if (state_reg == ST_IDLE) begin
        half_reg <= fill_half;
        if (job_valid) begin
          n_last_reg <= job_n - ONE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (close_user) begin
      held_last_reg <= s_axis_tlast;
      held_data_reg <= s_axis_tdata[2*SYM_W-1:0];
    end
  end

  // Load result, one pulse per frame. It comes in the cycle of the last write so the
  // queue and the fill half move on in time for the next frame after one idle cycle.
  assign load_done = done;
  assign load_len_err = done_len_err;
  assign load_dropped = open_frame ? job_marked : drop_reg;
  assign load_half = half_reg;
  assign len_err_event = done && done_len_err;

endmodule
