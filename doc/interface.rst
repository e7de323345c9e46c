Interface specification
=======================

Tsurugi-TPC is a single-clock block. The host programs a job's mode over APB and submits it with a tag, the detector streams the frame's soft samples on the input stream, and the decoded information symbols leave on the output stream followed by a status beat. The same status is queued for the host. The decoding itself is specified in the chapter "Decoding algorithm".

Ports
-----

==================  =====  ======  ==============================================================
port                dir    width   meaning
==================  =====  ======  ==============================================================
clk                 in     1       clock, 480 MHz
rst_n               in     1       synchronous reset, active low
s_apb_paddr         in     12      byte address, bits 1:0 ignored
s_apb_psel          in     1
s_apb_penable       in     1
s_apb_pwrite        in     1
s_apb_pwdata        in     32
s_apb_pstrb         in     4       byte enables of a write
s_apb_pprot         in     3       ignored
s_apb_pready        out    1
s_apb_prdata        out    32
s_apb_pslverr       out    1
s_axis_tdata        in     64      twelve 5-bit samples
s_axis_tvalid       in     1
s_axis_tready       out    1
s_axis_tlast        in     1       last beat of a frame
s_axis_tuser        in     1       first beat of a frame
m_axis_tdata        out    64      packed information symbols, or the status beat
m_axis_tvalid       out    1
m_axis_tready       in     1
m_axis_tlast        out    1       status beat
m_axis_tuser        out    1       status beat
irq                 out    1       level interrupt
==================  =====  ======  ==============================================================

Both streams follow AXI4-Stream: a beat transfers in a cycle with tvalid and tready high, and a source holds its beat until it transfers.

Reset
-----

The block has one clock domain, so its reset clears everything: the staging registers return to their reset values, queued jobs, frames being loaded, decoded or sent and queued status words are lost, and the interrupt causes are cleared. A frame that was partly sent on the output ends there, without its status beat, and a status beat that transferred in the last cycle before reset leaves no status word. While rst_n is low, s_axis_tready, m_axis_tvalid, s_apb_pready and irq are low, so no port accepts or offers a transfer. Every port works normally from the first cycle after rst_n rises, and a transfer in that cycle is taken. An APB transfer set up while rst_n is low waits in its access phase and is taken in the first cycle after reset.

The detector is not reset with the block and may be in the middle of a frame. After reset the input discards beats until one carries s_axis_tuser, so the tail of an old frame never pairs with a new job.

Input stream
------------

A frame is the n x n x 6 channel samples of one page, in row-major bit order. Sample q = 6(i n + j) + b is bit b of symbol (i, j). Beat t carries samples 12t to 12t+11, sample 12t+u in tdata[5u+4:5u], so each beat holds two symbols. Bits 63:60 are ignored. A frame has ceil(n^2 / 2) beats, and for odd n the second symbol of the last beat (bits 59:30) is ignored.

The first beat of a frame has s_axis_tuser high and the last has s_axis_tlast high.

Frames pair with jobs in submission order, and an aborted job still takes its frame. While no submitted job is waiting for its frame, s_axis_tready is low. While a job waits and no frame is open, beats without s_axis_tuser are accepted and discarded whatever their tlast, and a beat with s_axis_tuser opens the job's frame in the cycle it transfers. Once a frame is open, a beat with s_axis_tuser always starts the next frame: it closes the open frame as if that frame's tlast had come just before it, and the input holds the beat and opens the next job's frame with it (see below). This keeps every later frame with its own job when a frame loses its tlast.

The input has two sample buffers. A frame holds one from its tlast until its decode ends. If its job is aborted after the frame opened and before the decode started, the frame holds its buffer until the job leaves the queue. A job whose abort was resolved before the cycle in which its frame opens has its frame consumed without a buffer. Between frames the input holds s_axis_tready low while both buffers are held, unless the waiting job has been aborted.

