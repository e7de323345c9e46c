Retry engine interface specification
====================================

The retry engine (tsr_retry_top) soft-combines several read passes of one page. When the decoder fails on a page, firmware has the drive read it again, and each pass carries new noise. The engine keeps the running sum of the passes' LLRs in a slot, so a page that fails from one pass can decode from the sum of two or three. It sits between the read detector and the decoder, and both of its streams have the decoder's input format.

The host stages a job over APB and submits it with a tag. A job is one operation on one slot: START loads a slot from a page, COMBINE adds a page to the slot, and READOUT sends the slot's sum again. Pages arrive on the input stream and pair with the jobs that take input, in submission order. Each job can send its combined page on the output stream, and each posts one status word for the host. The arithmetic is specified in the chapter "Retry engine algorithm".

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
s_axis_tdata        in     64      twelve 5-bit LLRs of one read pass
s_axis_tvalid       in     1
s_axis_tready       out    1
s_axis_tlast        in     1       last beat of a page
s_axis_tuser        in     1       first beat of a page
m_axis_tdata        out    64      twelve 5-bit combined LLRs
m_axis_tvalid       out    1
m_axis_tready       in     1
m_axis_tlast        out    1       last beat of a page
m_axis_tuser        out    1       first beat of a page
irq                 out    1       level interrupt
==================  =====  ======  ==============================================================

The top has one parameter, SLOTS, the number of slots, from 1 to 4 (default 2). Both streams follow AXI4-Stream: a beat transfers in a cycle with tvalid and tready high, and a source holds its beat until it transfers.

Reset
-----

The block has one clock domain, so its reset clears everything. The staging registers return to their reset values, all slots become empty, and queued jobs, the running job, queued status words, owed pages, the last popped FLIPS and MAG and the interrupt causes are lost. A page that was partly sent on the output ends there without its tlast, and a job cut by the reset posts no status. While rst_n is low, s_axis_tready, m_axis_tvalid, s_apb_pready and irq are low, so no port accepts or offers a transfer.

An APB access in the first cycle after rst_n rises is taken, and an access set up while rst_n is low waits in its access phase and is taken in that cycle. s_axis_tready comes from a register, which the reset clears, so it is still low in the first cycle after rst_n rises and is high from the second. A beat offered in the first cycle after reset transfers one cycle later.

The read detector is not reset with the engine and may be in the middle of a page. After reset the input drops beats until one carries s_axis_tuser, so the tail of an old page never pairs with a new job.

Streams
-------

A page is CELLS LLRs, with CELLS from 12 to 24,576, set per job. Beat q of a page carries LLRs 12q to 12q + 11, LLR 12q + j in tdata[5j+4:5j] as 5-bit two's complement, and a positive LLR means bit 0. A page has B = ceil(CELLS / 12) beats, at most 2,048. For example, a decoder frame of the 63/56 code has 6 x 63^2 = 23,814 cells, so B = 1,985 and the last beat carries six LLRs in lanes 0 to 5.

The first beat of a page has tuser high and the last has tlast high. On the input, bits 63:60 and the lanes of the last beat past CELLS are ignored and read as zero. On the output they are zero. This is the read detector's output format and the decoder's input format, as their interface specifications define them.

Input framing
~~~~~~~~~~~~~

Pages pair with the jobs that take input (START and COMBINE) in submission order. A READOUT takes no page.

With no page open, beats without tuser are accepted and dropped whatever their tlast, and a beat with tuser is accepted and held inside the input. One more beat is accepted behind it, and s_axis_tready then stays low until the next job that takes input starts and takes the held beat as its page's first beat, or until an owed page consumes it (see "Abort and owed pages"). A page is open from its first beat until its tlast, its beat B - 1 or a beat with tuser, whichever comes first.

Inside an open page, s_axis_tready is high while the job can take the beat, that is while the output has room for the beat (jobs with output on) and, for a COMBINE, while the slot's old word for the beat has been read ahead. A page streams at one beat a cycle while m_axis_tready is high. Every drop (beats before a tuser, beats after a page's end, owed pages and the rest of an aborted job's page) runs at one beat a cycle whatever the output and the old words hold, so a drop never waits on m_axis_tready.

