Read detector design
====================

The read detector works on stripes of four rows. Past the input, every unit takes one stripe at a time, one stripe column (four cells) a cycle, and all units run at once on different stripes. The units pass stripes through rings of RAM slots, and the sequencer starts each unit on a stripe only when the slots it reads are complete and the slot it writes is free, so no two units ever meet on a RAM port.

::

   APB --> apb_regs: staging, job queue (2), status FIFO (4), irq
              | jobs                                     ^ status
              v                                          |
   samples --> input --> raw ring --> equalizer --> z ring --+--> stage 1 --> LLR ring 1 --+
                (4 slots x 2 banks)              (8 slots)   |                             |
                                                             +--> stage 2 <----------------+--> output --> LLRs
                                                             |        --> LLR ring 2 ------+      ^
                                                             +--> stage 3 <----------------+      |
                                                                      --> LLR ring 3 -------------+
                       seq: page contexts, slot states, stripe starts

Units
-----

===================  ==============================================================================
module               job
===================  ==============================================================================
tsr_det_top          wires the units, rings and host interface
tsr_det_apb_regs     APB registers, staging, two-entry job queue, four-entry status FIFO, interrupt
tsr_det_input        stream unpacking, start mark and length check, row words into the raw ring
tsr_det_equalizer    5 x 5 FIR of one stripe column a cycle from the raw ring into the z ring
tsr_det_stage        cancellation, estimates and four row detectors; one instance per stage
tsr_det_row_det      max-log-MAP along one row, one cell a cycle, sliding windows of 16
tsr_det_output       gain and saturation, stripe-to-raster transposition, twelve LLRs a beat
tsr_det_seq          page contexts, ring slot states, stripe starts and releases
tsr_det_ring         a ring of single-port RAM slots with several read and write ports
===================  ==============================================================================

Widths, register offsets and the packed mode are named in tsr_det_defs.vh. The estimate table of the chapter "Read detector algorithm" is the generated function tsr_det_est in tsr_det_est_table.vh.

Memories
--------

Every ring slot is its own tsr_ram_1rw, so concurrent units never share a RAM port. A read returns its data in the next cycle, and the data is valid only in that cycle.

==================  =====  =====================  =========================  ================================
ring                slots  RAM a slot             word                       address
==================  =====  =====================  =========================  ================================
raw                 4 x 2  128 x 64 (one macro)   eight samples of one row   row bit 1 in [6], word in [5:0]
z                   8      512 x 32 (two macros)  one stripe column          column
LLR, one a stage    5      512 x 32 (two macros)  one stripe column          column
output transpose    2 x 2  128 x 40 (one macro)   eight 5-bit LLRs of a row  row in [6:5], word / 2 in [4:0]
==================  =====  =====================  =========================  ================================

Raw slot p has two banks, 2p for the even rows of its stripe and 2p + 1 for the odd rows, so the raw ring has eight banks numbered 0 to 7. Word w of a row holds columns 8w to 8w + 7, column 8w + k in bits [8k+7:8k]; columns past W - 1 are written as zero. A stripe column word holds row i of the stripe (row 4k + i) in bits [8i+7:8i]. Rows of a partial last stripe past H - 1 are never read, because every unit treats them as outside the page.

Stripe handshake
----------------

The sequencer starts the equalizer, each stage and the output with the same handshake. A unit raises ready when it can take a new stripe. The sequencer pulses start with the page context, the stripe index within the page, a flag for the page's last stripe and the slots to use. The unit then reports, in the order of its starts, rd_done in the cycle of the last read of a stripe, after which its input slots may be released, and wr_done in the cycle of the last write of a stripe, after which its output slot is complete. A unit may take the next start before the last stripe's writes are done, which lets the row detectors stream across stripe ends. A unit reads its stripes one at a time in start order and writes their slots in the same order, so its reads touch only the slots of the oldest stripe with reads outstanding and its writes only the slot of the oldest stripe with writes outstanding, and a stripe's wr_done never comes before its rd_done.

