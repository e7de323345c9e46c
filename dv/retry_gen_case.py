#!/usr/bin/env python3
"""Turn a retry engine test case into the script, stream and expected output of tb_retry_top.

A case is a JSON object:

  slots         SLOTS of the testbench build (1 to 4)
  seed          seed of the case, also passed to the simulator
  random_init   optional seed of a random register start (read by the runner)
  timeout_cycles  optional cycle watchdog (read by the runner)
  cells         default CELLS of jobs and pages (120)
  quiet         cycles of the quiet command (40)
  steps         the case, a list of steps run in order (below)
  random        {"jobs": N, "errors": F, "aborts": F, "cells": [...]} draws
                the steps from the seed instead

A step is a string or an object with one key:

  submit        {"op", "slot", "w", "g", "cells", "no_out", "tag"}; op is
                START, COMBINE, READOUT or 3, tag counts up by default
  page          {"cells", "data", "seed", "llr", "early", "late", "lost",
                "cut", "junk", "garbage", "send"}: a page of the stream.
                data is random, zero, max, min, alternate, sparse, ramp or
                an integer; llr gives the cells outright. early moves tlast
                that many beats ahead, late sends that many beats after beat
                B - 1, lost leaves tlast off beat B - 1, cut sends only that
                many beats, junk puts beats without tuser ahead of the page.
                send is the count of beats handed to the source now (all)
  send_rest     hands every beat built so far to the source
  junk          that many beats without tuser, handed to the source
  quiet         waits until the block is quiescent
  status        pops that many statuses (1) and checks each
  drain         pops every status the block will post
  read          {"addr", "mask"}: one register read checked against the model
  write         {"addr", "data", "strb"}: one register write, pstrb in hex
                (f); a write to SUBMIT submits the staged job
  abort         an abort after a quiet, or with {"sync": false} at once, which
                only an abort inside a held zero fill or held READOUT may use.
                With {"then": "forgive" or "LEVEL", "gap": N} the next APB
                access follows with its access phase N cycles (2 or more)
                after the abort's, and the abort must land on a job that
                waits for its page
  forgive
  sink, stall   backpressure modes of the testbench
  reset         {"cycles", "mid", "setup"}: a reset at a quiescent point, or
                with mid in the middle of a page whose tail then arrives as
                junk. With setup the next APB transfer sets up that many
                cycles before the end of the reset and completes in the first
                cycle after it, where the source offers its next beat
  wait_sent     "all", a beat count, or {"page": i, "beat": q}
  expect_out    "all", a beat count, or {"page": i, "beat": q} for beat q of
                output page i (pages of the output counted from 0)
  pause_fill    true holds the model's zero fill, false lets it run, for an
                abort that lands inside a long zero fill
  hold_readout  true holds a READOUT that starts before its first beat, false
                lets it run. Its abort lands inside it: with NO_OUT at once,
                or with output on after a quiet with the sink held low, and
                the page then comes under a close mark
  registers     every register read, written and read back
  repeat        {"count", "steps"}: those steps, that many times
  idle_check    cycles (10000) with no chip enable and no register change
                outside the host interface, once every status has been read
  access_check  the buffer reads and writes since the last access_check
  measure_throughput  pages: cycles a page between the first input beats of
                the last that many pages, all taken by jobs of one op
  measure_out_throughput  pages: the same between the first output beats of
                the last that many output pages, for READOUTs, which have no
                input page
  measure_latency

Both throughput figures are printed with the op of their pages and held to 16
cycles a page above the page's beats while the streams run free. Neither can
follow a reset.

The generator runs the model alongside the script and puts a quiet command
ahead of every step whose outcome depends on how far the block has got.
Addresses and data in the script are hexadecimal, the rest decimal.
"""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "retry_model"))

import tsr_retry_model as model  # noqa: E402

REGISTERS = {
    "ID": model.REG_ID, "VERSION": model.REG_VERSION, "JOB_CTRL": model.REG_JOB_CTRL,
    "JOB_SCALE": model.REG_JOB_SCALE, "JOB_CELLS": model.REG_JOB_CELLS, "SUBMIT": model.REG_SUBMIT,
    "STATUS": model.REG_STATUS, "FLIPS": model.REG_FLIPS, "MAG": model.REG_MAG, "LEVEL": model.REG_LEVEL,
    "IRQ_ST": model.REG_IRQ_ST, "IRQ_EN": model.REG_IRQ_EN, "ABORT": model.REG_ABORT,
    "FORGIVE": model.REG_FORGIVE, "SLOT0": 0x040, "SLOT1": 0x044, "SLOT2": 0x048, "SLOT3": 0x04C,
}