The input holds up to two accepted beats that have not yet entered the datapath, and s_axis_tready is low exactly while it holds two. Inside a page this happens only while the beat in front waits for its old word or for room at the output. Between two pages, the next page's first two beats are accepted while the next job starts, and s_axis_tready is then low until its first beat enters the datapath, for a few cycles with the next job already queued. Back-to-back COMBINEs of 1,985-beat pages with the output ready take at most 2,001 cycles a page (see Targets).

=========================  =========================================================================================
event                      outcome
=========================  =========================================================================================
tlast on beat B - 1        the page ends normally
tlast early                the page ends, its missing beats are issued with all LLRs zero (zero fill), the page is combined and sent in full, the status reports LEN_ERR and the pass is discarded
no tlast on beat B - 1     the page ends at beat B - 1 with LEN_ERR, and the beats after it are accepted and dropped through the next tlast or up to the next beat with tuser, which is held for the next job
tuser inside a page        the open page ends as after an early tlast (zero fill, LEN_ERR) and the tuser beat is held for the next job
tuser and tlast on a beat  the beat is a whole page of one beat. For a job with B > 1 it ends the page at once as an early tlast
beat with no page open     accepted and dropped if it has no tuser, otherwise held, or opens a dropped page while pages are owed
=========================  =========================================================================================

The length error is known when beat B - 1 is issued or when the page closes early, so a job's last output beat never waits for a late tlast. While the input issues a zero fill, no page is open, so it goes on accepting and dropping beats without tuser and holds a beat with tuser for the next job, exactly as between pages.

Output
~~~~~~

A job with NO_OUT low sends its page on the output, B beats with m_axis_tuser on the first and m_axis_tlast on the last, in submission order. A job with NO_OUT high, a job with a mode error and a job aborted before its first beat was issued send nothing. A job aborted after its first output beat was issued and before its last ends its page with one close beat, all zero with m_axis_tlast high, so the page buffer behind the engine always sees a framed page.

m_axis_tvalid, m_axis_tdata, m_axis_tlast and m_axis_tuser come from registers, and m_axis_tready only pops the output FIFO. m_axis_tready may be held low for any time. The input then stops taking beats inside the page once the FIFO's free entries are promised, and continues when they free up.

Slots
-----

A slot holds a page's accumulations, its CELLS and its pass count k, from 0 (empty) to 16. The host sees each slot in a read-only SLOT register. SLOTS + 1 buffers hold the pages: each slot owns one, and one is spare. A START or COMBINE writes its new sums into the spare and, when it commits, the slot and the spare swap buffers. A pass that fails is discarded by not swapping, so the host never sees a slot half updated.

=======  ======================  ==============================  =================================================
job      reads                   on commit                       on discard
=======  ======================  ==============================  =================================================
START    nothing                 k = 1, the slot takes CELLS     the slot is emptied (k = 0, CELLS reads 0)
COMBINE  the slot's sums         k = min(k + 1, 16)              the slot is unchanged
READOUT  the slot's sums         (never commits)                 (never changes the slot)
=======  ======================  ==============================  =================================================

A START or COMBINE commits when its page had no length error and the job was not aborted. A START that does not commit empties its slot because the old contents belong to an earlier page, and the COMBINE and READOUT jobs queued behind it must not add a new page's passes to them. They find the slot empty and end with a mode error. A reset empties every slot.

A slot changes only at these commits and discards, which happen in submission order, so each job sees the slot as the jobs before it left it. The host can therefore queue a START and the COMBINEs of later passes on one slot at once. A job's commit or discard takes effect in the cycle in which its status is pushed, and the SLOT register shows it from the next cycle. A job that waits for room in a full status FIFO leaves its slot as it was until then, so after popping a job's status the host always reads the slot as that job left it.

Jobs
----

The host writes a job's fields to JOB_CTRL, JOB_SCALE and JOB_CELLS and then writes the tag to SUBMIT. The write copies the staged fields and the tag into the four-entry job queue, so the host can stage the next job at once and every job carries its own weight, gain and CELLS.

=======  ====  ============  =============================================================
op       code  takes a page  does
=======  ====  ============  =============================================================
START    0     yes           A = c for each cell, into the spare buffer
COMBINE  1     yes           A = sat(A_old + c) for each cell, from the slot into the spare
READOUT  2     no            sends the slot's sums through the output gain
=======  ====  ============  =============================================================