===================  =====  ==========================================================================
signal               dir    meaning
===================  =====  ==========================================================================
ready                out    a start is taken in this cycle
start                in     one-cycle pulse, only while ready
start_ctx            in     page context, 0 or 1
start_stripe[7:0]    in     stripe index k within the page
start_last           in     k is the page's last stripe
start_*_slot         in     slots of the unit's rings (below)
rd_done              out    last read of the oldest stripe with reads outstanding
wr_done              out    last write of the oldest stripe with writes outstanding (not the output)
===================  =====  ==========================================================================

The sequencer gives each unit both contexts' modes (ctx_mode, two packed modes of TSR_DET_MODE_BITS, context c at [c*338 +: 338]), and a unit latches what it needs at start. A unit may also take taps and weights from ctx_mode when a stripe's first column reaches them, because a context's mode never changes while a stripe of its page is inside a unit.

Ring ports
----------

A ring port is a set of parallel buses, port i at [i*N +: N] of each: rd_en, rd_slot, rd_addr and rd_data for reads, wr_en, wr_slot, wr_addr and wr_data for writes. tsr_det_ring takes parameters SLOTS, SLOT_W, DEPTH, ADDR_W, WIDTH, WR_PORTS and RD_PORTS, turns every port request into the chip enable of its slot, and returns each read port's data in the next cycle. Two requests to one slot in a cycle are an error, caught by the ring's checker. The ring also takes rst_n and holds every chip enable low while it is low, because the units' request registers are only meaningful once reset has cleared them.

===============  =========================  ====================================================
ring             writers                    readers
===============  =========================  ====================================================
raw (8 banks)    input, two write ports     equalizer, eight read ports, port i for row 4k-2+i
z                equalizer                  stage s, one read port each (port s-1)
LLR ring s       stage s                    stage s+1, three read ports (k-1, k, k+1); output
===============  =========================  ====================================================

The raw ring's "slot" buses carry a bank number (3 bits). Two rows of one stripe share a bank (rows 4k and 4k+2, or 4k+1 and 4k+3), so the equalizer must never read both in one cycle.

Unit ports
----------

Besides clk, rst_n and the handshake above, the units have these ports.

tsr_det_input: s_axis_tdata, s_axis_tvalid, s_axis_tready, s_axis_tlast and s_axis_tuser; job_valid, job_data[TSR_DET_JOB_BITS-1:0] (mode in [337:0], tag in [345:338]) and job_pop from the job queue; ctx_avail from the sequencer and page_open (pulse, the job being popped), page_close with page_len_err (pulse, the open page is closed and its length error is final) to it; raw_wr_slot[1:0] and raw_wr_ok from the sequencer (the slot to fill next, and that it is free), stripe_done (pulse, the slot now holds a complete stripe) to it; two raw write ports. The sequencer hands out raw slots in ring order: raw_wr_slot moves to the next slot at stripe_done, and raw_wr_ok rises once that slot is free and reserved for the input, at the earliest in the cycle after stripe_done. A page_close in the same cycle as a page_open belongs to the page that was already open, if there is one.
Its write buses are raw_wr_en, raw_wr_bank, raw_wr_addr and raw_wr_data, with port 1 carrying only the deferred tail words. The input takes raw_wr_slot when raw_wr_ok is high and it holds no slot, also before a page opens, and it looks at raw_wr_ok again only from the cycle after its stripe_done, so the sequencer may update both in that cycle and must not wait for a page to open before it offers a free slot. stripe_done comes in the cycle after the stripe's last write, page_open and job_pop in the cycle after the page's first beat is taken, and page_close in the cycle after the beat that closes the page, or one cycle after page_open for a page closed by its own first beat.

tsr_det_equalizer: start_raw_slot_up, start_raw_slot and start_raw_slot_down (raw slots of stripes k-1, k and k+1; those outside the page are not read), start_z_slot; eight raw read ports; one z write port. Its ring buses are raw_rd_en, raw_rd_slot, raw_rd_addr and raw_rd_data, and z_wr_en, z_wr_slot, z_wr_addr and z_wr_data. It takes W + 2 cycles a stripe and begins the next stripe's reads in the cycle after, provided that stripe was started by then.

