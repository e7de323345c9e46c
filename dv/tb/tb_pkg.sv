// Shared testbench helpers: failure log, stall generator and job bookkeeping
package tb_pkg;

  int unsigned error_count = 0;
  string first_error = "";
  int unsigned cycle = 0;

  // Abort outcome of each job, by case job index, as the job tracker resolved it
  localparam int AbortNone = 0;
  localparam int AbortWait = 1;
  localparam int AbortLoad = 2;
  localparam int AbortLoaded = 3;
  localparam int AbortDecode = 4;
  int abort_state[int];

  // Held frame beats and the cycles the timed tests align on, by job index
  int held_job = -1;
  int release_cycle[int];
  int drive_cycle[int];
  int pop_cycle[int];
  int end_cycle[int];
  int last_abort_write = -1;
  int last_abort_resolve = -1;

  // Per-phase progress seen at the ports and the contract probes
  int unsigned out_beats = 0;
  int unsigned status_pushes = 0;
  bit decoding_now = 1'b0;

  // Every checker reports through here; the verdict quotes the first reason.
  function automatic void fail(string reason);
    if (error_count == 0) first_error = reason;
    error_count++;
    if (error_count <= 50) $display("ERROR cycle %0d: %s", cycle, reason);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  function automatic int aborted_as(int job);
    return abort_state.exists(job) ? abort_state[job] : AbortNone;
  endfunction

  // xorshift32, so stalls repeat exactly in every simulator for one seed
  class tb_rng;
    int unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = seed * 32'h9e37_79b9 + stream * 32'h85eb_ca6b + 32'h2545_f491;
      if (state == 0) state = 32'h1234_5678;
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // true with a probability of per_mille / 1000
    function bit chance(int unsigned per_mille);
      return (next() % 1000) < per_mille;
    endfunction

    // true with a probability of count / 100000, for rare events
    function bit rare(int unsigned count);
      return (next() % 100000) < count;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction
  endclass

endpackage
