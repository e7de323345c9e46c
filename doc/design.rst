Design description
==================

Tsurugi-TPC works on three frames at once. The input loads one frame into a half of the sample buffer, the four engines decode the frame before it from the other half, and the output sends the frame before that from the decision half that the decoder is not writing. A decode is a run of half-iterations. In each one the scheduler hands the n row words (odd half-iterations) or column words (even ones) to the engines in groups of four, the frame store streams each word's soft input R_in to its engine one symbol per cycle, and the engine writes back an extrinsic value W and a decided bit for every bit of the word. Every step runs on a fixed schedule, and the timing does not depend on the data.

What is seen at the ports is specified in "Interface specification" and the arithmetic in "Decoding algorithm". This description follows the RTL as built, and the cycle counts in it are derived from the RTL. Where a count was also measured in simulation, the section says so.

Block diagram
-------------

::

                 +--------------------------------------------------------------+
   s_apb_* <---->|  u_apb_regs       u_job_queue (4 jobs)     u_status_fifo (8) |---> irq
                 +------+--------------------+-------------------------^--------+
                        | load side          | head, pop               | status push
                +-------v-------+    +-------v--------+   records  +---+----------+
   s_axis_* --->|    u_input    |    |  u_scheduler   |----------->|   u_output   |---> m_axis_*
                +-------+-------+    +---+--------^---+            +---^----------+
                        | samples        | groups | xs_zero            | decisions
                +-------v----------------v-+      |                    |
                |  u_frame_store           |---------------------------+
                |  samples    2 x 4 banks  |      |
                |  extrinsic      4 banks  |      |
                |  decisions  2 x 4 banks  |      |
                +-----+---------------^----+      |
                      | R_in          | W, D      |
                +-----v---------------+----+   +--+---------+
                |  g_engine[0..3].u_engine |-->| u_xsyn_acc |
                |  front end, word buffer, | D +------------+
                |  pattern syndromes,      |
                |  16 lanes, selector,     |
                |  soft output             |
                +--------------------------+

Units
-----

==================  ==================================================  ==============================================================
unit                modules                                             job
==================  ==================================================  ==============================================================
host interface      tsr_apb_regs, tsr_job_queue, tsr_status_fifo        registers, four-entry job queue, eight-word status FIFO, irq
input               tsr_input                                           AXI4-Stream input into the fill half of the sample buffer
frame store         tsr_frame_store, tsr_ram_1rw, tsr_ram_1r1w          the three buffers, the group streams, R_in, write-back
scheduler           tsr_scheduler, tsr_xsyn_acc                         frames, dispatch, barrier, convergence, records, abort
engine (x4)         tsr_engine                                          one word pipeline, II = 63 (126 at p = 5)
front end           tsr_front_end, tsr_lrb_sorter, tsr_word_buf         Y0, base syndromes, LRBs, word buffer
pattern syndromes   tsr_pattern_syn                                     syndromes, flip masks and flip metrics of 16 patterns
algebraic lane      tsr_alg_lane, tsr_locator, tsr_lane_sweep           locator, Chien search, Forney values, metric
selector            tsr_cand_select                                     best candidate, candidate list
soft output         tsr_soft_out                                        competitor search, W and decision per symbol
output              tsr_output                                          information symbols and the status beat
==================  ==================================================  ==============================================================

The top level (tsr_top) instantiates u_apb_regs, u_job_queue, u_status_fifo, u_input, u_frame_store, u_scheduler, u_xsyn_acc, g_engine[e].u_engine and u_output. Its parameter ENGINES may be 4 (the product), 2 or 1. The headers carry the shared widths and record fields (tsr_defs.vh) and the GF(2^6) functions (tsr_gf.vh), which are included inside the module bodies that need them.

Connections between units
~~~~~~~~~~~~~~~~~~~~~~~~~

A pulse is high for one cycle. Per-engine fields are packed with engine e at [e*W +: W].

