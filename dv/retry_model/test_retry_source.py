"""Tests of the retry engine's pass source and floating-point reference."""

import math
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tsr_retry_float as retry_float  # noqa: E402
import tsr_retry_source as source  # noqa: E402

CELLS = 240000


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def assert_rate(count, cells, expected, slack=0.0):
    """A counted rate within five binomial deviations (plus a relative slack) of the expected one."""
    deviation = math.sqrt(expected * (1.0 - expected) / cells)
    rate = count / cells
    assert abs(rate - expected) <= 5.0 * deviation + slack * expected, (rate, expected)


# Seeds

def test_same_seed_same_passes():
    first = source.passes(7, 5000, 1.0, 3)
    second = source.passes(7, 5000, 1.0, 3)
    for key in ("bits", "received", "llr", "quantized"):
        assert np.array_equal(first[key], second[key])


def test_other_seed_other_page():
    first = source.passes(7, 5000, 1.0, 2)
    second = source.passes(8, 5000, 1.0, 2)
    assert np.count_nonzero(first["bits"] != second["bits"]) > 2000
    assert not np.allclose(first["received"], second["received"])


def test_pass_does_not_depend_on_pass_count():
    short = source.passes(11, 4000, 2.0, 2)
    long = source.passes(11, 4000, 2.0, 5)
    assert np.array_equal(short["bits"], long["bits"])
    assert np.array_equal(short["received"], long["received"][:2])


def test_bits_are_balanced():
    bits = source.page_bits(source.PAGE_SEED, CELLS)
    assert set(np.unique(bits)) == {0, 1}
    assert_rate(int(bits.sum()), CELLS, 0.5)


# Noise

def test_noise_is_independent_between_passes():
    page = source.passes(source.PAGE_SEED, CELLS, 0.0, 3)
    noise = page["received"] - (1.0 - 2.0 * page["bits"])[None, :]
    correlation = np.corrcoef(noise)
    limit = 5.0 / math.sqrt(CELLS)
    for first in range(3):
        for second in range(first + 1, 3):
            assert abs(correlation[first, second]) < limit
    # Nor does the noise follow the bits
    assert abs(np.corrcoef(noise[0], page["bits"])[0, 1]) < limit


@pytest.mark.parametrize("esn0_db", [-1.0, 2.0, 5.0])
def test_noise_power_follows_esn0(esn0_db):
    page = source.passes(source.PAGE_SEED + 1, CELLS, esn0_db, 1)
    noise = page["received"][0] - (1.0 - 2.0 * page["bits"])
    sigma = source.noise_sigma(esn0_db)
    assert page["sigma"][0] == pytest.approx(sigma)
    # The sample variance of CELLS normal values is within 2 % of sigma^2 by a wide margin
    assert np.var(noise) == pytest.approx(sigma * sigma, rel=0.02)
    assert 10.0 * math.log10(1.0 / (2.0 * sigma * sigma)) == pytest.approx(esn0_db)


def test_passes_take_their_own_esn0():
    page = source.passes(3, 1000, [0.0, 3.0, 6.0], 3)
    assert page["sigma"] == pytest.approx([source.noise_sigma(level) for level in (0.0, 3.0, 6.0)])
    assert page["scale"] == pytest.approx(source.llr_scale(0.0))
    with pytest.raises(ValueError):
        source.passes(3, 1000, [0.0, 3.0], 3)


def test_ebn0_conversion():
    assert source.esn0_from_ebn0(4.0, 0.5) == pytest.approx(4.0 - 10.0 * math.log10(2.0))
    assert source.esn0_from_ebn0(3.0, 1.0) == pytest.approx(3.0)


# Channel LLRs

def test_channel_llr_is_two_y_over_sigma_squared():
    page = source.passes(5, 100, 1.5, 2)
    expected = 2.0 * page["received"] / (page["sigma"][:, None] ** 2)
    assert np.allclose(page["llr"], expected)


@pytest.mark.parametrize("esn0_db", [0.0, 2.0, 4.0])
def test_sign_errors_follow_q_function(esn0_db):
    page = source.passes(source.PAGE_SEED + 2, CELLS, esn0_db, 1)
    expected = q_function(1.0 / source.noise_sigma(esn0_db))
    assert_rate(retry_float.sign_errors(page["bits"], page["llr"][0]), CELLS, expected)


@pytest.mark.parametrize("esn0_db", [-2.0, 0.0, 1.0])
def test_float_sum_of_three_passes_follows_q_function(esn0_db):
    # Equal passes add up like one pass of three times the Es/N0
    page = source.passes(source.PAGE_SEED + 3, CELLS, esn0_db, 3)
    sums = retry_float.running_sums(page["llr"])
    sigma = source.noise_sigma(esn0_db)
    for count in (1, 2, 3):
        expected = q_function(math.sqrt(count) / sigma)
        assert_rate(retry_float.sign_errors(page["bits"], sums[count - 1]), CELLS, expected)