# Registers whose value depends on how far the block has got
STATE_REGISTERS = {model.REG_STATUS, model.REG_LEVEL, model.REG_IRQ_ST, 0x040, 0x044, 0x048, 0x04C}

# Output beats the block can hold with m_axis_tready low without stalling a job
OUTPUT_ROOM = 8

# Beats of a READOUT whose abort must land inside it. The design sets the output FIFO's depth
# (8 or more), and an unsynced abort lands some ten cycles after the submit.
HELD_READOUT_BEATS = 64

# Script commands that make APB transfers
APB_COMMANDS = ("submit", "write", "read", "status", "abort", "forgive")

DEFAULT_QUIET = 40


class CaseError(Exception):
    pass


def register_address(value):
    if isinstance(value, int):
        return value
    if value.upper() in REGISTERS:
        return REGISTERS[value.upper()]
    return int(value, 16)


class TracedModel(model.RetryModel):
    """The model with the job behind each page, so that a figure can name the op it measured."""

    def __init__(self, slots):
        super().__init__(slots)
        # Job of each tuser beat that the input took, in order (None: dropped), of each entry of
        # the output list (None: a mark or a close beat), and the op of every job that started
        self.page_owners = []
        self.output_owners = []
        self.job_ops = {}

    def _start(self, job):
        self.job_ops[job.seq] = job.op
        super()._start(job)

    def _open_page(self, beat):
        self.page_owners.append(self.run.job.seq)
        super()._open_page(beat)

    def _open_drop(self, beat):
        self.page_owners.append(None)
        super()._open_drop(beat)

    def _issue(self, run, llr, silent=False):
        self.owners_of_output()
        super()._issue(run, llr, silent)
        self.output_owners += [run.job.seq] * (len(self.output) - len(self.output_owners))

    def owners_of_output(self):
        self.output_owners += [None] * (len(self.output) - len(self.output_owners))
        return self.output_owners