.. list-table::
   :header-rows: 1
   :widths: 20 42 38

   * - from, to
     - signals
     - meaning
   * - regs to queue
     - job_push, job_push_tag, job_push_mode[167:0]
     - a submitted job with its copy of the staged mode, alpha and beta tables
   * - queue to input
     - load_valid, load_n, load_marked
     - the oldest job whose frame is not consumed yet
   * - input to queue, scheduler
     - load_done, load_len_err, load_dropped, load_half
     - pulse with the request of the frame's last write, with its outcome
   * - queue to scheduler
     - head_valid, head_loaded, head_marked, head_dropped, head_len_err, head_half, head_tag, head_mode, with pop, mark_oldest and any_unmarked back
     - the oldest job, its pop at decode start or retire, and abort marking
   * - scheduler to input
     - fill_free, fill_half
     - which sample half the next frame fills, and whether it is free
   * - input to frame store
     - smp_wr_en[1:0], smp_wr_half, smp_wr_bank[3:0], smp_wr_addr[19:0], smp_wr_data[59:0]
     - the two symbols of a beat, written in the same cycle, one cycle after the beat
   * - scheduler to frame store
     - disp_valid, disp_group[5:0], disp_mask, disp_cols, disp_first, disp_half, disp_n, disp_alpha, with disp_busy back
     - one group dispatch (pulse) and the stream's busy flag
   * - frame store to engines
     - eng_valid[E-1:0], eng_first, eng_last, eng_word, eng_rin
     - n consecutive cycles per word, engines of a group in lockstep
   * - engines to frame store, u_xsyn_acc
     - eng_wr_valid, eng_wr_word, eng_wr_sym, eng_wr_ext, eng_wr_dec
     - one symbol's six W values and its decision, stream order
   * - engines to scheduler
     - eng_done, eng_failed, eng_busy
     - done with the word's last write, failed flag, any word in flight
   * - scheduler to engines
     - act_n, act_r, act_p, act_bypass_en, act_thr, act_beta, act_cols, act_dec_half
     - active mode, stable within a half-iteration
   * - scheduler, u_xsyn_acc
     - xs_start, xs_zero
     - clear at each half-iteration start, all cross syndromes zero
   * - scheduler to output
     - rec_valid[1:0], rec[67:0], with rec_release and rec_release_half back
     - one frame record per decision half
   * - output to frame store
     - out_rd_en, out_rd_half, out_rd_row, out_rd_colgrp, with out_rd_valid and out_rd_data[23:0] back
     - four decisions of one row, two cycles after the request
   * - output to status FIFO
     - stat_push, stat_data, with stat_full back
     - the status word, pushed as the status beat transfers

disp_group is six bits wide, because the one- and two-engine builds have up to 63 groups.

Engine ports
~~~~~~~~~~~~

===============  =====  =====  =================================================================
port             dir    width  meaning
===============  =====  =====  =================================================================
mode_n, mode_r   in     6, 3   active n and r
mode_p           in     3      3, 4 or 5
mode_bypass_en   in     1      reliable-word bypass enabled
mode_thr         in     5      bypass threshold
beta             in     5      beta entry of the running half-iteration
in_valid         in     1      one symbol of R_in this cycle
in_first         in     1      stream index 0 of a word
in_last          in     1      stream index n-1
in_word          in     6      word index (row or column)
in_rin           in     36     six R_in values, bit b at [6b+5:6b]
wr_valid         out    1      one write-back this cycle
wr_word, wr_sym  out    6, 6   word index and stream index of the write
wr_ext           out    36     six W values, bit b at [6b+5:6b]
wr_dec           out    6      decided symbol
done             out    1      pulse with the word's last write
failed           out    1      with done, no test pattern was valid
busy             out    1      a word is in flight (in_first to done)
===============  =====  =====  =================================================================

Memories
--------

Every array sits behind tsr_ram_1rw or tsr_ram_1r1w. A wrapper builds arrays of up to 4,096 bits from flops and maps the three large shapes of the block onto ASAP7 macros. Any other large shape instantiates a module that does not exist, which stops elaboration instead of building a huge flop array. The macros read one cycle after the request, like the flop version. Entries are always written whole, and the register file's write mask is tied to all ones.

==========  ==============================  =====  ===========================  ==========  ===============================
buffer      organization                    port   macros per bank              macros      part select
==========  ==============================  =====  ===========================  ==========  ===============================
sample      2 halves x 4 banks x 1024 x 30  1RW    4 x fakeram7_256x32          32          address [9:8] (rows 16p..16p+15)
extrinsic   4 banks x 1024 x 36             1R1W   8 x fakeregfile_128x64       32          address [9:7] (rows 8p..8p+7)
decision    2 halves x 4 banks x 1024 x 6   1RW    2 x fakeram_512x8            16          address [9] (rows 0..31, 32..62)
==========  ==============================  =====  ===========================  ==========  ===============================

The sample buffer holds one symbol's six 5-bit samples per entry (bit b at [5b+4:5b]), the extrinsic buffer six 6-bit W values, and the decision buffer one decided symbol. Note that the extrinsic macros use 36 of their 64 bits.

==========  ==================================================  ========================================================
buffer      written by                                          read by
==========  ==================================================  ========================================================
sample      input, fill half, at most two banks a cycle         frame store stream, decode half, one bank per engine
extrinsic   write-back, one bank per engine, on the write port   stream of every half-iteration except a frame's first
decision    write-back into act_dec_half                        output, the completed half, all four banks at once
==========  ==================================================  ========================================================

Besides the RAMs, each engine has a word buffer of 3 slots x 63 x 36 bits in flops (one write port, two registered read ports) and a candidate list of 2 buffers x 32 entries x 49 bits in flops, and the cross-syndrome accumulator holds 63 x 42 bits of flops.

Chip enables are driven only in a cycle with an access, and the wrapper passes the enable only to the macro whose address range is hit. An access therefore enables one macro. The sample banks are enabled by an input write to the fill half or a stream read of the decode half. The extrinsic read enable is held low for the whole of a frame's first half-iteration, because W is zero there. A decision bank is enabled by a write-back or an output read. The two halves of the sample and decision buffers are separate instances, and the input and the stream (or the write-back and the output) always work on different halves.

Bank skew and address map
-------------------------

