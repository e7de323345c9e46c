// Scheduler checker: word latency of the engines, cycle budget of half-iterations and frames
`include "tsr_defs.vh"

module tsr_sched_fv_twin_sva #(
    parameter ENGINES = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] act_n,
    input logic [2:0] act_p,
    input logic [`TSR_HI_W-1:0] act_cap,
    input logic [`TSR_HI_W-1:0] hi,
    input logic frame_start,
    input logic half_start,
    input logic decoding,
    input logic disp_valid,
    input logic [ENGINES-1:0] disp_mask,
    input logic [ENGINES-1:0] eng_done
);

  localparam int SLOTS = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Budget: L = 2n + 100 (3n + 163 at p = 5), H = 1 + (G - 1) S + L + 4, a frame at most cap H
  int spacing;
  int latency;
  int groups;
  int half_bound;
  int frame_bound;

  always_comb begin
    spacing = (act_p == 3'd5) ? 126 : 63;
    latency = (act_p == 3'd5) ? 3 * int'(act_n) + 163 : 2 * int'(act_n) + 100;
    groups = (int'(act_n) + ENGINES - 1) / ENGINES;
    half_bound = 1 + (groups - 1) * spacing + latency + 4;
    frame_bound = int'(act_cap) * half_bound;
  end

  // Cycles since the frame and the half-iteration started
  int frame_age;
  int half_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_age <= 0;
      half_age  <= 0;
    end else begin
      if (frame_start) frame_age <= 1;
      else if (decoding) frame_age <= frame_age + 1;
      if (half_start) half_age <= 1;
      else if (decoding) half_age <= half_age + 1;
    end
  end

  a_half_bound :
  assert property (decoding |-> half_age <= half_bound)
  else $error("half-iteration %0d ran past its budget of %0d cycles", $sampled(hi), half_bound);

  a_frame_bound :
  assert property (decoding |-> frame_age <= frame_bound)
  else
    $error(
        "frame has run %0d cycles, the budget is %0d", $sampled(frame_age), $sampled(frame_bound)
    );

  a_cap :
  assert property (decoding |-> hi >= 1 && hi <= act_cap)
  else $error("half-iteration %0d beyond the cap %0d", $sampled(hi), $sampled(act_cap));

  // Age of every word in flight, per engine in dispatch order
  int cycle;
  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    int issued_at  [SLOTS];
    int flight;
    int oldest_age;

    assign oldest_age = (flight != 0) ? cycle - issued_at[0] : 0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flight <= 0;
      end else begin
        int next_flight;
        int next_issued [SLOTS];
        next_flight = flight;
        next_issued = issued_at;
        if (eng_done[e] && flight != 0) begin
          for (int i = 0; i < SLOTS - 1; i++) next_issued[i] = next_issued[i+1];
          next_flight--;
        end
        if (disp_valid && disp_mask[e] && next_flight < SLOTS) begin
          next_issued[next_flight] = cycle;
          next_flight++;
        end
        issued_at <= next_issued;
        flight <= next_flight;
      end
    end

    a_done_with_word :
    assert property (eng_done[e] |-> flight != 0)
    else $error("engine %0d done without a word in flight", e);

    a_done_after_stream :
    assert property (eng_done[e] |-> oldest_age >= int'(act_n))
    else
      $error(
          "engine %0d done %0d cycles after the dispatch, before the stream ended",
          e,
          $sampled(
              oldest_age
          )
      );

    a_done_in_time :
    assert property (flight != 0 |-> oldest_age <= latency)
    else
      $error(
          "engine %0d word in flight for %0d cycles, the word latency is %0d",
          e,
          $sampled(
              oldest_age
          ),
          $sampled(
              latency
          )
      );

    a_flight_slots :
    assert property (disp_valid && disp_mask[e] |-> flight - (eng_done[e] ? 1 : 0) < SLOTS)
    else $error("engine %0d has more than %0d words in flight", e, SLOTS);
  end

endmodule

bind tsr_scheduler tsr_sched_fv_twin_sva #(
    .ENGINES(ENGINES)
) u_sched_fv_twin_sva (
    .clk(clk),
    .rst_n(rst_n),
    .act_n(act_n_reg),
    .act_p(act_p_reg),
    .act_cap(act_cap_reg),
    .hi(hi_reg),
    .frame_start(frame_start),
    .half_start(half_start),
    .decoding(decoding),
    .disp_valid(disp_valid),
    .disp_mask(disp_mask),
    .eng_done(eng_done)
);
