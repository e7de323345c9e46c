Retry engine design
===================

The retry engine runs one job at a time. The sequencer pops a job from the queue, checks it against its slot and starts the input, the reader and the datapath on it. The input frames the page and issues one beat of twelve LLRs a cycle into the datapath, the reader fetches the slot's old words ahead of the beats, and the datapath combines the two, writes the new sums into the spare buffer and hands the output beats to a credited output FIFO. Once the job's last beat has issued and the datapath has drained, the sequencer commits or discards the pass, pushes the status and pops the next job, all in one cycle.

What is seen at the ports is specified in "Retry engine interface specification" and the arithmetic in "Retry engine algorithm". This document follows the RTL, and its cycle counts are derived from the RTL. Where a figure was also measured, the section names the make target.

::

                 +-------------------------------------------------------------+
    s_apb_* <--->|  u_apb_regs   staging, job queue (4), status FIFO (4), irq  |---> irq
                 +-----+--------------------------------------------^----------+
                       | jobs, abort, forgive                       | statuses
                 +-----v--------------------------------------------+----------+
                 |  u_seq   slot table, buffer map, job flow, aborts           |
                 +---+----------^-----------------------^----------------------+
                     | run_*    | beats_done            | dp_busy, sums
                 +---v----------+--+  issue   +---------+----+  out   +------------+
    s_axis_* --->|  u_input        |--------->|  u_datapath  |------->|  u_output  |---> m_axis_*
                 |  skid (2)       |          |  3 stages    |        |  FIFO (8)  |
                 |                 |          +---^-------+--+        |            |
                 |                 |<-------------|-------|-----------|            |
                 +---+-------------+   credit     |       |           +------------+
              rd_pop |                            |       |
                 +---v-------------+   old word   |       |
                 |  u_reader       |--------------+       |
                 |  FIFO (4)       |                      | wr_*
                 +---+-------^-----+                      |
                rd_* |       | rd_data                    |
                 +---v-------+----------------------------v----+
                 |  u_store   SLOTS + 1 buffers of 2,048 x 108 |
                 +---------------------------------------------+

Units
-----

===================  ======================================================================================
module               job
===================  ======================================================================================
tsr_retry_top        wires the units, parameter SLOTS (1 to 4, default 2)
tsr_retry_apb_regs   APB registers, staging, four-entry job queue, four-entry status FIFO, abort and forgive pulses, irq
tsr_retry_seq        slot table, buffer map, job start and mode check, commit or discard, status push, abort resolution
tsr_retry_input      two-entry skid, page framing and length check, zero fill, READOUT beats, close beat, owed pages
tsr_retry_reader     prefetch of the slot's old words into a four-entry FIFO
tsr_retry_datapath   twelve lanes of weight, add and saturate, output gain, and the FLIPS and MAG sums
tsr_retry_store      SLOTS + 1 buffers, one read and one write a cycle on different buffers
tsr_retry_output     credit count, eight-entry FIFO and the registered m_axis stage
tsr_retry_fifo       flop FIFO shared by the queue, the status FIFO, the reader and the output
===================  ======================================================================================

Widths, fields, register offsets and the packing of a job and a status entry are named in tsr_retry_defs.vh. A queued job is 42 bits (tag, op, slot, weight, gain, CELLS, NO_OUT), and a status entry is 55 bits, so FLIPS and MAG travel with the status and are latched when STATUS is popped.

We keep the run fields (run_op, run_cells, run_weight, run_gain, run_no_out, run_rd_buf, run_wr_buf) in registers of the sequencer. They load when a job that runs beats is popped and hold until the next such job, so the input, the reader, the datapath and the store read the running job from them without a copy of their own. run_start is high in the first cycle in which they hold the new job.

Buffers and ownership
---------------------

A buffer holds one page of accumulations, one 108-bit word a beat with lane j's 9-bit A in bits [9j+8:9j], and 2,048 words deep. Each buffer is a tsr_ram_1rw of 2,048 x 108, which maps to three fakeram7_2048x39 macros side by side with 36 bits in each and the top three bits of every macro written as zero. A read in cycle t returns its word in cycle t + 1, selected by a registered buffer index.

There are SLOTS + 1 buffers. The sequencer keeps a map from each slot to its buffer and one spare buffer, and the map is always a permutation. Only a commit changes it, by swapping the slot's buffer with the spare in the cycle the job's status is pushed. A reset sets the identity map (slot s in buffer s, the spare is buffer SLOTS) and empties every slot.