Element (i, j) of a frame (row i, column j) lives in bank (i + j) mod 4 at address 16 i + (j >> 2). A row word w is row i = w read along j = s, and a column word w is column j = w read along i = s, where s = 0 to n-1 is the stream index. In both directions the element of word w at stream index s sits in bank (w + s) mod 4. Row i fills addresses 16i to 16i+15 of each bank, and the highest address in use is 1007.

The scheduler dispatches group g as words 4g to 4g+3 on engines 0 to 3, and the four engines run in lockstep. At stream index s, engine e therefore reads bank (4g + e + s) mod 4 = (e + s) mod 4. These four banks are distinct for any s. Neither the stream nor the write-back (which runs in the same lockstep) can put two accesses on one bank port, and the crossbars are rotations by s mod 4. The same holds for the write-back of an older group, which uses the extrinsic write port while the stream uses the read port.

As an example take n = 35. Group 0 in a row half-iteration reads at stream index s = 5:

======  ========  =======  ====  =======
engine  word      element  bank  address
======  ========  =======  ====  =======
0       row 0     (0, 5)   1     1
1       row 1     (1, 5)   2     17
2       row 2     (2, 5)   3     33
3       row 3     (3, 5)   0     49
======  ========  =======  ====  =======

Group 2 in a column half-iteration reads at s = 5:

======  =========  =======  ====  =======
engine  word       element  bank  address
======  =========  =======  ====  =======
0       column 8   (5, 8)   1     82
1       column 9   (5, 9)   2     82
2       column 10  (5, 10)  3     82
3       column 11  (5, 11)  0     82
======  =========  =======  ====  =======

In column mode the four engines share an address and differ in the bank. The last group of n = 35 is group 8 with words 32 to 34 (disp_mask = 0111). Engine 3 stays idle there and bank 1 is not enabled. At s = 34 in a row half-iteration its engines read (32, 34), (33, 34) and (34, 34) in banks 2, 3 and 0.

The input writes the two symbols of a beat in the same cycle. Beat t carries symbols q = 2t and 2t+1 of the row-major order (q = n i + j). If both lie in one row they are neighbours (i, j) and (i, j+1), whose banks differ by one. A pair can straddle a row only for odd n, because a pair starts at an even q. It is then (i, n-1) and (i+1, 0), and their banks differ by 2 - n mod 4, which is odd. At n = 35, beat 17 writes (0, 34) into bank 2 at address 8 and (1, 0) into bank 1 at address 16. The input therefore has no bank stall.

The output reads columns 4c to 4c+3 of row i at one address, 16i + c, in all four banks. Column 4c+e sits in bank (i + e) mod 4, and the read data is rotated back by i mod 4. A read never crosses a row.

Frame store
-----------

A dispatch loads the group's geometry and starts a stream of n cycles. disp_busy is high for the first n - 1 of them, because every later stage keeps its own copy of the geometry, so the next dispatch can come in the stream's last cycle and groups follow each other without a gap. In each cycle the store works out each engine's bank and address, reads the sample half and, outside a frame's first half-iteration, the extrinsic banks, then rotates the data onto the engines and forms R_in = sat(R + floor((alpha W + 8) / 16)) per bit. The pipeline has a read stage, a RAM output stage that rotates into registers, and an R_in register. The first symbol reaches the engines four cycles after the dispatch pulse. Engines outside disp_mask see no eng_valid, and eng_first and eng_last are qualified with each engine's own eng_valid at the top level.

The write-back is registered once in the store and then rotated onto the banks. A symbol therefore reaches the extrinsic and decision RAMs one cycle after the engine's wr_valid. The write-back uses wr_cols and wr_dec_half (act_cols and act_dec_half) for the address and the decision half. Output reads have a fixed latency of two cycles.

Engine pipeline
---------------

An engine is a word pipeline with an initiation interval of 63 cycles for p = 3 and 4 and 126 for p = 5. Each step is started by a delayed pulse of the step before it, and the steps of consecutive words overlap. The offsets below count from the cycle of in_first (F) of one word. They were derived from the RTL, and a top-level simulation at n = 63 (p = 4 and p = 5) showed the same cycles for engine 0.

.. list-table::
   :header-rows: 1
   :widths: 38 22 14 14

   * - event
     - cycle
     - n = 63, p = 4
     - n = 63, p = 5
   * - dispatch pulse
     - F - 4
     - -4
     - -4
   * - last symbol in (in_last)
     - F + n - 1
     - 62
     - 62
   * - fe_done (FE_LAT = 4)
     - F + n + 3
     - 66
     - 66
   * - pattern load_valid (PS_LAT = 3)
     - F + n + 6
     - 69
     - 69, 132
   * - sweep degree 0 (LOC_LAT = 12)
     - F + n + 18
     - 81
     - 81, 144
   * - sweep degree 62
     - F + n + 80
     - 143
     - 143, 206
   * - lane result_valid (LANE_LAT = 8)
     - F + n + 88
     - 151
     - 151, 214
   * - selection sel_valid (3)
     - F + n + 91
     - 154
     - 217
   * - first write-back (6, or 7 at p = 5)
     - F + n + 97
     - 160
     - 224
   * - last write-back and done
     - F + 2n + 96
     - 222
     - 348
   * - written into the RAMs
     - one cycle later
     - 223
     - 349

