// Shared state of the retry engine's testbench
package tb_retry_pkg;

  // A stream beat as the case files hold it: {tuser, tlast, tdata}
  typedef logic [65:0] beat_t;

  // Set by the host at the end of the script
  bit script_done = 1'b0;

  // Input: the beats of stream.hex and the ones handed to the source
  beat_t stream[$];
  int unsigned send_list[$];
  int unsigned stall_mode = 1;

  // Beats transferred, and beats that a reset took off the source before they transferred
  int unsigned beats_in = 0;
  int unsigned beats_abandoned = 0;

  // Output beats received, expected beats in all and still to come (neither received nor dropped at
  // a reset or by a close beat), and the sink's backpressure mode
  int unsigned beats_out = 0;
  int unsigned expect_beats = 0;
  int unsigned expect_beats_left = 0;
  int unsigned sink_mode = 2;

  // Consecutive quiescent cycles, as the quiet command counts them
  int unsigned quiet_cycles = 0;

  // A reset whose next APB transfer overlaps it: the cycles of the rising edges that pull rst_n low
  // and release it (as the source reads the count at those edges), and the first cycle after the
  // reset. The source offers its next beat in that first cycle, and the transfer must complete in
  // it.
  bit reset_overlap = 1'b0;
  int unsigned reset_start_edge = 0;
  int unsigned reset_release_edge = 0;
  int unsigned reset_first_cycle = 0;

  // Cycle of the last change of either stream's mode or of a reset. The budget checks of the
  // figures hold only for a window that starts after it.
  int unsigned mode_change_cycle = 0;

  // Page starts at the input and the beats of each page, for the throughput figure
  int unsigned page_start_cycle[$];
  int unsigned page_beats[$];

  // Page starts at the output and the beats of each output page, for a READOUT's throughput
  int unsigned out_page_start_cycle[$];
  int unsigned out_page_beats[$];

  // Input transfers and first output valid cycles since the last measure command
  int unsigned window_start = 0;
  int unsigned window_in[$];
  int unsigned window_out[$];

  // RAM macros: each wrapper's scope, and each macro's wrapper index
  string wrapper_scope[$];
  string macro_scope[$];
  int macro_wrapper[$];

  // Chip enables at every macro pin, and buffer accesses, since time zero
  longint unsigned chip_enables = 0;
  longint unsigned buffer_reads = 0;
  longint unsigned buffer_writes = 0;

  // Enables of each macro in the current cycle, gathered at the rising edge and judged at the
  // falling edge
  logic macro_ce[int];
  logic macro_we[int];
  logic [10:0] macro_addr[int];

  // Register probes: the scope of each unit outside the host interface, the FIFOs and RAM macros
  // found inside them, and the cycles in which any of their registers changed, with the last
  // change seen
  string unit_scope[$];
  int unsigned watched_fifos = 0;
  int unsigned watched_macros = 0;
  longint unsigned register_change_cycles = 0;
  bit change_seen = 1'b0;
  int unsigned last_change_cycle = 0;
  string last_change_scope = "";

  function automatic void register_changed(string scope);
    if (!change_seen || last_change_cycle != tb_pkg::cycle) register_change_cycles++;
    change_seen = 1'b1;
    last_change_cycle = tb_pkg::cycle;
    last_change_scope = scope;
  endfunction

  function automatic string parent_scope(string path);
    for (int i = path.len() - 1; i > 0; i--) begin
      if (path[i] == ".") return path.substr(0, i - 1);
    end
    return path;
  endfunction

  function automatic bit scope_contains(string outer, string inner);
    if (inner.len() <= outer.len()) return 1'b0;
    return inner.substr(0, outer.len() - 1) == outer && inner[outer.len()] == ".";
  endfunction

  // The wrapper of a macro is the innermost wrapper whose scope holds it
  function automatic int wrapper_of(string scope);
    int best = -1;
    foreach (wrapper_scope[w]) begin
      if (scope_contains(
              wrapper_scope[w], scope
          ) && (best < 0 || wrapper_scope[w].len() > wrapper_scope[best].len()))
        best = w;
    end
    return best;
  endfunction

  function automatic bit inside_unit(string scope);
    foreach (unit_scope[u]) if (scope_contains(unit_scope[u], scope)) return 1'b1;
    return 1'b0;
  endfunction

  // Hex field of a case file, with or without 0x
  // string::atohex gives 32 bits only, so a beat goes through $sscanf.
  function automatic logic [63:0] hex_value(string text);
    logic [63:0] value = '0;
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X"))
      text = text.substr(2, text.len() - 1);
    void'($sscanf(text, "%h", value));
    return value;
  endfunction

  function automatic bit is_hex(string text);
    if (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X"))
      text = text.substr(2, text.len() - 1);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (!(text[i] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit is_decimal(string text);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (!(text[i] inside {["0" : "9"]})) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void split_words(string text, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      // Carriage return as a number, since SystemVerilog strings have no escape for it
      if (text[i] == " " || text[i] == "\n" || text[i] == 8'd13 || text[i] == "\t") begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else word = {word, string'(text[i])};
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  function automatic bit is_flag(string text);
    return text == "0" || text == "1";
  endfunction

  // Beat line "<tuser> <tlast> <tdata>"; returns 0 when the line is not one
  function automatic bit parse_beat(string words[$], output beat_t beat);
    beat = '0;
    if (words.size() != 3 || !is_flag(
            words[0]
        ) || !is_flag(
            words[1]
        ) || !is_hex(
            words[2]
        ) || words[2].len() > 18)
      return 1'b0;
    beat = {words[0] == "1", words[1] == "1", hex_value(words[2])};
    return 1'b1;
  endfunction

  function automatic string beat_text(beat_t beat);
    return $sformatf("%0d %0d %016h", beat[65], beat[64], beat[63:0]);
  endfunction

endpackage