class CaseBuilder:
    """Builds one case folder while it runs the model on the same events."""

    def __init__(self, slots, seed=1, quiet=DEFAULT_QUIET, cells=120):
        self.model = TracedModel(slots)
        self.slots = slots
        self.rng = np.random.default_rng(seed)
        self.quiet_cycles = quiet
        self.default_cells = cells
        self.script = [f"slots {slots}"]
        self.stream = []
        self.handed = 0
        self.abandoned = 0
        self.pages = []
        self.tag = 0
        self.sink_mode = 2
        self.stall_mode = 1
        # What the block has surely done: jobs left the queue, beats taken, beats received
        self.popped = -1
        self.taken = 0
        self.received = 0
        self.synced = True
        self.accepted = []
        # A reset with setup whose APB transfer has not come: script lines since, and whether the
        # source has a beat to offer in the first cycle after it
        self.overlap = None
        self.resets = 0

    # Bookkeeping

    def output_count(self):
        return sum(1 for beat in self.model.output if beat not in (model.CUT, model.CLOSE))

    def emit(self, line):
        """Appends a script line, minding the APB transfer owed to a reset with setup."""
        if self.overlap is not None:
            command = line.split()[0]
            if command in APB_COMMANDS:
                if not self.overlap["beat"]:
                    raise CaseError("a reset with setup and no beat for the source to offer after it")
                self.overlap = None
            elif command == "send":
                self.overlap["beat"] = True
            else:
                raise CaseError(f"{command} between a reset with setup and its APB transfer")
            if self.overlap is not None:
                self.overlap["lines"] += 1
                if self.overlap["lines"] > self.overlap["room"]:
                    raise CaseError("too many lines between a reset with setup and its APB transfer")
        self.script.append(line)

    def unsynced(self):
        self.synced = False

    def check_sink(self, what):
        if self.sink_mode == 0 and self.output_count() - self.received > OUTPUT_ROOM:
            raise CaseError(f"{what} with the sink held low while the block may be stalled on its output")

    def quiet(self, cycles=None):
        self.check_sink("quiet")
        if self.model.pause_fill:
            raise CaseError("quiet while the model holds a zero fill that the block runs")
        held = self.model.held_readout()
        if held is not None and (held.job.no_out or self.sink_mode != 0):
            raise CaseError("quiet while the model holds a READOUT that the block runs")
        # A zero fill or READOUT with NO_OUT runs a beat a cycle with no transfer to show it
        self.emit(f"quiet {(cycles or self.quiet_cycles) + self.model.take_silent()}")
        self.synced = True
        self.popped = self.model.next_seq - 1 - len(self.model.queue)
        self.taken = len(self.model.transferred)
        if self.sink_mode != 0:
            self.received = self.output_count()

    def sync(self):
        if not self.synced:
            self.quiet()

    # Host

    def submit(self, op="START", slot=0, w=16, g=128, cells=None, no_out=0, tag=None):
        op = model.OP_NAMES[op] if isinstance(op, str) else int(op)
        cells = self.default_cells if cells is None else int(cells)
        if tag is None:
            self.tag = (self.tag + 1) & 0xFF
            tag = self.tag
        return self.submit_write(lambda: self.model.submit(op, slot, w, g, cells, no_out, tag),
                                 lambda error: f"submit {op} {slot} {w} {g} {cells} {int(bool(no_out))} {tag} {error}")

    def submit_write(self, action, line):
        """A submit, by the submit command or a SUBMIT write; returns its pslverr."""
        # The queue's fill lies between the model's (everything done) and the jobs not known to have left
        lower = len(self.model.queue)
        upper = sum(1 for seq in self.accepted if seq > self.popped)
        if lower < model.JOBS <= upper:
            self.sync()
        seq = self.model.next_seq
        error = action()
        if not error:
            self.accepted.append(seq)
        self.emit(line(error))
        if not error:
            self.unsynced()
        return error

    def read(self, addr, mask=0xFFFFFFFF):
        addr = register_address(addr)
        if (addr & 0xFFC) in STATE_REGISTERS:
            self.sync()
        data, error = self.model.read(addr)
        self.emit(f"read {addr:03x} {data & mask:08x} {mask:08x} {error}")
        if (addr & 0xFFC) == model.REG_STATUS and data:
            self.unsynced()
        return data

    def write(self, addr, data, strb=0xF):
        addr = register_address(addr)
        word = addr & 0xFFC
        strobe = "" if strb == 0xF else f" {strb:x}"
        if word == model.REG_SUBMIT:
            return self.submit_write(lambda: self.model.write(addr, data, strb),
                                     lambda error: f"write {addr:03x} {data & 0xFFFFFFFF:08x} {error}{strobe}")
        if word in (model.REG_ABORT, model.REG_FORGIVE, model.REG_IRQ_ST):
            self.sync()
        error = self.model.write(addr, data, strb)
        self.emit(f"write {addr:03x} {data & 0xFFFFFFFF:08x} {error}{strobe}")
        if word in (model.REG_ABORT, model.REG_FORGIVE):
            self.unsynced()
        return error

    def status(self):
        self.check_sink("status")
        if not self.model.statuses:
            raise CaseError("status: the block has no status to post")
        word, flips, mag = self.model.read_status()
        self.emit(f"status {word:08x} {flips} {mag}")
        self.popped = max(self.popped, self.model.last_popped)
        # A job that has posted has taken its page, and the block every beat before it
        owned = [index for index, owner in enumerate(self.model.transferred)
                 if owner is not None and owner <= self.popped]
        if owned:
            self.taken = max(self.taken, owned[-1] + 1)
        self.unsynced()
        return word, flips, mag

    def drain(self):
        results = []
        while self.model.statuses:
            results.append(self.status())
        return results

    def abort(self, sync=True):
        if sync:
            self.sync()
        elif not self.model.pause_fill and self.model.held_readout() is None:
            raise CaseError("an abort without quiet lands at a known place only inside a held zero fill "
                            "or READOUT")
        held = self.model.held_readout()
        if held is not None and held.beats < HELD_READOUT_BEATS:
            raise CaseError(f"an abort inside a READOUT of {held.beats} beats, fewer than {HELD_READOUT_BEATS}")
        if held is not None and not held.job.no_out and self.sink_mode != 0:
            raise CaseError("an abort inside a READOUT with output on needs the sink held low")
        self.model.abort()
        self.emit("abort")
        self.unsynced()

    def abort_then(self, then, gap=2):
        """An abort and the next APB access, a FORGIVE or a LEVEL read, gap cycles after it.

        The abort resolves two cycles after its access phase. A FORGIVE in that cycle clears the
        count and keeps the page the abort owes there, and a LEVEL read in that cycle still shows the
        state before the abort. Whatever the abort sets off after that (a status, the next job) has no
        fixed cycle, so a later LEVEL read checks the owed count alone.
        """
        gap = int(gap)
        if gap < 2:
            raise CaseError(f"abort then {then} {gap} cycles later: APB accesses are 2 cycles apart or more")
        if then not in ("forgive", "LEVEL"):
            raise CaseError(f"abort then {then}: forgive or LEVEL")
        self.sync()
        run = self.model.run
        if run is None or run.phase != "wait" or run.job.aborted:
            raise CaseError("abort then an access: the abort must land on a running job that waits for its page")
        owed = min(self.model.owed + 1, model.OWED_MAX)
        self.emit("abort")
        if then == "forgive":
            if gap == 2:
                self.model.abort(forgive=True)
                owed = 1
            else:
                self.model.abort()
            if self.model.owed != owed:
                raise CaseError("abort then forgive: another page is owed near the abort")
            if gap > 2:
                self.model.forgive()
            self.emit(f"gap {gap}")
            self.emit("forgive")
        else:
            if gap == 2:
                data, mask = self.model.level(), 0xFFFFFFFF
            else:
                data, mask = owed << 16, 0x00FF0000
            self.model.abort()
            if self.model.owed != owed:
                raise CaseError("abort then LEVEL: another page is owed near the abort")
            self.emit(f"gap {gap}")
            self.emit(f"read {model.REG_LEVEL:03x} {data & mask:08x} {mask:08x} 0")
        self.unsynced()

    def forgive(self):
        self.sync()
        self.model.forgive()
        self.emit("forgive")
        self.unsynced()

    # Streams

    def sink(self, mode):
        mode = int(mode)
        if mode == 0 and self.sink_mode != 0:
            self.received = min(self.received, self.output_count())
        self.sink_mode = mode
        self.emit(f"sink {mode}")

    def stall(self, mode):
        self.stall_mode = int(mode)
        self.emit(f"stall {self.stall_mode}")

    def page(self, cells=None, data="random", seed=None, llr=None, early=0, late=0, lost=False, cut=None, junk=0,
             garbage=True, send=None):
        """Builds a page's beats; returns its index. The beats go to the source unless send is 0."""
        cells = self.default_cells if cells is None else int(cells)
        rng = np.random.default_rng(seed) if seed is not None else self.rng
        values = page_values(cells, data, rng) if llr is None else np.asarray(llr, dtype=np.int64)
        if len(values) != cells:
            raise CaseError(f"page of {cells} cells given {len(values)} LLRs")
        beats = model.pack_beats(values)
        count = len(beats)
        if garbage:
            beats = add_garbage(beats, cells, rng)
        stream = [(int(q == 0), int(q == count - 1), data_word) for q, data_word in enumerate(beats)]
        if early:
            if not 0 < early < count:
                raise CaseError(f"early {early} of a page of {count} beats")
            stream = stream[:count - early]
            stream[-1] = (stream[-1][0], 1, stream[-1][2])
        elif late or lost:
            stream[-1] = (stream[-1][0], 0, stream[-1][2])
            for index in range(int(late)):
                stream.append((0, int(index == late - 1), random_word(rng)))
        elif cut is not None:
            if not 0 < cut < count:
                raise CaseError(f"cut {cut} of a page of {count} beats")
            stream = stream[:cut]
            stream[-1] = (stream[-1][0], 0, stream[-1][2])
        head = [(0, int(rng.integers(0, 2)), random_word(rng)) for _ in range(int(junk))]
        first = len(self.stream) + len(head)
        self.stream += head + stream
        self.pages.append({"first": first, "beats": len(stream), "cells": cells, "values": values})
        if send is None:
            self.send_to(len(self.stream))
        elif send:
            self.send_to(first + int(send))
        return len(self.pages) - 1

    def junk(self, count, last=None):
        for _ in range(int(count)):
            flag = int(self.rng.integers(0, 2)) if last is None else int(last)
            self.stream.append((0, flag, random_word(self.rng)))
        self.send_to(len(self.stream))

    def send_to(self, end):
        if end <= self.handed:
            return
        self.emit(f"send {self.handed} {end - self.handed}")
        self.model.offer(self.stream[self.handed:end])
        self.handed = end
        self.unsynced()

    def send_rest(self):
        self.send_to(len(self.stream))

    def wait_sent(self, target="all"):
        """Waits until that many beats of the stream have left the source, taken or abandoned at a reset.

        After a reset in mid-page it is not known whether the beat on offer was taken, but the count
        of beats that have left is.
        """
        gone = len(self.model.transferred) + self.abandoned
        if target == "all":
            count = gone
        elif isinstance(target, dict):
            page = self.pages[int(target["page"])]
            count = page["first"] + int(target.get("beat", 0)) + 1
        else:
            count = int(target)
        if count > gone:
            raise CaseError(f"wait_sent {count}: only {gone} beats leave the source")
        self.emit(f"wait_sent {count}")
        self.taken = max(self.taken, count)
        owners = [owner for owner in self.model.transferred[:count - self.abandoned] if owner is not None]
        if owners:
            # A job whose page has begun has left the queue, and every job before it
            self.popped = max(self.popped, max(owners))

    def expect_out(self, target="all"):
        """Waits until that many expected output beats have been received, or dropped at a reset or by a close beat."""
        beats = [(index, entry) for index, entry in enumerate(self.model.output)
                 if entry not in (model.CUT, model.CLOSE)]
        if target == "all":
            count = len(beats)
        elif isinstance(target, dict):
            starts = [position for position, (_, entry) in enumerate(beats) if entry[0]]
            page = int(target["page"])
            if page >= len(starts):
                raise CaseError(f"expect_out: the block sends only {len(starts)} output pages")
            count = starts[page] + int(target.get("beat", 0)) + 1
        else:
            count = int(target)
        if count > len(beats):
            raise CaseError(f"expect_out {count}: the block sends only {len(beats)} beats")
        self.emit(f"expect_out {count}")
        self.received = max(self.received, count)
        # The job that sent the last of those beats has left the queue, and every job before it
        if count:
            owner = self.model.owners_of_output()[beats[count - 1][0]]
            if owner is not None:
                self.popped = max(self.popped, owner)

    def pause_fill(self, paused):
        self.model.set_pause_fill(paused)

    def hold_readout(self, held):
        self.model.set_hold_readout(held)

    def reset(self, cycles=4, mid=False, setup=0):
        cycles, setup = int(cycles), int(setup)
        if not 0 <= setup <= cycles or cycles < 1:
            raise CaseError(f"reset of {cycles} cycles with setup {setup}")
        if mid:
            if self.model.pending or self.model.in_state == "held":
                raise CaseError("a reset in mid-traffic while the model holds or waits on beats")
            if any(user for user, _, _ in self.stream[self.taken:self.handed]):
                raise CaseError("a reset in mid-traffic with a page start that the block may not have taken")
            self.model.reset(abandon=False)
        else:
            # A source holds a beat once offered, so at a quiescent point it offers the next pending
            # one. The input may hold the beat behind a held page start as well, so that beat and the
            # one after it must carry no tuser: either can be the one abandoned.
            self.sync()
            abandon = bool(self.model.pending)
            # The source's next beat, if any, is on offer when the reset ends. Behind a held page
            # start the first pending beat may sit in the input.
            offered = len(self.model.pending) > (2 if self.model.in_state == "held" else 1)
            if self.model.in_state == "held" and any(beat[0] for beat in list(self.model.pending)[:2]):
                raise CaseError("a reset behind a held page start needs two beats without tuser next")
            self.model.reset(abandon=abandon)
            if abandon:
                self.abandoned += 1
        if setup:
            self.emit(f"reset {cycles} {setup}")
            # Every line before the transfer takes the host a cycle of the reset
            self.overlap = {"lines": 0, "room": cycles - setup, "beat": mid or offered}
        else:
            self.emit(f"reset {cycles}")
        self.popped = self.model.next_seq - 1
        self.accepted = []
        self.resets += 1
        self.unsynced()

    # Figures

    def idle_check(self, cycles=10000):
        self.sync()
        if self.model.queue or self.model.run is not None or self.model.statuses:
            raise CaseError("idle_check with a job queued or running, or a status not read")
        # LEVEL shows the empty queue and status FIFO before the window opens
        self.read("LEVEL", 0x00000707)
        self.emit(f"idle_check {int(cycles)}")

    def access_check(self):
        self.sync()
        reads, writes, exact = self.model.take_accesses()
        if not exact:
            raise CaseError("access_check after an abort or reset of a running job")
        self.emit(f"access_check {reads} {writes}")

    def measure_throughput(self, pages, at_output=False):
        """The throughput figure over the last pages, named by the op of the jobs that took or sent them."""
        pages = int(pages)
        command = "measure_out_throughput" if at_output else "measure_throughput"
        if self.resets:
            raise CaseError(f"{command} after a reset")
        # The testbench must have seen every page start that the model has
        self.sync()
        if at_output:
            owners = [owner for entry, owner in zip(self.model.output, self.model.owners_of_output())
                      if entry not in (model.CUT, model.CLOSE) and entry[0]]
        else:
            owners = self.model.page_owners + ([None] if self.model.in_state == "held" else [])
        if pages < 2 or len(owners) < pages:
            raise CaseError(f"{command} {pages}: {len(owners)} pages")
        ops = {self.model.job_ops.get(owner) for owner in owners[-pages:]}
        if len(ops) != 1 or None in ops:
            raise CaseError(f"{command} {pages}: the pages are not all of jobs of one op")
        name = next(name for name, op in model.OP_NAMES.items() if op in ops)
        self.emit(f"{command} {pages} {name}")

    def measure_latency(self):
        self.emit("measure_latency")

    # Register sweep

    def registers(self):
        self.sync()
        for name in ("ID", "VERSION", "JOB_CTRL", "JOB_SCALE", "JOB_CELLS", "SUBMIT", "STATUS", "FLIPS", "MAG",
                     "LEVEL", "IRQ_ST", "IRQ_EN", "ABORT", "FORGIVE", "SLOT0", "SLOT1", "SLOT2", "SLOT3"):
            self.read(name)
        for addr in (0x038, 0x03C, 0x050, 0x054, 0x0FC, 0x100, 0x400, 0xFFC):
            self.read(addr)
            self.write(addr, 0xFFFFFFFF)
        for name in ("ID", "VERSION", "FLIPS", "MAG", "LEVEL", "SLOT0", "SLOT1", "SLOT2", "SLOT3"):
            self.write(name, 0xFFFFFFFF)
            self.read(name)
        self.write("STATUS", 0xFFFFFFFF)
        self.read("LEVEL")
        for name in ("JOB_CTRL", "JOB_SCALE", "JOB_CELLS", "IRQ_EN"):
            for value in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A):
                self.write(name, value)
                self.read(name)
        self.write("JOB_CTRL", model.JOB_CTRL_RESET)
        self.write("JOB_SCALE", model.JOB_SCALE_RESET)
        self.write("JOB_CELLS", model.JOB_CELLS_RESET)
        self.write("IRQ_EN", 0)
        self.write("IRQ_ST", 0xFFFFFFFF)
        self.read("IRQ_ST")
        # Bits 1:0 of the address are ignored
        self.read(model.REG_ID | 1)
        self.read(model.REG_JOB_CELLS | 3)

    # Files

    def run_step(self, step):
        if isinstance(step, str):
            name, value = step, None
        else:
            if len(step) != 1:
                raise CaseError(f"a step has one key: {step}")
            name, value = next(iter(step.items()))
        args = value if isinstance(value, dict) else {}
        if name == "submit":
            self.submit(**args)
        elif name == "page":
            self.page(**args)
        elif name == "send_rest":
            self.send_rest()
        elif name == "junk":
            self.junk(value if isinstance(value, int) else args.get("count", 1), None if isinstance(value, int)
                      else args.get("last"))
        elif name == "quiet":
            self.quiet(value if isinstance(value, int) else None)
        elif name == "status":
            for _ in range(value if isinstance(value, int) else 1):
                self.status()
        elif name == "drain":
            self.drain()
        elif name == "read":
            self.read(args["addr"], int(str(args.get("mask", "ffffffff")), 16))
        elif name == "write":
            self.write(args["addr"], int(str(args["data"]), 16), int(str(args.get("strb", "f")), 16))
        elif name == "abort":
            if "then" in args:
                self.abort_then(args["then"], args.get("gap", 2))
            else:
                self.abort(args.get("sync", True))
        elif name == "forgive":
            self.forgive()
        elif name == "sink":
            self.sink(value)
        elif name == "stall":
            self.stall(value)
        elif name == "reset":
            self.reset(args.get("cycles", 4), args.get("mid", False), args.get("setup", 0))
        elif name == "wait_sent":
            self.wait_sent("all" if value is None else value)
        elif name == "expect_out":
            self.expect_out("all" if value is None else value)
        elif name == "pause_fill":
            self.pause_fill(bool(value))
        elif name == "hold_readout":
            self.hold_readout(bool(value))
        elif name == "registers":
            self.registers()
        elif name == "repeat":
            for _ in range(int(args["count"])):
                for inner in args["steps"]:
                    self.run_step(inner)
        elif name == "idle_check":
            self.idle_check(value or 10000)
        elif name == "access_check":
            self.access_check()
        elif name == "measure_throughput":
            self.measure_throughput(value)
        elif name == "measure_out_throughput":
            self.measure_throughput(value, at_output=True)
        elif name == "measure_latency":
            self.measure_latency()
        else:
            raise CaseError(f"unknown step {name}")

    def write_files(self, out_dir):
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, "script.txt"), "w") as handle:
            for line in self.script + ["end"]:
                handle.write(line + "\n")
        with open(os.path.join(out_dir, "stream.hex"), "w") as handle:
            for user, last, data in self.stream:
                handle.write(f"{user} {last} {data & model.BEAT_MASK:016x}\n")
        with open(os.path.join(out_dir, "expect.hex"), "w") as handle:
            for beat in self.model.output:
                if beat in (model.CUT, model.CLOSE):
                    handle.write(beat + "\n")
                else:
                    handle.write(f"{beat[0]} {beat[1]} {beat[2]:016x}\n")


