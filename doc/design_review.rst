Design review
=============

The decoder's plan was reviewed before design work by reviewers who had no part in it and worked concrete cases through it step by step. A second reading of the plan and the requirements added DR-6 and DR-7, and a review of the finished decoder's stream ports added DR-10. Each row gives the failing case found, its severity, the fix, and the test or run that covers it now.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - A lane that checks only the spare syndrome accepts non-codewords when the locator degree v is below t. At r = 5 the syndromes alpha^4, alpha^38, alpha^9, alpha^31, alpha^2 give v = 1 and pass the spare check, and S4 stays nonzero after the correction. At r = 3 the syndromes (0, alpha^k, 0) give v = 0 and the word is taken unchanged.
     - high
     - A lane is valid only if every Newton identity holds for j = v+1 to r, and for v = 0 only if every syndrome is zero ("Decoding algorithm", component decoding).
     - Lane testbench with the directed vectors of lane_directed.txt for r = 3, 5 and 7 and random vectors against galois (unit test lane). The lane checker asserts zero syndromes for every valid result in every test. The model's tests decode the same vectors.
   * - DR-2
     - The output and status of a frame read the active mode, which the next frame overwrites while the output still runs, so a frame of n = 63 could end after 29 rows with the next frame's tag and counts.
     - high
     - A frame record per decision half (tag, n, k, length error, aborted, half-iterations used, converged, failed words), written at decode end and released after the status push. The output reads only the record.
     - Top-level case p3_back_to_back_dr2: six back-to-back frames of different n, r and tags with the page buffer stalled for thousands of cycles, every beat and status checked.
   * - DR-3
     - An abort resolved against "the oldest job not finished decoding" lands twice on a draining job, marks a queue entry freed in the same cycle, or aborts a frame that is also output.
     - medium
     - The abort is a registered request resolved in the scheduler against the oldest job neither finished nor marked. The mark moves with the job, and a decode start or end in the same cycle takes effect first.
     - Scheduler unit testbench (aborts a few cycles apart, in the cycle of decode start and of decode end, with nothing to mark). Top-level cases p3_abort_twice, abort_at_decode_start, abort_at_decode_end, abort_states and abort_no_job, with a job tracker that resolves every abort by the specification. Formal proof of dispatch once and the barrier.
   * - DR-4
     - Three word-buffer slots hold four live words at n = 63 and II = 63. A soft output that read in degree order would read symbols 0 to 8 after the next word overwrote them.
     - medium
     - The soft output reads in stream order, within 3 II cycles of the write.
     - Engine checker that no word-buffer entry is overwritten before its soft-output read, active in every engine and top-level test. Engine tests at full rate with n = 63 for p = 3, 4 and 5.
   * - DR-5
     - The plan added a skid and a stall for two input symbols of a beat in one bank, a case that never occurs: for even n a beat never straddles a row, and for odd n the straddling pair's banks differ by n-2, which is odd.
     - medium
     - Skid and stall removed.
     - Input checker that the two writes of a beat use different banks, in every test, and its formal proof. Store unit testbench over every n mod 4 and several odd n.
   * - DR-6
     - After the block alone is reset in the middle of a page, the detector sends the rest of the old page. Without a frame start mark the input takes that tail as the next job's frame, and every later page leaves one tag off.
     - high
     - The input stream carries a start-of-frame mark in s_axis_tuser. With no frame open, the input discards beats until one carries the mark ("Interface specification", reset and input stream).
     - Top-level case reset_dr_tags (the block alone reset after beat 1,000 of a 63 x 63 page, the detector finishing the old page before A's and B's), p3_junk_before_tuser, and reset_loading, reset_decoding and reset_outputting.
   * - DR-7
     - A job aborted before its decode starts never reaches decode end, where frame records are written, so it posts no status, and taken literally it blocks the queue head.
     - medium
     - Every accepted job posts exactly one status in submission order. When its turn comes, the scheduler retires a marked job whose frame was dropped or loaded through a frame record with ABORTED set and HI_USED = 0.
     - Top-level cases abort_states (aborts of waiting, loading and loaded jobs) and p3_abort_load, and the scheduler unit testbench.
   * - DR-10
     - With jobs J1 and J2 queued, frame P1 loses its tlast. The input, which ignored tuser inside a frame, drops beats up to a tlast and so drops all of P2. P3 then pairs with J2, and every later frame leaves under the previous job's tag, with no error flagged.
     - medium
     - A beat with tuser always closes an open frame as if its tlast had come early (length error, zero fill of the rest) and opens the next frame. The input holds the beat while no job can take it. Only beats without tuser are dropped while a frame waits for its tlast ("Interface specification", input stream). The model's framing follows the same rule.
     - Top-level cases err_tlast_missing (frames without tlast followed at once by the next, one after late beats, and one whose next tuser beat is held until its job is submitted) and err_tuser_mid_frame (tuser beats in the middle of two frames), every later frame checked for tag, mode and status. Input checker and formal proof of the input with the held beat, the model's tests of its framing, and the store unit testbench (a tuser beat closing a loading, a full and a dropped frame, one with tlast, and one held while no job waits).