tsr_det_stage #(STAGE): start_z_slot, start_prev_slot_up, start_prev_slot and start_prev_slot_down (slots of stripes k-1, k and k+1 in ring STAGE-1; unused in stage 1), start_wr_slot; one z read port, three read ports on ring STAGE-1 (tied off in stage 1, where prev_rd_en stays low and prev_rd_data is ignored), one write port on ring STAGE. Its ring buses are z_rd_*, prev_rd_* (port 0 for k-1, 1 for k, 2 for k+1) and llr_wr_*. Its four tsr_det_row_det instances take the stripe's four rows. A stripe takes W + 1 cycles, so each detector sees one idle cycle between rows, and a stage accepts at most eight stripes between start and wr_done (ready stays low beyond that), more than the four that the sequencer starts (see Sequencing). The LLRs of rows past H - 1 in a partial last stripe are written as zero.

tsr_det_row_det: in_valid, in_first, in_last, in_u (9-bit signed) and in_ctx (the cell's page context), sampled with every cell; ctx_taps and ctx_weight, the in-row taps and the stage's weight of both contexts (context c has h(0,-1) in ctx_taps[24c+7:24c], h(0,0) and h(0,1) in the next two bytes, and its weight in ctx_weight[12c+11:12c]); out_valid, out_first, out_last and out_llr (8-bit signed), a fixed number of cycles after the matching input. A row is 2 to 384 cells with in_valid high on every cell, and rows may follow each other with no gap. The latency is 72 cycles, so a cell that is sampled in cycle t has its LLR on out_llr in cycle t + 72.
The row detector keeps its cells in a history of 64 slots, one a cycle, and a slot holds only the sample, the cell's marks and its context. The backward units and the forward side read the taps and the weight from ctx_taps and ctx_weight by that context when they read the slot, up to 64 cycles after the cell came in, so a context's values must hold from its first cell in until the LLR of its last cell is out. The stage meets this without extra logic, because a page's mode does not change while any of its stripes is in the stage, and the checkers of the row detector and the stage both assert it.

tsr_det_output: start_ring (the page's S, 1 to 3) and start_slot; one read port on each LLR ring (port s-1 to ring s); ctx_tag[15:0], ctx_closed[1:0] and ctx_len_err[1:0] from the sequencer; status_push and status_word (tag in [7:0], LEN_ERR in [8]) with status_full to the status FIFO; page_done (pulse with page_done_ctx, in the cycle of the status push) to the sequencer; m_axis_tdata, m_axis_tvalid, m_axis_tready, m_axis_tlast and m_axis_tuser.
Its read buses are llr_rd_en[2:0], llr_rd_slot, llr_rd_addr and llr_rd_data, with port s-1 on LLR ring s. It is ready when it is not reading a stripe and its next transposition slot is free, and it reads a stripe in W cycles with rd_done on the last read. status_push and page_done follow m_axis_tready in the same cycle, which is the only path from m_axis_tready that leaves the unit, and it ends in registers.

tsr_det_apb_regs: the APB slave ports; job_valid, job_data and job_pop; status_push, status_word and status_full; len_err_event from the input (page_close with page_len_err); job_count and status_count; irq.
job_count (2 bits) and status_count (3 bits) are outputs that report the queue levels shown in LEVEL. irq is an OR of the IRQ_ST and IRQ_EN flops, so it follows a change of either in the same cycle.

Sequencing
----------

The sequencer gives a page a context when the input opens it and frees the context one cycle after the page's status push. It tags every complete ring slot with its context and stripe, and starts a unit on stripe k of a page only when:

===============  ================================================================================================
unit             needs
===============  ================================================================================================
equalizer        raw slots of stripes k-1, k and k+1 complete (those inside the page), a free z slot
stage 1          z of stripe k, a free slot in LLR ring 1
stage s > 1      z of stripe k, stage s-1's LLRs of stripes k-1, k and k+1 (those inside the page), a free slot in LLR ring s
output           the LLRs of stripe k in ring S of the page, and the page is the oldest not yet sent
===============  ================================================================================================

Stages past a page's S skip that page. The output counts as taking the oldest page not yet sent until all of that page's stripes have been started on it, so it can be started on the next page's stripes while the last beat of the page before waits for its close or for room in the status FIFO. A unit has at most four stripes started and not yet done, and the sequencer decides a start from registered slot states and issues it in the following cycle. A slot is released when its last reader is done with it: a raw slot when the equalizer has read stripe k+1 (or the page's last stripe), a z slot when the page's last stage has read it, an LLR slot of ring s when stage s+1 has read stripe k+1 (or the page's last stripe), or when the output has read it for a page that ends at stage s.