=================  ==================================================================
event              outcome
=================  ==================================================================
tlast early        the missing samples read as zero, the frame decodes, status flags a length error
tlast late         the beats after the last one are accepted and dropped up to tlast, status flags a length error
tuser inside       the open frame ends before the tuser beat as after an early tlast (missing samples zero, length error), and the tuser beat opens the next frame
no tlast at all    the frame stays open, and once it is full the input drops beats without tuser until one carries tlast
=================  ==================================================================

After an early tlast the input writes the missing samples as zero, two symbols a cycle, with s_axis_tready low, so the next frame waits one cycle for every two missing symbols. A frame that is full and waits for its tlast, or one consumed without a buffer, needs no fill. The input stalls only for the reasons above. It never stalls in the middle of a frame, except after a held beat (below), and after a frame's last beat, or after its zero fill, the detector sees at most one idle cycle before the next. s_axis_tready comes from a register. It rises in the second cycle after the access phase of the SUBMIT write, one cycle after the job enters the queue, one cycle after a sample buffer is freed, and in the second cycle after the abort of the waiting job is resolved.

A beat with s_axis_tuser that closes a frame is held inside the input, and s_axis_tready stays low from that beat on. The input takes the held beat as the first beat of the next frame in the cycle in which s_axis_tready would have risen for a beat offered at the port: two cycles after the last fill cycle of the closed frame, or two cycles after the tuser beat if the closed frame needs no fill, and later while no job waits or both buffers are held for a job that is not aborted. The next frame opens in that cycle, and s_axis_tready rises in the cycle after it unless the held beat also carries s_axis_tlast. For example, if job J1's frame at n = 32 loses its tlast and the first beat of J2's frame follows its 512th beat at once, J1's frame is full and needs no fill. With J2 already waiting, the input takes J2's first beat two cycles after it transferred and is ready for J2's second beat in the cycle after that. A reset discards a held beat.

Output stream
-------------

For a decoded job the output carries the information symbols D(i, j) of the final decision, for i and j below k, in row-major order. Symbol q = i k + j occupies stream bits 6q to 6q+5, LSB first, and beat t carries stream bits 64t to 64t+63. The last data beat is zero-padded. Data beats have tuser and tlast low. The frame ends with one status beat that has m_axis_tuser and m_axis_tlast high.

==========  =====================================
bits        status beat
==========  =====================================
31:0        status word, with bit 31 set
37:32       n
45:40       k
others      zero
==========  =====================================

A frame with k = 56 has 294 data beats and a status beat. An aborted job sends nothing on the output.

Frames leave in submission order. m_axis_tready may be held low for any time, and the decoder goes on decoding into its second decision buffer until both are full.

m_axis_tvalid, m_axis_tdata, m_axis_tlast and m_axis_tuser come from registers, and m_axis_tready only enables registers. While m_axis_tready is high the output can send a beat in every cycle, but it packs only 24 bits of symbols a cycle, so a frame streams at about one beat in 2.7 cycles. During a stall it keeps up to four beats ready. Once m_axis_tready has been low for 20 cycles or more with at least four data beats of the frame left, the next four beats transfer in the cycle it rises and the three cycles after it, while it stays high. For example, a page buffer that holds m_axis_tready low for the first 100 cycles of every frame receives each frame's first four beats in four consecutive cycles.

Status word
-----------

=======  =============  ==============================================================
bits     field          meaning
=======  =============  ==============================================================
7:0      TAG            the job's tag
12:8     HI_USED        half-iterations run, 0 to 16
13       CONVERGED      every row and column of the final decision is a codeword and no word failed
14       ABORTED        the job was aborted
15       LEN_ERR        the frame's tlast came early or late
21:16    FAILED         words of the final half-iteration in which no test pattern was valid
31       VALID          set in every queued status, clear only when STATUS is read empty
=======  =============  ==============================================================

Every accepted job posts exactly one status, in submission order, unless a reset comes first.

