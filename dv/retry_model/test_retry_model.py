"""Tests of the retry engine's bit-exact model."""

import glob
import json
import os
import sys
from fractions import Fraction

import numpy as np
import pytest

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv"))

import tsr_retry_model as model  # noqa: E402
import retry_gen_case as gen  # noqa: E402

START, COMBINE, READOUT = model.OP_START, model.OP_COMBINE, model.OP_READOUT
ALL_LLR = np.arange(-16, 16)


def page(values, early=0, late=0, lost=False, cut=None):
    """A page's beats as the source sends them."""
    beats = model.pack_beats(values)
    count = len(beats)
    stream = [(int(q == 0), int(q == count - 1), word) for q, word in enumerate(beats)]
    if early:
        stream = stream[:count - early]
        stream[-1] = (stream[-1][0], 1, stream[-1][2])
    if late or lost:
        stream[-1] = (stream[-1][0], 0, stream[-1][2])
        stream += [(0, int(i == late - 1), 0x0123456789ABCDEF) for i in range(late)]
    if cut is not None:
        stream = stream[:cut]
        stream[-1] = (stream[-1][0], 0, stream[-1][2])
    return stream


def random_llr(cells, seed):
    return np.random.default_rng(seed).integers(-16, 16, size=cells)


def out_cells(beats, cells):
    return model.unpack_beats([word for _, _, word in beats], cells)


def statuses(block):
    words = []
    while block.statuses:
        words.append(block.read_status())
    return words


def flags(word):
    return {name for name, bit in (("COMMITTED", 24), ("LEN_ERR", 25), ("MODE_ERR", 26), ("ABORTED", 27))
            if word >> bit & 1}


def k_of(word):
    return word >> 16 & 0x1F


# Cell arithmetic

def reference_round(x, shift):
    value = Fraction(int(x), 1 << shift)
    magnitude = int(abs(value) + Fraction(1, 2))
    return magnitude if value >= 0 else -magnitude


def test_rounding_examples():
    for x, expected in ((-4, -1), (-3, 0), (4, 1), (3, 0), (-12, -2), (12, 2), (-5, -1), (5, 1), (0, 0)):
        assert model.round_shift(x, 3) == expected


def test_rounding_half_away_from_zero_everywhere():
    xs = np.arange(-70000, 70000)
    for shift in (3, 8):
        got = model.round_shift(xs, shift)
        step = 37 if shift == 8 else 1
        for x in xs[::step]:
            assert got[x + 70000] == reference_round(x, shift), (x, shift)


def test_unit_weight_and_gain_pass_through():
    c = model.contribution(ALL_LLR, 16)
    assert list(c) == list(2 * ALL_LLR)
    acc = model.accumulate(0, c)
    assert list(model.output(acc, 128)) == list(ALL_LLR)


def test_contribution_range():
    w, llr = np.meshgrid(np.arange(64), ALL_LLR)
    c = model.contribution(llr, w)
    assert c.min() == -126 and c.max() == 118
    assert model.contribution(-16, 63) == -126 and model.contribution(15, 63) == 118
    assert model.contribution(1, 4) == 1 and model.contribution(-1, 4) == -1
    assert model.contribution(1, 3) == 0 and model.contribution(-1, 3) == 0


def test_gain_pass_through_and_scaling():
    acc = np.arange(-32, 32)
    assert list(model.output(acc, 128)) == [int(np.clip(reference_round(a, 1), -16, 15)) for a in acc]
    assert list(model.output(acc, 0)) == [0] * len(acc)
    assert model.output(3, 64) == 1 and model.output(-3, 64) == -1 and model.output(2, 64) == 1
    assert model.output(-2, 64) == -1 and model.output(1, 64) == 0


def test_saturation():
    assert model.accumulate(255, 118) == 255
    assert model.accumulate(-256, -126) == -256
    assert model.accumulate(200, 55) == 255 and model.accumulate(200, 56) == 255
    assert model.accumulate(-200, -56) == -256 and model.accumulate(-200, -57) == -256
    assert model.output(255, 255) == 15 and model.output(-256, 255) == -16
    assert model.output(31, 128) == 15 and model.output(-32, 128) == -16 and model.output(-33, 128) == -16
    # L = 8 twice at unit weight and gain saturates the output
    acc = model.accumulate(model.contribution(8, 16), model.contribution(8, 16))
    assert acc == 32 and model.output(acc, 128) == 15 and model.output(acc, 64) == 8