=========  ====================  =============  ===============================
job        reads                 writes         on commit
=========  ====================  =============  ===============================
START      nothing               the spare      slot and spare swap buffers
COMBINE    the slot's buffer     the spare      slot and spare swap buffers
READOUT    the slot's buffer     nothing        (never commits)
=========  ====================  =============  ===============================

Because a job reads a slot's buffer and writes the spare, no buffer sees a read and a write in the same cycle. For example, with SLOTS = 2 after reset, a START on slot 0 writes buffer 2 and its commit leaves slot 0 in buffer 2 with buffer 0 spare. A COMBINE on slot 0 then reads buffer 2 and writes buffer 0, and after its commit slot 0 is in buffer 0 again with buffer 2 spare. A discarded pass leaves the map as it was, so the half-written spare is simply overwritten by the next pass.

Pipeline
--------

A beat moves through the block on a fixed schedule once it issues. The table counts cycles from the cycle t in which the beat is issued into the datapath.

==========  ========================================================================================
cycle       step
==========  ========================================================================================
t - 1       the beat transfers on s_axis and is written into the skid
t           it reaches the skid head and issues, taking its old word from the reader FIFO and an output credit
t + 1       stage 1: c = R(w L, 3), A = sat9(A_old + c), the flips and the magnitude of the beat
t + 2       stage 2: the write request to the spare buffer, A G with rounding and sat5, the FLIPS and MAG sums add the beat
t + 3       stage 3: the output beat is handed to the output unit
t + 4       the beat is valid on m_axis, if no earlier beat waits in the output
==========  ========================================================================================

The input accepts beats into a two-entry skid behind a registered s_axis_tready, and the head of the skid feeds the issue logic directly. tready is registered from the skid's count for the next cycle and is low when the skid will hold two beats, so one beat a cycle flows as long as the head issues in the cycle it arrives. The skid adds one cycle, which is why a beat issues at the earliest in the cycle after its transfer.

The issue bus is combinational from the skid head, the beat counters and the job's run fields. The datapath registers the beat with its own weight, gain, tuser and tlast marks and NO_OUT when it issues, so the stages do not look at the run fields again. The one exception is the write buffer, which the store takes from run_wr_buf in the write cycle. That is safe because the next job starts only after the datapath has drained. Stage 1 holds the 6 x 5 weight multiply and the 9-bit saturating add, and stage 2 the 9 x 8 gain multiply with its rounding and saturation, so the two multiplies do not share a stage. The datapath does not stall.

A READOUT beat and a zero-fill beat carry all LLRs zero. A START beat and a close beat take A_old as zero, whatever the reader FIFO shows at its head. A close beat also writes nothing and leaves the output all zero with tlast.

The output unit counts credits, one for each of its nine places (eight FIFO entries and the m_axis register) that is free and not promised. A beat that will be sent takes a credit in its issue cycle and returns it in the cycle it transfers on m_axis. The credit seen by the input is a flop of the count after this cycle's issue and transfer, so m_axis_tready reaches only that count and the FIFO pop. With m_axis_tready high a beat holds its place from t to t + 4, five cycles, so nine places keep one beat a cycle going with room to spare. A beat that finds the FIFO empty and the m_axis register free goes straight into the register.

For a COMBINE or READOUT the reader reads the slot's buffer from address 0 up. The first read goes out in the run_start cycle, a word reaches the FIFO head two cycles after its read, and the reader reads again in every cycle in which the FIFO count plus the read in flight is below four. A popped entry frees its place in the cycle after the pop, so three entries sustain one word a cycle and the fourth keeps the reader one word ahead of a stalled input. The FIFO's synchronous reset doubles as the flush at beats_done, which also drops the word of a read still in flight.

Make test measures a latency of 5 cycles (retry_latency) from an input transfer to the first cycle its output beat is valid, against the target of 6.

Flow control
------------

A data beat issues when all of these hold:

- the running job is a START or COMBINE with its page open (or opening at this beat), or it runs its zero fill or a READOUT,
- for a COMBINE or READOUT, the reader FIFO has a head (the beat pops it),
- for a job with NO_OUT low, the output has a credit.

A close beat needs only the credit. A beat that waits for its old word or for a credit stays at the skid head, and s_axis_tready falls once a second beat has been accepted behind it.