A job aborted while decoding reports CONVERGED = 0. Its HI_USED counts the half-iterations of which every word had been dispatched when the abort was resolved. Dispatch stops there and the words in flight finish, so each counted half-iteration is complete. FAILED gives the failed words of the last counted half-iteration, or 0 if none was counted. For example, a frame with n = 63 whose abort is resolved while half-iteration 4 still has groups to dispatch reports HI_USED = 3, and one whose abort is resolved after the last group of half-iteration 4 has left reports HI_USED = 4.

A job aborted before its decode started reports HI_USED = 0, CONVERGED = 0 and FAILED = 0. LEN_ERR reports the length check of the job's frame in both cases, because the frame is consumed either way.

Registers
---------

The registers are 32 bits wide at word addresses. An access to an address not listed completes with s_apb_pslverr high, reads zero and changes nothing. s_apb_pready is high in every cycle outside reset, so every access takes two cycles. Writes and the STATUS pop act at the end of the access phase. A read returns the state at the start of its access phase, so a change in the same cycle (a status push, a job leaving the queue, a cause being set) shows only in a later read.

s_apb_pstrb selects the bytes written in the read-write registers and in IRQ_ST. A write to SUBMIT or ABORT acts whatever s_apb_pstrb holds. Writes to read-only registers are ignored without error, and write-only registers read as zero.

==========  =======  ======  ===========================================================
offset      name     access  contents
==========  =======  ======  ===========================================================
0x000       ID       RO      0x54535231
0x004       MODE     RW      staged mode, fields below
0x008       BYPASS   RW      THRESHOLD [4:0], reset 31
0x00C       VERSION  RO      release of the block, MAJOR [15:8] and MINOR [7:0]: 0x00000100
0x010       ALPHA0   RW      alpha entry e (e = 0 to 7) in [4e+3:4e], reset 0
0x014       ALPHA1   RW      alpha entries 8 to 15 likewise, reset 0
0x018       BETA0    RW      beta entry e (e = 0 to 3) in [8e+4:8e], reset 0
0x01C       BETA1    RW      beta entries 4 to 7 likewise, reset 0
0x020       BETA2    RW      beta entries 8 to 11 likewise, reset 0
0x024       BETA3    RW      beta entries 12 to 15 likewise, reset 0
0x028       SUBMIT   WO      TAG [7:0], and the write submits a job with the staged mode
0x02C       ABORT    WO      writing 1 to bit 0 requests an abort
0x030       STATUS   RO      reading pops the oldest status word
0x034       LEVEL    RO      JOBS [2:0], STATUS_LEVEL [11:8], DECODING [16]
0x038       IRQ_ST   RW1C    interrupt causes, below, reset 0
0x03C       IRQ_EN   RW      interrupt enables, same bits, reset 0
==========  =======  ======  ===========================================================

The unused bits of every register read as zero. ID reads the same in every release of the block, and VERSION tells the releases apart. This document describes release 1.0, so VERSION reads 0x00000100.

==========  =====  ==========  ======================================
field       bits   reset       legal values
==========  =====  ==========  ======================================
N           5:0    63          32 to 63
R           10:8   7           3, 5 or 7
P           14:12  4           3, 4 or 5
CAP         20:16  8           1 to 16
EARLY_STOP  24     1
BYPASS_EN   25     0
==========  =====  ==========  ======================================

Jobs
----

A write to SUBMIT copies MODE, BYPASS, the alpha and beta tables and the tag into a free entry of the four-entry job queue, so the staging registers can be rewritten at once and consecutive frames can differ. A submit is refused, with s_apb_pslverr and no other effect on the queue, when the queue is full (cause SUBMIT_OVF) or the staged mode has an illegal value (cause MODE_ERR). A submit that is refused for both reasons sets both causes.

A job holds its queue entry from submission until its decode starts. A job aborted before its decode started leaves the queue without decoding, once it is the oldest job and its frame has been consumed. The cycle in which it leaves is not fixed beyond that, so a host that needs a free entry reads LEVEL.JOBS.