def test_flips_and_mag_by_hand():
    llr = np.array([3, -3, 0, 5, -16, 7, -1, 0, 2, 2, -2, 15])
    old = np.array([-1, 4, -9, 0, 100, 6, -5, 0, -256, 255, 0, -1])
    assert model.flip_count(llr, old) == 5
    assert model.magnitude(llr) == 3 + 3 + 5 + 16 + 7 + 1 + 2 + 2 + 2 + 15
    acc, out, flips, mag = model.pass_cells(COMBINE, old, llr, 16, 128)
    assert flips == 5 and mag == 56
    assert list(acc) == [5, -2, -9, 10, 68, 20, -7, 0, -252, 255, -4, 29]
    _, _, flips, mag = model.pass_cells(START, old, llr, 16, 128)
    assert flips == 0 and mag == 56
    _, out, flips, mag = model.pass_cells(READOUT, old, llr, 16, 128)
    assert flips == 0 and mag == 0 and list(out) == list(model.output(old, 128))


def test_pack_unpack():
    values = random_llr(29, 3)
    beats = model.pack_beats(values)
    assert len(beats) == 3 and beats[-1] >> 25 == 0
    assert list(model.unpack_beats(beats, 29)) == list(values)
    dirty = [word | 0xF << 60 for word in beats]
    dirty[-1] |= ((1 << 60) - 1) >> 25 << 25
    assert list(model.unpack_beats(dirty, 29)) == list(values)
    assert model.beat_count(12) == 1 and model.beat_count(13) == 2 and model.beat_count(23814) == 1985
    assert model.beat_count(24576) == 2048


# The block

def run_pass(block, op, slot, values, w=16, g=128, no_out=0, tag=1, **errors):
    assert block.submit(op, slot, w, g, len(values), no_out, tag) == 0
    if op != READOUT:
        block.offer(page(values, **errors))


def test_start_passes_through_with_ignored_bits():
    block = model.RetryModel(2)
    values = random_llr(23, 5)
    beats = page(values)
    beats = [(u, t, w | 0xA << 60) for u, t, w in beats]
    beats[-1] = (beats[-1][0], beats[-1][1], beats[-1][2] | (((1 << 60) - 1) >> 55 << 55))
    block.submit(START, 1, 16, 128, 23, 0, 0x42)
    block.offer(beats)
    assert [(u, t) for u, t, _ in block.output] == [(1, 0), (0, 1)]
    assert block.output[-1][2] >> 55 == 0
    assert list(out_cells(block.output, 23)) == list(values)
    word, flips, mag = block.read_status()
    assert word == model.status_word(0x42, START, 1, 1, committed=True)
    assert flips == 0 and mag == int(np.abs(values).sum())
    assert block.slot_word(1) == 1 | 23 << 16 and block.slot_word(0) == 0


def test_combine_combine_readout_on_one_slot():
    block = model.RetryModel(2)
    passes = [random_llr(100, seed) for seed in (1, 2, 3)]
    run_pass(block, START, 0, passes[0], no_out=1, tag=1)
    run_pass(block, COMBINE, 0, passes[1], w=20, g=64, no_out=1, tag=2)
    run_pass(block, COMBINE, 0, passes[2], w=12, g=43, tag=3)
    run_pass(block, READOUT, 0, np.zeros(100), g=100, tag=4)
    acc = model.accumulate(0, model.contribution(passes[0], 16))
    flips2 = model.flip_count(passes[1], acc)
    acc = model.accumulate(acc, model.contribution(passes[1], 20))
    flips3 = model.flip_count(passes[2], acc)
    acc = model.accumulate(acc, model.contribution(passes[2], 12))
    out = [beat for beat in block.output]
    assert len(out) == 2 * 9
    assert list(out_cells(out[:9], 100)) == list(model.output(acc, 43))
    assert list(out_cells(out[9:], 100)) == list(model.output(acc, 100))
    words = statuses(block)
    assert [k_of(w) for w, _, _ in words] == [1, 2, 3, 3]
    assert [flags(w) for w, _, _ in words] == [{"COMMITTED"}] * 3 + [set()]
    assert words[1][1] == flips2 and words[2][1] == flips3 and words[3][1:] == (0, 0)
    assert [w & 0xFF for w, _, _ in words] == [1, 2, 3, 4]


def test_two_slots_keep_their_own_gains():
    block = model.RetryModel(2)
    a, b, c, d = (random_llr(48, seed) for seed in (11, 12, 13, 14))
    run_pass(block, START, 0, a, w=16, no_out=1)
    run_pass(block, START, 1, b, w=48, no_out=1)
    run_pass(block, COMBINE, 0, c, w=16, g=64)
    run_pass(block, COMBINE, 1, d, w=48, g=21)
    acc0 = model.accumulate(model.contribution(a, 16), model.contribution(c, 16))
    acc1 = model.accumulate(model.contribution(b, 48), model.contribution(d, 48))
    assert list(out_cells(block.output[:4], 48)) == list(model.output(acc0, 64))
    assert list(out_cells(block.output[4:], 48)) == list(model.output(acc1, 21))