Read detector
-------------

The read detector's plan was reviewed the same way before its RTL was written, by a reviewer who had no part in it and worked ordinary operation, limits, errors and the budgets through it by hand. The budgets closed (16 stripes of at most 382 cycles against 6,600 a page, the ring slot counts with the row detector's latency, the port use per cycle and the output format). The three faults below were fixed in the plan. DR-10 applies to the decoder's input as well, which follows the same rule.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-8
     - At W = 378, beat 94 carries samples 752 to 759 and completes both row 1's last full word (columns 368 to 375) and its tail word (376 and 377). Both belong to the odd-row bank of raw slot 0, so one cycle would carry two writes to a single-port RAM. Every row whose start offset o = rW mod 8 is at least 1 with o + (W mod 8) at most 8 does the same.
     - high
     - The tail word waits one cycle in a pending register. The write it shares that cycle with belongs to row r+1, in the other bank or another slot, and a slot is complete only after its deferred write.
     - Ring checker (no slot takes two requests in a cycle) and the input checker on the deferred write, in every test. Top-level cases det_w378, det_w33, det_w_mod8 (W = 40 to 47, every W mod 8) and det_throughput.
   * - DR-9
     - At W = 64 with the source at full rate, an equalizer that started stripe 0 once row 5 had landed read rows 4 and 5 from raw slot 1 while the input wrote rows 6 and 7 into the same banks, so every read met a write on one port.
     - high
     - The equalizer starts stripe k only when raw slots k-1, k and k+1 are complete or outside the page, so the input fills slot k+2 meanwhile.
     - Ring checker and the sequencer's slot ownership checker in every test, with random source stalls in most cases, and the formal ring proof of the section on formal proofs in the verification plan. Top-level cases det_w64_full_rate (two pages of W = 64 and H = 32 with the source at full rate, the failing case above) and det_throughput (W = 378 at full rate).
   * - DR-10
     - Jobs J1 and J2 are queued and page P1 loses its tlast. An input that drops beats until a tlast drops all of P2, whose tlast ends the dropping, so P3 takes J2's tag and mode and every later page leaves under the previous job's tag with no error flagged.
     - medium
     - A beat with tuser always closes an open page as if its tlast had come early (length error, zero fill of the rest) and opens the next page with that beat, held while no job or context is free. Only beats without tuser are dropped while waiting for tlast.
     - Top-level cases det_tlast_lost (pages with a lost tlast followed at once by the next) and det_tuser_mid (a tuser beat after 30 beats and after one beat of a page), every later page checked for tag, mode, every LLR and status.

Retry engine
------------