A submit is refused, with s_apb_pslverr and no change to the queue, when the queue holds four jobs (cause SUBMIT_OVF), or when the staged job is out of range (cause MODE_ERR): op 3, a slot at or past SLOTS, or CELLS outside 12 to 24,576. A submit refused for both reasons sets both causes.

Jobs run one at a time, in submission order. A job leaves the queue when it starts, and its mode is checked against its slot then. A COMBINE or READOUT on an empty slot, or one whose CELLS differs from the slot's, ends with a mode error: it accesses no buffer, sends nothing and posts its status in the next cycle. A COMBINE with a mode error still owes its page, which the input drops whole when it comes, so the pages after it keep their jobs. A job that passes the check runs B beats. A READOUT runs them from a counter with every LLR zero and sends CELLS cells, which equal the slot's.

The next job starts only after the one before it has written its last word and posted its status, so a COMBINE that follows a pass on the same slot always reads the committed sums. While a READOUT runs, a page offered on the input waits (its first beat is held) for the next START or COMBINE.

A typical retry on slot 0 with a page of 23,814 cells, all passes at unit weight (w = 16) and the output going to the decoder, looks like this:

=====  ===================================  ============================================================
step   job                                  result
=====  ===================================  ============================================================
1      START slot 0, w 16, G 128, tag 1     pass 1 passes through unchanged, and SLOT0 shows k = 1
2      COMBINE slot 0, w 16, G 64, tag 2    the decoder failed on pass 1, so pass 2 is added, k = 2, and the output is the mean of two passes
3      COMBINE slot 0, w 16, G 43, tag 3    a third pass, k = 3
4      START slot 0 for the next page       the slot starts over with k = 1
=====  ===================================  ============================================================

With NO_OUT set, a job sends nothing, so firmware can combine several passes and send only the last, or send the slot later with a READOUT.

Status
------

Every accepted job posts exactly one status word, in submission order, after it has committed or been discarded. The status FIFO holds four words. A finished job whose status finds the FIFO full waits, and the next job does not start until a STATUS read makes room. With room in the FIFO, a job's status is pushed within six cycles after its last beat enters the datapath, once that beat's word is written, and a job with a mode error or one aborted in the queue posts its status in the cycle after it leaves the queue.

=====  =========  ==============================================================
bits   field      meaning
=====  =========  ==============================================================
7:0    TAG        the job's tag
9:8    OP         the job's op
13:12  SLOT       the job's slot
20:16  K          the slot's pass count after the job
24     COMMITTED  a START or COMBINE committed, always 0 for a READOUT
25     LEN_ERR    the job's page ended early or late, or was cut by a beat with tuser
26     MODE_ERR   the mode check failed at the job's start
27     ABORTED    the job was aborted
31     VALID      set in a queued word, and a read of an empty FIFO returns 0
=====  =========  ==============================================================

A READOUT that completes reports all four flags clear. Each status also carries two pass statistics, FLIPS (15 bits) and MAG (19 bits), defined in the algorithm chapter. A STATUS read that pops a word latches them into the FLIPS and MAG registers, which the host reads next. A job with a mode error and an aborted job report FLIPS = MAG = 0, and an aborted job reports LEN_ERR = 0. A READOUT reads its LLRs as zero, so it reports FLIPS = MAG = 0 too.

Abort and owed pages
--------------------

A write of 1 to ABORT bit 0 requests an abort, which the block resolves two cycles after the write's access phase, or three when the second cycle is the one in which a job starts. It marks the oldest job that has not yet issued its last beat into the datapath and is not already aborted: the running job if its last beat has not been issued, and otherwise the first queued job not yet marked. With no such job the request has no effect. A job whose last beat has been issued completes normally, and its pass can commit.

An aborted job posts its status with ABORTED as soon as it is the oldest job and the status FIFO has room: a running job once the beats already in the datapath have drained, a queued job when it reaches the head of the queue. An aborted job is discarded, so an aborted START empties its slot and an aborted COMBINE leaves it unchanged. The mode check is not run on an aborted job, so its status has MODE_ERR clear.

The input knows which job owns the open page. If the aborted job is a START or COMBINE whose page is open, the rest of that page is dropped through its tlast or up to the next beat with tuser, which is held for the next job. If its page has not opened (the job was queued, or running but still waiting for its page), the job owes one page. A page whose tuser beat is already held inside the input has not opened, so it is the page the job owes. A page that has ended, for example by an early tlast while its zero fill runs, is not owed again.