Where the p = 5 column has two values, they belong to pass 0 and pass 1. Pass 1 loads the lanes 63 cycles after pass 0, and its sweep starts right after the degree-62 cycle of pass 0. Its last write-back is at F + 3n + 159, because the soft output takes two cycles a symbol.

Front end
~~~~~~~~~

The front end registers each incoming symbol once. From that register it writes R_in into the word buffer (slot rotating 0, 1, 2 per word, entry s), takes the sign bits as Y0, and updates the r Horner accumulators S_i <- S_i alpha^i + Y0_j with constant multipliers. The six magnitudes go to the LRB sorter. The bypass flag needs LRB_0 at or above the threshold, which is the same as all magnitudes of the word being at or above it. The front end therefore keeps one running flag instead of waiting for the sorter.

The sorter (tsr_lrb_sorter) keeps the five least reliable bits of the word, and the first p of them are the LRBs. It closes at 480 MHz only as a merge. Stage A sorts the six keys {magnitude, bit} of the symbol through the first three layers of a five-layer network of twelve comparators. Stage B runs the last two layers for the five smallest keys. The merge stage then compares each of the five new entries with each of the five kept ones in parallel and places each entry by two comparison bits, since kept entry i lands in slot i plus the number of new entries ahead of it. A new entry goes ahead only on a strictly smaller magnitude. Kept bits came earlier in the stream and win ties this way, and within a symbol the lower bit wins through the key. The results are registered together with the syndromes and held until the next fe_done.

Pattern syndromes
~~~~~~~~~~~~~~~~~

tsr_pattern_syn takes the base syndromes and the LRBs at fe_done (and again 63 cycles later for pass 1 at p = 5). Stage A turns each LRB's symbol j into its degree m = n-1-j. Stage B forms the exponent b + i m mod 63 for i = 1 to 7 with a constant multiply and a fold of the bits above 64 (64 is 1 mod 63). Stage C looks the exponents up in a table of alpha powers and gives lane L the syndromes of pattern l = 16 pass + L (the base syndromes XOR the contributions of the flipped LRBs) and the sum of the flipped magnitudes. Lanes 8 to 15 have no pattern at p = 3, and their load registers are not written. The flip mask of a lane is its pattern index, and only the pass bit is stored.

Word buffer and the DR-4 margin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The word buffer has two read ports. The sweep reads entry n-1-m at degree m, two cycles ahead of the lanes, and broadcasts the six magnitudes to all 16 lanes (zero for the shortened degrees m >= n). The soft output reads entry s in stream order. Per-word side information (word index and LRB positions) is kept per slot and read by slot number, because the next word's fe_done arrives before this word's sweep ends.

Three slots hold up to four live words at n = 63, so the soft output must read entry s before word w+3 overwrites it (design-review finding DR-4). With F the in_first cycle of word w and S the spacing of words, entry s of word w is written at the end of cycle F + s + 1 and read by the soft output at F + n + 94 + s (p = 3 and 4). Word w+3 writes it again at F + 3S + s + 1. At n = 63 the margin is 3S - n - 93 = 33 cycles at the spacing of 63 that the scheduler produces. At p = 5 (S = 126) the read of entry s comes at F + n + 158 + 2s, and the smallest margin is 96 cycles at s = 62. The sweep reads end at F + 2n + 15, well before any overwrite.

Algebraic lane
~~~~~~~~~~~~~~

The locator (tsr_locator) solves Peterson's equations without an inversion. It keeps the locator scaled by the Hankel determinant D, Lambda~(x) = D + N1 x + N2 x^2 + N3 x^3, because the roots, the Newton identities and the Forney ratio do not change with the scale. It takes four register stages after the load:

1. the six cofactors of the 3 x 3 Hankel matrix of S_1 to S_5 (cof22 is also the 2 x 2 determinant, cof12 and cof02 its numerators of L1 and L2),
2. det3 and the three Cramer numerators of L1 to L3 against S_4 to S_6,
3. the degree: v = 3 if t = 3 and det3 is nonzero, else v = 2 if t >= 2 and cof22 is nonzero, else v = 1 if S_1 is nonzero, else v = 0 with Lambda~ = 1,
4. every Newton identity D S_j + N1 S_(j-1) + N2 S_(j-2) + N3 S_(j-3) = 0 for j = v+1 to r, and the evaluator Omega~ = S(x) Lambda~(x) mod x^v, whose coefficient k is the identity residual of j = k+1.

The results are ready five cycles after load_valid. The sweep takes the locator and evaluator at degree 0, seven cycles later, and the degree, the identity flag and the flip metric six cycles after that, when degree 0 reaches its last stage. The locator holds them until the next load, at least 63 cycles on. Because the identity check covers all j up to r, a pattern with v below t cannot pass on one spare syndrome (design-review finding DR-1).

The sweep (tsr_lane_sweep) steps degrees 0 to 62, one a cycle, through seven stages and a result register:

=====  ==========================================================================================
stage  work for degree m
=====  ==========================================================================================
1      the terms N_u alpha^(-u m) and omega_u alpha^(-(u+1) m) in constant-multiplier registers, loaded at degree 0
2      root = (Lambda~(alpha^-m) == 0), odd = X^-1 Lambda~'(X^-1) and num = X^-1 Omega~(X^-1), with X = alpha^m
3-5    the Forney value num / odd as num odd^62, with odd^62 = odd^2 odd^4 odd^8 odd^16 odd^32, one multiply level a stage
6      per bit of the value, the magnitude it adds (a corrected bit) or takes off again (a bit the pattern flipped and the correction flips back)
7      the running metric from the pattern's flip metric, the root count, up to three (degree, value) corrections, and a flag for a root at m >= n
=====  ==========================================================================================

The pattern is valid when the identities hold, no root lies in the shortened region and the root count equals v. The result is registered eight cycles after the degree-62 cycle. The flip mask and n of a sweep are taken at degree 0, because the next load rewrites the locator while the sweep runs. A lane loaded with load_en low (idle lanes at p = 3, or a bypassed word) keeps its registers still and reports result_ok = 0. The metric is kept modulo 2^10, which is exact for a valid candidate (at most 5 x 31 + 18 x 31 = 713).

Candidate list and selection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

tsr_cand_select stores the 16 lane results of each pass as entries 16 pass + L of the word's candidate list (valid flag, metric, correction count, three degrees and values) and reduces them to the best candidate in a compare tree: 16 to 8 in the first register stage, 8 to 2 in the second, then 2 to 1 and the merge with the kept pass-0 best in the third. The left input of each node holds the lower pattern index and wins on an equal metric, which sends ties to the lowest pattern. The list has two buffers that alternate per word. The soft output reads the previous word's list while the next word's results arrive. sel_valid comes three cycles after the word's last result_valid.

Soft output
~~~~~~~~~~~

tsr_soft_out steps the symbols of one word in stream order s, with degree m = n-1-s. In stage 0 it works out, for each candidate of the list and for the best one, how it differs from Y0 at this symbol (its flipped LRBs there XOR its correction value at m). Stage 1 turns each disagreement with the best candidate's bit into a key {0, metric}, and every candidate that agrees or holds no result into the all-ones key, then reduces 16 to 4 per bit. Stage 2 reduces 4 to 1 and requests R_in from the word buffer. Stage 3 merges the two passes at p = 5, takes D = Y0 XOR the best's difference, and forms r' as the competitor metric less the best metric, or beta when the key is all ones. Stage 4 forms W = sat(r' d - R_in). A bypassed word has its R_in replaced by zero in the stage register. It writes W = beta d with D = Y0 and does not count as failed. A word without a valid pattern has no valid list entry. All its bits take beta, D = Y0 and failed is set with done. At p = 5 a symbol passes the tree twice (candidates 0 to 15, then 16 to 31), and only the second pass reads the word buffer and writes.

Scheduler
---------

The scheduler has three states.

=======  =======================================================================  ================================
state    work                                                                     leaves for
=======  =======================================================================  ================================
IDLE     starts a frame, or retires a marked job                                  RUN at frame start
RUN      dispatches groups, counts done and failed pulses                         SETTLE when n words are done, IDLE when an aborted frame has drained
SETTLE   waits four cycles for xs_zero, then decides                              RUN for the next half-iteration, IDLE at frame end
=======  =======================================================================  ================================

A frame starts when the head job is loaded, unmarked and not dropped, the record of the current decision half is free, and all engines and the stream are idle. The scheduler copies the job's mode into the active set, pops the queue and starts half-iteration 1 in the same cycle. The alpha and beta tables are copied whole and shifted by one entry at each new half-iteration, and entry 0 is the current one (disp_alpha and act_beta).

Dispatch
~~~~~~~~

In RUN, group g = word_base / 4 is dispatched when words are left, the group timer has run out and the stream is idle. The timer is loaded with 62 (125 at p = 5) at each dispatch, and groups leave 63 cycles apart (126 at p = 5). The frame store reports the stream busy for n - 1 cycles after a dispatch, so at n = 63 the next group leaves right in the stream's last cycle and the spacing stays 63. disp_mask has the engines whose word 4g + e is below n. disp_first is set in half-iteration 1, and the frame store then reads no extrinsic value.

Barrier and convergence
~~~~~~~~~~~~~~~~~~~~~~~

Every engine pulses done with the last write of a word. When the count of done pulses reaches n, the scheduler enters SETTLE. The cross-syndrome accumulator flags its result four cycles after the last write. At the fourth SETTLE cycle (settle_last) the frame has converged when no word of this half-iteration failed and xs_zero is set. The frame ends there if it was aborted, if early stop is on and it converged, or if the half-iteration count has reached the cap. Otherwise the same cycle starts the next half-iteration: act_cols toggles, the count goes up, the failed count is kept for an abort, and xs_start clears the accumulator in the next cycle. The next group leaves one cycle later, and the barrier costs five cycles from the last done pulse to the next dispatch.

