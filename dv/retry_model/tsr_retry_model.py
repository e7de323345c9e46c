"""Bit-exact transaction-level model of the retry engine.

The model is eager: after every event it runs everything the block would do
before it next needs input (a beat, an APB access or more room in the status
FIFO), assuming the output stream drains. At a quiescent point of the block it
then holds exactly the block's state. Beats the block would not take yet stay
pending in stream order.
"""

import collections

import numpy as np

LANES = 12
LLR_W = 5
LLR_MIN = -16
LLR_MAX = 15
WEIGHT_W = 6
WEIGHT_SHIFT = 3
GAIN_W = 8
GAIN_SHIFT = 8
ACC_W = 9
CELLS_W = 15
CELLS_MIN = 12
CELLS_MAX = 24576
DEPTH = 2048
K_MAX = 16
FLIPS_W = 15
MAG_W = 19
OWED_MAX = 255
JOBS = 4
STATUS_DEPTH = 4
SLOTS_MAX = 4

OP_START = 0
OP_COMBINE = 1
OP_READOUT = 2
OP_NAMES = {"START": OP_START, "COMBINE": OP_COMBINE, "READOUT": OP_READOUT}

REG_ID = 0x000
REG_VERSION = 0x004
REG_JOB_CTRL = 0x008
REG_JOB_SCALE = 0x00C
REG_JOB_CELLS = 0x010
REG_SUBMIT = 0x014
REG_STATUS = 0x018
REG_FLIPS = 0x01C
REG_MAG = 0x020
REG_LEVEL = 0x024
REG_IRQ_ST = 0x028
REG_IRQ_EN = 0x02C
REG_ABORT = 0x030
REG_FORGIVE = 0x034
REG_SLOT0 = 0x040

ID_VALUE = 0x54534331
VERSION_VALUE = 0x00000100
JOB_CTRL_RESET = 0x00000000
JOB_SCALE_RESET = 0x00008010
JOB_CELLS_RESET = 0x00005D06

JOB_CTRL_MASK = 0x00000133
JOB_SCALE_MASK = 0x0000FF3F
JOB_CELLS_MASK = 0x00007FFF

STATUS_COMMITTED = 1 << 24
STATUS_LEN_ERR = 1 << 25
STATUS_MODE_ERR = 1 << 26
STATUS_ABORTED = 1 << 27
STATUS_VALID = 1 << 31

IRQ_STATUS_AVAIL = 1 << 0
IRQ_SUBMIT_OVF = 1 << 1
IRQ_LEN_ERR = 1 << 2
IRQ_MODE_ERR = 1 << 3
IRQ_STICKY = IRQ_SUBMIT_OVF | IRQ_LEN_ERR | IRQ_MODE_ERR

BEAT_MASK = (1 << 64) - 1
LANE_SHIFTS = np.arange(LANES, dtype=np.uint64) * np.uint64(LLR_W)

# Marks the place of a reset in the output list, and a page that an abort may end early with a
# close beat after any of its beats
CUT = "cut"
CLOSE = "close"


# Cell arithmetic

def round_shift(x, shift):
    """x / 2^shift rounded half away from zero."""
    x = np.asarray(x, dtype=np.int64)
    return (x + (1 << (shift - 1)) - (x < 0)) >> shift