def test_every_partial_last_beat():
    for cells in range(12, 24):
        block = model.RetryModel(1)
        values = random_llr(cells, cells)
        run_pass(block, START, 0, values, w=31, g=77)
        expected = model.output(model.accumulate(0, model.contribution(values, 31)), 77)
        assert list(out_cells(block.output, cells)) == list(expected)
        last = block.output[-1][2]
        used = cells - 12 * (model.beat_count(cells) - 1)
        assert last >> (5 * used) == 0


def test_status_order_and_fifo_full():
    block = model.RetryModel(2)
    for tag in range(1, 7):
        run_pass(block, START, tag % 2, random_llr(24, tag), no_out=1, tag=tag)
    # Four posted, the fifth waits to post, the sixth has not started and its page's first beat is held
    assert block.level() == 1 | 4 << 8
    assert block.run.job.tag == 5 and block.run.phase == "post"
    assert block.in_state == "held" and len(block.pending) == 1
    assert block.irq_status() & model.IRQ_STATUS_AVAIL
    tags = [w & 0xFF for w, _, _ in statuses(block)]
    assert tags == [1, 2, 3, 4, 5, 6]
    assert block.level() == 0 and not block.pending


def test_k_saturates_at_16():
    block = model.RetryModel(1)
    values = random_llr(12, 7)
    run_pass(block, START, 0, values, w=63, no_out=1)
    ks = [k_of(statuses(block)[0][0])]
    for index in range(17):
        run_pass(block, COMBINE, 0, values, w=63, no_out=1)
        ks.append(k_of(statuses(block)[0][0]))
    assert ks == list(range(1, 17)) + [16, 16]
    acc = model.saturate(np.zeros(12), 9)
    for _ in range(19):
        acc = model.accumulate(acc, model.contribution(values, 63))
    run_pass(block, READOUT, 0, values, g=1)
    assert list(out_cells(block.output, 12)) == list(model.output(acc, 1))
    assert block.slot_word(0) == 16 | 12 << 16


# Errors

def test_submit_overflow_and_fields():
    block = model.RetryModel(2)
    for tag in range(5):
        assert block.submit(START, 0, 16, 128, 24, 1, tag) == 0
    assert block.level() & 7 == 4
    assert block.submit(START, 0, 16, 128, 24, 1, 9) == 1
    assert block.irq_status() == model.IRQ_SUBMIT_OVF
    assert block.submit(3, 0, 16, 128, 24, 1, 9) == 1
    assert block.irq_status() == model.IRQ_SUBMIT_OVF | model.IRQ_MODE_ERR
    block.write(model.REG_IRQ_ST, model.IRQ_SUBMIT_OVF)
    assert block.irq_status() == model.IRQ_MODE_ERR
    block.write(model.REG_IRQ_ST, 0xF)
    fresh = model.RetryModel(2)
    for op, slot, cells in ((3, 0, 24), (0, 2, 24), (0, 3, 24), (0, 0, 0), (0, 0, 11), (0, 0, 24577),
                            (1, 0, 32767)):
        assert fresh.submit(op, slot, 16, 128, cells, 0, 1) == 1
        assert fresh.irq_status() == model.IRQ_MODE_ERR and fresh.level() == 0
        fresh.write(model.REG_IRQ_ST, 0xF)
    for cells in (12, 24576):
        assert fresh.submit(0, 1, 16, 128, cells, 0, 1) == 0
    assert model.RetryModel(1).submit(0, 1, 16, 128, 12, 0, 1) == 1


def test_empty_slot_and_cells_mismatch():
    block = model.RetryModel(2)
    run_pass(block, COMBINE, 0, random_llr(24, 1), tag=1)
    run_pass(block, READOUT, 1, np.zeros(24), tag=2)
    run_pass(block, START, 1, random_llr(24, 2), no_out=1, tag=3)
    run_pass(block, COMBINE, 1, random_llr(36, 3), tag=4)
    run_pass(block, READOUT, 1, np.zeros(36), tag=5)
    run_pass(block, START, 0, random_llr(24, 5), no_out=1, tag=6)
    words = statuses(block)
    assert [flags(w) for w, _, _ in words] == [{"MODE_ERR"}, {"MODE_ERR"}, {"COMMITTED"}, {"MODE_ERR"}, {"MODE_ERR"},
                                              {"COMMITTED"}]
    # The first COMBINE owed its page, so tag 3 took the second page; tag 4 owed the third
    assert [k_of(w) for w, _, _ in words] == [0, 0, 1, 1, 1, 1]
    assert all(w[1:] == (0, 0) for w in words[:2] + words[3:5])
    assert block.output == [] and block.owed == 0
    assert block.irq_status() & model.IRQ_MODE_ERR