LEVEL.JOBS counts the jobs that hold a queue entry (0 to 4) and STATUS_LEVEL the queued status words (0 to 8). DECODING is set from a decode start to its end.

A frame decodes once it is fully loaded, the engines are free and a decision buffer is free. Loading, decoding and output overlap, so with the output stream ready a new frame can load while the previous one decodes and the one before it leaves.

Status queue
------------

The status queue holds eight words. A status beat that transfers on the output in cycle T has its word pushed at the end of T + 1, so LEVEL and STATUS_AVAIL show it from T + 2. An aborted job has no status beat, so its word is queued when its turn comes in the output order. While the queue is full, the next status beat waits, which holds up the output and then the decoder. Reading STATUS pops the oldest word. Reading it while the queue is empty returns zero, so VALID is clear, and changes nothing.

Abort
-----

A write of 1 to ABORT bit 0 registers an abort request, which is resolved in the cycle after the access phase. The target is the oldest job that has neither finished decoding nor already been aborted. If there is no such job, the request has no effect.

==========================  ========================================================================================
target state                outcome
==========================  ========================================================================================
waiting, loading or loaded  the rest of its frame, if any, is consumed from the input through tlast and is not decoded, and in its turn the job posts its status with ABORTED set and HI_USED = 0
decoding                    dispatch stops, the words in flight finish, and the status reports ABORTED and the completed half-iterations
==========================  ========================================================================================

A loaded job has its whole frame in a sample buffer and waits for the engines or a decision buffer. An aborted job sends nothing on the output.

When the resolution meets a decode start in the same cycle, the start takes effect first and the abort marks the job that has just started decoding, which then reports HI_USED = 0. When it meets a decode end, the end takes effect first, the finished frame is sent normally, and the abort marks the next job. Two abort writes resolve one after the other, so they mark two different jobs if two are left to mark.

Interrupt
---------

irq comes from a register that holds the OR of the enabled causes of the cycle before. It rises in the cycle after the first cycle in which IRQ_ST and IRQ_EN show an enabled cause, so a status beat that transfers in cycle T raises it in T + 3, and it falls in the cycle after the first cycle in which they show none.

======  ============  ===============================================================================
bit     cause         set by
======  ============  ===============================================================================
0       STATUS_AVAIL  a non-empty status queue. The bit follows the queue, and a write leaves it alone.
1       SUBMIT_OVF    a submit to a full queue. Sticky, cleared by writing 1.
2       LEN_ERR       a frame whose tlast came early or late, also when its job was aborted. Sticky, cleared by writing 1.
3       MODE_ERR      a submit with an illegal staged mode. Sticky, cleared by writing 1.
======  ============  ===============================================================================

Where requests meet
-------------------

================================================  ==========================================================================
meeting                                           outcome
================================================  ==========================================================================
SUBMIT write and a job leaving the queue          both take effect, but the freed entry is usable only from the next cycle, so a full queue still refuses the write
STATUS read and a status push in one cycle        both take effect, and a read of an empty queue returns zero while the pushed word stays queued
STATUS read of a full queue, status beat waiting  the read pops the oldest word in its access phase, and the beat can transfer from the second cycle after it
any register read and a change in one cycle       the read returns the state before the change
IRQ_ST write and a cause set in one cycle         the cause stays set
ABORT resolution and a decode start or end        the start or end takes effect first, as in "Abort"
ABORT resolution and a dispatch of a group        the order is free, and HI_USED counts that half-iteration only if all of its groups were dispatched
a tlast beat while no frame is open               discarded like any other beat before tuser
a beat with tuser and tlast inside a frame        it closes the open frame and is then a one-beat frame of its own, which ends as after an early tlast
reset and any transfer                            reset wins and nothing transfers while rst_n is low, and an APB access waiting at the end of reset is taken in the first cycle after it
================================================  ==========================================================================