The retry engine's plan was reviewed the same way before its RTL was written, by a reviewer who had no part in it and worked ordinary operation, limits, errors, mode changes and the budgets through it by hand. The budgets closed: 1,985 beats and 8 to 10 cycles of job turnaround against 2,001 cycles a page, provided the reader's FIFO covers its read loop and the output FIFO covers the credit loop, 4 to 6 stages of latency against 6, three fakeram7_2048x39 macros a buffer, the fixed-point ranges of c, A, O, FLIPS and MAG with exact pass-through at unit weight and gain, and the SRAM accesses of each job. The five findings below were fixed in the plan before design.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-11
     - Slot 0 holds page X with k = 3. Firmware queues START, COMBINE, COMBINE and READOUT on slot 0 for page Y, all with X's CELLS. Y's first pass ends early (or is aborted), so the START is discarded and the slot keeps X. The COMBINEs pass the mode check and add Y's passes onto X, and the READOUT sends a page whose signs mostly follow X, with every status COMMITTED.
     - high
     - A START that does not commit empties its slot (k = 0), so the jobs queued behind it end with a mode error. A COMBINE that fails still leaves its slot unchanged.
     - Top-level cases retry_dr11_cut (the START's page ends early) and retry_dr11_abort (the START is aborted): the COMBINEs and the READOUT report MODE_ERR, send nothing, and SLOT0 reads empty. The sequencer's checker asserts in every test that a START which does not commit empties its slot.
   * - DR-12
     - J1 COMBINE slot 0 and J2 COMBINE slot 1 are queued. J1 starts and is aborted before its page's first beat transfers. A rule that drops "through tlast or the next tuser" stops at that first beat, so J1's page pairs with J2, which commits it onto slot 1, and every later page goes to the wrong job. The same rule eats a held tuser beat of the next page if J1 is aborted during its zero fill, and an aborted job that waits for a page that never comes hangs the queue.
     - high
     - The input knows which job owns the open page. The aborted job posts its status at once. Its open page is dropped through its tlast or up to the next tuser, a page not yet opened is counted as owed and dropped whole when it comes, and a held tuser beat belongs to the next job. The FORGIVE register clears owed pages that will never come.
     - Top-level cases retry_dr12_before_page, retry_dr12_during_page, retry_dr12_zero_fill (the next tuser beat held during the fill) and retry_dr12_forgive (a page that never comes), each checking every later page's job, slot contents and status. The input's checker holds page pairing and the owed count in every test.
   * - DR-13
     - After reset every slot is empty. J1 COMBINE slot 0 finds its mode error and issues no read, so the reader FIFO never has a head. An s_axis_tready gated by that head and by output credits stays low, J1's page is never consumed, J1 posts no status and an abort cannot drain it. A CELLS mismatch and an aborted COMBINE do the same, and a pure drop also waited on m_axis backpressure.
     - high
     - While the input drops beats, s_axis_tready is high whatever the reader FIFO and the output credits hold. The head and credit terms gate only beats that enter the datapath.
     - Top-level cases retry_dr13_empty_slot, retry_dr13_cells_mismatch and retry_dr13_abort, each with m_axis_tready held low while the page is dropped, and every page after them checked. The input's checker asserts in every test that a beat to drop never waits at the head.
   * - DR-14
     - The requirements give the decoder's input as framed by tlast only, so a source without tuser would never open a page.
     - none
     - No change. The decoder's interface has required the tuser start mark since DR-6 and the read detector drives it, and the engine's streams follow the same interface.
     - The chained unit test det_chain, whose pages reach the engine from the read detector's RTL and leave it for the decoder's RTL.
   * - DR-15
     - With two slots, slot 0 has one pass at w = 1.0 and slot 1 one at w = 3.0, and COMBINEs for both are queued. A 16-entry gain table indexed by k and copied when each job starts cannot give both the gains they need (about 0.5 and 0.17), and the host cannot see the second job start, so one output saturates or rounds weak cells to zero.
     - medium
     - The output gain is a field of each job, copied at submit, and every beat carries its job's gain, NO_OUT and marks through the datapath, because the next job can start before the last beats of the one before have left it.
     - Top-level case retry_two_slots (jobs on two slots interleaved with different weights and gains, every beat checked against the model) and the datapath's unit testbench, which changes weight and gain from job to job.
