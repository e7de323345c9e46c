#!/usr/bin/env python3
"""Turn a top-level test case into stimulus and expected files for tb_top.

A case is a JSON object:

  seed        seed of the case, also passed to the simulator
  engines     engine count the case is written for (default 4)
  watchdog    cycle limit (default estimated from the jobs)
  smoke       true to include the case in the short Verilator run
  status      "irq" (collect status words on the interrupt), "poll", or
              "host" (the host lines read STATUS themselves; polling starts
              at DRAIN)
  poll        [min, max] cycles between status polls
  stalls      source (per mille), source_gap and source_gap_max (rare idle
              gaps before a frame, count per 100,000 cycles), sink (per
              mille), sink_long, sink_long_min and sink_long_max (rare long
              page buffer stalls), sink_start (cycle before which the page
              buffer takes nothing) and sink_mode: "random" (the stalls
              above), "toggle" (tready toggles every cycle) or "frame_hold"
              (tready low for the first sink_hold cycles of every frame,
              default 100, then high)
  mode        mode fields shared by every job: n, r, p, cap, early_stop,
              bypass_en, bypass_thr, alpha, beta
  jobs        list of jobs in submission order, each with tag, optional
              mode overrides, optional phase (count of block resets before
              it is submitted), optional host (script lines run just
              before its submit), optional nowait (true: submit without
              reading LEVEL, and after a refusal check it and try again)
              and frame
  events      list of {"do": "abort" | "reset" | "calibrate" | "release",
              trigger, ...}, trigger one of after_beat (with optional
              of_job), after_phase_beat (input beats sent since the phase
              began), at_cycle, after_frames, after_status (words read in
              the phase), after_push (words queued in the phase),
              after_out_beat or when_decoding, then an optional delay in cycles. An abort names its target
              job (null for none, "any" for unchecked) and the state the
              job is in: "wait" (frame not started), "load", "loaded" or
              "decode". An abort with "sync": "start" or "end" and of_job
              is timed to resolve offset cycles after that job's decode
              start or end. "calibrate" releases a held job and measures
              its decode timing, "release" lets a held frame go. A reset
              has a length in cycles and optional "first": "read" or
              "write" for an APB access in the first cycle after it.
  host        {"before": [...], "after": [...]} extra host script lines
  irq_sticky  interrupt causes the extra host lines leave set (bits 1 to 3)
  irq_final   the sticky causes expected at the end, where host lines clear
              some (default: length errors of the last phase and irq_sticky)
  random      {"jobs": N, "aborts": N, "reads": N, ...} draws jobs, frames,
              aborts and register reads from the seed (see random_case);
              "resets": N also draws N block resets, each a random time
              (up to "reset_delay" cycles, default 4000) after a random
              input beat of its phase, so it can fall while a frame loads,
              decodes or leaves; "nowait": F submits that share of the jobs
              without reading LEVEL first, so some meet a full queue;
              "modes": "sweep" draws every field of each job's mode from
              its whole legal range instead of the small fixed set
  refused_min the fewest refused submits the run must see (set by "nowait")
  status_wait_min
              the fewest STATUS reads of a full status queue, with a status
              beat waiting and m_axis_tready high two cycles later, after
              which the testbench times the beat
  random_init seed of a random register state before the first reset; the
              runner passes it to the simulator

A frame is {"ebn0": dB, "seed": N, "fading": bool}, {"zero": true} or
{"codeword": true}, with optional "tlast" (beats early when negative, late
when positive), "no_tlast" (true: the last beat goes without tlast, so the
next frame's tuser beat closes it), "tuser_at" (index of a beat inside the
frame that also carries tuser and so starts a frame of its own), "junk"
(beats without tuser ahead of it), "start_cycle" and "garbage" (false leaves
the ignored input bits at zero) and "hold" ("first" or "last": that beat waits
for a calibrate, release or timed abort). {"sent": false} sends no frame for
the job, which then takes whatever frame the input finds next, as when an
earlier frame was split by a tuser beat.
"""

import argparse
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
# Folders beside this script could hide installed packages of the same name,
# so only the model folder goes on the path.
sys.path = [path for path in sys.path if os.path.abspath(path or ".") != HERE]
sys.path.insert(0, os.path.join(HERE, "model"))