def test_junk_and_no_job():
    block = model.RetryModel(1)
    block.offer([(0, 0, 5), (0, 1, 6), (0, 0, 7)])
    assert not block.pending and block.in_state == "idle"
    values = random_llr(30, 4)
    block.offer(page(values))
    assert block.in_state == "held" and len(block.pending) == 2
    block.submit(START, 0, 16, 128, 30, 0, 1)
    assert not block.pending and list(out_cells(block.output, 30)) == list(values)


def test_early_late_missing_tlast_and_tuser_inside():
    values = [random_llr(60, seed) for seed in range(6)]

    early = model.RetryModel(1)
    run_pass(early, START, 0, values[0], tag=1, early=2)
    word, flips, mag = early.read_status()
    assert flags(word) == {"LEN_ERR"} and k_of(word) == 0 and early.slot_word(0) == 0
    expected = values[0].copy()
    expected[36:] = 0
    assert len(early.output) == 5 and list(out_cells(early.output, 60)) == list(expected)
    assert mag == int(np.abs(expected).sum())
    assert early.irq_status() & model.IRQ_LEN_ERR

    late = model.RetryModel(1)
    run_pass(late, START, 0, values[1], no_out=1, tag=1)
    run_pass(late, COMBINE, 0, values[2], tag=2, late=3)
    run_pass(late, COMBINE, 0, values[3], no_out=1, tag=3)
    words = statuses(late)
    assert [flags(w) for w, _, _ in words] == [{"COMMITTED"}, {"LEN_ERR"}, {"COMMITTED"}]
    assert [k_of(w) for w, _, _ in words] == [1, 1, 2]
    assert len(late.output) == 5
    late.submit(READOUT, 0, 16, 128, 60, 0, 4)
    acc = model.accumulate(model.contribution(values[1], 16), model.contribution(values[3], 16))
    assert list(out_cells(late.output[5:], 60)) == list(model.output(acc, 128))

    lost = model.RetryModel(1)
    run_pass(lost, START, 0, values[4], no_out=1, tag=1, lost=True)
    run_pass(lost, START, 0, values[5], tag=2)
    words = statuses(lost)
    assert [flags(w) for w, _, _ in words] == [{"LEN_ERR"}, {"COMMITTED"}]
    assert list(out_cells(lost.output, 60)) == list(values[5])

    inside = model.RetryModel(1)
    run_pass(inside, START, 0, values[0], tag=1, cut=2)
    run_pass(inside, START, 0, values[1], tag=2)
    words = statuses(inside)
    assert [flags(w) for w, _, _ in words] == [{"LEN_ERR"}, {"COMMITTED"}]
    expected = values[0].copy()
    expected[24:] = 0
    assert list(out_cells(inside.output[:5], 60)) == list(expected)
    assert list(out_cells(inside.output[5:], 60)) == list(values[1])


# Design review sequences

def test_dr11_start_cut_short_and_aborted():
    for how in ("early", "abort"):
        block = model.RetryModel(2)
        run_pass(block, START, 0, random_llr(48, 1), no_out=1, tag=1)
        run_pass(block, COMBINE, 0, random_llr(48, 2), no_out=1, tag=2)
        run_pass(block, COMBINE, 0, random_llr(48, 3), no_out=1, tag=3)
        statuses(block)
        assert block.slot_word(0) == 3 | 48 << 16
        for tag, op in ((4, START), (5, COMBINE), (6, COMBINE), (7, READOUT)):
            block.submit(op, 0, 16, 128, 48, int(op != READOUT), tag)
        ys = [random_llr(48, seed) for seed in (10, 11, 12)]
        if how == "early":
            block.offer(page(ys[0], early=1))
        else:
            block.abort()
            block.offer(page(ys[0]))
        block.offer(page(ys[1]) + page(ys[2]))
        words = statuses(block)
        first = {"LEN_ERR"} if how == "early" else {"ABORTED"}
        assert [flags(w) for w, _, _ in words] == [first, {"MODE_ERR"}, {"MODE_ERR"}, {"MODE_ERR"}]
        assert [k_of(w) for w, _, _ in words] == [0, 0, 0, 0]
        assert block.output == [] and block.slot_word(0) == 0 and block.owed == 0
        assert not block.pending and block.in_state == "idle"