def random_word(rng):
    return int(rng.integers(0, 1 << 62)) << 2 | int(rng.integers(0, 4))


def page_values(cells, data, rng):
    if isinstance(data, int):
        return np.full(cells, data, dtype=np.int64)
    if data == "random":
        return rng.integers(model.LLR_MIN, model.LLR_MAX + 1, size=cells, dtype=np.int64)
    if data == "zero":
        return np.zeros(cells, dtype=np.int64)
    if data == "max":
        return np.full(cells, model.LLR_MAX, dtype=np.int64)
    if data == "min":
        return np.full(cells, model.LLR_MIN, dtype=np.int64)
    if data == "alternate":
        return np.where(np.arange(cells) % 2 == 0, model.LLR_MAX, model.LLR_MIN).astype(np.int64)
    if data == "ramp":
        return (np.arange(cells, dtype=np.int64) % 32) - 16
    if data == "sparse":
        values = rng.integers(model.LLR_MIN, model.LLR_MAX + 1, size=cells, dtype=np.int64)
        return np.where(rng.random(cells) < 0.7, 0, values)
    raise CaseError(f"unknown page data {data}")


def add_garbage(beats, cells, rng):
    """Random bits in bits 63:60 and in the lanes past CELLS, which the input ignores."""
    out = []
    count = len(beats)
    used = cells - (count - 1) * model.LANES
    for q, word in enumerate(beats):
        word |= int(rng.integers(0, 16)) << 60
        if q == count - 1 and used < model.LANES:
            word |= (int(rng.integers(0, 1 << 60)) >> (5 * used)) << (5 * used)
        out.append(word)
    return out