import tsr_channel  # noqa: E402
from tsr_model import Mode, decode_frame, pack_input, pack_output, split_frames, status_word, unpack_input  # noqa: E402

REGISTERS = {
    "MODE": 0x004,
    "BYPASS": 0x008,
    "ALPHA0": 0x010,
    "ALPHA1": 0x014,
    "BETA0": 0x018,
    "BETA1": 0x01C,
    "BETA2": 0x020,
    "BETA3": 0x024,
}
ADDR_LEVEL = 0x034
ADDR_IRQ_STATUS = 0x038
ADDR_IRQ_ENABLE = 0x03C
LEVEL_MASK = 0x0001_0F07
IRQ_STATUS_AVAIL = 1 << 0
IRQ_LEN_ERR = 1 << 2
BEAT_MASK = (1 << 64) - 1
ABORT_STATES = {"none": 0, "wait": 1, "load": 2, "loaded": 3, "decode": 4, "any": 9}
HOLDS = {None: 0, "first": 1, "last": 2}
RANDOM_MODES = [(32, 3, 3), (33, 3, 4), (35, 5, 3), (40, 5, 3), (45, 3, 5), (36, 7, 3)]
SWEEP_EBN0 = [4.0, 5.0, 6.0, 7.0, 9.0]
SINK_MODES = {"random": 0, "toggle": 1, "frame_hold": 2}


def sweep_job(case, index, rng):
    """A mode drawn from the whole legal range, and its frame.

    The bypass threshold is one of the frame's own word minima of |R_in| in
    the first half-iteration, moved by at most one, so that some words fall
    just above and some just below it.
    """
    n = int(rng.integers(32, 64))
    r = int(rng.choice([3, 5, 7]))
    mode = {
        "n": n,
        "r": r,
        "p": int(rng.choice([3, 4, 5])),
        "cap": int(rng.integers(1, 17)),
        "early_stop": bool(rng.integers(0, 2)),
        "bypass_en": bool(rng.integers(0, 2)),
        "alpha": [int(value) for value in rng.integers(0, 16, 16)],
        "beta": [int(value) for value in rng.integers(0, 32, 16)],
    }
    frame = {"ebn0": float(rng.choice(SWEEP_EBN0)), "seed": case["seed"] * 1000 + index}
    samples = tsr_channel.random_frame(frame["seed"], n, r, frame["ebn0"]).samples
    reliability = np.abs(samples)
    minima = np.concatenate([reliability.min(axis=(1, 2)), reliability.min(axis=(0, 2))])
    mode["bypass_thr"] = int(np.clip(rng.choice(minima) + rng.integers(-1, 2), 0, 31))
    return mode, frame


def random_case(case):
    """Expand a "random" block into jobs, events and host lines.

    Every job gets a random mode from a small fast set (or, for a sweep, from
    the whole legal range), a random frame and a random tag. Aborts land a
    random time after a random number of status words, with their outcome
    left to the testbench's job tracker, and register reads, STATUS polls and
    interrupt enable changes are spread between the submits.
    """
    spec = case["random"]
    rng = np.random.default_rng(case["seed"] + 7919)
    modes = spec.get("modes", "fixed")
    if modes not in ("fixed", "sweep"):
        raise ValueError(f"unknown random modes {modes}")
    nowait = spec.get("nowait", 0)
    jobs = []
    for index in range(spec.get("jobs", 8)):
        if modes == "sweep":
            mode, frame = sweep_job(case, index, rng)
        else:
            n, r, p = RANDOM_MODES[int(rng.integers(0, len(RANDOM_MODES)))]
            mode = {"n": n, "r": r, "p": p, "cap": int(rng.integers(1, 4)), "early_stop": bool(rng.integers(0, 4) != 0)}
            frame = {"ebn0": float(rng.choice([4.5, 5.5, 6.5, 8.0]))}
        if rng.integers(0, 4) == 0:
            frame["junk"] = int(rng.integers(1, 5))
        job = {"tag": int(rng.integers(0, 256)), "mode": mode, "frame": frame}
        lines = []
        for _ in range(int(rng.integers(0, spec.get("reads", 3) + 1))):
            choice = int(rng.integers(0, 5))
            if choice == 0:
                lines.append("R 0 54535231 ffffffff")
            elif choice == 1:
                lines.append(f"RD {ADDR_LEVEL:x}")
            elif choice == 2:
                lines.append(f"RD {ADDR_IRQ_STATUS:x}")
            elif choice == 3:
                # A second STATUS reader would race the interrupt-driven one
                lines.append("RD 30" if case.get("status") != "irq" else f"RD {ADDR_LEVEL:x}")
            else:
                lines.append(f"WAIT {int(rng.integers(1, 300)):x}")
        job["host"] = lines
        if nowait and rng.random() < nowait:
            job["nowait"] = True
        jobs.append(job)
    events = []
    for count in sorted(int(c) for c in rng.integers(0, len(jobs) - 1, spec.get("aborts", 2))):
        events.append({"do": "abort", "after_push": count, "delay": int(rng.integers(0, 3000)), "target": "any"})
    case["jobs"] = jobs
    case["events"] = events
    if nowait:
        case.setdefault("refused_min", 1)
    if spec.get("resets", 0):
        case["events"] = random_resets(case, spec, rng)
    return case