def dr12_setup():
    block = model.RetryModel(2)
    run_pass(block, START, 0, random_llr(60, 1), no_out=1, tag=1)
    run_pass(block, START, 1, random_llr(60, 2), no_out=1, tag=2)
    statuses(block)
    block.submit(COMBINE, 0, 16, 128, 60, 0, 3)
    block.submit(COMBINE, 1, 16, 128, 60, 0, 4)
    return block


def test_dr12_abort_before_first_beat():
    block = dr12_setup()
    block.abort()
    assert block.owed == 1
    p1, p2 = random_llr(60, 3), random_llr(60, 4)
    block.offer(page(p1) + page(p2))
    words = statuses(block)
    assert [flags(w) for w, _, _ in words] == [{"ABORTED"}, {"COMMITTED"}]
    assert words[0] == (model.status_word(3, COMBINE, 0, 1, aborted=True), 0, 0)
    assert k_of(words[1][0]) == 2 and len(block.output) == 5 and block.owed == 0


def test_dr12_abort_during_page_closes_output():
    block = dr12_setup()
    p1, p2 = page(random_llr(60, 3)), page(random_llr(60, 4))
    block.offer(p1[:2])
    block.abort()
    assert block.output[-1] == (0, 1, 0) and len(block.output) == 3
    block.offer(p1[2:] + p2)
    words = statuses(block)
    assert [flags(w) for w, _, _ in words] == [{"ABORTED"}, {"COMMITTED"}]
    assert words[0][1:] == (0, 0) and k_of(words[0][0]) == 1 and block.slot_word(0) == 1 | 60 << 16
    assert len(block.output) == 3 + 5


def test_dr12_abort_in_zero_fill_keeps_held_beat():
    block = dr12_setup()
    p1, p2 = page(random_llr(60, 3), cut=1), page(random_llr(60, 4))
    block.offer(p1)
    block.set_pause_fill(True)
    block.offer(p2)
    assert block.in_state == "held" and block.run.phase == "fill"
    block.abort()
    block.set_pause_fill(False)
    words = statuses(block)
    assert [flags(w) for w, _, _ in words] == [{"ABORTED"}, {"COMMITTED"}]
    assert [w >> 12 & 3 for w, _, _ in words] == [0, 1]
    assert block.output[1] == (0, 1, 0) and len(block.output) == 2 + 5


def test_dr12_page_never_comes_then_forgive():
    block = dr12_setup()
    block.abort()
    assert block.level() >> 16 == 1
    block.forgive()
    assert block.level() >> 16 == 0
    block.offer(page(random_llr(60, 4)))
    words = statuses(block)
    assert [flags(w) for w, _, _ in words] == [{"ABORTED"}, {"COMMITTED"}]


def forgive_meet_setup(slots=2):
    block = model.RetryModel(slots)
    run_pass(block, START, 0, random_llr(36, 1), no_out=1, tag=1)
    statuses(block)
    block.submit(COMBINE, 0, 16, 128, 36, 0, 2)
    assert block.run.phase == "wait" and block.level() == 0
    return block


def test_forgive_in_the_abort_cycle_keeps_the_page_owed():
    block = forgive_meet_setup()
    block.abort(forgive=True)
    assert block.level() >> 16 == 1
    block.submit(START, 1, 16, 128, 36, 0, 3)
    dropped, taken = random_llr(36, 2), random_llr(36, 3)
    block.offer(page(dropped) + page(taken))
    words = statuses(block)
    assert [w for w, _, _ in words] == [model.status_word(2, COMBINE, 0, 1, aborted=True),
                                        model.status_word(3, START, 1, 1, committed=True)]
    assert np.array_equal(out_cells(block.output, 36), model.output(model.contribution(taken, 16), 128))
    assert block.level() == 0 and block.slot_word(0) == 1 | 36 << 16 and block.slot_word(1) == 1 | 36 << 16


def test_forgive_in_the_abort_cycle_clears_older_owed_pages():
    block = forgive_meet_setup(1)
    block.abort()
    statuses(block)
    block.submit(COMBINE, 0, 16, 128, 36, 0, 3)
    assert block.level() >> 16 == 1
    block.abort(forgive=True)
    assert block.level() >> 16 == 1


def test_forgive_after_the_abort_clears_its_page():
    block = forgive_meet_setup()
    block.abort()
    block.forgive()
    assert block.level() >> 16 == 0
    block.offer(page(random_llr(36, 2)))
    assert block.level() >> 16 == 0 and block.in_state == "held"


