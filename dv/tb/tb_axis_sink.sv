// Page buffer model: output stream sink with backpressure and protocol checks
module tb_axis_sink (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  int unsigned        seed,
    input  int unsigned        stall_per_mille,
    input  int unsigned        long_count,
    input  int unsigned        long_min,
    input  int unsigned        long_max,
    input  int unsigned        start_cycle,
    input  logic        [63:0] s_tdata,
    input  logic               s_tvalid,
    output logic               s_tready,
    input  logic               s_tlast,
    input  logic               s_tuser
);
  import tb_pkg::*;

  tb_rng              rng;
  int unsigned        hold;
  logic               pending;
  logic        [65:0] pending_beat;

  // Backpressure
  initial begin
    s_tready = 1'b0;
    hold = 0;
    wait (start);
    rng = new(seed, 2);
    forever begin
      @(negedge clk);
      if (tb_pkg::cycle < start_cycle) begin
        s_tready = 1'b0;
      end else if (hold > 0) begin
        hold--;
        s_tready = 1'b0;
      end else if (rng.rare(long_count)) begin
        hold = rng.range(long_min, long_max);
        note($sformatf("page buffer stalls for %0d cycles", hold));
        s_tready = 1'b0;
      end else begin
        s_tready = !rng.chance(stall_per_mille);
      end
    end
  end

  // A beat offered and not taken must stay as it is until it transfers.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else begin
      if (pending) begin
        if (!s_tvalid) fail("m_axis_tvalid dropped before its beat transferred");
        else if ({s_tuser, s_tlast, s_tdata} !== pending_beat)
          fail($sformatf("m_axis beat changed while stalled: %h -> %h", pending_beat, {s_tuser, s_tlast, s_tdata}));
      end
      pending <= s_tvalid && !s_tready;
      pending_beat <= {s_tuser, s_tlast, s_tdata};
      // Data is compared at the transfer, so only the controls are checked here.
      if ($isunknown(s_tvalid) || (s_tvalid && $isunknown({s_tuser, s_tlast}))) fail("m_axis control carries X");
    end
  end

endmodule