The owed count (LEVEL bits 23:16, saturating at 255) drops whole pages. While it is above zero and no page is open, the next beat with tuser opens a dropped page and lowers the count by one, and that page is dropped through its tlast or up to the next beat with tuser. An owed drop comes before any waiting job, so the pages after it still pair with their own jobs. A COMBINE with a mode error owes its page the same way.

If the source will never send an owed page (the drive gave up the read), the host writes 1 to FORGIVE bit 0, which clears the count. For example, with J1 COMBINE slot 0 and J2 COMBINE slot 1 queued, an abort before J1's first beat leaves one page owed. The next page, the one the drive sends for J1, is dropped, and the page after it goes to J2. If the drive had cancelled J1's read instead, the host forgives the count and J2 takes the next page.

Registers
---------

The registers are 32 bits wide at word addresses. An access to an address not listed completes with s_apb_pslverr high, reads zero and changes nothing. s_apb_pready is high in all cycles outside reset, so every access takes two cycles. Writes and the STATUS pop act at the end of the access phase. A read returns the state at the start of its access phase, so a change in the same cycle (a status push, a job leaving the queue, a cause being set) shows only in a later read.

s_apb_pstrb selects the bytes written in the read-write registers and in IRQ_ST. A write to SUBMIT, ABORT or FORGIVE acts whatever s_apb_pstrb holds. Writes to read-only registers are ignored without error (a write to STATUS pops nothing), write-only registers read as zero, and bits not listed read as zero.

=============  =========  ======  ===========  ==============================================================
offset         name       access  reset        contents
=============  =========  ======  ===========  ==============================================================
0x000          ID         RO      0x54534331   block identifier
0x004          VERSION    RO      0x00000100   release 1.0, major in [15:8] and minor in [7:0]
0x008          JOB_CTRL   RW      0x00000000   staged OP in [1:0], SLOT in [5:4], NO_OUT in [8]
0x00C          JOB_SCALE  RW      0x00008010   staged weight w in [5:0], gain G in [15:8]
0x010          JOB_CELLS  RW      0x00005D06   staged CELLS in [14:0], 23,814 at reset
0x014          SUBMIT     WO                   TAG in [7:0], and the write submits the staged job
0x018          STATUS     RO      0            oldest status word, popped by the read
0x01C          FLIPS      RO      0            FLIPS in [14:0] of the last popped status
0x020          MAG        RO      0            MAG in [18:0] of the last popped status
0x024          LEVEL      RO      0            queued jobs in [2:0], status words in [10:8], owed pages in [23:16]
0x028          IRQ_ST     RW1C    0            interrupt causes
0x02C          IRQ_EN     RW      0            interrupt enables, one per cause
0x030          ABORT      WO                   writing 1 to bit 0 requests an abort
0x034          FORGIVE    WO                   writing 1 to bit 0 clears the owed pages
0x040 + 4 s    SLOT0..3   RO      0            slot s: k in [4:0], CELLS in [30:16]
=============  =========  ======  ===========  ==============================================================

The reset of JOB_SCALE stages unit weight and unit gain, w = 16 and G = 128. LEVEL counts the jobs waiting in the queue (0 to 4, the running job not included) and the words in the status FIFO (0 to 4). A slot register of a slot at or past SLOTS reads 0 without error, and an empty slot reads 0, its CELLS included. Writing 0 to bit 0 of ABORT or FORGIVE has no effect.

Interrupt
---------

irq is high while any enabled cause is set in IRQ_ST. It follows IRQ_ST and IRQ_EN in the same cycle, as in the read detector.

===  ============  ==========================================================================
bit  cause         set by
===  ============  ==========================================================================
0    STATUS_AVAIL  the status FIFO is not empty. Read-only, follows the FIFO
1    SUBMIT_OVF    a submit refused because the queue was full. Sticky, cleared by writing 1
2    LEN_ERR       a status with LEN_ERR was pushed. Sticky, cleared by writing 1
3    MODE_ERR      a submit refused as out of range, or a status with MODE_ERR pushed. Sticky, cleared by writing 1
===  ============  ==========================================================================

Errors
------

