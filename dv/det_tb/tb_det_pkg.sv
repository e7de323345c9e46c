// Shared state of the detector testbench: phases, progress counts, expected LLRs
package tb_det_pkg;

  // A block reset starts a new phase; every checker follows it.
  int unsigned phase = 0;

  // Progress seen at the ports, since time zero
  int unsigned in_beats = 0;
  int unsigned out_beats = 0;
  int unsigned gate = 0;

  // RAM chip enables while the idle window is open
  bit counting_enables = 1'b0;
  int unsigned ram_enables = 0;
  int unsigned ram_instances = 0;

  // RAM chip enables by ring out of reset, for the per-page power figure. Before the first reset
  // edge the units' enables are X, so that cycle is left out.
  bit design_out_of_reset = 1'b0;
  int unsigned ring_enables[string];

  function automatic bit path_has(string path, string part);
    for (int i = 0; i + part.len() <= path.len(); i++) begin
      if (path.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Ring of a RAM wrapper from its instance path: raw, z, llr1 to llr3 or output
  function automatic string ring_of(string path);
    if (path_has(path, "u_raw_ring")) return "raw";
    if (path_has(path, "u_z_ring")) return "z";
    for (int s = 0; s < 3; s++) begin
      if (path_has(path, $sformatf("g_llr_ring[%0d]", s))) return $sformatf("llr%0d", s + 1);
    end
    if (path_has(path, "u_output")) return "output";
    return "unknown";
  endfunction

  // Pages of the case, in submission order across phases
  typedef struct {
    int unsigned phase;
    int unsigned tag;
    int unsigned width;
    int unsigned height;
    int unsigned stages;
    int unsigned llr_base;
  } page_t;

  page_t pages[$];
  byte llr_store[$];

  // Per-stage LLR of page p, stage s (1 to 3), cell (r, c)
  function automatic byte expected_llr(int unsigned p, int unsigned s, int unsigned r,
                                       int unsigned c);
    page_t pg = pages[p];
    return llr_store[pg.llr_base+(s-1)*pg.height*pg.width+r*pg.width+c];
  endfunction

  // Pages of one phase that run stage s, in order
  function automatic void stage_pages(int unsigned ph, int unsigned s, ref int unsigned list[$]);
    list.delete();
    foreach (pages[p]) if (pages[p].phase == ph && pages[p].stages >= s) list.push_back(p);
  endfunction

  // Statuses read by the host, per page, so the LLR monitor knows which pages finished
  bit page_finished[int];

  // Cycle of each stage's wr_done for a stripe of a page, so the output's idle
  // cycles can be held against the time its LLRs were complete
  int llr_complete[longint];

  function automatic longint stripe_key(int unsigned p, int unsigned s, int unsigned k);
    return (longint'(p) * 4 + s) * 256 + k;
  endfunction

  // Bound stage monitors, and the end of the run at which they close their books
  int unsigned stage_monitors = 0;
  int unsigned llr_writes_checked = 0;
  event finish_event;

endpackage