def saturate(x, bits):
    return np.clip(np.asarray(x, dtype=np.int64), -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def contribution(llr, weight):
    """c = R(w L, 3), in half input LSBs."""
    return round_shift(np.asarray(weight, dtype=np.int64) * np.asarray(llr, dtype=np.int64), WEIGHT_SHIFT)


def accumulate(old, c):
    """A = sat9(A_old + c); a START passes old = 0."""
    return saturate(np.asarray(old, dtype=np.int64) + np.asarray(c, dtype=np.int64), ACC_W)


def output(acc, gain):
    """O = sat5(R(A G, 8))."""
    return saturate(round_shift(np.asarray(acc, dtype=np.int64) * np.asarray(gain, dtype=np.int64), GAIN_SHIFT),
                    LLR_W)


def flip_count(llr, old):
    llr = np.asarray(llr, dtype=np.int64)
    old = np.asarray(old, dtype=np.int64)
    return int(np.count_nonzero((llr != 0) & (old != 0) & ((llr < 0) != (old < 0))))


def magnitude(llr):
    return int(np.abs(np.asarray(llr, dtype=np.int64)).sum())


def pass_cells(op, old, llr, weight, gain):
    """One job over whole cells: (A after the job, O, FLIPS, MAG).

    old is the slot's accumulation (ignored by START), llr the pass's input
    (ignored by READOUT).
    """
    old = np.asarray(old, dtype=np.int64)
    if op == OP_READOUT:
        return old.copy(), output(old, gain), 0, 0
    llr = np.asarray(llr, dtype=np.int64)
    c = contribution(llr, weight)
    if op == OP_START:
        acc = accumulate(0, c)
        return acc, output(acc, gain), 0, magnitude(llr)
    acc = accumulate(old, c)
    return acc, output(acc, gain), flip_count(llr, old), magnitude(llr)


# Beats

def beat_count(cells):
    return (int(cells) + LANES - 1) // LANES


def lanes_of(data):
    """Beats (ints) to an (n, 12) array of signed LLRs, bits 63:60 ignored."""
    words = np.array([int(d) & BEAT_MASK for d in data], dtype=np.uint64).reshape(-1, 1)
    fields = ((words >> LANE_SHIFTS) & np.uint64(0x1F)).astype(np.int64)
    return np.where(fields >= 16, fields - 32, fields)


def beats_of(lanes):
    """(n, 12) signed LLRs to beats (ints), bits 63:60 zero."""
    fields = (np.asarray(lanes, dtype=np.int64).reshape(-1, LANES) & 0x1F).astype(np.uint64)
    words = np.bitwise_or.reduce(fields << LANE_SHIFTS, axis=1)
    return [int(w) for w in words]


def pack_beats(cells_values):
    """A page's LLRs (CELLS of them) as beats, lanes past CELLS zero."""
    values = np.asarray(cells_values, dtype=np.int64).ravel()
    count = beat_count(len(values))
    padded = np.zeros(count * LANES, dtype=np.int64)
    padded[:len(values)] = values
    return beats_of(padded.reshape(count, LANES))


def unpack_beats(data, cells):
    """The first CELLS LLRs carried by beats; missing beats read as zero."""
    cells = int(cells)
    lanes = np.zeros((beat_count(cells), LANES), dtype=np.int64)
    taken = lanes_of(list(data)[:len(lanes)]) if len(data) else np.zeros((0, LANES), dtype=np.int64)
    lanes[:len(taken)] = taken
    return lanes.ravel()[:cells]


def lane_mask(cells, first, count):
    """(count, 12) mask of the lanes inside CELLS for beats first .. first + count - 1."""
    index = (np.arange(first, first + count, dtype=np.int64).reshape(-1, 1) * LANES
             + np.arange(LANES, dtype=np.int64).reshape(1, -1))
    return index < int(cells)


def status_word(tag, op, slot, k, committed=False, len_err=False, mode_err=False, aborted=False):
    word = STATUS_VALID | (tag & 0xFF) | (op & 3) << 8 | (slot & 3) << 12 | (k & 0x1F) << 16
    word |= (STATUS_COMMITTED if committed else 0) | (STATUS_LEN_ERR if len_err else 0)
    word |= (STATUS_MODE_ERR if mode_err else 0) | (STATUS_ABORTED if aborted else 0)
    return word


class Job:
    __slots__ = ("seq", "tag", "op", "slot", "weight", "gain", "cells", "no_out", "aborted")

    def __init__(self, seq, tag, op, slot, weight, gain, cells, no_out):
        self.seq = seq
        self.tag = tag
        self.op = op
        self.slot = slot
        self.weight = weight
        self.gain = gain
        self.cells = cells
        self.no_out = no_out
        self.aborted = False

    def __repr__(self):
        name = {OP_START: "START", OP_COMBINE: "COMBINE", OP_READOUT: "READOUT"}.get(self.op, "op3")
        return f"Job({self.seq} {name} s{self.slot} tag {self.tag} cells {self.cells})"


class Run:
    """The job that has left the queue.

    phase: "wait" (for its page), "page" (page open), "fill" (zero fill after an
    early end), "post" (beats done, status waiting for room).
    """

    def __init__(self, job, phase):
        self.job = job
        self.phase = phase
        self.beats = beat_count(job.cells)
        self.q = 0
        self.flips = 0
        self.mag = 0
        self.len_err = False
        self.out_started = False
        self.status = None
        # What the job does to the slot table and the owed count, applied when its status is pushed
        self.effects = []


class RetryModel:
    """The whole block at the transaction level.

    Events: write, read, submit, offer, abort, forgive, read_status, reset.
    Results: output (beats, with CUT at every reset), pending (beats not taken
    yet), transferred (beats taken, each with the seq of the job whose page it
    was, or None), and the register state through read().
    """

    def __init__(self, slots=2):
        if not 1 <= slots <= SLOTS_MAX:
            raise ValueError(f"SLOTS {slots} outside 1..{SLOTS_MAX}")
        self.slots = slots
        self.output = []
        self.pending = collections.deque()
        self.transferred = []
        self.reads = 0
        self.writes = 0
        self.access_exact = True
        self.silent = 0
        self.next_seq = 0
        self.last_popped = -1
        self._clear()

    # Reset

    def _clear(self):
        self.job_ctrl = JOB_CTRL_RESET
        self.job_scale = JOB_SCALE_RESET
        self.job_cells = JOB_CELLS_RESET
        self.irq_sticky = 0
        self.irq_en = 0
        self.flips_reg = 0
        self.mag_reg = 0
        self.queue = collections.deque()
        self.statuses = collections.deque()
        self.k = [0] * self.slots
        self.slot_cells = [0] * self.slots
        self.buffer_of = list(range(self.slots))
        self.spare = self.slots
        self.buffers = [np.zeros((DEPTH, LANES), dtype=np.int64) for _ in range(self.slots + 1)]
        self.run = None
        self.owed = 0
        self.in_state = "idle"
        self.held = None
        self.pause_fill = False
        self.hold_readout = False

    def reset(self, abandon=False):
        """rst_n low and high again. With abandon the source drops the beat it offers."""
        if self.run is not None or self.queue:
            self.access_exact = False
        self._clear()
        self.output.append(CUT)
        if abandon and self.pending:
            self.pending.popleft()
        self._settle()

    # Host interface

    def write(self, addr, data, strb=0xF):
        """One APB write; returns pslverr."""
        addr &= 0xFFC
        data &= 0xFFFFFFFF
        mask = sum(0xFF << (8 * i) for i in range(4) if strb >> i & 1)
        if addr == REG_JOB_CTRL:
            self.job_ctrl = (self.job_ctrl & ~mask | data & mask) & JOB_CTRL_MASK
        elif addr == REG_JOB_SCALE:
            self.job_scale = (self.job_scale & ~mask | data & mask) & JOB_SCALE_MASK
        elif addr == REG_JOB_CELLS:
            self.job_cells = (self.job_cells & ~mask | data & mask) & JOB_CELLS_MASK
        elif addr == REG_SUBMIT:
            return self._submit(data & 0xFF)
        elif addr == REG_IRQ_ST:
            self.irq_sticky &= ~(data & mask & IRQ_STICKY)
        elif addr == REG_IRQ_EN:
            self.irq_en = (self.irq_en & ~mask | data & mask) & 0xF
        elif addr == REG_ABORT:
            if data & 1:
                self.abort()
        elif addr == REG_FORGIVE:
            if data & 1:
                self.forgive()
        elif addr in (REG_ID, REG_VERSION, REG_STATUS, REG_FLIPS, REG_MAG, REG_LEVEL) or \
                REG_SLOT0 <= addr < REG_SLOT0 + 4 * SLOTS_MAX:
            pass
        else:
            return 1
        return 0

    def read(self, addr):
        """One APB read; returns (prdata, pslverr). A STATUS read pops."""
        addr &= 0xFFC
        if addr == REG_ID:
            return ID_VALUE, 0
        if addr == REG_VERSION:
            return VERSION_VALUE, 0
        if addr == REG_JOB_CTRL:
            return self.job_ctrl, 0
        if addr == REG_JOB_SCALE:
            return self.job_scale, 0
        if addr == REG_JOB_CELLS:
            return self.job_cells, 0
        if addr in (REG_SUBMIT, REG_ABORT, REG_FORGIVE):
            return 0, 0
        if addr == REG_STATUS:
            return self.read_status()[0], 0
        if addr == REG_FLIPS:
            return self.flips_reg, 0
        if addr == REG_MAG:
            return self.mag_reg, 0
        if addr == REG_LEVEL:
            return self.level(), 0
        if addr == REG_IRQ_ST:
            return self.irq_status(), 0
        if addr == REG_IRQ_EN:
            return self.irq_en, 0
        if REG_SLOT0 <= addr < REG_SLOT0 + 4 * SLOTS_MAX:
            return self.slot_word((addr - REG_SLOT0) // 4), 0
        return 0, 1

    def submit(self, op, slot, weight, gain, cells, no_out, tag):
        """The testbench's submit: JOB_CTRL, JOB_SCALE, JOB_CELLS, then SUBMIT; returns its pslverr."""
        self.write(REG_JOB_CTRL, (op & 3) | (slot & 3) << 4 | (1 if no_out else 0) << 8)
        self.write(REG_JOB_SCALE, (weight & 0x3F) | (gain & 0xFF) << 8)
        self.write(REG_JOB_CELLS, cells & JOB_CELLS_MASK)
        return self.write(REG_SUBMIT, tag)

    def read_status(self):
        """A STATUS read: (word, FLIPS, MAG) popped, or (0, None, None) when empty."""
        if not self.statuses:
            return 0, None, None
        word, flips, mag, seq = self.statuses.popleft()
        self.last_popped = seq
        self.flips_reg = flips
        self.mag_reg = mag
        self._settle()
        return word, flips, mag

    def level(self):
        return len(self.queue) | len(self.statuses) << 8 | self.owed << 16

    def irq_status(self):
        return self.irq_sticky | (IRQ_STATUS_AVAIL if self.statuses else 0)

    @property
    def irq(self):
        return int(self.irq_status() & self.irq_en != 0)

    def slot_word(self, slot):
        if slot >= self.slots:
            return 0
        return self.k[slot] | self.slot_cells[slot] << 16

    def _submit(self, tag):
        op = self.job_ctrl & 3
        slot = self.job_ctrl >> 4 & 3
        no_out = self.job_ctrl >> 8 & 1
        weight = self.job_scale & 0x3F
        gain = self.job_scale >> 8 & 0xFF
        cells = self.job_cells
        full = len(self.queue) >= JOBS
        bad = op == 3 or slot >= self.slots or not CELLS_MIN <= cells <= CELLS_MAX
        if full:
            self.irq_sticky |= IRQ_SUBMIT_OVF
        if bad:
            self.irq_sticky |= IRQ_MODE_ERR
        if full or bad:
            return 1
        self.queue.append(Job(self.next_seq, tag, op, slot, weight, gain, cells, no_out))
        self.next_seq += 1
        self._settle()
        return 0

    def abort(self, forgive=False):
        """An ABORT write, resolved at once (the block must be quiescent).

        forgive adds a FORGIVE that acts in the cycle in which the abort resolves. It clears the count
        as it stood, and the page that the abort owes in that cycle survives.
        """
        if forgive:
            self.owed = 0
        run = self.run
        if run is not None and run.phase in ("wait", "page", "fill") and not run.job.aborted:
            self._abort_running(run)
        else:
            for job in self.queue:
                if not job.aborted:
                    job.aborted = True
                    break
        self._settle()

    def forgive(self):
        self.owed = 0
        self._settle()

    # Stream

    def offer(self, beats):
        """Hand beats (tuser, tlast, data) to the source, in stream order."""
        for user, last, data in beats:
            self.pending.append((int(user), int(last), int(data) & BEAT_MASK))
        self._settle()

    def set_pause_fill(self, paused):
        """Holds a zero fill where it is, for an abort that must land inside one."""
        self.pause_fill = bool(paused)
        self._settle()

    def set_hold_readout(self, held):
        """Holds a READOUT before its first beat, for an abort that must land inside it.

        The block runs such a READOUT, so its abort lands after an unknown number of beats. With
        output on, the page then goes to the output under a CLOSE mark.
        """
        self.hold_readout = bool(held)
        self._settle()

    def held_readout(self):
        """The running READOUT that hold_readout keeps from its beats, or None."""
        run = self.run
        if run is not None and run.job.op == OP_READOUT and run.phase == "page" and run.q == 0:
            return run
        return None

    # The block's own work

    def _settle(self):
        while True:
            progress = False
            if self.run is None and self.queue:
                self._start(self.queue.popleft())
                progress = True
            if self.run is not None:
                progress |= self._advance_run()
            progress |= self._take_beats()
            if not progress:
                return

    def _owe(self):
        self.owed = min(self.owed + 1, OWED_MAX)

    def _start(self, job):
        run = Run(job, "post")
        self.run = run
        if job.aborted:
            if job.op == OP_START:
                run.effects.append(lambda: self._empty(job.slot))
            if job.op in (OP_START, OP_COMBINE):
                run.effects.append(self._owe)
            run.status = self._status(run, aborted=True, k=0 if job.op == OP_START else None)
            return
        if job.op != OP_START and (self.k[job.slot] == 0 or self.slot_cells[job.slot] != job.cells):
            if job.op == OP_COMBINE:
                run.effects.append(self._owe)
            run.status = self._status(run, mode_err=True)
            return
        if job.op == OP_READOUT:
            run.phase = "page"
            if not self.hold_readout:
                self._run_readout(run)
        else:
            run.phase = "wait"

    def _run_readout(self, run):
        self._issue(run, np.zeros((run.beats, LANES), dtype=np.int64), silent=True)
        self._finish(run)

    def _advance_run(self):
        run = self.run
        if self.held_readout() is run and not self.hold_readout:
            self._run_readout(run)
        if run.phase == "fill" and not self.pause_fill:
            self._issue(run, np.zeros((run.beats - run.q, LANES), dtype=np.int64), silent=True)
            self._finish(run)
        if run.phase == "post" and len(self.statuses) < STATUS_DEPTH:
            for effect in run.effects:
                effect()
            word, flips, mag = run.status
            self.statuses.append((word, flips, mag, run.job.seq))
            if word & STATUS_LEN_ERR:
                self.irq_sticky |= IRQ_LEN_ERR
            if word & STATUS_MODE_ERR:
                self.irq_sticky |= IRQ_MODE_ERR
            self.run = None
            return True
        return False

    def _issue(self, run, llr, silent=False):
        """Issues beats q .. q + n - 1 of the running job with these LLRs.

        silent marks beats that move no stream (a READOUT or a zero fill with
        NO_OUT), which the case generator must wait out before a quiet point.
        """
        job = run.job
        count = len(llr)
        if count == 0:
            return
        if silent and job.no_out:
            self.silent += count
        first = run.q
        inside = lane_mask(job.cells, first, count)
        llr = np.where(inside, llr, 0)
        if job.op == OP_START:
            old = np.zeros_like(llr)
        else:
            old = self.buffers[self.buffer_of[job.slot]][first:first + count]
            self.reads += count
        acc, out, flips, mag = pass_cells(job.op, old, llr, job.weight, job.gain)
        if job.op != OP_READOUT:
            self.buffers[self.spare][first:first + count] = acc
            self.writes += count
        run.flips += flips
        run.mag += mag
        if not job.no_out:
            run.out_started = True
            data = beats_of(out)
            for index, word in enumerate(data):
                q = first + index
                self.output.append((int(q == 0), int(q == run.beats - 1), word))
        run.q += count

    def _finish(self, run):
        """Beats done: commit or discard, and the status."""
        job = run.job
        slot = job.slot
        if job.op == OP_READOUT:
            run.status = self._status(run, aborted=job.aborted, flips=0 if job.aborted else run.flips,
                                      mag=0 if job.aborted else run.mag)
        elif run.len_err or job.aborted:
            if job.op == OP_START:
                run.effects.append(lambda: self._empty(slot))
            run.status = self._status(run, len_err=run.len_err and not job.aborted, aborted=job.aborted,
                                      flips=0 if job.aborted else run.flips, mag=0 if job.aborted else run.mag,
                                      k=0 if job.op == OP_START else None)
        else:
            run.effects.append(lambda: self._commit(job))
            k_after = 1 if job.op == OP_START else min(self.k[slot] + 1, K_MAX)
            run.status = self._status(run, committed=True, flips=run.flips, mag=run.mag, k=k_after)
        run.phase = "post"

    def _commit(self, job):
        slot = job.slot
        self.buffer_of[slot], self.spare = self.spare, self.buffer_of[slot]
        if job.op == OP_START:
            self.k[slot] = 1
            self.slot_cells[slot] = job.cells
        else:
            self.k[slot] = min(self.k[slot] + 1, K_MAX)

    def _empty(self, slot):
        self.k[slot] = 0
        self.slot_cells[slot] = 0

    def _status(self, run, committed=False, len_err=False, mode_err=False, aborted=False, flips=0, mag=0, k=None):
        job = run.job
        k_after = self.k[job.slot] if k is None else k
        word = status_word(job.tag, job.op, job.slot, k_after, committed, len_err, mode_err, aborted)
        return word, flips & ((1 << FLIPS_W) - 1), mag & ((1 << MAG_W) - 1)

    def _abort_running(self, run):
        job = run.job
        job.aborted = True
        if job.op != OP_START:
            # The reader has read ahead by a number of words that the design chooses
            self.access_exact = False
        if run is self.held_readout() and not job.no_out:
            # The block has sent part of the page, as far as the output let it
            self.output.append(CLOSE)
            self._issue(run, np.zeros((run.beats, LANES), dtype=np.int64))
        if run.phase == "wait":
            self._owe()
        elif run.phase == "page" and job.op != OP_READOUT:
            self.in_state = "drop"
        if run.out_started and run.q < run.beats:
            self.output.append((0, 1, 0))
        self._finish(run)

    def _waiting_job(self):
        run = self.run
        return run is not None and run.phase == "wait"

    def _take_beats(self):
        """Takes what the input would take now; True when anything changed."""
        progress = False
        while True:
            if self.in_state == "held":
                if self.owed > 0:
                    beat, self.held = self.held, None
                    self.in_state = "idle"
                    self._open_drop(beat)
                    progress = True
                    continue
                if self._waiting_job():
                    beat, self.held = self.held, None
                    self.in_state = "idle"
                    self._open_page(beat)
                    progress = True
                    continue
                return progress
            if not self.pending:
                return progress
            if self.in_state == "page":
                self._take_page_beats()
                progress = True
                continue
            user, last, data = self.pending[0]
            if self.in_state == "drop":
                if user:
                    self.in_state = "idle"
                    continue
                self._transfer(None)
                if last:
                    self.in_state = "idle"
                progress = True
                continue
            # No page open
            if not user:
                self._transfer(None)
                progress = True
                continue
            if self.owed > 0:
                self._open_drop(self._transfer(None))
            elif self._waiting_job():
                self._open_page(self._transfer(self.run.job.seq))
            else:
                self.held = self._transfer(None)
                self.in_state = "held"
            progress = True

    def _transfer(self, owner):
        beat = self.pending.popleft()
        self.transferred.append(owner)
        return beat

    def _open_drop(self, beat):
        self.owed -= 1
        self.in_state = "idle" if beat[1] else "drop"

    def _open_page(self, beat):
        run = self.run
        run.phase = "page"
        self.in_state = "page"
        self._page_beats(run, [beat])

    def _take_page_beats(self):
        """Beats of the open page up to the first that ends it, taken at once."""
        run = self.run
        if self.pending[0][0]:
            # tuser inside the page: an early end, and the beat waits for the next job
            self.held = self._transfer(None)
            self.in_state = "held"
            run.len_err = True
            run.phase = "fill"
            self._advance_run()
            return
        room = run.beats - run.q
        beats = []
        for beat in self.pending:
            if beat[0] or len(beats) == room:
                break
            beats.append(beat)
            if beat[1]:
                break
        for _ in beats:
            self._transfer(run.job.seq)
        self._page_beats(run, beats)

    def _page_beats(self, run, beats):
        """Issues page beats that do not carry a later tuser; closes the page when one ends it."""
        self._issue(run, lanes_of([data for _, _, data in beats]))
        last = beats[-1][1]
        if run.q == run.beats:
            if last:
                self.in_state = "idle"
            else:
                run.len_err = True
                self.in_state = "drop"
            self._finish(run)
        elif last:
            run.len_err = True
            self.in_state = "idle"
            run.phase = "fill"
            self._advance_run()

    # Views for the case generator

    def take_silent(self):
        """Beats issued with no stream moving since the last call."""
        count, self.silent = self.silent, 0
        return count

    def take_accesses(self):
        """(reads, writes, exact) since the last call."""
        counts = (self.reads, self.writes, self.access_exact)
        self.reads = self.writes = 0
        self.access_exact = True
        return counts
