// Page buffer model: output stream sink with backpressure and protocol checks
module tb_det_sink (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    input  int unsigned        mode,
    input  int unsigned        stall_per_mille,
    input  int unsigned        long_count,
    input  int unsigned        long_min,
    input  int unsigned        long_max,
    input  logic        [63:0] s_tdata,
    input  logic               s_tvalid,
    output logic               s_tready,
    input  logic               s_tlast,
    input  logic               s_tuser
);
  import tb_pkg::*;

  localparam int ModeNone = 0;
  localparam int ModeRandom = 1;
  localparam int ModeLong = 2;
  localparam int ModeToggle = 3;

  tb_rng              rng;
  int unsigned        hold;
  bit                 first_stalled = 1'b0;
  int unsigned        reset_age = 0;
  logic               pending;
  logic        [65:0] pending_beat;

  // Backpressure
  initial begin
    s_tready = 1'b0;
    hold = 0;
    wait (start);
    rng = new(seed, 2);
    forever begin
      @(posedge clk);
      case (mode)
        ModeNone: s_tready <= 1'b1;
        ModeToggle: s_tready <= !s_tready;
        ModeLong: begin
          if (s_tvalid && s_tready && s_tlast) first_stalled = 1'b0;
          if (hold > 0) begin
            hold--;
            s_tready <= 1'b0;
          end else if (rng.rare(long_count) || (s_tvalid && s_tuser && !first_stalled)) begin
            // Every page meets one long stall near its first beat, the rest fall at random.
            first_stalled = 1'b1;
            hold = rng.range(long_min, long_max);
            note($sformatf("page buffer stalls for %0d cycles", hold));
            s_tready <= 1'b0;
          end else begin
            s_tready <= !rng.chance(stall_per_mille);
          end
        end
        default: s_tready <= !rng.chance(stall_per_mille);
      endcase
    end
  end

  // A beat offered and not taken must stay as it is until it transfers.
  always @(posedge clk) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
    if (!rst_n) begin
      pending <= 1'b0;
      if (reset_age >= 1 && s_tvalid !== 1'b0) fail("m_axis_tvalid is not low in reset");
    end else begin
      if (pending) begin
        if (!s_tvalid) fail("m_axis_tvalid dropped before its beat transferred");
        else if ({s_tuser, s_tlast, s_tdata} !== pending_beat)
          fail($sformatf(
               "m_axis beat changed while stalled: %h -> %h",
               pending_beat,
               {
                 s_tuser, s_tlast, s_tdata
               }
               ));
      end
      pending <= s_tvalid && !s_tready;
      pending_beat <= {s_tuser, s_tlast, s_tdata};
      if ($isunknown(s_tvalid) || (s_tvalid && $isunknown({s_tuser, s_tlast, s_tdata})))
        fail("m_axis carries X");
    end
  end

endmodule