=====================================================  ==========================================================================================
event                                                  outcome
=====================================================  ==========================================================================================
submit with four jobs queued                           job dropped, s_apb_pslverr, SUBMIT_OVF set
submit with op 3, slot >= SLOTS or CELLS out of range  job dropped, s_apb_pslverr, MODE_ERR set
COMBINE or READOUT on an empty slot                    found when the job starts: no buffer is accessed, nothing is sent, the status reports MODE_ERR with FLIPS = MAG = 0, and a COMBINE's page is owed and dropped whole when it comes
COMBINE or READOUT with CELLS other than the slot's    as on an empty slot
beat with no page open and no tuser                    accepted and dropped, so the tail of a page cut off by a reset never becomes the next job's page
beat with tuser while a page is open                   closes the open page as after an early tlast and is held as the first beat of the next page
page with no job that takes input                      its first beat and one beat behind it are accepted and held, and s_axis_tready stays low until a START or COMBINE starts
tlast early                                            missing LLRs read as zero, the page is combined and sent in full, LEN_ERR, the pass is discarded
tlast late                                             beats after beat B - 1 without tuser are accepted and dropped through tlast or up to the next tuser, LEN_ERR, the pass is discarded
abort                                                  marks the oldest job that has not issued its last beat and is not already aborted (see "Abort and owed pages")
status FIFO full                                       the finished job waits to post its status, and the next job does not start
k already 16                                           a COMBINE still adds, with saturation, and k stays 16
=====================================================  ==========================================================================================

A discarded COMBINE leaves the slot unchanged and a discarded START empties it. A pass that commits always had all cells of its page from the input.

Where requests meet
-------------------

================================================  ==========================================================================
meeting                                           outcome
================================================  ==========================================================================
abort resolved as a job starts                    the job is aborted as a running job in the cycle after its start, so a START or COMBINE loses its page whole (owed, or dropped at once if its first beat was already held in the input), and if that first beat entered the datapath in the cycle of the abort the job sends it and then the close beat
abort resolved as a job meets its mode error      the order is free: the status reports either ABORTED or MODE_ERR, a COMBINE owes its page either way, and if MODE_ERR won the abort marks the next job
abort resolved as a job's last beat is issued     the last beat wins: the job completes normally and the abort marks the next job
abort resolved after the last beat was issued     the job commits or is discarded as its page decides, and the abort marks the next job
abort and FORGIVE in one cycle                    the forgiveness clears the count and the page owed in that cycle survives, so LEVEL shows one owed page
SUBMIT write as a job leaves a full queue         the submit is refused, because the queue is judged as it is before the job leaves
STATUS read as a status is pushed                 the read returns the older word (0 if the FIFO was empty) and the pushed word stays queued
STATUS read of a full FIFO with a job waiting     the read makes room and the waiting job posts its status after it
IRQ_ST write as a cause is set                    the cause stays set
tuser beat held while an owed count is above 0    the owed drop takes the held beat and its page
two ABORT writes                                  they resolve one after the other and mark two different jobs, if two are left to mark
any register read and a change in one cycle       the read returns the state before the change
reset and any transfer                            reset wins and nothing transfers while rst_n is low, and an APB access waiting at the end of reset is taken in the first cycle after it
================================================  ==========================================================================

An abort is decided by the cycle in which the job's last beat enters the datapath, and a beat can enter some cycles after it transferred on s_axis while it waits for its old word or for room at the output. A host that writes ABORT after the page's last beat transferred must therefore expect either outcome, and reads the status to see which.

Targets
-------

These are the design's targets.

=============  ==================================================================================================
figure         target
=============  ==================================================================================================
throughput     back-to-back COMBINEs of 1,985-beat pages on one slot, output always ready: at most 2,001 cycles a page in steady state
latency        an input beat's output beat is valid on m_axis at most 6 cycles after the input beat transfers, once the job runs
clock          480 MHz at the ASAP7 slow corner
SRAM accesses  a page of B beats: START B writes, COMBINE B reads and B writes, READOUT B reads, a job with a mode error none
idle power     no SRAM chip enable in 10,000 idle cycles
accuracy       after three passes of 100 pages of 23,814 cells at each of three SNR points, on identical noise, the output's sign errors at most 1.25 times those of the floating-point sum
retry gain     in the bit-exact models of this block and the decoder, at an Eb/N0 where one pass leaves at least 50 of 100 frames of the 63/56 code undecoded (p = 4, cap 8), three combined passes decode at least 95 of them
=============  ==================================================================================================

The decoder takes about 9,400 cycles for such a page and the read detector about 6,100, so the engine keeps up with both and is idle most of the time.