def random_resets(case, spec, rng):
    """Split the random jobs into phases and draw the resets between them.

    Every phase keeps at least one job. Aborts and resets are timed from the
    input beats of their phase, because beat counts since the start of the run
    fall short of the frames a reset withdrew. An abort drawn after its
    phase's reset is dropped with the phase.
    """
    jobs = case["jobs"]
    resets = spec["resets"]
    if resets >= len(jobs):
        raise ValueError("random resets need more jobs than resets")
    cuts = sorted(int(c) for c in rng.choice(np.arange(1, len(jobs)), resets, replace=False))
    phase = 0
    lengths = [0] * (resets + 1)
    for index, job in enumerate(jobs):
        if phase < resets and index == cuts[phase]:
            phase += 1
        job["phase"] = phase
        n = job["mode"]["n"]
        lengths[phase] += job["frame"].get("junk", 0) + (n * n + 1) // 2

    timed = []
    for _ in range(spec.get("aborts", 2)):
        phase = int(rng.integers(0, resets + 1))
        event = {"do": "abort", "phase": phase, "target": "any", "delay": int(rng.integers(0, 2000))}
        timed.append((phase, int(rng.integers(0, lengths[phase])), event))
    for phase in range(resets):
        event = {
            "do": "reset",
            "phase": phase,
            "delay": int(rng.integers(0, spec.get("reset_delay", 4000) + 1)),
            "length": int(rng.integers(2, 25)),
            "first": [None, "read", "write"][int(rng.integers(0, 3))],
        }
        timed.append((phase, int(rng.integers(0, lengths[phase])), event))
    events = []
    for phase, beat, event in sorted(timed, key=lambda item: (item[0], item[1])):
        event["after_phase_beat"] = beat
        events.append(event)
    return events


def job_mode(case, job):
    fields = dict(case.get("mode", {}))
    fields.update(job.get("mode", {}))
    mode = Mode(**fields)
    mode.check()
    return mode


def frame_samples(case, index, job, mode):
    spec = job.get("frame", {})
    n, r = mode.n, mode.r
    if spec.get("zero"):
        return np.zeros((n, n, 6), dtype=np.int64)
    seed = spec.get("seed", case["seed"] * 1000 + index)
    ebn0 = 200.0 if spec.get("codeword") else spec.get("ebn0", 6.0)
    return tsr_channel.random_frame(seed, n, r, ebn0, fading=spec.get("fading", False)).samples