tsr_xsyn_acc turns the decisions of a half-iteration into the syndromes of the other direction while they are written. Entry s (the stream index of the write) holds S_1 to S_7 of the word of the other direction at position s, accumulated over the words in dispatch order. In a row half-iteration entry j is column j, whose degree of row i is n-1-i. Per group of c words Horner's rule gives S_l <- S_l alpha^(l c) + sum over e of D_e alpha^(l (c-1-e)). The group term is formed from the engines' wr_dec in the write cycle, the entry is read, scaled and written back in the next, a nonzero flag per entry (syndromes above r masked) in the one after, and xs_zero as the NOR of the 63 flags one cycle later. A partial group always uses the lowest engines, and engine 0's stream index serves the group.

Frame end and records
~~~~~~~~~~~~~~~~~~~~~

At frame end the scheduler writes the frame record of the current decision half, toggles the decision half and frees the sample half. A record holds the tag, n, k = n - r, the length error, the aborted flag, the half-iterations used, converged and the failed count of the final half-iteration. The output unit and the status push read only the record and not the active mode, which the next frame overwrites at once (design-review finding DR-2). Records are written into the halves in strict alternation from half 0 and released by the output after the status push.

The sample halves are tracked by two full flags. A load_done that did not drop its frame marks load_half full and points fill_half at the other half. A frame end, or the retire of a loaded marked job, frees the half recorded in the job.

Abort
~~~~~

An ABORT write becomes the registered pulse abort_req one cycle later, and the scheduler resolves it in the cycle it arrives. The target is, in this order:

1. the active frame, if one is decoding, is not marked and does not end in this cycle,
2. else a frame that starts in this cycle, which starts marked,
3. else the oldest unmarked job in the queue, through mark_oldest (the queue skips an entry popped in the same cycle).

With no target the request has no effect. A marked active frame stops dispatching at once and ends, without a barrier, in the cycle the last dispatched word reports done. Its record counts the running half-iteration only if all its words had been dispatched, and otherwise reports the previous one with that half-iteration's failed count. An abort that meets the barrier in SETTLE ends the frame at settle_last with the completed half-iteration counted. A marked job in the queue is retired when it reaches the head and its frame was consumed (loaded, or dropped by the input). Retiring pops it, frees its sample half if it had one and writes a record with ABORTED set and HI_USED, CONVERGED and FAILED zero into the next decision half in turn. Each accepted job thus posts one status in submission order (design-review finding DR-7).

Input
-----

tsr_input has four states: IDLE (between frames), LOAD (beats written two symbols each), FILL (zero-fill after an early tlast) and SKIP (beats dropped up to a late tlast, or up to the next tuser beat). s_axis_tready comes from a register and is gated by rst_n. In IDLE it is set when a job waits at the load side of the queue and either the fill half is free or the job is marked. Beats without tuser are then accepted and dropped, and a beat with tuser opens the frame. The geometry (n and the fill half) follows the waiting job until the frame opens.

An accepted beat requests the writes of its two symbols, and a frame takes ceil(n^2 / 2) cycles without detector stalls. For odd n the second symbol of the last beat is not written. A marked job's frame is accepted without writes (load_dropped). An early tlast drops tready and requests zeros two symbols a cycle up to the last symbol. A full frame without tlast moves to SKIP. load_done pulses with the last request, with the length error and the half, and the next frame can open after one idle cycle. len_err_event sets the interrupt cause.

A beat with tuser in LOAD or SKIP closes the frame as an early tlast would (design-review finding DR-10). The beat writes nothing there. It goes into a holding register (held_reg, with the pair and its tlast), and tready drops. From LOAD the frame moves to FILL for the rest of its symbols, while a full frame in SKIP, or a dropped one, ends at once. Back in IDLE the input computes the same condition that would raise tready, but with a beat held it sets take_reg instead. In the next cycle the held beat opens the frame exactly as a port beat with tuser would, and tready rises one cycle later. take_reg comes from a register, like tready, so the held beat sees the geometry of the waiting job that the previous cycle loaded.

The requests pass through one register stage (enables, half, banks, addresses and data) before they reach the banks, so no input port has a combinational path to a RAM pin. The last write of a frame therefore lands one cycle after load_done. A frame that starts decoding at once is first read by the stream three cycles after load_done, so the stage costs no cycle at the ports.

Output
------

tsr_output works through the frame records in strict alternation. For a decoded frame (state DATA) it issues a read of four symbols of one row per cycle (fewer in the last group of a row) while the 160-bit accumulator has room for the reads in flight, packs the symbols LSB first and moves every full 64-bit beat into a two-entry register slice. The last beat is zero-padded. It then loads the status beat (status word, n, k) into the slice once the status FIFO has room (STATUS), and pushes the word and releases the record in the cycle after the beat transfers (SENT). An aborted record sends no beat and only pushes its status (ABORT). m_axis_tvalid and the data come from registers, and m_axis_tvalid is gated by rst_n.

The slice is an output register with a skid entry behind it. The accumulator may hand over a beat whenever the skid entry is empty, and that decision reads only registers. The beat goes into the output register if it is empty or being sent, and into the skid entry otherwise. A stalled output register is refilled from the skid entry in the cycle it sends. m_axis_tready thus only enables the slice registers and the flop that records the transfer of a status beat, and it no longer reaches the accumulator's shifter or counters. The status push waits for that flop, one cycle after the transfer. With m_axis_tready high the slice adds no bubble, and after a long stall the page buffer gets the two beats of the slice and two full beats of the accumulator in four consecutive cycles.