def test_dr12_abort_queued_job_owes_and_held_beat_is_dropped():
    block = model.RetryModel(2)
    for tag in range(1, 5):
        run_pass(block, START, 0, random_llr(24, tag), no_out=1, tag=tag)
    block.submit(START, 1, 16, 128, 24, 1, 5)
    block.submit(START, 1, 16, 128, 24, 1, 6)
    block.offer(page(random_llr(24, 5)))
    block.offer(page(random_llr(24, 6)))
    # Tag 5 waits to post; tag 6 is queued and its page's first beat is held
    assert block.run.job.tag == 5 and block.in_state == "held"
    block.abort()
    assert block.queue[0].aborted
    words = statuses(block)
    assert [flags(w) for w, _, _ in words][-2:] == [{"COMMITTED"}, {"ABORTED"}]
    assert block.owed == 0 and not block.pending and block.slot_word(1) == 0


def test_dr13_drops_never_wait():
    block = model.RetryModel(2)
    run_pass(block, COMBINE, 0, random_llr(24, 1), tag=1)
    run_pass(block, START, 1, random_llr(36, 2), no_out=1, tag=2)
    run_pass(block, COMBINE, 1, random_llr(24, 3), tag=3)
    block.submit(COMBINE, 1, 16, 128, 36, 0, 4)
    block.abort()
    block.offer(page(random_llr(36, 4)))
    run_pass(block, COMBINE, 1, random_llr(36, 5), no_out=1, tag=5)
    words = statuses(block)
    assert [flags(w) for w, _, _ in words] == [{"MODE_ERR"}, {"COMMITTED"}, {"MODE_ERR"}, {"ABORTED"},
                                              {"COMMITTED"}]
    assert block.output == [] and k_of(words[-1][0]) == 2


def test_abort_without_target_and_second_abort():
    block = model.RetryModel(1)
    block.abort()
    assert block.level() == 0
    block.submit(START, 0, 16, 128, 24, 1, 1)
    block.submit(START, 0, 16, 128, 24, 1, 2)
    block.abort()
    block.abort()
    assert block.owed == 2
    words = statuses(block)
    assert [flags(w) for w, _, _ in words] == [{"ABORTED"}, {"ABORTED"}]


def test_readout_aborted_while_it_runs():
    block = model.RetryModel(1)
    values = random_llr(1536, 7)
    run_pass(block, START, 0, values, no_out=1, tag=1)
    block.set_hold_readout(True)
    block.submit(READOUT, 0, 16, 64, 1536, 1, 2)
    assert block.held_readout() is not None
    block.abort()
    block.submit(READOUT, 0, 16, 64, 1536, 0, 3)
    block.abort()
    # With output on the page comes under a close mark, all of it
    assert block.output[0] == model.CLOSE and len(block.output) == 1 + 128
    assert [beat[:2] for beat in block.output[1:]] == [(int(q == 0), int(q == 127)) for q in range(128)]
    assert np.array_equal(out_cells(block.output[1:], 1536), model.output(2 * values, 64))
    block.set_hold_readout(False)
    words = statuses(block)
    assert [flags(w) for w, _, _ in words] == [{"COMMITTED"}, {"ABORTED"}, {"ABORTED"}]
    assert [w[1:] for w in words[1:]] == [(0, 0), (0, 0)] and k_of(words[2][0]) == 1
    assert block.slot_word(0) == 1 | 1536 << 16 and block.owed == 0


def test_held_readout_runs_when_let_go():
    block = model.RetryModel(1)
    run_pass(block, START, 0, random_llr(24, 8), no_out=1, tag=1)
    block.set_hold_readout(True)
    block.submit(READOUT, 0, 16, 128, 24, 0, 2)
    assert block.output == [] and block.held_readout() is not None
    block.set_hold_readout(False)
    assert len(block.output) == 2 and [flags(w) for w, _, _ in statuses(block)] == [{"COMMITTED"}, set()]


def test_owed_count_saturates():
    block = model.RetryModel(1)
    for tag in range(300):
        assert block.submit(COMBINE, 0, 16, 128, 24, 1, tag & 0xFF) == 0
        word, _, _ = block.read_status()
        assert flags(word) == {"MODE_ERR"}
        assert block.owed == min(tag + 1, model.OWED_MAX)
    block.offer(page(random_llr(24, 1)))
    assert block.owed == model.OWED_MAX - 1 and not block.pending
    block.forgive()
    assert block.level() == 0


# Registers and reset