def random_steps(case):
    """A mix of jobs, pages, stream errors, aborts and register reads drawn from the case's seed."""
    spec = case["random"]
    slots = int(case.get("slots", 2))
    rng = np.random.default_rng(int(case.get("seed", 1)) * 7 + 3)
    jobs = int(spec.get("jobs", 24))
    errors = float(spec.get("errors", 0.2))
    aborts = float(spec.get("aborts", 0.05))
    sizes = spec.get("cells", [12, 13, 23, 24, 60, 100, 131, 250])
    steps = []
    shadow = [0] * slots
    outstanding = 0
    for index in range(jobs):
        slot = int(rng.integers(0, slots))
        w = int(rng.choice([0, 1, 8, 16, 16, 16, 16, 24, 32, 48, 63]))
        g = int(rng.choice([0, 21, 43, 64, 64, 85, 128, 128, 128, 200, 255]))
        no_out = int(rng.random() < 0.4)
        roll = rng.random()
        if roll < 0.04:
            bad = int(rng.integers(0, 3))
            fields = [{"op": 3}, {"slot": slots}, {"cells": int(rng.choice([0, 11, 24577, 32767]))}][bad]
            job = {"op": "START", "slot": slot, "w": w, "g": g, "cells": int(rng.choice(sizes)), "no_out": no_out}
            job.update(fields)
            steps.append({"submit": job})
            continue
        if shadow[slot] == 0 or roll < 0.3:
            op = "START"
            cells = int(rng.choice(sizes))
            shadow[slot] = cells
        elif roll < 0.8:
            op = "COMBINE"
            cells = shadow[slot] if rng.random() > 0.05 else int(rng.choice(sizes))
        else:
            op = "READOUT"
            cells = shadow[slot] if rng.random() > 0.05 else int(rng.choice(sizes))
        steps.append({"submit": {"op": op, "slot": slot, "w": w, "g": g, "cells": cells, "no_out": no_out}})
        outstanding += 1
        if op != "READOUT":
            page = {"cells": cells, "data": str(rng.choice(["random"] * 5 + ["sparse", "max", "min", "zero"]))}
            if rng.random() < errors:
                kind = str(rng.choice(["early", "late", "lost", "cut", "junk"]))
                beats = model.beat_count(cells)
                last = index == jobs - 1
                if kind == "early" and beats > 1:
                    page["early"] = int(rng.integers(1, beats))
                elif kind == "late":
                    page["late"] = int(rng.integers(1, 4))
                elif kind == "lost" and not last:
                    page["lost"] = True
                elif kind == "cut" and beats > 1 and not last:
                    page["cut"] = int(rng.integers(1, beats))
                else:
                    page["junk"] = int(rng.integers(1, 4))
            # An abort before the page, inside it, or after it
            where = str(rng.choice(["before", "inside", "after"])) if rng.random() < aborts else None
            beats = model.beat_count(cells)
            if where == "inside" and beats > 2 and "cut" not in page and "early" not in page:
                page["send"] = int(rng.integers(1, beats - 1))
                steps += [{"page": page}, "abort", "send_rest"]
            elif where == "before":
                steps += ["abort", {"page": page}]
            else:
                steps.append({"page": page})
                if where is not None:
                    steps.append("abort")
        if rng.random() < 0.15:
            steps.append({"read": {"addr": str(rng.choice(["LEVEL", "IRQ_ST", "SLOT0", "SLOT1"]))}})
        if outstanding >= 3 or rng.random() < 0.2:
            steps.append("drain")
            outstanding = 0
        if rng.random() < 0.05:
            steps.append("forgive")
    steps += ["drain", {"read": {"addr": "LEVEL"}}, "forgive", {"read": {"addr": "LEVEL"}}]
    for slot in range(slots):
        steps.append({"read": {"addr": f"SLOT{slot}"}})
    return steps


def build_case(case):
    builder = CaseBuilder(int(case.get("slots", 2)), int(case.get("seed", 1)), int(case.get("quiet", DEFAULT_QUIET)),
                          int(case.get("cells", 120)))
    steps = random_steps(case) if "random" in case else case["steps"]
    for number, step in enumerate(steps):
        try:
            builder.run_step(step)
        except (CaseError, KeyError, TypeError, ValueError) as error:
            raise CaseError(f"step {number} {json.dumps(step)}: {error}") from error
    if builder.overlap is not None:
        raise CaseError("a reset with setup and no APB transfer after it")
    return builder


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("--out", required=True, help="folder for the generated files")
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    name = os.path.splitext(os.path.basename(args.case))[0]
    try:
        builder = build_case(case)
    except CaseError as error:
        sys.exit(f"{name}: {error}")
    builder.write_files(args.out)
    print(f"{name}: {len(builder.stream)} input beats, {builder.output_count()} output beats, "
          f"{len(builder.script) + 1} script lines")


if __name__ == "__main__":
    main()
