// Checkers of a ring: one request a slot a cycle, and slots inside the ring
module tsr_det_ring_sva #(
    parameter SLOTS = 8,
    parameter SLOT_W = 3,
    parameter WR_PORTS = 1,
    parameter RD_PORTS = 1
) (
    input clk,
    input rst_n,
    input [RD_PORTS-1:0] rd_en,
    input [RD_PORTS*SLOT_W-1:0] rd_slot,
    input [WR_PORTS-1:0] wr_en,
    input [WR_PORTS*SLOT_W-1:0] wr_slot
);

  // Requests of every slot in this cycle
  int   requests [SLOTS];
  logic bad_slot;

  always_comb begin
    bad_slot = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      requests[s] = 0;
    end
    for (int p = 0; p < RD_PORTS; p++) begin
      if (rd_en[p]) begin
        if (rd_slot[p*SLOT_W+:SLOT_W] < SLOTS) begin
          requests[rd_slot[p*SLOT_W+:SLOT_W]]++;
        end else begin
          bad_slot = 1'b1;
        end
      end
    end
    for (int p = 0; p < WR_PORTS; p++) begin
      if (wr_en[p]) begin
        if (wr_slot[p*SLOT_W+:SLOT_W] < SLOTS) begin
          requests[wr_slot[p*SLOT_W+:SLOT_W]]++;
        end else begin
          bad_slot = 1'b1;
        end
      end
    end
  end

  generate
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      a_one_request :
      assert property (@(posedge clk) disable iff (!rst_n) requests[s] <= 1)
      else $error("ring slot %0d takes more than one request in a cycle", s);
    end
  endgenerate

  a_slot_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_slot)
  else $error("ring request names a slot past the ring");

  a_known_requests :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_en, wr_en}))
  else $error("ring request enables unknown");

endmodule

bind tsr_det_ring tsr_det_ring_sva #(
    .SLOTS(SLOTS),
    .SLOT_W(SLOT_W),
    .WR_PORTS(WR_PORTS),
    .RD_PORTS(RD_PORTS)
) u_ring_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd_en(rd_en),
    .rd_slot(rd_slot),
    .wr_en(wr_en),
    .wr_slot(wr_slot)
);
