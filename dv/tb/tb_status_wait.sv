// Status beat held by a full status queue, checked at the ports
module tb_status_wait (
    input  logic               clk,
    input  logic               rst_n,
    input  logic        [11:0] paddr,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic               pready,
    input  logic        [31:0] prdata,
    input  logic               m_tvalid,
    input  logic               m_tready,
    input  logic               m_tlast,
    input  logic               m_tuser,
    input  logic               status_next,
    output int unsigned        reads_checked
);
  import tb_pkg::*;

  localparam logic [9:0] StatusWord = 10'h00C;
  localparam int StatusDepth = 8;
  // The interface lets the waiting beat transfer from the second cycle after the read.
  localparam int BeatDelay = 2;

  // Queue level from the ports: a status beat queues its word in the next cycle and
  // a read that returns VALID pops one. The words of aborted jobs come without a
  // beat and are not counted, so the count never exceeds the real level and a
  // count of eight means the queue is full.
  int level = 0;
  bit beat_before = 1'b0;
  int unsigned last_data_cycle = 0;
  bit data_seen = 1'b0;

  bit armed = 1'b0;
  bit waiting = 1'b0;
  int unsigned read_cycle = 0;
  bit late = 1'b0;

  initial reads_checked = 0;

  always @(posedge clk) begin
    bit read;
    bit beat;
    int unsigned since;

    if (!rst_n) begin
      level = 0;
      beat_before = 1'b0;
      data_seen = 1'b0;
      armed = 1'b0;
      late = 1'b0;
    end else begin
      read = psel && penable && pready && !pwrite && paddr[11:2] == StatusWord;
      beat = m_tvalid && m_tready && m_tlast && m_tuser;

      // Beat timing after an earlier read of a full queue
      if (armed) begin
        since = tb_pkg::cycle - read_cycle;
        if (beat && since < BeatDelay)
          fail($sformatf(
               "status beat transferred at cycle %0d, %0d after the STATUS read of a full queue at %0d, expected from %0d",
               tb_pkg::cycle,
               since,
               read_cycle,
               read_cycle + BeatDelay
               ));
        if (since == BeatDelay) begin
          armed = 1'b0;
          if (waiting && m_tready) begin
            reads_checked++;
            if (!beat) begin
              fail($sformatf(
                   "status beat waiting at the STATUS read of a full queue at cycle %0d: expected at cycle %0d with m_axis_tready high, not transferred",
                   read_cycle,
                   read_cycle + BeatDelay
                   ));
              late = 1'b1;
            end
          end
        end
      end
      if (late && beat) begin
        note($sformatf("the late status beat transferred at cycle %0d, %0d after the read", tb_pkg::cycle,
                       tb_pkg::cycle - read_cycle));
        late = 1'b0;
      end

      // A read of a full queue, with the frame's data beats all sent before it
      if (read && level >= StatusDepth) begin
        armed = 1'b1;
        read_cycle = tb_pkg::cycle;
        waiting = status_next && data_seen && last_data_cycle < tb_pkg::cycle;
        note($sformatf("STATUS read of a full queue at cycle %0d, status beat %s", read_cycle,
                       waiting ? "waiting" : "not yet waiting"));
      end

      if (m_tvalid && m_tready && !m_tlast) begin
        last_data_cycle = tb_pkg::cycle;
        data_seen = 1'b1;
      end
      level = level + int'(beat_before) - int'(read && prdata[31]);
      beat_before = beat;
    end
  end

endmodule
