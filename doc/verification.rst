Verification plan
=================

Tsurugi-TPC is checked at five levels: the reference model's own tests, unit testbenches of each block, top-level cases of the whole decoder, formal proofs of the store, input, scheduler and queues, and deliberate faults (mutants) that the tests must catch. Line, branch and cover-point coverage is measured over the unit testbenches and the top-level cases together. Bound SystemVerilog checkers (rtl/sva) run in every unit and top-level simulation and fail the test on any violation.

Expected values never come from the RTL. Decoding results come from the bit-exact model of the chapter "Decoding algorithm", which is itself checked against galois and against a floating-point Chase-Pyndiah decoder. Register, stream and job behaviour comes from the chapter "Interface specification", coded by hand in the testbenches.

Test levels
-----------

=====================  ==============================================  ===================================================
level                  what it checks                                  expected values
=====================  ==============================================  ===================================================
model tests            GF tables, encoder, syndromes, Chase decoding,  galois, the floating-point decoder, hand-worked
                       tie rules, saturation, bypass, mode encoding,   values of the algorithm chapter
                       stream packing, frame decoding
unit testbenches       each block at its own ports, at full rate,      the model (front end, engine), galois (lane,
                       with random and directed stimulus               cross syndromes), behavioural models of the
                                                                       neighbours (host, store, scheduler)
top-level cases        whole frames through APB and both streams,      the model: every output beat, every status word
                       aborts, resets, errors and backpressure         and every extrinsic write of every engine
formal proofs          bank conflicts, dispatch, queue order and       properties of the checkers
                       frame progress
mutants                that a named test fails on each planted fault   the tests above
coverage               lines, branches and the cover points below      the targets of the requirements
=====================  ==============================================  ===================================================

The model tests run with ``make test-model``, the unit testbenches with ``make test-units`` and the top-level cases with ``make test-top`` in the simulator and ``make test-top-verilator`` in Verilator. Each test prints one verdict line, and a missing verdict, a crash or a time-out fails it.

Continuous integration
----------------------

CI runs ``.ci/run`` on a clean clone. It installs the packages that the checks use and runs ``make ci``, which takes lint, test, elab, formal, mutants and coverage one after another. Each runner keeps as many runs going as the machine has cores (JOBS, ``nproc`` by default), so a time-out points to a hung or runaway run rather than to a crowded machine. A target that fails does not stop the ones after it. ``.ci/run`` closes with a table of each target's exit code, time and counts, and with one line that adds up the runners' own "N passed, N failed" lines. It fails when a target fails or ends without all of its runners' summary lines.

The targets share what they would otherwise make twice:

- Every top-level case and every unit test's vector file is generated once, into build/cases/, and make test, make mutants and make coverage all read it from there. A stamp of the case file, the generator and the model code tells when it must be generated again. Each runner keeps one process per generator and forks it for every case, because galois compiles its field arithmetic the first time a process uses it. The forked generator writes the same files as a fresh process.
- The simulator keeps each compiled testbench in build/sim_cache/, so a testbench is compiled once for all its cases and seeds. Each mutant's copy of the design has a cache of its own, which is removed after its row.
- tb_top is built once in Verilator, with coverage and the cover points bound in, and that build runs both the smoke set of make test and the top-level cases of make coverage. The unit testbenches are built there without the C++ optimizer, because they run only a few short seeds. CI installs ccache, so the Verilator builds compile the simulator's runtime files once.

A run of ``.ci/run`` on a clean clone of the tree with the two-bank detector output and the FORGIVE timing, with an empty HOME on the 8-core build machine while a layout of the detector's top ran beside it, took 1,552 s in make ci. The counts are the runners' own verdict lines.

==========  ========  ======  ======
target      time (s)  passed  failed
==========  ========  ======  ======
lint        44        \-      \-
test        628       361     0
elab        1         \-      \-
formal      271       46      0
mutants     212       69      0
coverage    396       347     0
==========  ========  ======  ======

Most of the time of make test and make coverage goes into the two Verilator builds that hold the whole decoder, tb_top for the smoke set (which make coverage then reuses) and the chained testbench. Those two builds keep make ci above the ten minutes aimed at (see "Known issues").

Unit testbenches
----------------

==========  ========================================  ================================================================
test        blocks                                    checks
==========  ========================================  ================================================================
host        registers, job queue, status queue        every register and field, refused submits, abort pulses, status
                                                      pops and pushes in one cycle, interrupt causes, against a model
                                                      of the interface chapter
store       input, frame store, output                frame loads for every n mod 4 and several odd n, early and late
                                                      tlast, dropped frames, frames closed by a tuser beat (also one
                                                      with tlast, and one held while no job waits), skewed bank reads
                                                      and write-back, output beats and status beat, backpressure
front       front end, buffer, pattern syndromes      syndromes, least reliable bits, bypass flag and lane loads
                                                      against model vectors
lane        algebraic lane                            locator, validity, corrections and metric against galois, with
                                                      the directed vectors of lane_directed.txt
engine      whole engine (p = 3, 4, 5)                every extrinsic and decision write of each word against the
                                                      model, at full rate, including competitor, tie, low-SNR and
                                                      saturation-edge words
sched       scheduler                                 dispatch order, barriers, early stop, cap, records and aborts
                                                      at every point of a frame, with behavioural neighbours
xsyn        cross-syndrome accumulator                syndromes and the zero flag against direct computation
reset_x     whole block                               from unknown values, one reset cycle leaves every control output
                                                      known and idle, and every register reads its reset value
==========  ========================================  ================================================================

Top-level cases
---------------