Drops do not wait. With no page open, a beat without tuser is taken from the skid head and dropped in the cycle it reaches the head, and so is a tuser beat that opens an owed page. Neither looks at the reader FIFO or the credit, so a page that no running job can take (its job failed the mode check, was aborted, or owes a page) drains at one beat a cycle even with m_axis_tready held low. We need this because a COMBINE that fails its mode check issues no read, so its reader FIFO never gets a head, and a drop that waited on it would hang the input and the queue behind it. The rest of an aborted page, the late beats after beat B - 1 and the beats that arrive during a zero fill are dropped the same way, because the input has already closed the page and each of them is a beat without tuser with no page open.

A tuser beat with no page open and nothing owed waits at the skid head. The input accepts one more beat behind it and s_axis_tready then stays low until the next START or COMBINE opens its page with the held beat, or until an owed page takes it.

The input's states are IDLE, WAIT (a START or COMBINE waits for its page), PAGE (the page is open), COUNT (zero fill after an early end, or a READOUT) and CLOSE (the close beat is due). It counts CELLS down by twelve for each beat, so beat B - 1 is known without a divider, and it masks the lanes of that beat past CELLS.

Job flow
--------

The sequencer has four states.

=======  ===========================================================================================
state    meaning
=======  ===========================================================================================
IDLE     no job in hand, the next job is popped as soon as the queue has one
RUN      the job's beats are issuing, waiting for beats_done from the input
DRAIN    the beats are done, waiting until the datapath is empty and the status FIFO has room
POST     a job that runs no beats (mode error, or aborted while queued), retires once the status FIFO has room
=======  ===========================================================================================

A job is popped and checked in one cycle. The mode check compares the head job with its slot in the table as the retiring job leaves it, and that table comes from registers only, so the retire conditions are kept off the check's path. A job that passes starts in the next cycle with run_start. In the retire cycle the sequencer pushes the status, commits (slot and spare swap, k and CELLS updated) or discards (a START empties its slot), pulses owe_page if the job owes a page, and pops the next job. Nothing changes while a finished job waits for room in the status FIFO, so its slot is as it was until its status is pushed.

For a page with its last beat issued in cycle L and output on, the turnaround to the next COMBINE on the same slot is:

=======  =============================================================
cycle    event
=======  =============================================================
L        the last beat issues (last_issue)
L + 1    beats_done and page_len_err from the input, the reader is flushed
L + 2    state DRAIN, the beat writes the spare buffer
L + 3    the beat's output leaves the datapath (dp_busy still high)
L + 4    retire: status push, commit, pop of the next job
L + 5    run_start, the reader's first read
L + 7    the first old word is at the FIFO head and the next page's first beat issues
=======  =============================================================

So a page costs B + 6 issue cycles between two COMBINEs. A START does not wait for a read and issues in L + 6, and a job with NO_OUT retires a cycle earlier because its beats leave nothing in stage 3. The next page's first two beats wait in the skid during the turnaround and issue at full rate from L + 7 on. Make test measures 1,991 cycles a page for back-to-back COMBINEs of 1,985 beats on one slot (retry_throughput), against the target of 2,001, and 1,990 for STARTs and 1,991 for READOUTs (retry_throughput_ops).

A job with a mode error, or one aborted while it waited in the queue, goes to POST and, with room in the status FIFO, pushes its status in the cycle after its pop without touching a buffer.

Aborts
------

A write of 1 to ABORT bit 0 in access cycle a gives abort_req in a + 1, and the sequencer resolves it in a + 2. The target is the running job if it is in RUN, not already aborted, has not issued its last beat and does not issue it in that cycle, and run_abort is then pulsed. Otherwise the request marks the oldest unmarked queued job. Marked jobs always form a prefix of the queue, so a count of marked jobs is enough, and a marked job goes to POST with ABORTED when it is popped. A request that meets a run_start cycle is held one more cycle and resolves in a + 3, so run_abort never comes in the run_start cycle. With no target the request is dropped.

run_abort does not stop the beat issued in its own cycle, because the issue must not wait on the abort. That beat is never the job's last, since the sequencer leaves a job alone in the cycle of its last_issue. The input reacts in the same cycle:

===============================================  ===================================================================
running job at run_abort                         input
===============================================  ===================================================================
waiting for its page, no tuser beat at the head  one page owed (abort_owe), beats_done in the next cycle
page opening or open, output not started         the head beat of the page is dropped with the abort, beats_done in the next cycle
output started (a beat with output on issued)    state CLOSE, the zero close beat with tlast issues when it has a credit, beats_done in the cycle after
zero fill or READOUT                             as above, by whether the output has started
===============================================  ===================================================================

For example, a START aborted in the middle of its page with output on sees run_abort in cycle x, issues its close beat in x + 1 with a free credit, gives beats_done in x + 2 and pushes its ABORTED status in x + 5, once the close beat has left the datapath. The rest of its page is dropped at one beat a cycle from x on.

