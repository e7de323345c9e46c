Read detector interface specification
=====================================

The read detector (tsr_det_top) is a single-clock block beside the decoder. The host programs a page's mode over APB and submits it with a tag, the read channel streams the page's raw samples on the input stream, and one 5-bit LLR per bit cell leaves on the output stream in exactly the decoder's input format. A status word with the tag is queued for the host when the page has left. The computation is specified in the chapter "Read detector algorithm".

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
s_axis_tdata        in     64      eight 8-bit raw samples
s_axis_tvalid       in     1
s_axis_tready       out    1
s_axis_tlast        in     1       last beat of a page
s_axis_tuser        in     1       first beat of a page
m_axis_tdata        out    64      twelve 5-bit LLRs
m_axis_tvalid       out    1
m_axis_tready       in     1
m_axis_tlast        out    1       last beat of a page
m_axis_tuser        out    1       first beat of a page
irq                 out    1       level interrupt
==================  =====  ======  ==============================================================

Both streams follow AXI4-Stream: a beat transfers in a cycle with tvalid and tready high, and a source holds its beat until it transfers.

Reset
-----

The block has one clock domain, so its reset clears everything: the staging registers return to their reset values, and queued jobs, pages in the pipeline, queued status words and interrupt causes are lost. A page that was partly sent on the output ends there, and no status is queued for it. While rst_n is low, s_axis_tready, m_axis_tvalid, s_apb_pready and irq are low, so no port accepts or offers a transfer. Every port works normally from the first cycle after rst_n rises, and a transfer in that cycle is taken. An APB transfer set up while rst_n is low waits in its access phase and is taken in the first cycle after reset.

The read channel is not reset with the block and may be in the middle of a page. After reset the input discards beats until one carries s_axis_tuser, so the tail of an old page never pairs with a new job.

Input stream
------------

A page is H x W 8-bit two's-complement samples in raster order: row 0 from column 0 to W - 1, then row 1, and so on, continuous across rows. Sample q = r W + c is cell (r, c). Beat t carries samples 8t to 8t + 7, sample 8t + k in tdata[8k+7:8k]. A page has ceil(H W / 8) beats, and the lanes of the last beat past sample H W - 1 are ignored.

The first beat of a page has s_axis_tuser high and the last has s_axis_tlast high.

Pages pair with jobs in submission order. A page opens when its first beat is accepted, and it then takes the oldest queued job and one of the block's two page contexts. While no page is open and no job is queued, or both page contexts are held by earlier pages, s_axis_tready is low. While no page is open and a job and a context are free, beats without s_axis_tuser are accepted and discarded whatever their tlast, and a beat with s_axis_tuser opens the page.

Inside an open page, a beat with s_axis_tuser ends the open page as if its tlast had come just before, and it opens the next page. The beat is accepted and held, s_axis_tready is low until the rest of the old page is filled with zero samples and a job and a context are free for the new page, and the held beat is then the new page's first beat. A lost tlast therefore costs only the page that lost it.

=======================  ==================================================================
event                    outcome
=======================  ==================================================================
tlast early              the missing samples read as zero, the page is detected and sent in full, status flags a length error
tlast late               the beats after the page's last beat are accepted and discarded up to tlast or up to a beat with tuser, which opens the next page; status flags a length error
tuser inside a page      the open page ends as after an early tlast (zero fill, length error) and the beat opens the next page
tlast and tuser on one   the beat opens a page of one beat; if the page is longer, it ends at once as after an early tlast
beat with no page open   accepted and discarded if it has no tuser
=======================  ==================================================================

A page's length error is known only when the input closes the page, at its tlast or at the next tuser. A page's last output beat and its status wait until then, so after a lost tlast the page's last beat leaves only after the next page has started.

s_axis_tready comes from a register. Besides the cases above, the input holds it low while the pipeline has no room for more rows of the page (the raw ring is full) and while it writes zero samples after an early end. Inside a page it is never low for any other reason. The hand-over of raw slots counts as such room: at every stripe boundary inside the page's H rows, s_axis_tready is low for four or five cycles while the completed slot is passed on and the next one is taken. After the page's last stripe, beats of a page whose tlast is late or lost need no slot, so s_axis_tready stays high until the page closes.

Output stream
-------------

The output carries the page's LLRs o(r, c) in the same raster order, twelve a beat: LLR q = r W + c is in beat floor(q / 12), at tdata[5u+4:5u] with u = q mod 12, as 5-bit two's complement. Bits 63:60 and the lanes past the page's last cell are zero. A page has ceil(H W / 12) beats, with m_axis_tuser high on the first and m_axis_tlast high on the last. With H = n and W = 6n this is exactly one decoder input frame.

Pages leave in the order in which they opened. The output holds a beat while m_axis_tready is low. It takes each stripe whole into a transposition buffer and sends it from there. Inside a page, m_axis_tvalid is low only ahead of a beat that holds the first cell of a stripe (cell q = 4 s W of stripe s), until the pipeline has produced that stripe, and ahead of the page's last beat, as the Status section describes. A beat that holds the end of stripe s and the start of stripe s + 1 may therefore wait, but the beats after it inside stripe s + 1 may not.

Registers
---------