A case is a JSON file in dv/tests/cases that names the jobs, their modes and frames, the stream stalls and any aborts, resets or extra register accesses. dv/gen_case.py turns it into the host script, the input beats and the expected output, status words and extrinsic dumps, all from the model. The testbench tb_top drives the block through a host model on APB, a detector model on the input stream and a page buffer model on the output. The page buffer stalls at random with rare long stalls, toggles m_axis_tready every cycle, or holds it low for the first cycles of every frame (100 unless the case sets another count). The scoreboard compares every output beat and status word, and a monitor compares every extrinsic write of every engine with the model's value for that half-iteration.

The cases cover every n mod 4, r = 3, 5 and 7, p = 3, 4 and 5, caps from 1 to 16 with and without early stop, the bypass, zero samples, a noise sweep, back-to-back frames of different modes, a full status queue and job queue, length errors, junk before tuser, frames that lose their tlast or carry a tuser beat inside (err_tlast_missing, err_tuser_mid_frame), aborts in each job state and at decode start and end, resets while loading, decoding and outputting, and random host traffic with random aborts, resets and stalls. The testbench also checks that every stall of the input between frames has a cause that the interface chapter allows, and that every status word is pushed at the end of the cycle after its status beat. It counts the sample buffers held exactly as that chapter does, so the frame of a job aborted before the frame opened holds none, and it fails a run in which the input takes a beat between frames while both buffers are held and the waiting job is not aborted. The job tracker follows a frame closed by a tuser beat and the held beat that opens the next frame. The model's framing decides which beats each job receives, so a case whose frames are cut short or merged checks the tag, mode and status of every later frame. The tracker cannot tell when the input takes a held beat that also carries tlast, so no top-level case sends one. In the cases out_ready_frame_hold and out_ready_short_hold (a hold of 20 cycles) the page buffer checks that the first four beats after every hold transfer in consecutive cycles, and out_ready_toggle toggles m_axis_tready every cycle.

A status monitor keeps its own count of the status queue from the ports, a word for every status beat and one less for every STATUS read that returns VALID. It leaves out the words of aborted jobs, which come without a beat, so a count of eight always means a full queue. After every STATUS read of a full queue, in every case, a status beat must not transfer in the next cycle. If the frame's data beats had all left before the read and m_axis_tready is high two cycles after it, the status beat must transfer in exactly that cycle. The case host_status_full_beat fills the queue with eight words, lets the ninth frame's data beats leave, reads STATUS once and fails unless that beat was timed.

In some random cases (host_random_nowait_*) the host submits without reading LEVEL first, so submits meet a full job queue at random times. The host expects a refusal exactly when the job tracker counts four queued jobs before the edge of the transfer, so a job that leaves the queue in that cycle does not make room yet, and it checks SUBMIT_OVF after every burst of attempts. A refused job is offered again until it is taken, so every job still posts one status, and a case that saw no refusal fails.

The sweep cases (host_random_sweep_*) draw each job's whole mode from the legal ranges: n from 32 to 63, every r and p, caps from 1 to 16, early stop and bypass on or off, a bypass threshold within one of a word minimum of the frame, and random alpha and beta tables. ``dv/run_tests.py --sweep N``, with the simulator options that ``make test-top`` passes, runs them again with N further seeds each, which is too long for CI.

The init_random_* cases start the block from random register contents instead of X, with p = 3, 4 and 5, early stop on and off, and an abort and a reset in one of them. The simulator's option for this is kept with the tool settings. The testbench fails such a case if the state is still X before the first clock edge.

Gate-level simulation
---------------------

``make gatesim`` runs the synthesized netlist of the four-engine top with the cell library's zero-delay models, outside CI. The reset test (reset_x, which also runs on the RTL in ``make test``) starts every register and RAM word unknown and checks that one reset cycle leaves every control output known, with the idle values of the interface chapter, and that every register reads its reset value. Five top-level cases then run through tb_top against the model: p4_n63_r7, p5_n63_r5, p3_back_to_back_dr2, p3_bypass and p3_abort_load. The gate build leaves out the bound checkers and the testbench's probes of RTL internals. An abort there marks the job and state that the case expects, so its outcome is checked at the ports only, and cases whose events are timed on internal counts do not run there. The document "Gate-level simulation" in dv/gate gives the details.

Formal proofs
-------------

For the decoder, ``make formal`` runs six SymbiYosys proofs, all of them unbounded: bank freedom of the frame store with four, two and one engines (PDR), the pair banks and write order of the input unit (k-induction, depth 8), dispatch once and the barrier of the scheduler with four and one engines (k-induction, depth 8), the status FIFO against an ideal queue (PDR), the job queue's order and ownership through one watched job (k-induction, depth 4), and the scheduler's progress, every half-iteration and frame ending within the cycle budget at every cap and with aborts at any cycle (k-induction, depth 2). The document "Formal proofs" in dv/formal gives each proof's assumptions, its run time and the deliberate breaks that made it fail.

For the read detector, it runs det_seq_rings, which checks ring ownership and bank freedom in the sequencer among abstract units that follow the stripe handshake. A unit is started on a ring slot only when the slot holds the complete stripe it wants, a writer takes a slot only when no started stripe holds it and every read of its stripe is done, and at most one unit can reach a slot's RAM in a cycle. The proof holds without a bound, by 1-induction from lemmas on the page order that det_seq_order proves, on a reduced configuration (pages of up to 32 rows, four z slots and four slots in each LLR ring). The concurrent twin of the proof runs in every detector simulation for every slot, and it also checks that the real units access only the stripes the proof's unit model allows. det_equalizer_banks proves, by 1-induction for W from 8 to 384, that the equalizer's eight raw reads of a cycle use eight banks inside the page. Bank freedom inside the other units is left to the ring checker in simulation. The output's four transposition RAMs (two banks in each of two slots) are single-port and lie outside the rings, so the output's checker covers them: a slot is never written and read in one cycle, each chip enable is high exactly on a write to its bank while the slot is being filled or a read while it is full, and low in reset, and every access uses the bank and address of its word.