# Quantization

def test_quantizer_rounds_half_away_from_zero_and_saturates():
    values = [0.49, 0.5, -0.5, -0.49, 1.5, -1.5, 2.5, -2.5, 14.5, -15.5, -16.5, 100.0, -100.0]
    expected = [0, 1, -1, 0, 2, -2, 3, -3, 15, -16, -16, 15, -16]
    assert list(source.quantize(values, 1.0)) == expected


@pytest.mark.parametrize("esn0_db", [0.0, 2.0, 3.5])
def test_noiseless_cell_sits_at_the_chosen_level(esn0_db):
    sigma = source.noise_sigma(esn0_db)
    llr = source.channel_llr([1.0, -1.0], sigma)
    assert list(source.quantize(llr, source.llr_scale(esn0_db))) == [source.NOISELESS_LEVEL, -source.NOISELESS_LEVEL]


def test_first_pass_quantizes_as_twelve_y():
    # The documented scale, written out: L = sat5(round(12 y)) at the first pass's noise
    page = source.passes(9, 20000, [1.0, 4.0], 2)
    for index in range(2):
        scaled = 12.0 * page["received"][index] * page["sigma"][0] ** 2 / page["sigma"][index] ** 2
        expected = np.clip(np.sign(scaled) * np.floor(np.abs(scaled) + 0.5), -16, 15)
        assert np.array_equal(page["quantized"][index], expected)


@pytest.mark.parametrize("esn0_db", [0.0, 3.5])
def test_quantized_llrs_use_the_range(esn0_db):
    page = source.passes(source.PAGE_SEED + 4, CELLS, esn0_db, 1)
    quantized = page["quantized"][0]
    assert quantized.min() == source.LLR_MIN and quantized.max() == source.LLR_MAX
    assert len(np.unique(quantized)) == 32

    # Saturation happens where the Gaussian tail says: 12 y at or above 14.5, or below -15.5
    sigma = page["sigma"][0]
    zeros = page["bits"] == 0
    ones = ~zeros
    top = int(np.count_nonzero(quantized[zeros] == source.LLR_MAX))
    bottom = int(np.count_nonzero(quantized[ones] == source.LLR_MIN))
    level = source.NOISELESS_LEVEL
    assert_rate(top, int(zeros.sum()), q_function((14.5 / level - 1.0) / sigma))
    assert_rate(bottom, int(ones.sum()), q_function((15.5 / level - 1.0) / sigma))


@pytest.mark.parametrize("esn0_db", [0.0, 3.5])
def test_quantized_sign_errors_stay_near_the_channel(esn0_db):
    # A zero LLR decides bit 0, which costs a bit 1 what it saves a bit 0, so
    # one quantized pass loses only a few per cent against the channel LLR.
    page = source.passes(source.PAGE_SEED + 5, CELLS, esn0_db, 1)
    expected = q_function(1.0 / source.noise_sigma(esn0_db))
    assert_rate(retry_float.sign_errors(page["bits"], page["quantized"][0]), CELLS, expected, slack=0.05)


# Floating-point reference

def test_running_sums_apply_the_weights():
    llrs = np.array([[1.0, -2.0, 0.5], [3.0, 1.0, -4.0], [-8.0, 2.0, 2.0]])
    sums = retry_float.running_sums(llrs, [16, 32, 8])
    assert np.allclose(sums[0], llrs[0])
    assert np.allclose(sums[1], llrs[0] + 2.0 * llrs[1])
    assert np.allclose(sums[2], llrs[0] + 2.0 * llrs[1] + 0.5 * llrs[2])
    assert np.allclose(retry_float.running_sums(llrs)[2], llrs.sum(axis=0))
    with pytest.raises(ValueError):
        retry_float.running_sums(llrs, [16, 16])


def test_zero_decides_bit_zero():
    assert list(retry_float.decisions([2.5, -0.1, 0.0, -0.0, 7])) == [0, 1, 0, 0, 0]
    assert retry_float.sign_errors([0, 1, 1, 0], [0.0, 0.0, -3.0, -1.0]) == 2


def test_channel_llrs_combine_better_than_equal_gain():
    # A pass at -6 dB beside two at 2 dB. The channel LLRs already carry each
    # pass's reliability, so their plain sum beats adding the received values.
    page = source.passes(source.PAGE_SEED + 6, CELLS, [2.0, 2.0, -6.0], 3)
    optimal = retry_float.sign_errors(page["bits"], retry_float.running_sums(page["llr"])[2])
    sigma = page["sigma"]
    flattened = page["llr"] * (sigma[:, None] ** 2)
    even = retry_float.sign_errors(page["bits"], retry_float.running_sums(flattened)[2])
    assert optimal < even