At k = 56 a frame is 784 reads and 294 data beats. With m_axis_tready always high the output is read-limited at 24 bits a cycle, and a simulation showed 789 cycles from the start of a frame's output to its status beat. This is well within a decode, and the output holds up the decoder only when the page buffer stalls for longer than a frame.

Host interface
--------------

tsr_apb_regs decodes the address in the setup phase into a one-hot select register. The decode runs without a reset, also during reset, and holds through an access phase that waits, so a transfer set up during reset is taken in the first cycle after it. Read data and pslverr come from flops through a mux, and no path runs from s_apb_paddr to s_apb_prdata. Writes, the submit push and the STATUS pop act in the access phase. A submit checks the staged mode (n >= 32, r in 3, 5, 7, p in 3, 4, 5, cap 1 to 16) and the queue's full flag in the same cycle. The abort write becomes the registered pulse abort_req. irq is registered and follows a change of the causes one cycle later.

tsr_job_queue keeps four entries with the tag and the 168-bit mode. Frames are loaded and jobs are marked strictly oldest first. The loaded and the marked entries each form a run from the head, and the queue keeps them as two counts. The load side is the entry loaded_count places behind the head. tsr_status_fifo is an eight-word FIFO in flops.

Cycle budget
------------

A half-iteration with G = ceil(n/4) groups, group spacing S and a word latency L from dispatch to the last write takes 1 + (G-1) S + L + 4 cycles from its start to the start of the next. The first 1 is the cycle from the start to the first dispatch, and the last 4 are the SETTLE cycles after the last done. A frame takes cap half-iterations plus one cycle from its end to the next frame's start. For the requirement's case the counts are:

=====================================================  ======================  ============
item                                                   rule                    n = 63, p = 4
=====================================================  ======================  ============
engine initiation interval II                          63, 126 at p = 5        63
group spacing S as built                               max(II, n)              63
groups G per half-iteration                            ceil(n / 4)             16, last with 3 words
last dispatch after the half-iteration start           1 + (G - 1) S           946
word latency L, dispatch to last write                 2n + 100                226
barrier, last done to next half-iteration start        4                       4
half-iteration                                         1 + (G-1) S + L + 4     1,176
frame, cap 8, decode start to next decode start        8 x 1,176 + 1           9,409
requirement                                                                    10,600
=====================================================  ======================  ============

The frame takes 9,409 cycles against the requirement of 10,600, a margin of 1,191 cycles. At 480 MHz that is 19.6 us per frame, or 0.96 Gbit/s of information bits for the 56 x 56 frame with four full iterations. A top-level simulation of five back-to-back frames (n = 63, r = 7, p = 4, cap 8, early stop off, no stalls on either stream) measured 9,409 cycles between the decode starts of frames 2 to 5 (make test, case perf_throughput) and 1,176 cycles per half-iteration. Loading a frame (1,985 beats) and sending one (295 beats) overlap the decode of another frame, and with two sample halves a loaded frame waits for the running decode to end.

At p = 5 the same rule with S = 126 and L = 3n + 163 gives 2,247 cycles per half-iteration at n = 63, which the simulation also showed.

Power
-----

The block saves power in the following ways:

- Chip enables are driven only with an access, and each access enables one macro. The extrinsic buffer is not read in a frame's first half-iteration.
- Every datapath register loads through an enable (the valid of its stage), so idle pipelines hold their values and synthesis can gate their clocks.
- At p = 3 lanes 8 to 15 are not loaded and hold their registers. A bypassed word keeps its pipeline slot with all 16 lanes idle.
- An engine outside disp_mask in the last group of a half-iteration gets no stream and stays idle, and its banks are not enabled.
- Early stop ends a frame at the first converged barrier.
- With no job in the queue the input holds tready low and the scheduler stays in IDLE. No RAM is enabled and the engines see no input.

Per frame at n = 63 (k = 56) the bank accesses are n^2 input writes, cap n^2 sample reads, (cap - 1) n^2 extrinsic reads, cap n^2 extrinsic writes, cap n^2 decision writes and 784 output reads, each of which enables all four decision banks. That is 32 n^2 + 3,136 = 130,144 enables at cap 8 and 4 n^2 + 3,136 = 19,012 (14.6%) for a frame that stops after one half-iteration. make test measures the same counts, averaged over the four frames of the cases perf_power_fixed and perf_power_early, whose frames all converge in the first half-iteration. An engine is busy 222 cycles per word from in_first to done, and its words overlap. Engines 0 to 2 are therefore busy 15 x 63 + 222 = 1,167 cycles per half-iteration and engine 3 (15 words) 1,104. That makes 36,840 engine cycles per frame at cap 8, the count that make test measures in the case perf_power_fixed.

Reset
-----

rst_n is synchronous and active low. Every control register is reset. Datapath registers, the word buffers, the candidate lists, the cross syndromes and the RAM contents are not, because they are written before they are read. The cross syndromes are cleared by xs_start at each half-iteration and xs_zero resets to 1. While rst_n is low, s_axis_tready, m_axis_tvalid, s_apb_pready and irq are held low by gates on rst_n, because their flops would otherwise keep their old value through the first reset cycle. After reset the staging registers hold their specified reset values (MODE n = 63, r = 7, p = 4, cap 8, early stop on), the queue, the status FIFO and the records are empty, and the input discards beats until one carries tuser. An APB transfer whose setup phase fell in reset waits in its access phase and is taken in the first cycle after reset.