Mutants
-------

``make mutants`` applies each row of "Mutants" (dv/mutants), 30 deliberate one-line faults drawn once with shuf, half in control logic, to a copy of the design and runs the row's unit test against it. In the last run 28 were killed and 2 are waived as equivalent at the ports, each with its reason in the table. One fault first survived: it inflated the metric of candidates that flip a bit the decoder corrects back, which are always duplicates of a codeword reached by a lower pattern index, so no output changed. The engine checker now compares the metric of every valid lane result with the specification, and that kills it.

Coverage
--------

``make coverage`` builds every unit testbench and tb_top with Verilator line and user coverage, runs the unit tests with every seed and every top-level case, merges the results and checks them. Its build of tb_top is the one that ``make test-top-verilator`` made for the smoke set, so in make ci coverage finds it done, and most of its time goes into the Verilator build of the chained testbench. The tests and seeds are those of ``make test``, run in Verilator, and a run that fails there also fails the coverage check.

Only the design is counted: ``rtl/*.v``, the functions of rtl/tsr_gf.vh and the estimate table of rtl/tsr_det_est_table.vh, not the testbenches, the checkers or the macro models. A line counts when any coverage point of Verilator's line coverage includes it, and it is covered when one of those points was reached. Branches are the decision arms of the same points (each if, else, else-if, case item and each side of a conditional operator), counted once per source location over every instance. The targets are 90 % of lines and 90 % of branches, and every cover point below must be hit.

An exclusion names a file, a line or range and the reason, one per line in dv/cover/exclusions.txt. It is only for logic that cannot be reached by design, and an exclusion that matches no coverage point fails the check.

Results
~~~~~~~

The figures below come from make coverage as make ci ran it on a clean clone of the released tree, with every unit seed and every top-level case of the three blocks. All 347 of its runs and cover-point checks passed in Verilator, every line and branch of the design was reached with the three exclusions of the three blocks, and all 129 cover points of the three blocks were hit. The RAM wrappers (tsr_ram_1r1w.v, tsr_ram_1rw.v), which the read detector reuses, are counted here with the decoder's files.

==================  ===============  ===============
file                lines            branches
==================  ===============  ===============
tsr_apb_regs.v      83/83            70/70
tsr_cand_select.v   65/65            20/20
tsr_engine.v        120/120          54/54
tsr_frame_store.v   142/142          55/55
tsr_front_end.v     71/71            32/32
tsr_gf.vh           24/24            6/6
tsr_input.v         110/110          55/55
tsr_job_queue.v     31/31            14/14
tsr_lane_sweep.v    130/130          60/60
tsr_locator.v       63/63            22/22
tsr_lrb_sorter.v    62/62            28/28
tsr_output.v        106/106          62/62
tsr_pattern_syn.v   128/128          84/84
tsr_ram_1r1w.v      3/3              2/2
tsr_ram_1rw.v       9/9              6/6
tsr_scheduler.v     156/156          64/64
tsr_soft_out.v      188/188          55/55
tsr_status_fifo.v   14/14            8/8
tsr_word_buf.v      22/22            16/16
tsr_xsyn_acc.v      76/76            22/22
total               1603/1603 100%   735/735 100%
==================  ===============  ===============

=================  ========  ============================================================
file               lines     reason
=================  ========  ============================================================
rtl/tsr_input.v    207-208   the default arm returns an unused state encoding to idle
rtl/tsr_output.v   229-230   the default arm returns an unused state encoding to idle
=================  ========  ============================================================

Cover points
~~~~~~~~~~~~

The cover points are SVA cover properties in dv/cover/tsr_cover.sv, bound into tsr_top. Points inside an engine watch engine 0, which takes the first word of every group.

========================================  =================================================================  ======================================================
point                                     event                                                              hit by
========================================  =================================================================  ======================================================
n_mod4_0 .. n_mod4_3                      a frame starts with n mod 4 = 0, 1, 2, 3                           p3_n32_r3_smoke, p3_n33_r3_cap1, reg_c, p3_n35_r5_cap8
n_odd, n_min, n_max                       odd n, n = 32, n = 63                                              p3_n33_r3_cap1, p3_n32_r3_smoke, p3_n63_r5
r_3, r_5, r_7                             each r                                                             p3_n32_r3_smoke, p3_n63_r5, p3_n63_r7_cap8
p_3, p_4, p_5                             each p                                                             p3_n63_r5, p4_n63_r7, p5_n63_r5
early_stop_taken                          a frame converges and stops before its cap                         alg_bypass_threshold, alg_no_competitor
cap_reached                               a frame ends at its cap                                            p3_n35_r5_cap8
cap_reached_unconverged                   a frame ends at its cap without converging                         alg_all_fail_r3p3
cap_one, cap_sixteen                      caps of 1 and 16                                                   p3_n33_r3_cap1, p3_n32_r7_cap16
bypassed_word                             a word takes the reliable-word bypass                              p3_bypass, alg_bypass_threshold
all_patterns_failed                       an engine reports a word with no valid pattern                     alg_all_fail_r3p3
failed_word_reported                      a status word with FAILED above zero                               alg_all_fail_r3p3
competitor_found                          a bit's reliability comes from a competitor                        alg_lrb_shared_symbol
beta_used                                 a bit of a decoded word has no competitor and takes beta           alg_no_competitor
w_saturated_high, w_saturated_low         W clamped at 31 and at -31                                         alg_saturation
abort_waiting_job                         an abort marks a job whose frame has not opened                    abort_states, p3_abort_twice
abort_loading_job                         an abort marks the job being loaded                                p3_abort_load
abort_loaded_job                          an abort marks a loaded job waiting to decode                      abort_states
abort_in_run, abort_in_settle             an abort of the decoding frame during dispatch and at the barrier  p3_abort_decode, abort_at_decode_end
abort_with_start                          an abort meets a decode start                                      abort_at_decode_start
abort_with_end                            an abort meets a decode end                                        abort_at_decode_end
abort_no_job                              an abort with no job to mark                                       abort_no_job
status_fifo_full, status_beat_held        the status queue is full, and a status beat waits for it           p3_status_queue_full, host_status_full
submit_refused_full, submit_refused_mode  a submit refused for a full queue and for an illegal mode          host_submit_full, p3_registers
tlast_early, tlast_late                   a frame ends early and late                                        p3_tlast_early_late, err_tlast
tuser_closes_loading, tuser_closes_full   a tuser beat closes a frame while loading and while full           err_tuser_mid_frame, err_tlast_missing
held_beat_waits                           a held tuser beat waits while no job waits for a frame             err_tlast_missing
load_decode_output_overlap                a frame loads while one decodes and one is sent                    p3_back_to_back_dr2
output_stall_long                         m_axis_tready low for more than 1,000 cycles with a beat waiting   host_status_full, abort_states
output_slice_full                         a beat waits in the output's skid entry with m_axis_tready low     out_ready_frame_hold
output_slice_drains                       beats leave in consecutive cycles while the skid entry empties     out_ready_frame_hold
reset_while_loading                       reset with a frame open on the input                               reset_loading
reset_while_decoding                      reset with a frame decoding                                        reset_decoding
reset_while_outputting                    reset with a frame being sent                                      reset_outputting
========================================  =================================================================  ======================================================

Every point was hit in the run above, and every case named in the table hit its point there. The runner prints each point with its count and the runs that hit it, so the table can be checked against any run.

Read detector
-------------

The read detector (tsr_det_top) is checked at the same levels as the decoder, with its own model, testbenches and cases. Its expected values come from the bit-exact model of the chapter "Read detector algorithm" (dv/det_model), and its register, stream and job behaviour from the chapter "Read detector interface specification", coded by hand in the testbench.

=================  ==================================================  ============================================
level              what it checks                                      expected values
=================  ==================================================  ============================================
model tests        channel, equalizer, estimates, row detector and     the floating-point detector, hand-worked
                   whole pages of the fixed-point model                values
det_row            the row detector alone, long rows back to back,     the fixed-point model, and on rows of up to
                   every LLR                                           16 cells an exhaustive max-log search over
                                                                       every sequence of the row, written in the
                                                                       testbench
det_chain          one encoded product-code page through the channel,  the three blocks' fixed-point models
                   the read detector, the retry engine and the
                   decoder, every beat on both links and every
                   output beat (see Retry engine)
top-level cases    the whole block through its ports (dv/det_tests.py  the fixed-point model and the interface
                   with the det_* cases of dv/tests/cases)             chapter
formal proofs      ring slot ownership and bank freedom in the         properties of the checkers
                   sequencer, bank freedom of the equalizer's reads
mutants            that the named test fails on each planted fault     the tests above
coverage           lines, branches and the cover points below          the targets of the requirements
=================  ==================================================  ============================================

The top-level testbench tb_det_top drives the block through an APB host model, a read channel source and a page buffer sink with random and long stalls. A scoreboard compares every output beat and status word, a monitor compares every LLR that each stage writes with the model, a probe counts the RAM chip enables, and a cycle watchdog fails a case that stops making progress. ``make test`` runs the cases in the simulator.

A stall monitor runs in every case and gives each cycle of s_axis_tready low a cause that the chapter "Read detector interface specification" allows. Outside a page the causes are no queued job, both page contexts held (a context is free again from the second cycle after its page's last output beat), the cycle after a held tuser beat was taken, and a zero fill, which lasts until the input reports the last stripe of the page done. Inside a page they are the hand-over of a raw slot, up to five cycles after the beat that completes a stripe, and a full raw ring. The monitor does not take the sequencer's word for a full ring. It counts the stripes that the input completes and the slots that the equalizer releases (a stripe's slot once the equalizer has read the next stripe, or the stripe itself if it is the page's last), and it accepts a wait of the input for raw_wr_ok only while all four slots are held or for two cycles after. Because s_axis_tready comes from a register, a cause in the cycle before also explains a stall, except the hand-over, whose length the interface gives at the port. The monitor also fails a beat taken with no page open while no job is queued or both contexts are held, and it checks that s_axis_tready is low for at least four cycles after every stripe boundary, so that a hand-over lasts four or five cycles as the interface states. After the last stripe of a page that stays open (tlast late or lost), s_axis_tready must stay high until the page closes, because the beats after that stripe are dropped or held and take no room in the raw ring. The interface's hand-over sentence names every stripe boundary, but the design keeps s_axis_tready high at this one, and the monitor holds it to that.

On the output, an idle cycle inside a page (m_axis_tvalid low between its first and last beat) is accepted ahead of a beat that opens a stripe (the first beat whose last LLR lies in the stripe) only while the stripe cannot be ready yet. The interface gives no figure for this, so the monitor takes it from the architecture: the output is started on a stripe once the page's last stage has written it and the output is free, reads it in W cycles and sends it after a fixed latency. The stage monitors record the wr_done of every stripe, and an idle cycle ahead of the opening beat is accepted until W + 16 cycles after the last stage's wr_done of that stripe or W + 8 cycles after the beat that opened the stripe before it left, whichever is later. In a run of every det_* case the opening beat followed the wr_done by W + 14 cycles at the least. With the first allowance lowered to 13 cycles det_h63 fails, and with the second lowered to 5 det_sink_stalls fails. Ahead of the last beat, idle cycles are accepted until two cycles after the input closed the page, because the close reaches the sequencer in the cycle after the closing beat and the output's beat comes from a register, and while the status FIFO is full. Ahead of either kind of beat the output may also be idle for three cycles after its previous beat or after any cycle with m_axis_tready low, and any other idle cycle there fails. With the close allowance lowered to one cycle det_close_wait fails. The last beat must not leave before the input closed the page. It must not be offered while the status FIFO is full or in the cycle after the STATUS read that makes room, and it must be offered in the second cycle after that read if the rest of the page had left before it. The case det_close_wait holds a page's last beat for its close, which comes thousands of cycles later after a lost tlast.

The output's rate is checked in every case against the interface's rule. In every cycle from the transfer of a page's first beat to that of its last, m_axis_tvalid low fails unless the next beat to transfer holds the first cell of a stripe (cell 4 s W) or is the page's last, whatever m_axis_tready does. Those two kinds of beat are exempt because the two timings above cover them. A beat that ends one stripe and starts the next is therefore exempt, and the beat after it is checked. The check fails once for each late beat, at its first idle cycle. Each case reports the cycles checked, how many of them had m_axis_tready low, the beats covered, the late beats and the longest idle run, and lists every page that had a late beat with its shape, its late beats and idle cycles and its first late beat. Every legal page has beats that may not wait, so a case fails if pages left and no cycle was checked, and a page fails if the beats covered differ in number from those its shape gives. det_sink_toggle and det_random_3, whose sinks toggle m_axis_tready, are checked like the others.

Four cases are aimed at the rate. They run with no stalls on either stream, so the output runs at its own rate. det_out_rate sends a page of W = 33 and one of W = 378. det_out_rate_widths sends 24 pages of S = 1 with H = 4 and 8 in turn, one for each class of W mod 24 from W = 32 to 380, so every class of W mod 8 and of W mod 12 is met. det_out_rate_reported sends a page of H = 4, W = 41, S = 1 and one of H = 10, W = 89, S = 3 with the reset equalizer and target, each to an idle block, and det_out_rate_stages sends six pages of S = 2 and 3 with H from 5 to 13, none of them a multiple of four.

At a block reset the read channel drops its beat and goes on with the next phase's pages, unless the first page of that phase is marked to carry. The channel then offers that page's first beat as soon as the phase before has sent its pages and holds it through the reset, as a channel that is not reset would. The case det_reset_carry does this twice. The first time, a job is queued behind two pages that hold both contexts, so the beat waits for a context and the job is lost with the reset. The second time, no job is queued. Each time the beat must wait through the reset and then open its page with the first job submitted after it, which the scoreboard and the status word check, and the case fails unless both beats were held through their resets.

A page that the input leaves open, because it was cut or lost its tlast, takes the junk beats ahead of the next page's tuser beat as its own data, up to its length and up to a junk beat with tlast, which closes it. The case generator builds the page's expected samples and length error in the same way, and det_cut_junk has such junk close a cut page early, at exactly its length (no length error), never (the tuser beat cuts it), and after a lost tlast.

The det_init_random_* cases start the block from random register contents instead of X. The simulator's option for this is kept with the tool settings, and make passes it to dv/det_tests.py as it does to the decoder's runner. det_init_random_page reads every staging register, LEVEL, IRQ_ST, IRQ_EN and an empty STATUS after the power-on reset before it runs one page, det_init_random_modes runs four pages back to back with different W, H and S, and det_init_random_mode_err has a submit refused for an illegal H before two pages, one of them with an early tlast. Every output beat, status word and stage LLR is checked against the model as in the other cases. The testbench fails such a case if the handshake pulses of the input and the equalizer are still X before the first clock edge. It cannot look at the ports for this, because rst_n holds them low, and det_init_random_page fails there when it runs without the option.

The host model's APB master, which the decoder's testbench and the chained test share (dv/common/tb_apb_master.sv), drives psel from a process of its own instead of from its transfer task. Verilator keeps the first of two nonblocking writes to one variable in one time step of a waiting task, so back-to-back transfers lost their setup phase there and every STATUS read after the first one of a drain returned an empty word.

Coverage
~~~~~~~~

``make coverage`` also builds tb_det_top with dv/cover/tsr_det_cover.sv bound into tsr_det_top and runs every det_* case on it, after the det_row and det_chain unit tests. The counting rules and the targets are those of the decoder, and the runner prints the read detector's files as a separate total that must also reach 90 % of lines and 90 % of branches. ``dv/cover/run_coverage.py --detector`` runs only the read detector's unit tests and cases.

The run described under the decoder's results also measured the read detector, with the det_row and det_chain unit tests and every det_* case. Every line and branch of the read detector's files was reached (1,442 lines and 870 branches), with no exclusion, and all 49 of its cover points were hit.

====================  ===============  ===============
file                  lines            branches
====================  ===============  ===============
tsr_det_apb_regs.v    85/85            70/70
tsr_det_equalizer.v   141/141          61/61
tsr_det_est_table.vh  259/259          256/256
tsr_det_fifo.v        19/19            15/15
tsr_det_input.v       145/145          70/70
tsr_det_output.v      200/200          110/110
tsr_det_ring.v        24/24            8/8
tsr_det_row_acs.v     2/2              4/4
tsr_det_row_back.v    27/27            13/13
tsr_det_row_branch.v  43/43            34/34
tsr_det_row_det.v     104/104          64/64
tsr_det_seq.v         252/252          101/101
tsr_det_stage.v       141/141          64/64
total                 1442/1442 100%   870/870 100%
====================  ===============  ===============

The read detector's cover points are SVA cover properties in dv/cover/tsr_det_cover.sv, bound into tsr_det_top. A page's shape, S, taps, weights and gain are read from its job as the page opens, and stream events from the input's state.

======================================  ===================================================================  ==============================================
point                                   event                                                                hit by
======================================  ===================================================================  ==============================================
cov_w32, cov_w33, cov_w378, cov_w384    a page opens with W = 32, 33, 378, 384                               det_w32, det_w33, det_w378, det_w384
cov_w_mod8_0 .. cov_w_mod8_7            a page opens with each W mod 8                                       det_w_mod8
cov_h4, cov_h63, cov_h1024              H = 4, 63 and 1,024                                                  det_h4, det_h63, det_h1024
cov_partial_stripe                      H not a multiple of four, so the last stripe is partial              det_partial_stripe, det_h63
cov_s1, cov_s2, cov_s3                  each S                                                               det_s1, det_s2, det_s3
cov_s3_to_s1, cov_s1_to_s3              a page opens with S = 1 behind one of S = 3 still inside, and the    det_s_change
                                        reverse
cov_s3_to_s1_new_mode,                  the same, with W, H and the equalizer taps all different from the    det_s_change
cov_s1_to_s3_new_mode                   page before
cov_tlast_early, cov_tlast_late         a page closes early at tlast, and tlast comes after the last beat    det_tlast_early, det_tlast_late
cov_tlast_lost                          the beat after a page that lost its tlast carries tuser              det_tlast_lost
cov_tuser_mid_page                      a beat with tuser inside a page                                      det_tuser_mid
cov_cut_by_one_beat                     the held beat that cut a page also carries tlast                     det_cut_one_beat
cov_one_beat_page                       a page's first beat carries tlast                                    det_one_beat
cov_beat_before_start                   a beat without tuser is discarded before a page opens                det_junk
cov_page_without_job                    a first beat waits because no job is queued                          det_no_job
cov_status_full, cov_status_full_pop    the status FIFO is full, and a STATUS read pops a full FIFO          det_status_full
cov_queue_full, cov_mode_error          a submit refused for a full job queue and for an illegal mode        det_queue_full, det_mode_err
cov_sample_max, cov_sample_min,         an accepted sample of 127 and of -128, and a beat of zero samples    det_samples_extreme
cov_sample_zero
cov_eq_tap_max, cov_eq_tap_min,         an equalizer or target tap of 127 and of -128                        det_taps_extreme
cov_tgt_tap_max, cov_tgt_tap_min
cov_weight_max, cov_gain_max            a weight of 4,095 and a gain of 255                                  det_taps_extreme
cov_long_stall                          m_axis_tready low for 1,000 cycles with a beat waiting               det_sink_stalls
cov_reset_mid_page                      reset with a page open on the input                                  det_reset_input
cov_reset_mid_output                    reset between a page's first and last output beat                    det_reset_output
cov_access_after_reset_mid_page,        an APB access phase in the first cycle after a reset that caught a   det_reset_input, det_reset_output
cov_access_after_reset_mid_output       page open on the input, and one that caught the output mid-page
======================================  ===================================================================  ==============================================

Mutants
~~~~~~~

The read detector's rows of "Mutants" (M31 to M54) are 24 faults drawn with ``--design detector``, 12 from each pool. A row of the row detector names its unit test (det_row), and every other row names det_top, the detector's top-level cases, which the mutant runner takes in turn against the mutated copy. ``make mutants`` runs them with the decoder's rows.

In the last run of these rows 21 were killed and two are waived as equivalent at the ports (M50 and M52, each with its reason in the table). M36 sets the idle value of the APB decode's unmapped flag to one. Every access phase follows a setup phase that loads the flag, so the change cannot reach pslverr on a bus that keeps to the APB protocol. The mutant runner proves this with a SymbiYosys miter of the register block and its mutated copy under the APB protocol (dv/mutants/equiv), and counts the row as proved equivalent.

Retry engine
------------

The retry engine (tsr_retry_top) is checked at the same levels, with its own model, testbench and cases. Its expected values come from the bit-exact transaction model dv/retry_model/tsr_retry_model.py, written from the chapters "Retry engine interface specification" and "Retry engine algorithm", and never from the RTL.

=================  ==================================================  ============================================
level              what it checks                                      expected values
=================  ==================================================  ============================================
model tests        the per-cell rules, rounding and saturation,        hand-worked values, the floating-point sum,
                   FLIPS and MAG, framing, every error row, DR-11 to   the Q function for the LLR source
                   DR-13, status order, the LLR source and the
                   floating-point sum
retry_dp           the datapath alone, jobs of random and corner       the algorithm's formulas, computed again in
                   weights, gains, LLRs and old sums, every write,     dv/retry_dp/gen_dp_vectors.py
                   output beat, FLIPS and MAG
det_chain          three read passes of one encoded page through the   the three blocks' fixed-point models
                   read detector, the retry engine and the decoder
                   (the decoder fails the first pass and decodes the
                   sum of three), and one START passed through
                   exactly at unit weight and gain
top-level cases    the whole block through its ports                   the bit-exact model and the interface
                   (dv/retry_tests.py with the retry_* cases)          chapter
formal proofs      the ownership map, buffer access, commit rules and  properties of the checkers
                   page pairing, at one and two slots
mutants            that the named cases fail on each planted fault     the tests above
coverage           lines, branches and the cover points below          the targets of the specification
gate level         the synthesized netlist from unknown values and     the bit-exact model
                   nine top-level cases (Gate-level simulation)
=================  ==================================================  ============================================

Top-level cases
~~~~~~~~~~~~~~~

A case is a JSON file in dv/tests/cases whose name begins with ``retry_``. It lists the jobs, pages, cuts, aborts, resets, register accesses and sink and source modes in order, and dv/retry_gen_case.py runs the same steps through the model and writes a script for the testbench, the input beats and the expected output beats. Where an outcome depends on how far the block has got, the script waits until the block is quiet, so the model and the block agree exactly. The testbench tb_retry_top plays the script through an APB host, a source with random stalls and a page buffer with backpressure that compares every output beat, checks every status word, FLIPS, MAG and register read, counts the reads and writes at every RAM macro pin, and stops at a cycle watchdog. A case can start the block from random register contents. The runner builds the testbench once for each slot count that the cases ask for, from one to four.

The 62 cases cover, among others: pass-through at unit weight and gain; START, COMBINE, COMBINE and READOUT on one slot; NO_OUT passes and one READOUT; both slots with different weights and gains (DR-15); k reaching 16 and staying there; CELLS of 12, 13, 6,144, 23,814 and 24,576 and every length of a partial last beat; every row of the error table; DR-11, DR-12 and DR-13 (section "Retry engine" of the design review); a full job queue and a full status FIFO; every op against every outcome at one and two slots; the owed count at 255 and FORGIVE; byte strobes; resets in mid-pass, in mid-readout, with the output stalled, of one and two cycles in mid-page, each with an APB access and an offered beat in the first cycle after it; random job mixes at one and two slots; and three and four slots. Five cases time an abort against the register access right after it, with a ``gap`` line in the script that puts the access phase of that access 2, 3 or 4 cycles after the abort's (retry_abort_forgive_meet, retry_abort_forgive_owed and retry_abort_forgive_timing, and the first and last at one slot as well). The abort lands on a COMBINE that waits for its page. A FORGIVE in the cycle in which the abort resolves must leave exactly that page owed, even with an older page owed before, so the drive's page for the aborted job is dropped and the next job takes the page after it. A LEVEL read in that cycle shows no owed page yet, one read a cycle or two later shows it, and a FORGIVE a cycle or two later clears it. The figure cases print the cycles a page of back-to-back COMBINEs of 1,985 beats (retry_throughput) and of back-to-back STARTs and READOUTs (retry_throughput_ops), the latency from an input beat to its output beat (retry_latency), the reads and writes of each op (retry_access), and the chip enables and the register changes of the sequencer, input, reader, datapath, store and output in 10,000 idle cycles from a random start (retry_idle, with a probe bound into those units), and each fails when its figure misses the specification's target. The same cases run in Verilator for coverage.

Formal proofs
~~~~~~~~~~~~~

Four SymbiYosys files prove the retry engine without a bound, at one and two slots with pages of 12 to 40 cells (dv/formal/README.rst, section "Retry engine"). retry_seq proves every assertion of the sequencer's checker behind the real job FIFO: the map stays a permutation, only a pass without length error or abort commits and only after its last write and the drained datapath, a START that does not commit empties its slot, and statuses leave in pop order. retry_input proves the input's checker, including the numbering of pages by their tuser beats at the port, so that a job takes the next page it should and owed pages are dropped whole. retry_pages proves the handshake between the sequencer and the input both ways, in the form the two unit proofs assume. retry_top proves at the whole top, with free APB, streams and resets, that no buffer takes two accesses in a cycle, that writes go only to the spare and reads only to a slot's buffer. Every property also runs as concurrent SVA in the bound checkers in every simulation, and every proof was seen to fail on a broken copy of the RTL.

Mutants
~~~~~~~

The retry engine's rows of "Mutants" (M55 to M69) are 15 faults drawn with ``--design retry``, 8 from the control pool and 7 from the datapath pool. A row names a fixed set of top-level cases of its unit, and a datapath row also the datapath's unit testbench. In the last run 12 rows were killed and three (M58, M62 and M63) are proved equivalent at the ports by eqy or SymbiYosys, with no waiver.

Coverage
~~~~~~~~

``make coverage`` also builds tb_retry_top with dv/cover/tsr_retry_cover.sv bound into tsr_retry_top, once for each SLOTS that a retry_* case asks for, and runs every retry_* case on the build of its SLOTS, beside the retry_dp unit test. A case runs with the plusargs and the random register start that ``dv/retry_tests.py --verilator`` gives it. The coverage builds are kept apart in build/verilator/tb_retry_top_cover, because make test-retry builds the same testbench without the cover points. The counting rules and the targets are those of the decoder, and the runner prints the retry engine's files (rtl/tsr_retry_*.v) as a separate total that must also reach 90 % of lines and 90 % of branches. ``dv/cover/run_coverage.py --retry`` runs only the retry engine's unit test and cases, in a little over a minute on eight cores, and ``--build-dir`` moves the results and the runner's own builds to another folder.

The run described under the decoder's results also measured the retry engine, with every retry_* case (SLOTS from 1 to 4), both seeds of retry_dp and the chained test det_chain. It reached every line and branch of the retry engine's files with the one exclusion below, and hit all 31 of its cover points.

====================  ===============  ===============
file                  lines            branches
====================  ===============  ===============
tsr_retry_apb_regs.v  100/100          65/65
tsr_retry_datapath.v  54/54            21/21
tsr_retry_fifo.v      12/12            8/8
tsr_retry_input.v     70/70            45/45
tsr_retry_output.v    23/23            12/12
tsr_retry_reader.v    19/19            12/12
tsr_retry_seq.v       109/109          59/59
tsr_retry_store.v     8/8              4/4
total                 395/395 100%     226/226 100%
====================  ===============  ===============

======================  ========  ==================================================================================
file                    lines     reason
======================  ========  ==================================================================================
rtl/tsr_retry_reader.v  68-69     a job starts only after the job before it has flushed the reader and posted its status, so a start never meets a flush or a FIFO without room
======================  ========  ==================================================================================

The cover module follows each job from its pop off the queue to its status push. Jobs run one at a time, so one record is enough, and the module asserts that no job leaves the queue before the one ahead of it has pushed its status. The outcome is read from the status word when it is pushed, together with what the module saw while the job ran:

- A length error is early when the job issued a zero-fill beat, that is a beat after its first with no page open in the input, and late otherwise (no tlast on beat B - 1).
- An aborted job was aborted before its page when it never started or when run_abort found its page not yet open. A tuser beat held in the input is not an open page.
- It was aborted during its page when run_abort came while the page was open, and during its zero fill when it came after the page had ended early and beats had been issued.

Whether a page is open comes from the input's net page_open, which the input's checker binds as well. Everything else is taken from the wires between the units in tsr_retry_top. A START never fails the mode check, because an out-of-range START is refused at submit, and a READOUT takes no page. READOUT therefore has four outcomes (completed, mode error, aborted before its first beat and aborted during its beats), and the cross has 17 points rather than 21. The points of each SLOTS are generated only in the build of that SLOTS.

======================================  =====================================================================  ==============================================
point                                   event                                                                  hit by
======================================  =====================================================================  ==============================================
cov_start_committed                     a START commits                                                        retry_passthrough
cov_start_len_early                     a START's page ends early, by tlast or by a tuser beat                 retry_err_early_tlast, retry_err_tuser_inside
cov_start_len_late                      a START's page has no tlast on beat B - 1                              retry_err_late_tlast, retry_err_missing_tlast
cov_start_abort_before_page             a START is aborted in the queue or while it waits for its page         retry_dr11_abort, retry_err_abort
cov_start_abort_in_page                 a START is aborted with its page open                                  retry_outcomes_s1, retry_outcomes_s2
cov_start_abort_in_fill                 a START is aborted during its zero fill                                retry_outcomes_s1, retry_outcomes_s2
cov_combine_committed                   a COMBINE commits                                                      retry_two_slots, retry_throughput
cov_combine_len_early                   a COMBINE's page ends early                                            retry_err_early_tlast, retry_err_tuser_inside
cov_combine_len_late                    a COMBINE's page has no tlast on beat B - 1                            retry_err_late_tlast, retry_outcomes_s1
cov_combine_mode_error                  a COMBINE fails the mode check                                         retry_dr13_empty_slot, retry_dr13_cells_mismatch
cov_combine_abort_before_page           a COMBINE is aborted in the queue or while it waits for its page       retry_dr12_before_page, retry_dr13_abort
cov_combine_abort_in_page               a COMBINE is aborted with its page open                                retry_dr12_during_page, retry_err_abort
cov_combine_abort_in_fill               a COMBINE is aborted during its zero fill                              retry_dr12_zero_fill, retry_outcomes_s1
cov_readout_done                        a READOUT completes                                                    retry_combine_readout
cov_readout_mode_error                  a READOUT fails the mode check                                         retry_err_empty_slot, retry_err_cells_mismatch
cov_readout_abort_before_beats          a READOUT is aborted before its first beat                             retry_outcomes_s1, retry_outcomes_s2
cov_readout_abort_in_beats              a READOUT is aborted after its first beat                              retry_outcomes_s1, retry_outcomes_s2
cov_owed_forgiven                       a FORGIVE write finds pages owed                                       retry_dr12_forgive
cov_forgive_meets_abort                 a FORGIVE write acts in the cycle an abort resolves                    retry_abort_forgive_meet
cov_owed_at_max                         the owed count stands at 255                                           retry_owed_saturate
cov_k_reaches_16                        a COMBINE commits on a slot with k = 15                                retry_k16
cov_k_stays_16                          a COMBINE commits on a slot with k = 16                                retry_k16
cov_status_full                         the status FIFO is full                                                retry_err_status_full
cov_status_full_job_waits               a job has issued its beats and waits for room in the status FIFO       retry_err_status_full, retry_queue_full
cov_slots_1_commit                      a commit at SLOTS = 1                                                  retry_k16, retry_random_s1_a
cov_slots_2_top_slot_commit,            a commit on slot 1 at SLOTS = 2, and both slots holding a page         retry_two_slots
cov_slots_2_all_held
cov_slots_3_top_slot_commit,            the same for slot 2 at SLOTS = 3                                       retry_slots3
cov_slots_3_all_held
cov_slots_4_top_slot_commit,            the same for slot 3 at SLOTS = 4                                       retry_slots4
cov_slots_4_all_held
======================================  =====================================================================  ==============================================