def test_register_reset_values_and_access():
    block = model.RetryModel(2)
    expected = {0x000: 0x54534331, 0x004: 0x100, 0x008: 0, 0x00C: 0x8010, 0x010: 0x5D06, 0x014: 0, 0x018: 0,
                0x01C: 0, 0x020: 0, 0x024: 0, 0x028: 0, 0x02C: 0, 0x030: 0, 0x034: 0, 0x040: 0, 0x044: 0,
                0x048: 0, 0x04C: 0}
    for addr, value in expected.items():
        assert block.read(addr) == (value, 0)
    for addr in (0x038, 0x03C, 0x050, 0x100, 0xFFC):
        assert block.read(addr) == (0, 1)
        assert block.write(addr, 0xFFFFFFFF) == 1
    assert block.write(0x000, 1) == 0 and block.read(0x000) == (0x54534331, 0)
    block.write(0x008, 0xFFFFFFFF)
    block.write(0x00C, 0xFFFFFFFF)
    block.write(0x010, 0xFFFFFFFF)
    block.write(0x02C, 0xFFFFFFFF)
    assert [block.read(a)[0] for a in (0x008, 0x00C, 0x010, 0x02C)] == [0x133, 0xFF3F, 0x7FFF, 0xF]
    block.write(0x010, 0x12345678, strb=0x1)
    assert block.read(0x010)[0] == 0x7F78
    block.write(0x00C, 0x00001200, strb=0x2)
    assert block.read(0x00C)[0] == 0x123F
    assert block.read(0x013)[0] == 0x7F78


def test_irq_follows_enables():
    block = model.RetryModel(1)
    block.write(model.REG_IRQ_EN, model.IRQ_STATUS_AVAIL)
    assert block.irq == 0
    run_pass(block, START, 0, random_llr(12, 1), tag=1)
    assert block.irq == 1 and block.read(model.REG_IRQ_ST)[0] == 1
    block.write(model.REG_IRQ_ST, 1)
    assert block.irq == 1
    block.read(model.REG_STATUS)
    assert block.irq == 0 and block.read(model.REG_FLIPS)[0] == 0
    assert block.read(model.REG_MAG)[0] == int(np.abs(random_llr(12, 1)).sum())


def test_reset_empties_everything():
    block = model.RetryModel(2)
    run_pass(block, START, 0, random_llr(24, 1), tag=1)
    block.submit(COMBINE, 0, 16, 128, 24, 0, 2)
    block.offer(page(random_llr(24, 2))[:1])
    block.write(model.REG_JOB_CELLS, 99)
    block.reset()
    assert block.output[-1] == model.CUT
    assert block.level() == 0 and block.slot_word(0) == 0 and block.read(model.REG_JOB_CELLS)[0] == 0x5D06
    assert block.read(model.REG_STATUS)[0] == 0
    # The tail of the cut page is junk now
    block.offer(page(random_llr(24, 2))[1:])
    run_pass(block, START, 0, random_llr(24, 3), tag=3)
    assert statuses(block)[0][0] == model.status_word(3, START, 0, 1, committed=True)


def test_reset_abandons_offered_beat():
    block = model.RetryModel(1)
    block.offer([(1, 0, 1), (0, 0, 2), (1, 1, 3)])
    assert block.in_state == "held" and len(block.pending) == 2
    block.reset(abandon=True)
    assert list(block.pending) == [] and block.in_state == "held" and block.held == (1, 1, 3)


def test_access_counts():
    block = model.RetryModel(1)
    run_pass(block, START, 0, random_llr(30, 1), no_out=1)
    assert block.take_accesses() == (0, 3, True)
    run_pass(block, COMBINE, 0, random_llr(30, 2), no_out=1)
    assert block.take_accesses() == (3, 3, True)
    run_pass(block, READOUT, 0, np.zeros(30))
    assert block.take_accesses() == (3, 0, True)
    run_pass(block, COMBINE, 0, random_llr(24, 2))
    assert block.take_accesses() == (0, 0, True)


# Case generator

def test_generator_puts_quiet_before_abort_and_state_reads():
    builder = gen.CaseBuilder(2, seed=1)
    builder.submit("START", 0, cells=24)
    builder.page(cells=24, send=1)
    builder.abort()
    builder.read("LEVEL")
    builder.read("ID")
    lines = builder.script
    assert lines[lines.index("abort") - 1].startswith("quiet")
    assert lines[-2].startswith("read 024") and lines[-1].startswith("read 000")
    assert lines[-3].startswith("quiet") and lines[-4] == "abort"