Bound checkers
--------------

The checkers are SystemVerilog modules bound into the design units with bind statements at the end of each checker file. They are active in the unit testbenches of their units and in all top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - bound into
     - asserts
   * - tsr_apb_regs
     - pready low in reset and high otherwise, irq low in reset, pslverr only in an access phase, pslverr and zero read data for an unmapped address and no pslverr on a mapped register other than SUBMIT, a push only from a submit that is not refused, a submit to a full queue refused, abort_req a pulse that follows every ABORT write of bit 0, a pop exactly for a STATUS read of a non-empty FIFO with VALID to match, irq one cycle behind the enabled causes
   * - tsr_job_queue, tsr_status_fifo
     - no push when full, no pop when empty, count and level consistent with push and pop, load_done only with a job at the load side, the loaded and marked entries each a run from the head
   * - tsr_input
     - tready low in reset, the source holds a beat until it transfers, tready between frames only with a job that can take the frame, the two writes of a beat in different banks (DR-5), load_done a pulse, a beat held exactly after a tuser beat inside a frame, tready low while it is held, the held beat taken only between frames for a job that can take it and never in the cycle after load_done, and its pair written as the first of the next frame (DR-10). The write checks follow the registered writes, one cycle behind the port
   * - tsr_frame_store
     - at most one stream read and one write-back per bank in every cycle, the fill half never the streamed half, write-back and output reads in different decision halves, chip enables only with an access, no extrinsic read in a first half-iteration, dispatch only while the stream is idle, write-back in lockstep
   * - tsr_ram_1r1w
     - a read never meets a write of the same entry
   * - tsr_output
     - tvalid low in reset, a beat held until it transfers, the skid entry filled only behind a stalled beat and never pushed when full, a beat offered in the cycle after a transfer whenever the slice had another, the status push in the cycle after the status beat, reads only of a valid record, read data two cycles after the read, status push only with room, release only of a valid record, the reserved room equal to the accumulator plus the reads in flight and never above 160 bits
   * - tsr_scheduler
     - every word dispatched exactly once per half-iteration and below n, no empty group, groups at least II apart, the barrier and a half-iteration start with no word in flight, barrier turnaround within 10 cycles, records written only into a free half, at most one abort target per request and none without a request, frames start only on a loaded sample half
   * - tsr_xsyn_acc
     - write-back engines are the lowest of the group and write the same stream index below n, no write meets the clear
   * - tsr_top
     - no extrinsic element is read before the previous half-iteration wrote it, and none is written twice in one half-iteration
   * - tsr_front_end
     - in_valid only inside a word, words of exactly n symbols, fe_done exactly FE_LAT cycles after in_last, the LRB list sorted by key, results held between words, slots rotating 0, 1, 2, word-buffer writes in stream order
   * - tsr_alg_lane
     - every result marked ok clears every syndrome of its load (sum over u of e_u alpha^(i m_u) = S_i for i = 1 to r), its count equals the locator degree, a lane loaded with load_en low reports result_ok low, sweep and result timing as specified (LOC_LAT, 63 consecutive degrees, LANE_LAT), loads at least 63 cycles apart, result flags never unknown and result fields held between results
   * - tsr_engine
     - no word-buffer entry overwritten before the soft output read it, and each read exactly once (DR-4), selection three cycles after the word's last result, the selected best valid and of least metric with ties to the lowest index, idle lanes at p = 3 and for a bypassed word, corrections inside the word, writes in stream order with the right word index, done with the last write, failed only with done, words at least II apart

Notes for layout
----------------

A synthesis of the full four-engine design at the slow corner (make synth) gives 556,268 cells, 87,771 of them registers, and meets 480 MHz with 20 ps to spare by the synthesis estimate of the layout. The synthesis trades spare time for area, which keeps the reported slack near zero. make pnr lays out each unit, the frame store, the engine and the top with one engine, but not the four-engine top. The latest path of the synthesis runs from rst_n straight through to s_apb_pready, because the interface makes a reset gate s_apb_pready, s_axis_tready, m_axis_tvalid and irq in the same cycle. In the layout of the top with one engine, the tightest port path is instead s_apb_psel, s_apb_penable or s_apb_pwrite through the decode to s_apb_pslverr, with 28.5 ps of setup at the slow corner, and the reset paths keep 37.8 ps or more (Layout, section Results). An integrator must budget all of them as port-to-port paths. Inside the block, the path that deserves attention on the chip is the fan-out of the sweep's valid and degree registers of each engine to the Chien and Forney registers of all 16 lanes. The sweep's read symbol counts down from n - 1 in a register of its own, so the word-buffer read select comes straight from flops.

No input port reaches a RAM pin, and s_axis_tready and m_axis_tvalid come from registers. m_axis_tready only enables the output's register slice and one flop.

The constraints give each port 30% of the period outside the block.