def frame_beats(case, index, job, mode, rng):
    """Beats of one frame record as sent, junk and length errors included."""
    spec = job.get("frame", {})
    beats = pack_input(frame_samples(case, index, job, mode), mode.n)

    # Fill the bits the input must ignore: 63:60 of every beat, and the
    # missing second symbol of the last beat for odd n.
    if spec.get("garbage", True):
        beats = [(user, last, data | int(rng.integers(0, 16)) << 60) for user, last, data in beats]
        if mode.n % 2:
            user, last, data = beats[-1]
            beats[-1] = (user, last, data | int(rng.integers(0, 1 << 30)) << 30)

    tlast = spec.get("tlast", 0)
    if tlast < 0:
        beats = beats[:tlast]
    elif tlast > 0:
        beats = beats + [(0, 0, int(rng.integers(0, 1 << 63))) for _ in range(tlast)]
    beats = [(user, 0, data) for user, _, data in beats]
    if not spec.get("no_tlast"):
        beats[-1] = (beats[-1][0], 1, beats[-1][2])
    if "tuser_at" in spec:
        at = spec["tuser_at"]
        # A tuser beat that also carries tlast is a frame of one beat, which the
        # testbench's job tracker does not follow
        if not 0 < at < len(beats) - 1:
            raise ValueError("tuser_at must name a beat inside the frame, before its last")
        beats[at] = (1, beats[at][1], beats[at][2])
    junk = [(0, int(rng.integers(0, 2)), int(rng.integers(0, 1 << 63))) for _ in range(spec.get("junk", 0))]
    return junk + beats