def test_generator_times_the_access_after_an_abort():
    def lines_after(then, gap):
        builder = gen.CaseBuilder(2, seed=1)
        builder.submit("START", 0, cells=24, no_out=1)
        builder.page(cells=24)
        builder.status()
        builder.submit("COMBINE", 0, cells=24)
        builder.abort_then(then, gap)
        builder.read("LEVEL")
        return builder.script[builder.script.index("abort"):]

    assert lines_after("forgive", 2)[:3] == ["abort", "gap 2", "forgive"]
    assert lines_after("forgive", 2)[-1] == "read 024 00010100 ffffffff 0"
    assert lines_after("forgive", 3)[-1] == "read 024 00000100 ffffffff 0"
    assert lines_after("LEVEL", 2)[:3] == ["abort", "gap 2", "read 024 00000000 ffffffff 0"]
    assert lines_after("LEVEL", 4)[:3] == ["abort", "gap 4", "read 024 00010000 00ff0000 0"]
    builder = gen.CaseBuilder(2, seed=1)
    with pytest.raises(gen.CaseError):
        builder.abort_then("forgive", 2)
    builder.submit("START", 0, cells=24, no_out=1)
    with pytest.raises(gen.CaseError):
        builder.abort_then("forgive", 1)


def test_generator_submits_beyond_the_queue_need_quiet_only_when_unsure():
    builder = gen.CaseBuilder(1, seed=1)

    def quiets():
        return sum(1 for line in builder.script if line.startswith("quiet"))

    for _ in range(4):
        assert builder.submit("START", 0, cells=12, no_out=1) == 0
    assert quiets() == 0
    # The first job may still be in the queue when the fifth is submitted
    assert builder.submit("START", 0, cells=12, no_out=1) == 0
    assert quiets() == 1 and builder.script[-2].startswith("quiet")
    assert builder.submit("START", 0, cells=12, no_out=1) == 1
    assert quiets() == 1
    builder.page(cells=12)
    builder.page(cells=12)
    builder.wait_sent({"page": 1})
    assert builder.submit("START", 0, cells=12, no_out=1) == 0
    assert quiets() == 1
    assert builder.submit("START", 0, cells=12, no_out=1) == 0
    assert quiets() == 2


def test_submit_and_strobes():
    block = model.RetryModel(2)
    block.write(model.REG_JOB_CTRL, 0xFFFFFF11, strb=0x1)
    block.write(model.REG_JOB_CELLS, 0x00000018, strb=0x1)
    block.write(model.REG_JOB_CELLS, 0x00000000, strb=0x2)
    assert block.read(model.REG_JOB_CTRL)[0] == 0x11 and block.read(model.REG_JOB_CELLS)[0] == 24
    block.write(model.REG_JOB_CTRL, 0x00000000, strb=0x1)
    # SUBMIT takes the staged job whatever the strobes hold
    assert block.write(model.REG_SUBMIT, 0x5A, strb=0x0) == 0
    assert block.run.job.tag == 0x5A and block.run.job.slot == 0 and block.run.job.cells == 24


def test_generator_writes_strobes_and_staged_submits():
    builder = gen.CaseBuilder(2, seed=1)
    builder.write("JOB_CELLS", 0x18, strb=0x1)
    builder.write("JOB_CELLS", 0x00, strb=0x2)
    assert builder.write("SUBMIT", 0x33, strb=0x0) == 0
    assert builder.script[-3:] == ["write 010 00000018 0 1", "write 010 00000000 0 2", "write 014 00000033 0 0"]
    assert builder.accepted == [0]


def test_generator_reset_with_setup():
    builder = gen.CaseBuilder(1, seed=1)
    builder.reset(cycles=3, setup=2)
    builder.page(cells=24)
    builder.read("ID")
    assert builder.script[-3:] == ["reset 3 2", "send 0 2", "read 000 54534331 ffffffff 0"]
    builder.reset(cycles=3, setup=2)
    with pytest.raises(gen.CaseError):
        builder.read("ID")
    builder = gen.CaseBuilder(1, seed=1)
    builder.reset(cycles=2, setup=2)
    with pytest.raises(gen.CaseError):
        builder.page(cells=24)
    builder = gen.CaseBuilder(1, seed=1)
    builder.reset(cycles=2, setup=1)
    with pytest.raises(gen.CaseError):
        builder.read("LEVEL")


def test_generator_counts_beats_gone_after_a_reset_in_mid_page():
    builder = gen.CaseBuilder(1, seed=1)
    builder.submit("START", 0, cells=240)
    builder.page(cells=240)
    builder.wait_sent({"page": 0, "beat": 5})
    builder.reset(cycles=2, mid=True)
    builder.submit("START", 0, cells=24)
    builder.page(cells=24)
    builder.wait_sent("all")
    builder.expect_out("all")
    assert builder.script[-2:] == ["wait_sent 22", "expect_out 22"]
    assert builder.model.output.count(model.CUT) == 1


def test_every_case_builds():
    names = sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "retry_*.json")))
    assert names
    for name in names:
        with open(name) as handle:
            case = json.load(handle)
        builder = gen.build_case(case)
        assert builder.script[0] == f"slots {case['slots']}"
        assert builder.output_count() > 0 or any(line.startswith("status") for line in builder.script)
