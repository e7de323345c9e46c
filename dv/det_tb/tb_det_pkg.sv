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

  // Bound stage monitors, and the end of the run at which they close their books
  int unsigned stage_monitors = 0;
  int unsigned llr_writes_checked = 0;
  event finish_event;

endpackage