A START or COMBINE aborted in the queue owes its page when it retires, and so does a COMBINE with a mode error. The input keeps the owed count (8 bits, saturating). While the count is above zero and no page is open, the next tuser beat at the skid head is taken as the start of a dropped page and the count falls by one. A write of 1 to FORGIVE bit 0 drives forgive_req straight from the access phase, without a register, and the count is cleared at the end of that cycle. A page owed in the same cycle survives it. For example, when a COMBINE waiting for its page is aborted by a write in access cycle a and FORGIVE is written in a + 2, the abort owes the page in a + 2, the forgiveness meets it there and LEVEL shows one owed page.

Reset
-----

rst_n is synchronous and every control register is reset. s_axis_tready, m_axis_tvalid, s_apb_pready and irq are gated by rst_n, so they are low from the first cycle of a reset, and the other flags clear at the first reset edge. A job cut by a reset can therefore still write one word and read one word in the first cycle of the reset. Both go to buffers whose contents no longer matter, because the reset empties every slot.

Power
-----

The store raises the chip enables of a buffer's three macros only for a read or a write of that buffer, and only the reader and the datapath make requests. The reader reads only between run_start and its job's last word, and the datapath writes only for issued START and COMBINE beats, so an idle block, or one that only drops beats, makes no access. A page of B beats costs B writes for a START, B reads and B writes for a COMBINE and B reads for a READOUT, and a job with a mode error none. Registers of the datapath stages, the reader's address and the output stage load only with a beat, so they hold through their enables while nothing moves.

Make test measures no chip enable in 10,000 idle cycles (retry_idle) and exactly these counts of reads and writes for each job (retry_access).

Checkers
--------

Each unit has a bound checker in rtl/sva, listed in dv/retry_checkers.f. Most of them keep a small model of their unit's state, written apart from the RTL, and compare against it every cycle.

=======================  =====================================================================================================
checker                  holds
=======================  =====================================================================================================
tsr_retry_apb_regs_sva   read data of every offset, pslverr, submit taken or refused and the queued job's fields, queue and status FIFO levels, abort_req a cycle after its write and forgive_req in the write's access phase, irq as the OR of the enabled causes
tsr_retry_seq_sva        the map is a permutation and the identity after reset and changes only by a commit, the slot table equals the outcomes of the retired jobs, a commit only after the beats are done and the datapath drained and only for a clean pass, a START that does not commit empties its slot, a job never reads the buffer it writes, run_start, run_abort and owe_page exactly when due, statuses in pop order with the right flags, k, FLIPS and MAG
tsr_retry_input_sva      the skid holds at most two beats and tready is high when it holds fewer than two, a drop never waits, a tuser beat with no job and no owed page is held, pages open and end by the framing rules, every issued beat has the right address, marks, kind and LLRs, a beat issues only with its old word and its credit, beats_done once a job with the right length error, the owed count
tsr_retry_reader_sva     reads only for a job with words left, in address order, from the job's buffer, one a cycle while there is room, none after reset, no FIFO overflow, a flush empties the FIFO, words leave in the order they were read
tsr_retry_datapath_sva   a write two cycles and an output beat three cycles after each write or send beat, with its address and marks, close beats all zero, busy while a beat is inside and only then, outputs and sums still while no beat moves
tsr_retry_store_sva      buffer index in range, never a read and a write on one buffer, chip and write enables only on the buffer addressed, read data equal to a reference copy of every word written
tsr_retry_output_sva     m_axis holds a beat until it transfers, bits 63:60 zero, beats leave in the order handed over, tvalid while a beat is held and only then, no send beat without a credit, the credit while a place is free and not promised
tsr_retry_fifo_sva       no push into a full FIFO, no pop of an empty one, flags and count consistent, reset empties it
tsr_ram_1rw_sva          write only with chip enable, known and in-range address, read data equal to the last write
=======================  =====================================================================================================

A checker's rules hold outside reset only. The testbench releases rst_n at a clock edge, and disable iff already sees rst_n high at that edge while the sampled values are still those of the reset cycle, so every rule also requires the sampled rst_n. A rule that compares a cycle with the one before (the datapath's held outputs and sums) also requires that the cycle before was outside reset, and no checker carries state across a reset except the store's reference copy, which follows the RAM because the RAM is never reset. The top-level case retry_reset_short runs resets of one and two cycles between jobs and a one-cycle reset in the middle of a COMBINE to hold the checkers to this.