The registers are 32 bits wide at word addresses. An access to an address not listed completes with s_apb_pslverr high, reads zero and changes nothing. s_apb_pready is high in every cycle outside reset, so every access takes two cycles. Writes and the STATUS pop act at the end of the access phase. A read returns the state at the start of its access phase, so a change in the same cycle (a status push, a job leaving the queue, a cause being set) shows only in a later read.

s_apb_pstrb selects the bytes written in the read-write registers and in IRQ_ST. A write to SUBMIT acts whatever s_apb_pstrb holds. Writes to read-only registers are ignored without error, write-only registers read as zero, and bits not listed read as zero.

=========  =======  ======  ===========  ===========================================================
offset     name     access  reset        contents
=========  =======  ======  ===========  ===========================================================
0x000      ID       RO      0x54534431   block identifier
0x004      VERSION  RO      0x00000100   release, major in [15:8] and minor in [7:0]: release 1.0
0x008      SHAPE    RW      0x003F017A   W in [8:0], H in [26:16]
0x00C      CTRL     RW      0x00001003   S in [1:0], gain g in [15:8]
0x010      EQ0      RW      0            equalizer taps 0 to 3
...        ...      RW      ...          equalizer taps 4i to 4i + 3 at 0x010 + 4i
0x028      EQ6      RW      0            equalizer tap 24 in [7:0]
0x030      TGT0     RW      0            target taps 0 to 3
0x034      TGT1     RW      0x00000020   target taps 4 to 7
0x038      TGT2     RW      0            target tap 8 in [7:0]
0x040      WEIGHT1  RW      0x00000400   weight w_1 of stage 1 in [11:0]
0x044      WEIGHT2  RW      0x00000400   weight w_2 of stage 2 in [11:0]
0x048      WEIGHT3  RW      0x00000400   weight w_3 of stage 3 in [11:0]
0x050      SUBMIT   WO                   tag in [7:0]; submits a job
0x054      STATUS   RO                   oldest status word; a read pops it
0x058      LEVEL    RO                   queued jobs in [1:0], queued status words in [10:8]
0x05C      IRQ_ST   RW1C    0            interrupt causes
0x060      IRQ_EN   RW      0            interrupt enables, one per cause
=========  =======  ======  ===========  ===========================================================

Equalizer tap f(a, b) has index i = 5 (a + 2) + (b + 2) and sits in EQ(floor(i / 4)) at bits [8 (i mod 4) + 7 : 8 (i mod 4)], as an 8-bit signed value. EQ3 resets to 0x00000040, the centre tap f(0, 0) = 64, so the reset equalizer passes the samples through. Target tap h(a, b) has index j = 3 (a + 1) + (b + 1) and sits in TGT(floor(j / 4)) the same way, and TGT1 resets to h(0, 0) = 32.

Jobs
----

A write to SUBMIT copies SHAPE, CTRL, EQ0 to EQ6, TGT0 to TGT2, WEIGHT1 to WEIGHT3 and the tag into the two-entry job queue, so the staging registers can be rewritten at once and consecutive pages can differ. A submit is refused, with s_apb_pslverr and no other effect on the queue, when the queue holds two jobs (cause SUBMIT_OVF) or the staged mode is illegal (cause MODE_ERR): W outside 32 to 384, H outside 4 to 1,024, or S outside 1 to 3. A submit refused for both reasons sets both causes. A job leaves the queue when its page opens.

Status
------

A page's status word is queued in the four-entry status FIFO in the cycle in which its last output beat transfers. A page whose status cannot be queued because the FIFO is full holds its last beat back (m_axis_tvalid low) until a STATUS read makes room.

=====  =========  ==============================================================
bits   field      meaning
=====  =========  ==============================================================
7:0    TAG        the job's tag
15     LEN_ERR    the page ended early or late, or was cut by a beat with tuser
31     VALID      the word came from the FIFO; a read of an empty FIFO returns 0
=====  =========  ==============================================================

A page releases its context one cycle after its status is queued, and contexts are released in page order. A reset discards the FIFO.

Interrupt
---------

irq is high while any enabled cause is set in IRQ_ST.

===  ============  ==========================================================================
bit  cause         set by
===  ============  ==========================================================================
0    STATUS_AVAIL  the status FIFO is not empty. Read-only, follows the FIFO
1    SUBMIT_OVF    a submit refused because the queue was full. Sticky, cleared by writing 1
2    LEN_ERR       the input closed a page with a length error. Sticky, cleared by writing 1
3    MODE_ERR      a submit refused for an illegal mode. Sticky, cleared by writing 1
===  ============  ==========================================================================

A cause set and cleared in the same cycle stays set.

Where requests meet
-------------------

=================================================  ====================================================================================
case                                               outcome
=================================================  ====================================================================================
STATUS read in the cycle a status is pushed        the read returns the older word (or 0 if the FIFO was empty) and the push is kept
STATUS read of a full FIFO while a page waits      the read makes room, and the waiting page's last beat is offered from the second cycle after the access phase
SUBMIT in the cycle a job leaves a full queue      the submit is refused, because the queue is judged before the job leaves
beat with tuser while both contexts are held       the beat waits (s_axis_tready low) until the oldest page's status is queued
page of S = 1 behind a page of S = 3               the later page waits in its last stage's ring until the earlier page has left
reset during a page's output                       the page ends without its last beat and no status is queued
=================================================  ====================================================================================
