// Causes of every input stall and output idle cycle of the read detector
module tb_det_stall_monitor (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic        s_tvalid,
    input logic        s_tready,
    input logic        s_tlast,
    input logic        s_tuser,
    input logic        m_tvalid,
    input logic        m_tready,
    input logic        m_tlast,
    input logic        stripe_done,
    input logic        raw_wr_ok,
    input logic        eq_start,
    input logic  [7:0] eq_start_stripe,
    input logic        eq_start_last,
    input logic        eq_rd_done
);
  import tb_pkg::*;
  import tb_det_pkg::*;

  localparam logic [9:0] SubmitWord = 10'h014;
  localparam logic [9:0] StatusWord = 10'h015;
  localparam int Contexts = 2;
  localparam int StatusDepth = 4;
  localparam int Rows = 4;
  localparam int RawSlots = 4;
  // A raw slot freed by the equalizer reaches the input's offer after the
  // sequencer's registered slot state and its registered offer.
  localparam int FreeLag = 2;
  localparam int SamplesPerBeat = 8;
  localparam int LlrsPerBeat = 12;
  // Hand-over of a raw slot at a stripe boundary, in cycles of s_axis_tready low
  localparam int HandOverMin = 4;
  localparam int HandOverMax = 5;
  // A page's context is free again two cycles after its last beat: its status is
  // queued with that beat and the context released in the cycle after.
  localparam int ContextFree = 2;
  // The last beat of a full status FIFO's waiting page is offered this many cycles
  // after the access phase of the STATUS read that makes room.
  localparam int StatusRoom = 2;
  // The interface does not bound how soon a page's last beat follows its close at
  // the input. We allow the close two cycles to reach the output (the close
  // pulse follows the closing beat by a cycle, and the output's beat comes
  // from a register).
  localparam int CloseLag = 2;
  // Idle cycles the output may take after its previous beat or after a cycle with
  // m_axis_tready low, ahead of a beat that opens a stripe or of the page's last
  // beat. The rate rule allows no idle cycle ahead of any other beat, whatever
  // m_axis_tready does.
  localparam int QuietMax = 3;
  // The interface does not bound how soon the beat that opens a stripe follows
  // the stripe's LLRs either. The output is started on the stripe once its slot
  // in the page's last ring is complete and the output is free, reads it in W
  // cycles and then sends it, a fixed latency that we allow here: W + ReadyLag
  // cycles after the last stage's wr_done of the stripe, and W + SentLag cycles
  // after the beat that opened the stripe before it left, whichever is later.
  // The output may also take QuietMax cycles after its last beat or after a cycle
  // with m_axis_tready low.
  localparam int ReadyLag = 16;
  localparam int SentLag = 8;

  typedef enum int {
    CauseNoJob,
    CauseContexts,
    CauseHandOver,
    CauseRingFull,
    CauseZeroFill,
    CauseHeld,
    CauseLate,
    Causes
  } cause_t;

  typedef enum int {
    IdleStripe,
    IdleClose,
    IdleStatus,
    IdleInside,
    IdleLate,
    Idles
  } idle_t;

  // Pages of the phase in opening order, which is also output order
  int unsigned order[$];
  bit loaded = 1'b0;

  // Input side
  int queued;
  int opened;
  bit page_open;
  bit held;
  bit held_last;
  int held_cycle;
  int unsigned in_page;
  int unsigned in_beats;
  int unsigned next_stripe;
  int boundary;
  bit boundary_open;
  int close_cycle[int];
  int unsigned stripe_page[$];
  int unsigned stripe_total[$];
  int unsigned stripe_count[$];
  bit stripe_early[$];
  bit no_slot;
  int slot_from;
  int cause_before;
  int stripes_done;
  int slots_released;
  int full_cycle;
  int fill_end;
  bit eq_last[$];
  int unsigned eq_stripe[$];
  int release_cycle[$];
  int released;

  // Output side
  int unsigned out_page;
  int unsigned out_beat;
  int level;
  int full_read;
  bit room_armed;
  bit room_waiting;

  // Output rate of the current page
  int last_beat_cycle;
  int beat_idle;
  int unsigned page_covered;
  int unsigned page_idle;
  int unsigned page_late;
  int page_longest;
  int page_first_late;
  int page_first_late_cycle;

  // Cycle in which the beat that opens each stripe of the current page left
  int open_sent[int];
  int offered_beat;
  int quiet_from;

  // Tallies for the report
  int unsigned stall_count[Causes];
  int unsigned idle_count[Idles];
  int unsigned tready_cycles = 0;
  int unsigned boundaries_checked = 0;
  int unsigned tail_cycles = 0;
  int unsigned tail_stalls = 0;
  int unsigned room_checked = 0;
  int unsigned inside_cycles = 0;
  int unsigned full_cycles = 0;
  int unsigned rate_cycles = 0;
  int unsigned rate_held = 0;
  int unsigned rate_idle = 0;
  int unsigned beats_covered = 0;
  int unsigned beats_late = 0;
  int unsigned beats_exempt = 0;
  int longest_idle = 0;
  int unsigned pages_out = 0;
  string late_pages[$];
  int unsigned openings_checked = 0;
  int unsigned last_beats_checked = 0;

  function automatic void restart();
    order.delete();
    foreach (pages[p]) if (pages[p].phase == tb_det_pkg::phase) order.push_back(p);
    queued = 0;
    opened = 0;
    page_open = 1'b0;
    held = 1'b0;
    held_last = 1'b0;
    held_cycle = -100;
    in_page = 0;
    in_beats = 0;
    next_stripe = 0;
    boundary = -100;
    boundary_open = 1'b0;
    close_cycle.delete();
    stripe_page.delete();
    stripe_total.delete();
    stripe_count.delete();
    stripe_early.delete();
    no_slot = 1'b1;
    slot_from = 0;
    cause_before = CauseNoJob;
    stripes_done = 0;
    slots_released = 0;
    full_cycle = -100;
    fill_end = -100;
    eq_last.delete();
    eq_stripe.delete();
    release_cycle.delete();
    released = 0;
    out_page = 0;
    out_beat = 0;
    level = 0;
    full_read = -100;
    room_armed = 1'b0;
    room_waiting = 1'b0;
    last_beat_cycle = 0;
    page_restart();
    open_sent.delete();
    offered_beat = -1;
    quiet_from = 0;
  endfunction

  function automatic int unsigned width_of(int unsigned position);
    return position < order.size() ? pages[order[position]].width : 32;
  endfunction

  function automatic int unsigned height_of(int unsigned position);
    return position < order.size() ? pages[order[position]].height : 4;
  endfunction

  function automatic int unsigned cells_of(int unsigned position);
    return width_of(position) * height_of(position);
  endfunction

  function automatic int unsigned stripes_of(int unsigned position);
    return (height_of(position) + Rows - 1) / Rows;
  endfunction

  // Last sample of stripe k of the page at position
  function automatic int unsigned stripe_end(int unsigned position, int unsigned k);
    int unsigned end_cell;
    end_cell = Rows * width_of(position) * (k + 1);
    return (end_cell < cells_of(position) ? end_cell : cells_of(position)) - 1;
  endfunction

  function automatic int unsigned stripe_of_cell(int unsigned position, int unsigned sample);
    return sample / width_of(position) / Rows;
  endfunction

  function automatic int unsigned out_beats_of(int unsigned position);
    return (cells_of(position) + LlrsPerBeat - 1) / LlrsPerBeat;
  endfunction

  // Stripe of output beat b: the stripe of its last LLR, which it waits for
  function automatic int unsigned stripe_of_beat(int unsigned position, int unsigned beat);
    int unsigned last_cell;
    last_cell = (beat + 1) * LlrsPerBeat - 1;
    if (last_cell >= cells_of(position)) last_cell = cells_of(position) - 1;
    return stripe_of_cell(position, last_cell);
  endfunction

  // Beat b holds the first cell of a stripe (cell 4 s W)
  function automatic bit holds_stripe_start(int unsigned position, int unsigned beat);
    int unsigned first_cell;
    int unsigned last_cell;
    first_cell = beat * LlrsPerBeat;
    last_cell = first_cell + LlrsPerBeat - 1;
    if (last_cell >= cells_of(position)) last_cell = cells_of(position) - 1;
    if (first_cell % (Rows * width_of(position)) == 0) return 1'b1;
    return stripe_of_cell(position, first_cell) != stripe_of_cell(position, last_cell);
  endfunction

  // Beats that m_axis_tvalid must not wait for: all but the page's first and last
  // beats and those that hold a stripe's first cell
  function automatic bit rate_covered(int unsigned position, int unsigned beat);
    if (beat == 0 || beat + 1 >= out_beats_of(position)) return 1'b0;
    return !holds_stripe_start(position, beat);
  endfunction

  function automatic int unsigned covered_beats_of(int unsigned position);
    int unsigned count;
    count = 0;
    for (int unsigned beat = 0; beat < out_beats_of(position); beat++) if (rate_covered(position, beat)) count++;
    return count;
  endfunction

  function automatic void page_restart();
    beat_idle = 0;
    page_covered = 0;
    page_idle = 0;
    page_late = 0;
    page_longest = 0;
    page_first_late = -1;
    page_first_late_cycle = 0;
  endfunction

  function automatic bit opens_stripe(int unsigned position, int unsigned beat);
    return beat == 0 || stripe_of_beat(position, beat) != stripe_of_beat(position, beat - 1);
  endfunction

  // Last cycle in which the output may still be idle ahead of the beat that opens
  // stripe k, or -1 while the page's last stage has not written the stripe
  function automatic int stripe_due(int unsigned position, int unsigned k);
    longint key;
    int ready;
    int free;
    key = stripe_key(order[position], pages[order[position]].stages, k);
    if (!llr_complete.exists(key) || !open_sent.exists(k - 1)) return -1;
    ready = llr_complete[key] + ReadyLag;
    free = open_sent[k-1] + SentLag;
    return (ready > free ? ready : free) + width_of(position);
  endfunction

  function automatic int contexts_held(int now);
    while (release_cycle.size() > 0 && release_cycle[0] + ContextFree <= now) begin
      void'(release_cycle.pop_front());
      released++;
    end
    return opened - released;
  endfunction

  // Every stripe of the open page is in, so the beats until its close are dropped
  // or held and need no room in the raw ring.
  function automatic bit page_tail();
    return page_open && next_stripe >= stripes_of(in_page);
  endfunction

  function automatic bit filling();
    foreach (stripe_early[i]) if (stripe_early[i]) return 1'b1;
    return 1'b0;
  endfunction

  // A page enters the stripe bookkeeping when its first beat is taken or held
  function automatic void track_stripes(int unsigned position);
    stripe_page.push_back(position);
    stripe_total.push_back(stripes_of(position));
    stripe_count.push_back(0);
    stripe_early.push_back(1'b0);
  endfunction

  function automatic void close_page(int now, bit early);
    page_open = 1'b0;
    close_cycle[in_page] = now;
    if (early) stripe_early[stripe_early.size()-1] = 1'b1;
  endfunction

  function automatic void open_page(int now, string how);
    if (queued <= 0) fail($sformatf("%s at cycle %0d with no job queued", how, now));
    else if (contexts_held(now) >= Contexts) fail($sformatf("%s at cycle %0d with both contexts held", how, now));
    queued--;
    opened++;
  endfunction

  // A held beat that also carries tlast opens and closes its page without a rise of
  // s_axis_tready, so its page counts as opened once its zero fill is done.
  function automatic void open_held(int now);
    held = 1'b0;
    open_page(now, "the held beat opened its page");
    page_open = !held_last;
    in_beats = 1;
    next_stripe = 0;
    if (held_last) close_cycle[in_page] = now;
  endfunction

  // Causes of a low s_axis_tready in cycle now, from the state before its edge
  function automatic int stall_cause(int now);
    if (!page_open && queued <= 0) return CauseNoJob;
    if (!page_open && contexts_held(now) >= Contexts) return CauseContexts;
    if (filling() || now < fill_end + HandOverMax) return CauseZeroFill;
    // The input takes a cycle to turn a held beat into its page's first beat.
    if (held && now == held_cycle + 1) return CauseHeld;
    if (now > boundary && now <= boundary + HandOverMax) return CauseHandOver;
    if (no_slot && full_cycle + FreeLag >= now) return CauseRingFull;
    return Causes;
  endfunction

  always @(posedge clk) begin
    int now;
    int cause;
    bit accept;
    bit submit;
    bit status_read;
    int unsigned position;
    bit opening;
    bit last_beat;
    int unsigned stripe;
    int due;

    now = tb_pkg::cycle;
    if (!rst_n) begin
      loaded = 1'b0;
    end else begin
      if (!loaded) begin
        restart();
        loaded = 1'b1;
      end
      accept = s_tvalid && s_tready;
      submit = psel && penable && pready && pwrite && paddr[11:2] == SubmitWord && pslverr === 1'b0;
      status_read = psel && penable && pready && !pwrite && paddr[11:2] == StatusWord;

      // The held beat opened its page in the cycle before s_axis_tready rose.
      if (held && s_tready) open_held(now);

      // Raw ring full: every slot holds a complete stripe that the equalizer has not
      // released. A stripe's slot is released once the equalizer has read the next
      // stripe, or the stripe itself if it is the page's last.
      if (stripes_done - slots_released >= RawSlots) begin
        full_cycle = now;
        full_cycles++;
      end

      // Input stalls. s_axis_tready comes from a register, so a cause of the cycle
      // before also explains a stall, except the hand-over, whose length the
      // interface gives at the port.
      cause = stall_cause(now);
      if (!s_tready && page_tail()) begin
        tail_stalls++;
        fail($sformatf(
             "s_axis_tready low at cycle %0d after the last stripe of a page that is still open (stripe boundary at %0d)",
             now,
             boundary
             ));
      end else if (!s_tready) begin
        tready_cycles++;
        if (cause != Causes) stall_count[cause]++;
        else if (cause_before != Causes && cause_before != CauseHandOver) stall_count[CauseLate]++;
        else
          fail($sformatf(
               "s_axis_tready low at cycle %0d with no cause: page %s, %0d jobs queued, %0d contexts held, last stripe boundary at %0d",
               now,
               page_open ? "open" : "not open",
               queued,
               contexts_held(now),
               boundary
               ));
      end
      if (page_tail()) tail_cycles++;
      cause_before = page_tail() ? Causes : cause;
      // The last stripe of a page that stays open needs no new slot, because the
      // beats after it are dropped or held, so it is checked as the page's tail above.
      if (now > boundary && now <= boundary + HandOverMin && !boundary_open) begin
        if (s_tready) fail($sformatf("s_axis_tready high at cycle %0d, %0d after the stripe boundary at %0d", now,
                                     now - boundary, boundary));
        if (now == boundary + HandOverMin) boundaries_checked++;
      end

      // Beats taken
      if (accept) begin
        if (page_open && s_tuser) begin
          // A tuser beat closes the page as an early tlast would and is held.
          close_page(now, in_beats * SamplesPerBeat < cells_of(in_page));
          in_page++;
          held = 1'b1;
          held_last = s_tlast;
          held_cycle = now;
          track_stripes(in_page);
          if (s_tlast) stripe_early[stripe_early.size()-1] = 1'b1;
        end else if (page_open) begin
          if (in_beats * SamplesPerBeat <= stripe_end(in_page, next_stripe) && next_stripe < stripes_of(in_page)
              && stripe_end(in_page, next_stripe) < (in_beats + 1) * SamplesPerBeat) begin
            boundary = now;
            next_stripe++;
          end
          in_beats++;
          if (s_tlast) close_page(now, in_beats * SamplesPerBeat < cells_of(in_page));
          if (boundary == now) boundary_open = next_stripe == stripes_of(in_page) && page_open;
        end else begin
          if (!s_tuser) begin
            if (queued <= 0) fail($sformatf("s_axis took a beat at cycle %0d with no page open and no job queued", now));
            else if (contexts_held(now) >= Contexts)
              fail($sformatf("s_axis took a beat at cycle %0d with no page open and both contexts held", now));
          end else begin
            if (opened > 0) in_page++;
            open_page(now, "s_axis took a first beat");
            track_stripes(in_page);
            page_open = 1'b1;
            in_beats = 1;
            next_stripe = 0;
            if (s_tlast) close_page(now, SamplesPerBeat < cells_of(in_page));
          end
        end
      end

      // Raw slots released by the equalizer
      if (eq_start) begin
        eq_stripe.push_back(eq_start_stripe);
        eq_last.push_back(eq_start_last);
      end
      if (eq_rd_done) begin
        if (eq_stripe.size() == 0) fail($sformatf("equalizer rd_done at cycle %0d with no stripe started", now));
        else begin
          slots_released += int'(eq_stripe[0] > 0) + int'(eq_last[0]);
          void'(eq_stripe.pop_front());
          void'(eq_last.pop_front());
        end
      end
      // The input holds no raw slot from its stripe_done until raw_wr_ok is seen from
      // the cycle after it.
      if (stripe_done) begin
        stripes_done++;
        if (stripe_total.size() == 0) fail($sformatf("stripe_done at cycle %0d with no stripe outstanding", now));
        else begin
          stripe_count[0]++;
          // The last stripe of a zero fill ends inside the input, and its slot is
          // handed over as at a boundary seen at the port, counted from its last
          // write in the cycle before stripe_done.
          if (stripe_count[0] == stripe_total[0]) begin
            if (stripe_early[0]) fill_end = now;
            if (held && held_last && stripe_page[0] == in_page) open_held(now);
            void'(stripe_page.pop_front());
            void'(stripe_total.pop_front());
            void'(stripe_count.pop_front());
            void'(stripe_early.pop_front());
          end
        end
        no_slot = 1'b1;
        slot_from = now + 1;
      end else if (no_slot && now >= slot_from && raw_wr_ok) no_slot = 1'b0;
      if (submit) queued++;

      // Output idles inside a page
      position = out_page;
      if (out_beat > 0 && position < order.size()) begin
        inside_cycles++;
        opening = opens_stripe(position, out_beat);
        stripe = stripe_of_beat(position, out_beat);
        due = opening ? stripe_due(position, stripe) : -1;
        last_beat = out_beat == out_beats_of(position) - 1;
        if (!m_tvalid) begin
          if (opening && (due < 0 || now <= due)) idle_count[IdleStripe]++;
          else if (last_beat && (!close_cycle.exists(position) || close_cycle[position] + CloseLag >= now))
            idle_count[IdleClose]++;
          else if (last_beat && (level >= StatusDepth || now <= full_read + StatusRoom - 1)) idle_count[IdleStatus]++;
          else if (now <= quiet_from + QuietMax) idle_count[opening ? IdleStripe : IdleInside]++;
          else if (opening) begin
            idle_count[IdleLate]++;
            fail($sformatf(
                 "m_axis idle at cycle %0d ahead of beat %0d, which opens stripe %0d of page %0d of the phase (W = %0d, S = %0d): its LLRs were complete at cycle %0d and the beat that opened the stripe before left at cycle %0d, so it was due by cycle %0d",
                 now,
                 out_beat,
                 stripe,
                 position,
                 width_of(position),
                 pages[order[position]].stages,
                 llr_complete[stripe_key(order[position], pages[order[position]].stages, stripe)],
                 open_sent[stripe-1],
                 due + 1
                 ));
          end else if (last_beat) begin
            idle_count[IdleLate]++;
            fail($sformatf(
                 "m_axis idle at cycle %0d ahead of the last beat of page %0d of the phase, which the input closed at cycle %0d, with room in the status FIFO",
                 now,
                 position,
                 close_cycle[position]
                 ));
          end else idle_count[IdleInside]++;
        end else if ((opening && due >= 0) || last_beat) begin
          if (offered_beat != out_beat) begin
            offered_beat = out_beat;
            if (opening && due >= 0) openings_checked++;
            if (last_beat) last_beats_checked++;
          end
        end
      end

      // Output rate, in every cycle between a page's first and last beat
      begin : rate
        bit beat;
        beat = m_tvalid && m_tready && position < order.size();
        if (out_beat > 0 && position < order.size() && rate_covered(position, out_beat)) begin
          rate_cycles++;
          if (!m_tready) rate_held++;
          if (!m_tvalid) begin
            rate_idle++;
            page_idle++;
            beat_idle++;
            if (beat_idle > longest_idle) longest_idle = beat_idle;
            if (beat_idle > page_longest) page_longest = beat_idle;
            if (beat_idle == 1) begin
              if (page_first_late < 0) begin
                page_first_late = out_beat;
                page_first_late_cycle = now;
              end
              fail($sformatf(
                   "m_axis_tvalid low at cycle %0d with m_axis_tready %s ahead of beat %0d of case page %0d (H = %0d, W = %0d, S = %0d), which holds no stripe's first cell and is not the page's last: beat %0d left at cycle %0d",
                   now,
                   m_tready ? "high" : "low",
                   out_beat,
                   order[position],
                   height_of(position),
                   width_of(position),
                   pages[order[position]].stages,
                   out_beat - 1,
                   last_beat_cycle
                   ));
            end
          end
          if (beat) begin
            beats_covered++;
            page_covered++;
            if (beat_idle > 0) begin
              beats_late++;
              page_late++;
            end
          end
        end else if (beat && out_beat > 0) beats_exempt++;
        if (beat) begin
          last_beat_cycle = now;
          beat_idle = 0;
        end
        if (beat && out_beat == out_beats_of(position) - 1) begin
          pages_out++;
          if (page_covered != covered_beats_of(position))
            fail($sformatf(
                 "the output rate covered %0d beats of case page %0d (H = %0d, W = %0d, S = %0d), which has %0d beats that may not wait",
                 page_covered,
                 order[position],
                 height_of(position),
                 width_of(position),
                 pages[order[position]].stages,
                 covered_beats_of(position)
                 ));
          if (page_late > 0)
            late_pages.push_back($sformatf(
                "m_axis rate of case page %0d (H = %0d, W = %0d, S = %0d): %0d of %0d beats late, %0d idle cycles, longest idle run %0d, first ahead of beat %0d at cycle %0d",
                order[position], height_of(position), width_of(position), pages[order[position]].stages, page_late,
                page_covered, page_idle, page_longest, page_first_late, page_first_late_cycle));
          page_restart();
        end
      end

      // Last beat and the status FIFO
      if (room_armed && now == full_read + StatusRoom) begin
        room_armed = 1'b0;
        if (room_waiting) begin
          room_checked++;
          if (!m_tvalid)
            fail($sformatf(
                 "the last beat held by a full status FIFO was not offered at cycle %0d, two after the STATUS read at %0d",
                 now,
                 full_read
                 ));
        end
      end
      if (m_tvalid && m_tlast && position < order.size()) begin
        if (level >= StatusDepth) fail($sformatf("last beat offered at cycle %0d with the status FIFO full", now));
        else if (now == full_read + StatusRoom - 1)
          fail($sformatf("last beat offered at cycle %0d, one after the STATUS read of a full FIFO", now));
      end

      // A STATUS read of a full FIFO, with every beat but the last sent before it
      if (status_read) begin
        if (level >= StatusDepth) begin
          full_read = now;
          room_armed = 1'b1;
          room_waiting = position < order.size() && out_beat > 0 && out_beat == out_beats_of(position) - 1
              && close_cycle.exists(position) && close_cycle[position] + CloseLag < now;
        end
        if (prdata[31]) level--;
      end

      if ((m_tvalid && m_tready) || !m_tready) quiet_from = now;
      if (m_tvalid && m_tready && position < order.size()) begin
        if (opens_stripe(position, out_beat)) open_sent[stripe_of_beat(position, out_beat)] = now;
        if (out_beat == out_beats_of(position) - 1) begin
          if (!close_cycle.exists(position) || close_cycle[position] >= now)
            fail($sformatf("last beat of page %0d left at cycle %0d before the input closed the page", position, now));
          release_cycle.push_back(now);
          out_page++;
          out_beat = 0;
          level++;
          open_sent.delete();
          offered_beat = -1;
        end else out_beat++;
      end
    end
  end

  function automatic void report();
    $display(
        "s_axis_tready low in %0d cycles: no job %0d, contexts %0d, stripe hand-over %0d, raw ring full %0d (%0d cycles full), zero fill %0d, held beat %0d, one cycle late %0d; %0d stripe boundaries checked; low in %0d of %0d cycles after the last stripe of a page still open",
        tready_cycles, stall_count[CauseNoJob], stall_count[CauseContexts], stall_count[CauseHandOver],
        stall_count[CauseRingFull], full_cycles, stall_count[CauseZeroFill], stall_count[CauseHeld], stall_count[CauseLate],
        boundaries_checked, tail_stalls, tail_cycles);
    $display(
        "m_axis idle inside pages: %0d of %0d cycles, before a new stripe %0d, page close %0d, status FIFO %0d, inside a stripe %0d, late %0d; %0d stripe openings and %0d last beats timed, %0d last beats timed after a full FIFO",
        idle_count[IdleStripe] + idle_count[IdleClose] + idle_count[IdleStatus] + idle_count[IdleInside]
        + idle_count[IdleLate], inside_cycles, idle_count[IdleStripe], idle_count[IdleClose], idle_count[IdleStatus],
        idle_count[IdleInside], idle_count[IdleLate], openings_checked, last_beats_checked, room_checked);
    foreach (late_pages[i]) $display("%s", late_pages[i]);
    $display(
        "rate: %0d cycles checked inside pages, %0d of them with m_axis_tready low, %0d with m_axis_tvalid low; %0d beats covered, %0d of them late, longest idle run %0d; %0d beats opening a stripe or ending a page not checked; %0d pages out",
        rate_cycles, rate_held, rate_idle, beats_covered, beats_late, longest_idle, beats_exempt, pages_out);
    // Every legal page has beats that may not wait, so a case whose pages left
    // must have checked cycles.
    if (pages_out > 0 && (rate_cycles == 0 || beats_covered == 0))
      fail($sformatf("the output rate checked no cycle in %0d pages", pages_out));
  endfunction

endmodule