Output unit
-----------

The output reads a stripe from the LLR ring of the page's last stage one column a cycle, scales and saturates it with the page's gain, and gathers eight columns in a 4 x 8 register block. Each full block (or the stripe's short last one) goes into a two-entry group FIFO and is written into the stripe's transposition slot as four row words, one a cycle. Cells past the end of a row are written as zero. A slot is full once the stripe's last group is written, and only then does the packer read it, so a stripe never leaves before it has been produced in full.

Each of the two slots has two banks, and each bank is a 128 x 40 tsr_ram_1rw that the wrapper maps onto one fakeram7_128x64 with bits 63:40 unused. With n = ceil(W / 8) words a row, word w of row r is word r n + w of the stripe's raster order. It goes to the bank given by the parity of that index, at address {r, w / 2}. Two consecutive words of the raster order are therefore always in different banks, also where a row's tail word meets word 0 of the next row. With W = 33 (n = 5), for example, row 0 fills banks 0, 1, 0, 1, 0 and row 1 starts in bank 1.

The packer reads a full slot two raster words a cycle, the even one from bank 0 and the odd one from bank 1, and sends 9 to 16 cells down its pipeline. A stripe of R rows takes ceil(R n / 2) reads, and a partial last stripe with R and n both odd ends on one word, for which bank 1 is not enabled. A full stripe averages 2 W / n cells a read, which is 13.2 at W = 33 and more for every other width, so the packer outruns the twelve cells a beat needs. A partial last stripe of one row can average less (11 at W = 33), and the cells that the buffer already holds carry it. The read data is packed into a 16-cell pair register in the next cycle and appended to the cell buffer in the cycle after, so a read reaches the buffer three cycles after it issues.

The cell buffer holds 56 cells, oldest first, and feeds a two-beat output queue: the output register and one skid entry behind it. A beat of the twelve oldest cells enters the queue whenever the buffer holds twelve cells (or the page's last ones) and the skid entry is free. The packer issues a read while the buffer's count plus the cells in flight stays at or below 40, or 52 in a cycle in which a full beat leaves for the queue. The room check and the queueing of a full beat use registers only, so m_axis_tready does not reach the packer or the transposition RAM pins. It only enables the output register and sends a queued beat to the skid entry when the output register is held. The page's last beat clears the buffer instead of shifting it, which keeps ctx_closed and status_full off the buffer's long paths. Because a read takes three cycles to arrive, the buffer must carry the output over every read that the room check holds back. We sized it with an exhaustive search of this loop over every m_axis_tready pattern and every stripe arrival time, for W from 32 to 384 and H from 4 to 16: at 52 cells a beat could still miss its cycle at W = 33, and at 56 none did.

Inside a stripe, the output then offers a new beat in the cycle after each transfer. It waits only before the beat that holds a stripe's first cell, until the packer reaches that stripe, and before the page's last beat. That beat enters the queue only once the input has closed the page and the status FIFO has room, and the page's status is pushed when it transfers. The packer does not start the next page before the last beat has entered the queue, so the buffer holds one page at a time.

A page costs 4 n ceil(H / 4) transposition writes, because every group writes all four rows, and H n reads, one enable for each word read. The output's bound checker asserts the bank and address of every access, that the packer reads each full slot in raster order, two words at a time, that the buffer never takes more than 56 cells, and the rate above at the unit's port.