def write_w_dump(path, result, n):
    lines = []
    for h, (extrinsic, decision) in enumerate(zip(result.w_dumps, result.decision_dumps)):
        for i in range(n):
            lines.append(f"@{(h * 64 + i) * 64:x}")
            for j in range(n):
                value = int(decision[i, j]) << 36
                for b in range(6):
                    value |= (int(extrinsic[i, j, b]) & 0x3F) << (6 * b)
                lines.append(f"{value:011x}")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def estimate_watchdog(case, modes, frames):
    """A generous cycle limit: every job loaded, decoded and sent one after another."""
    stalls = case.get("stalls", {})
    engines = case.get("engines", 4)
    slow_in = 1000 / max(1, 1000 - stalls.get("source", 0))
    slow_out = 1000 / max(1, 1000 - stalls.get("sink", 0))
    sink_mode = stalls.get("sink_mode", "random")
    if sink_mode == "toggle":
        slow_out = 2
    hold = stalls.get("sink_hold", 100) if sink_mode == "frame_hold" else 0
    total = 20000
    for mode, beats in zip(modes, frames):
        interval = 126 if mode.p == 5 else 63
        half = -(-mode.n // engines) * interval + 400
        out_beats = -(-6 * mode.k * mode.k // 64) + 1
        total += mode.cap * half + len(beats) * slow_in + 3 * out_beats * slow_out + hold
    long_stalls = 1 + total * stalls.get("sink_long", 0) // 100000
    total += long_stalls * stalls.get("sink_long_max", 0) if stalls.get("sink_long", 0) else 0
    total += stalls.get("sink_start", 0)
    return int(2 * total)


def generate(case_path, out_dir):
    with open(case_path) as handle:
        case = json.load(handle)
    name = os.path.splitext(os.path.basename(case_path))[0]
    case.setdefault("seed", 1)
    if "random" in case:
        case = random_case(case)
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(case["seed"])
    jobs = case["jobs"]
    modes = [job_mode(case, job) for job in jobs]
    phases = sorted({job.get("phase", 0) for job in jobs} | {e.get("phase", 0) for e in case.get("events", [])})

    # Input stream, phase by phase
    records = []
    received = [None] * len(jobs)
    beat_base = [0] * len(jobs)
    sent = 0
    for phase in phases:
        members = [index for index, job in enumerate(jobs) if job.get("phase", 0) == phase]
        stream = []
        for index in members:
            frame = jobs[index].get("frame", {})
            beat_base[index] = sent + len(stream)
            if not frame.get("sent", True):
                continue
            beats = frame_beats(case, index, jobs[index], modes[index], rng)
            records.append((phase, frame.get("start_cycle", 0), index, HOLDS[frame.get("hold")], beats))
            stream += beats
        sent += len(stream)
        # The input's own framing pairs beats with jobs, so a lost tlast or a
        # stray tuser shows in every later frame of the phase
        for index, beats in zip(members, split_frames(stream, len(members))):
            received[index] = beats

    # Aborts the case expects, checked by the testbench's job tracker, which
    # also turns the expectations of every aborted job into its aborted form
    aborted = {}
    abort_lines = []
    for event in case.get("events", []):
        if event["do"] != "abort":
            continue
        target = event.get("target")
        if target == "any":
            abort_lines.append(f"{event.get('phase', 0)} -2 9")
            continue
        state = ABORT_STATES[event.get("state", "none")]
        if target is None:
            state = 0
        else:
            aborted[target] = event["state"]
        abort_lines.append(f"{event.get('phase', 0)} {-1 if target is None else target} {state}")

    # Reference model
    out_lines, status_lines, wmon_lines, summary = [], [], [], []
    sticky = {phase: 0 for phase in phases}
    for index, (job, mode) in enumerate(zip(jobs, modes)):
        phase = job.get("phase", 0)
        tag = job["tag"] & 0xFF
        samples, len_err = unpack_input(received[index], mode.n)
        result = decode_frame(samples, mode)
        if len_err:
            sticky[phase] |= IRQ_LEN_ERR
        status = status_word(tag, result.hi_used, result.converged, 0, len_err, result.failed)
        # Failed words of every half-iteration, six bits each, for a job aborted while decoding
        failed_by_half = sum(len(words) << (6 * h) for h, words in enumerate(result.failed_dumps))
        status_lines.append(f"{phase} {index} {status:x} ffffffff -1 {failed_by_half:x}")
        for beat_index, (user, last, data) in enumerate(pack_output(result.decision, mode.n, mode.r, status)):
            out_lines.append(f"{phase} {index} {beat_index} {user} {last} {data & BEAT_MASK:016x}")
        wmon_lines.append(f"{phase} {index} {mode.n} {result.hi_used} 0")
        write_w_dump(os.path.join(out_dir, f"w_{index}.hex"), result, mode.n)
        note = f" (aborted, {aborted[index]})" if index in aborted else ""
        summary.append(
            f"job {index} tag {tag} n {mode.n} r {mode.r} p {mode.p} cap {mode.cap}: hi_used {result.hi_used} "
            f"converged {int(result.converged)} failed {result.failed} len_err {int(len_err)} status {status:08x}{note}"
        )
    job_lines = [f"{job.get('phase', 0)} {index} {mode.n}" for index, (job, mode) in enumerate(zip(jobs, modes))]
    prior = {}
    for index, job in enumerate(jobs):
        prior[index] = sum(1 for other in jobs[:index] if other.get("phase", 0) == job.get("phase", 0))

    # Host script
    status_mode = case.get("status", "irq")
    irq_mode = status_mode == "irq"
    host = []
    for phase in phases:
        host.append(f"PHASE {phase:x}")
        if irq_mode:
            host.append(f"W {ADDR_IRQ_ENABLE:x} {IRQ_STATUS_AVAIL:x}")
        if phase == phases[0]:
            host += case.get("host", {}).get("before", [])
        for index, (job, mode) in enumerate(zip(jobs, modes)):
            if job.get("phase", 0) != phase:
                continue
            host += job.get("host", [])
            for register, value in mode.registers().items():
                host.append(f"W {REGISTERS[register]:x} {value:x}")
            host.append(f"{'SUBMITN' if job.get('nowait') else 'SUBMIT'} {job['tag'] & 0xFF:x}")
    host += case.get("host", {}).get("after", [])
    final_sticky = case.get("irq_final", sticky[phases[-1]] | case.get("irq_sticky", 0))
    host += [
        "DRAIN",
        f"R {ADDR_LEVEL:x} 0 {LEVEL_MASK:x}",
        f"R {ADDR_IRQ_STATUS:x} {final_sticky:x} f",
        f"W {ADDR_IRQ_ENABLE:x} f",
        f"IRQPIN {int(final_sticky != 0)}",
        f"W {ADDR_IRQ_STATUS:x} f",
        f"R {ADDR_IRQ_STATUS:x} 0 f",
        "IRQPIN 0",
    ]
    if case.get("refused_min"):
        host.append(f"REFUSED {case['refused_min']:x}")
    host.append("END")

    # Event script
    events = []
    for event in case.get("events", []):
        events.append(f"PHASE {event.get('phase', 0):x}")
        if "after_beat" in event:
            base = beat_base[event["of_job"]] if "of_job" in event else 0
            events.append(f"WAITBEAT {base + event['after_beat']:x}")
        if "after_phase_beat" in event:
            events.append(f"WAITPBEAT {event['after_phase_beat']:x}")
        if "at_cycle" in event:
            events.append(f"WAITCYCLE {event['at_cycle']:x}")
        if "after_frames" in event:
            events.append(f"WAITOUT {event['after_frames']:x}")
        if "after_status" in event:
            events.append(f"WAITSTAT {event['after_status']:x}")
        if "after_push" in event:
            events.append(f"WAITPUSH {event['after_push']:x}")
        if "after_out_beat" in event:
            events.append(f"WAITOBEAT {event['after_out_beat']:x}")
        if event.get("when_decoding"):
            events.append("WAITDEC")
        if "delay" in event:
            events.append(f"WAIT {event['delay']:x}")
        if event["do"] == "abort" and "sync" in event:
            job = event["of_job"]
            offset = event.get("offset", 0) & 0xFFFFFFFF
            command = {"start": "SYNCSTART", "end": "SYNCEND"}[event["sync"]]
            events.append(f"{command} {job:x} {prior[job]:x} {offset:x}")
        elif event["do"] == "abort":
            events.append("ABORT")
        elif event["do"] == "reset":
            first = {None: 0, "read": 1, "write": 2}[event.get("first")]
            events.append(f"RESET {event.get('length', 8):x} {first:x}")
        elif event["do"] == "calibrate":
            events.append(f"CALIBRATE {event['job']:x} {prior[event['job']]:x}")
        elif event["do"] == "release":
            events.append(f"RELEASE {event['job']:x}")
        else:
            raise ValueError(f"unknown event {event['do']}")
    events.append("END")

    # Files
    stalls = case.get("stalls", {})
    poll = case.get("poll", [20, 400])
    config = {
        "name": name,
        "engines": case.get("engines", 4),
        "watchdog": case.get("watchdog") or estimate_watchdog(case, modes, received),
        "reset_cycles": 8,
        "source_stall": stalls.get("source", 0),
        "source_gap": stalls.get("source_gap", 0),
        "source_gap_max": stalls.get("source_gap_max", 1),
        "sink_mode": SINK_MODES[stalls.get("sink_mode", "random")],
        "sink_hold": stalls.get("sink_hold", 100),
        "sink_stall": stalls.get("sink", 0),
        "sink_long": stalls.get("sink_long", 0),
        "sink_long_min": stalls.get("sink_long_min", 1000),
        "sink_long_max": stalls.get("sink_long_max", 4000),
        "sink_start": stalls.get("sink_start", 0),
        "irq_mode": {"poll": 0, "irq": 1, "host": 2}[status_mode],
        "poll_min": poll[0],
        "poll_max": poll[1],
        "status_wait_min": case.get("status_wait_min", 0),
    }
    files = {
        "config.txt": [f"{key} {value}" for key, value in config.items()],
        "host.txt": host,
        "events.txt": events,
        "out_exp.txt": out_lines,
        "status_exp.txt": status_lines,
        "wmon.txt": wmon_lines,
        "summary.txt": summary,
        "jobs.txt": job_lines,
        "aborts.txt": abort_lines,
    }
    input_lines = [f"frames {len(records)}"]
    for phase, start_cycle, index, hold, beats in records:
        input_lines.append(f"frame {phase} {len(beats)} {start_cycle} {index} {hold}")
        input_lines += [f"{user} {last} {data & BEAT_MASK:016x}" for user, last, data in beats]
    files["input.txt"] = input_lines
    for file_name, lines in files.items():
        with open(os.path.join(out_dir, file_name), "w") as handle:
            handle.write("\n".join(lines) + ("\n" if lines else ""))
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("case", help="case JSON file")
    parser.add_argument("--out", help="output folder (default build/tests/<name>)")
    args = parser.parse_args()
    name = os.path.splitext(os.path.basename(args.case))[0]
    out_dir = args.out or os.path.join(HERE, "..", "build", "tests", name)
    generate(args.case, out_dir)


if __name__ == "__main__":
    main()
