"""Bit-exact fixed-point model of the Tsurugi-TPC decoder."""

from dataclasses import dataclass, field

import numpy as np

try:
    from . import tsr_gf as gf
except ImportError:
    import tsr_gf as gf

SOFT_MAX = 31
SAMPLE_MIN = -16
SAMPLE_MAX = 15
ALPHA_MAX = 15
BETA_MAX = 31
HI_MAX = 16
BITS = gf.SYMBOL_BITS

# Larger than any metric, which is at most 23 bits of 31 (713)
NO_METRIC = 1 << 20

DEFAULT_ALPHA = [0, 3, 5, 8, 11, 14, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15]
DEFAULT_BETA = [20, 24, 28, 31, 31, 31, 31, 31, 31, 31, 31, 31, 31, 31, 31, 31]


@dataclass
class Mode:
    n: int = 63
    r: int = 5
    p: int = 4
    cap: int = 8
    early_stop: bool = True
    bypass_en: bool = False
    bypass_thr: int = 0
    alpha: list = field(default_factory=lambda: list(DEFAULT_ALPHA))
    beta: list = field(default_factory=lambda: list(DEFAULT_BETA))

    @property
    def k(self):
        return self.n - self.r

    @property
    def t(self):
        return (self.r - 1) // 2

    def problems(self):
        found = []
        if not 32 <= self.n <= 63:
            found.append(f"n={self.n} outside 32..63")
        if self.r not in (3, 5, 7):
            found.append(f"r={self.r} not 3, 5 or 7")
        if self.p not in (3, 4, 5):
            found.append(f"p={self.p} not 3, 4 or 5")
        if not 1 <= self.cap <= HI_MAX:
            found.append(f"cap={self.cap} outside 1..16")
        if not 0 <= self.bypass_thr <= SOFT_MAX:
            found.append(f"bypass_thr={self.bypass_thr} outside 0..31")
        if len(self.alpha) != 16 or any(not 0 <= a <= ALPHA_MAX for a in self.alpha):
            found.append("alpha must hold 16 entries in 0..15")
        if len(self.beta) != 16 or any(not 0 <= b <= BETA_MAX for b in self.beta):
            found.append("beta must hold 16 entries in 0..31")
        return found

    def is_valid(self):
        return not self.problems()

    def check(self):
        found = self.problems()
        if found:
            raise ValueError("invalid mode: " + "; ".join(found))

    def registers(self):
        """Register name to 32-bit value."""
        regs = {
            "MODE": (self.n & 0x3F)
            | (self.r & 0x7) << 8
            | (self.p & 0x7) << 12
            | (self.cap & 0x1F) << 16
            | int(bool(self.early_stop)) << 24
            | int(bool(self.bypass_en)) << 25,
            "BYPASS": self.bypass_thr & 0x1F,
        }
        for word in range(2):
            regs[f"ALPHA{word}"] = sum((self.alpha[8 * word + h] & 0xF) << (4 * h) for h in range(8))
        for word in range(4):
            regs[f"BETA{word}"] = sum((self.beta[4 * word + e] & 0x1F) << (8 * e) for e in range(4))
        return regs

    def mode_vector(self):
        """The job mode vector carried inside the core (TSR_MODE_W bits)."""
        value = (self.n & 0x3F) | (self.r & 0x7) << 6 | (self.p & 0x7) << 9
        value |= (self.cap & 0x1F) << 12
        value |= int(bool(self.early_stop)) << 17 | int(bool(self.bypass_en)) << 18
        value |= (self.bypass_thr & 0x1F) << 19
        for h in range(16):
            value |= (self.alpha[h] & 0xF) << (24 + 4 * h)
            value |= (self.beta[h] & 0x1F) << (88 + 5 * h)
        return value

    @classmethod
    def from_registers(cls, regs):
        mode_reg = regs["MODE"]
        return cls(
            n=mode_reg & 0x3F,
            r=(mode_reg >> 8) & 0x7,
            p=(mode_reg >> 12) & 0x7,
            cap=(mode_reg >> 16) & 0x1F,
            early_stop=bool(mode_reg >> 24 & 1),
            bypass_en=bool(mode_reg >> 25 & 1),
            bypass_thr=regs["BYPASS"] & 0x1F,
            alpha=[(regs[f"ALPHA{h // 8}"] >> (4 * (h % 8))) & 0xF for h in range(16)],
            beta=[(regs[f"BETA{h // 4}"] >> (8 * (h % 4))) & 0x1F for h in range(16)],
        )


def sat(x):
    return np.clip(x, -SOFT_MAX, SOFT_MAX)


def soft_input(samples, extrinsic, alpha_entry):
    """R_in = sat(R + floor((a * W + 8) / 16))."""
    samples = np.asarray(samples, dtype=np.int64)
    extrinsic = np.asarray(extrinsic, dtype=np.int64)
    return sat(samples + ((alpha_entry * extrinsic + 8) >> 4))


# Algebraic decoding

def _det3(a, b, c, d, e, f, g, h, i):
    mul = gf.mul
    return mul(a, mul(e, i) ^ mul(f, h)) ^ mul(b, mul(d, i) ^ mul(f, g)) ^ mul(c, mul(d, h) ^ mul(e, g))


def algebraic_decode(synd, n, r):
    """Decode every row of synd (M x r) as the algorithm chapter does.

    Returns valid, locator degree, root degrees (M x 3, ascending, -1 unused)
    and error values (M x 3, zero unused).
    """
    synd = np.asarray(synd, dtype=np.int64).reshape(-1, r)
    count = synd.shape[0]
    t = (r - 1) // 2
    s = [None] + [synd[:, i] for i in range(r)]
    mul, div = gf.mul, gf.div

    # Largest nonsingular Hankel matrix
    dets = {1: s[1]}
    if t >= 2:
        dets[2] = mul(s[1], s[3]) ^ mul(s[2], s[2])
    if t >= 3:
        dets[3] = _det3(s[1], s[2], s[3], s[2], s[3], s[4], s[3], s[4], s[5])
    degree = np.zeros(count, dtype=np.int64)
    for v in range(1, t + 1):
        degree = np.where(dets[v] != 0, v, degree)

    # Locator by Cramer's rule, L[:, u-1] = L_u
    locator = np.zeros((count, 3), dtype=np.int64)
    pick = degree == 1
    locator[pick, 0] = div(s[2], s[1])[pick]
    if t >= 2:
        pick = degree == 2
        locator[pick, 1] = div(mul(s[3], s[3]) ^ mul(s[2], s[4]), dets[2])[pick]
        locator[pick, 0] = div(mul(s[1], s[4]) ^ mul(s[3], s[2]), dets[2])[pick]
    if t >= 3:
        pick = degree == 3
        d3 = dets[3]
        l3 = _det3(s[4], s[2], s[3], s[5], s[3], s[4], s[6], s[4], s[5])
        l2 = _det3(s[1], s[4], s[3], s[2], s[5], s[4], s[3], s[6], s[5])
        l1 = _det3(s[1], s[2], s[4], s[2], s[3], s[5], s[3], s[4], s[6])
        locator[pick, 2] = div(l3, d3)[pick]
        locator[pick, 1] = div(l2, d3)[pick]
        locator[pick, 0] = div(l1, d3)[pick]

    # Newton identities up to S_r; unused L_u are zero
    valid = np.ones(count, dtype=bool)
    for j in range(1, r + 1):
        predicted = np.zeros(count, dtype=np.int64)
        for u in range(1, min(3, j - 1) + 1):
            predicted ^= mul(locator[:, u - 1], s[j - u])
        valid &= (j <= degree) | (s[j] == predicted)

    # Root search over every degree 0..62
    m = np.arange(gf.ORDER)
    value = np.ones((count, gf.ORDER), dtype=np.int64)
    for u in range(1, 4):
        value ^= gf.mul_power(locator[:, u - 1 : u], -u * m[None, :])
    is_root = value == 0
    valid &= is_root.sum(axis=1) == degree
    valid &= ~is_root[:, n:].any(axis=1)

    order = np.argsort(~is_root, axis=1, kind="stable")[:, :3]
    used = np.arange(3)[None, :] < degree[:, None]
    roots = np.where(used, order, -1)

    # Forney values, Omega = Lambda * S mod x^v
    omega0 = s[1]
    omega1 = np.where(degree >= 2, s[2] ^ mul(locator[:, 0], s[1]), 0)
    if t >= 2:
        omega2 = np.where(degree >= 3, s[3] ^ mul(locator[:, 0], s[2]) ^ mul(locator[:, 1], s[1]), 0)
    else:
        omega2 = np.zeros(count, dtype=np.int64)
    x_inv = gf.power(-np.where(used, order, 0))
    x_inv2 = gf.mul(x_inv, x_inv)
    omega = omega0[:, None] ^ gf.mul(omega1[:, None], x_inv) ^ gf.mul(omega2[:, None], x_inv2)
    slope = locator[:, 0:1] ^ gf.mul(locator[:, 2:3], x_inv2)
    values = np.where(used & valid[:, None], gf.div(omega, slope), 0)
    roots = np.where(valid[:, None], roots, -1)
    return valid, degree, roots, values


# Chase search, shared with the floating-point model

def chase_search(hard, reliability, n, r, p):
    """Test patterns of W words: hard (W x 6n) bits, reliability (W x 6n).

    The stable sort gives equal reliabilities to the earlier bit.
    """
    hard = np.asarray(hard, dtype=np.int64)
    words = hard.shape[0]
    nbits = n * BITS
    patterns = 1 << p
    y0 = gf.bits_to_symbols(hard)
    base = gf.syndromes(y0, r)
    lrb = np.argsort(reliability, axis=1, kind="stable")[:, :p]

    # Pattern syndromes
    degree_of = n - 1 - lrb // BITS
    contrib = np.stack([gf.power((lrb % BITS) + i * degree_of) for i in range(1, r + 1)], axis=-1)
    synd = np.empty((words, patterns, r), dtype=np.int64)
    synd[:, 0] = base
    for q in range(p):
        span = 1 << q
        synd[:, span : 2 * span] = synd[:, :span] ^ contrib[:, q : q + 1, :]

    valid, degree, roots, values = algebraic_decode(synd.reshape(-1, r), n, r)
    valid = valid.reshape(words, patterns)
    degree = degree.reshape(words, patterns)
    roots = roots.reshape(words, patterns, 3)
    values = values.reshape(words, patterns, 3)

    # Bits where each candidate differs from Y0
    flips = (np.arange(patterns)[:, None] >> np.arange(p)[None, :]) & 1
    diff = np.zeros((words, patterns, nbits), dtype=np.int8)
    w_index = np.arange(words)[:, None, None]
    l_index = np.arange(patterns)[None, :, None]
    diff[w_index, l_index, lrb[:, None, :]] = flips[None, :, :]
    w_index = w_index[:, :, 0]
    l_index = l_index[:, :, 0]
    for u in range(3):
        active = roots[:, :, u] >= 0
        symbol = np.where(active, n - 1 - roots[:, :, u], 0)
        for b in range(BITS):
            bit = ((values[:, :, u] >> b) & 1).astype(np.int8)
            diff[w_index, l_index, BITS * symbol + b] ^= np.where(active, bit, 0).astype(np.int8)

    return {
        "y0": y0,
        "base": base,
        "lrb": lrb,
        "synd": synd,
        "valid": valid,
        "degree": degree,
        "roots": roots,
        "values": values,
        "diff": diff,
    }


# Soft output

def soft_output(search, hard, rin, beta, bypass):
    """Decision bits, extrinsic W, failed flags and metrics for every word."""
    hard = np.asarray(hard, dtype=np.int64)
    rin = np.asarray(rin)
    reliability = np.abs(rin)
    words = hard.shape[0]
    valid = search["valid"]
    diff = search["diff"]
    big = NO_METRIC

    metric = (diff * reliability[:, None, :]).sum(axis=2)
    metric = np.where(valid, metric, big)
    best = np.argmin(metric, axis=1)
    best_metric = metric[np.arange(words), best]
    any_valid = valid.any(axis=1)
    chosen = diff[np.arange(words), best]
    decided = np.where(any_valid[:, None], hard ^ chosen, hard)

    differs = (diff ^ chosen[:, None, :]).astype(bool) & valid[:, :, None]
    competitor = np.where(differs, metric[:, :, None], big).min(axis=1)
    has_competitor = (competitor < big) & any_valid[:, None]

    sign = 1 - 2 * decided
    beta = np.asarray(beta)
    beta_w = beta[:, None] if beta.ndim == 1 else beta
    rprime = np.where(has_competitor, (np.where(has_competitor, competitor, 0) - best_metric[:, None]) * sign, beta_w * sign)
    extrinsic = sat(rprime - rin)

    # Bypassed words keep Y0 and take beta as W directly
    bypass = np.asarray(bypass, dtype=bool)
    hard_sign = 1 - 2 * hard
    decided = np.where(bypass[:, None], hard, decided)
    extrinsic = np.where(bypass[:, None], beta_w * hard_sign, extrinsic)
    failed = ~any_valid & ~bypass
    return {
        "decided": decided,
        "extrinsic": extrinsic,
        "failed": failed,
        "metric": metric,
        "best": best,
        "best_metric": best_metric,
        "any_valid": any_valid,
    }


def decode_words(rin, n, r, p, beta, bypass_en=False, bypass_thr=0):
    """Fixed-point decoding of W words (W x 6n R_in values) in one go."""
    rin = np.asarray(rin, dtype=np.int64)
    hard = (rin < 0).astype(np.int64)
    reliability = np.abs(rin)
    search = chase_search(hard, reliability, n, r, p)
    words = rin.shape[0]
    lrb0 = reliability[np.arange(words), search["lrb"][:, 0]]
    bypass = bool(bypass_en) & (search["base"] == 0).all(axis=1) & (lrb0 >= bypass_thr)
    beta_w = np.full(words, beta, dtype=np.int64)
    out = soft_output(search, hard, rin, beta_w, bypass)
    out.update(search)
    out["hard"] = hard
    out["bypass"] = bypass
    return out


# Word-level interface

@dataclass
class Pattern:
    index: int
    valid: bool
    degree: int
    corrections: list
    metric: int
    flips: list


@dataclass
class WordResult:
    y0: list
    syndromes: list
    lrbs: list
    bypass: bool
    patterns: list
    best: int
    decision: list
    w: list
    failed: bool

    @property
    def metric(self):
        if self.best is None:
            return None
        return self.patterns[self.best].metric


def decode_word(rin, mode, h, check=False):
    """Decode one word of n*6 R_in values in half-iteration h."""
    n, r, p = mode.n, mode.r, mode.p
    rin = np.asarray(rin, dtype=np.int64).reshape(1, n * BITS)
    if np.abs(rin).max(initial=0) > SOFT_MAX:
        raise ValueError("R_in outside -31..31")
    beta = mode.beta[h - 1]
    out = decode_words(rin, n, r, p, beta, mode.bypass_en, mode.bypass_thr)
    bypass = bool(out["bypass"][0])
    reliability = np.abs(rin[0])

    patterns = []
    if not bypass:
        for index in range(1 << p):
            is_valid = bool(out["valid"][0, index])
            degree = int(out["degree"][0, index])
            corrections = []
            if is_valid:
                for u in range(degree):
                    corrections.append((int(out["roots"][0, index, u]), int(out["values"][0, index, u])))
                corrections.sort(reverse=True)
            patterns.append(
                Pattern(
                    index=index,
                    valid=is_valid,
                    degree=degree,
                    corrections=corrections,
                    metric=int(out["metric"][0, index]) if is_valid else None,
                    flips=[int(out["lrb"][0, q]) for q in range(p) if index >> q & 1],
                )
            )
    any_valid = bool(out["any_valid"][0]) and not bypass
    result = WordResult(
        y0=[int(x) for x in out["y0"][0]],
        syndromes=[int(x) for x in out["base"][0]],
        lrbs=[(int(pos), int(reliability[pos])) for pos in out["lrb"][0]],
        bypass=bypass,
        patterns=patterns,
        best=int(out["best"][0]) if any_valid else None,
        decision=[int(x) for x in gf.bits_to_symbols(out["decided"][0])],
        w=[int(x) for x in out["extrinsic"][0]],
        failed=bool(out["failed"][0]),
    )
    if check and not bypass:
        _check_with_galois(result, mode)
    return result


_RS_CACHE = {}


def _galois_code(r):
    if r not in _RS_CACHE:
        import galois
        field_class = gf.galois_field()
        _RS_CACHE[r] = galois.ReedSolomon(gf.ORDER, gf.ORDER - r, field=field_class, alpha=field_class(2), c=1)
    return _RS_CACHE[r]


def _check_with_galois(result, mode):
    """Decode every test pattern again with galois and compare.

    galois decodes the shortened word as if the missing leading symbols were
    zero and may place a correction there, then drop it from the returned word.
    We therefore accept a galois result only when it is a codeword of the
    shortened code within t symbols of Z_l, and treat anything else as a
    decoding failure. A bounded-distance decoder has at most one such answer,
    so validity and the corrected word must then match exactly.
    """
    n, r = mode.n, mode.r
    t = (r - 1) // 2
    rs = _galois_code(r)
    field_class = rs.field
    y0 = np.array(result.y0)
    words = []
    for pattern in result.patterns:
        z = y0.copy()
        for pos in pattern.flips:
            z[pos // BITS] ^= 1 << (pos % BITS)
        words.append(z)
    words = np.array(words)
    decoded, errors = rs.decode(field_class(words), output="codeword", errors=True)
    decoded = np.array(decoded, dtype=np.int64)
    errors = np.atleast_1d(np.array(errors))

    for pattern, z, corrected, count in zip(result.patterns, words, decoded, errors):
        distance = int((corrected != z).sum())
        accepted = (
            count >= 0
            and distance <= t
            and not rs.detect(field_class(corrected))
            and not gf.syndromes(corrected, r).any()
        )
        if pattern.valid != accepted:
            raise AssertionError(f"pattern {pattern.index}: model valid={pattern.valid}, galois valid={accepted}")
        if not pattern.valid:
            continue
        candidate = z.copy()
        for degree, value in pattern.corrections:
            candidate[n - 1 - degree] ^= value
        if gf.syndromes(candidate, r).any():
            raise AssertionError(f"pattern {pattern.index}: candidate has nonzero syndromes")
        if not np.array_equal(candidate, corrected):
            raise AssertionError(f"pattern {pattern.index}: candidate differs from galois")


# Frame decoding

@dataclass
class FrameResult:
    decision: np.ndarray
    hi_used: int
    converged: bool
    failed: int
    failed_words: list
    w_dumps: list
    decision_dumps: list
    rin_dumps: list
    failed_dumps: list


def frame_syndromes_zero(decision, r):
    decision = np.asarray(decision)
    return not gf.syndromes(decision, r).any() and not gf.syndromes(decision.T, r).any()


def decode_frame(samples, mode):
    """Run half-iterations on an n x n x 6 array of channel samples."""
    mode.check()
    n, r, p = mode.n, mode.r, mode.p
    samples = np.asarray(samples, dtype=np.int64)
    if samples.shape != (n, n, BITS):
        raise ValueError(f"samples must be {n} x {n} x 6")
    if samples.min() < SAMPLE_MIN or samples.max() > SAMPLE_MAX:
        raise ValueError("samples outside -16..15")

    extrinsic = np.zeros((n, n, BITS), dtype=np.int64)
    w_dumps, decision_dumps, rin_dumps, failed_dumps = [], [], [], []
    converged = False
    for h in range(1, mode.cap + 1):
        rin = soft_input(samples, extrinsic, mode.alpha[h - 1])
        columns = h % 2 == 0
        layout = rin.transpose(1, 0, 2) if columns else rin
        out = decode_words(layout.reshape(n, n * BITS), n, r, p, mode.beta[h - 1], mode.bypass_en, mode.bypass_thr)
        extrinsic = out["extrinsic"].reshape(n, n, BITS)
        decision = gf.bits_to_symbols(out["decided"]).reshape(n, n)
        if columns:
            extrinsic = extrinsic.transpose(1, 0, 2)
            decision = decision.T
        extrinsic = np.ascontiguousarray(extrinsic)
        decision = np.ascontiguousarray(decision)
        failed_words = [int(x) for x in np.flatnonzero(out["failed"])]

        rin_dumps.append(rin)
        w_dumps.append(extrinsic)
        decision_dumps.append(decision)
        failed_dumps.append(failed_words)
        converged = not failed_words and frame_syndromes_zero(decision, r)
        if mode.early_stop and converged:
            break

    return FrameResult(
        decision=decision,
        hi_used=h,
        converged=converged,
        failed=len(failed_words),
        failed_words=failed_words,
        w_dumps=w_dumps,
        decision_dumps=decision_dumps,
        rin_dumps=rin_dumps,
        failed_dumps=failed_dumps,
    )


# Stream formats

SAMPLES_PER_BEAT = 12
SAMPLE_BITS = 5


def input_beats(n):
    return (n * n + 1) // 2


def pack_input(samples, n):
    """Beats (tuser, tlast, tdata) of one input frame."""
    flat = np.asarray(samples, dtype=np.int64).reshape(-1)
    if flat.size != n * n * BITS:
        raise ValueError("sample count does not match n")
    count = input_beats(n)
    padded = np.zeros(count * SAMPLES_PER_BEAT, dtype=np.int64)
    padded[: flat.size] = flat
    beats = []
    for t in range(count):
        data = 0
        for u in range(SAMPLES_PER_BEAT):
            data |= (int(padded[SAMPLES_PER_BEAT * t + u]) & 0x1F) << (SAMPLE_BITS * u)
        beats.append((int(t == 0), int(t == count - 1), data))
    return beats


def split_frames(stream, count):
    """The beats of each of count frames, in order, as the input takes them from one stream.

    Before a frame opens, beats without tuser are discarded whatever their tlast. A
    frame opens with a beat that has tuser and runs up to a beat with tlast, which it
    includes, or up to the next beat with tuser, which it leaves for the next frame.
    Raises ValueError when the stream holds fewer frames, or when beats are left that
    no job would take, because the input would wait for them forever.
    """
    frames = []
    position = 0
    for _ in range(count):
        while position < len(stream) and not stream[position][0]:
            position += 1
        if position >= len(stream):
            raise ValueError("the stream holds fewer frames than jobs")
        beats = [stream[position]]
        position += 1
        while not beats[-1][1] and position < len(stream) and not stream[position][0]:
            beats.append(stream[position])
            position += 1
        if not beats[-1][1] and position >= len(stream):
            raise ValueError("the last frame never closes")
        frames.append(beats)
    if position < len(stream):
        raise ValueError("beats are left after the last frame")
    return frames


def unpack_input(beats, n):
    """(samples n x n x 6, length_error) from the beats of one frame.

    An early tlast leaves the rest of the frame at zero. Beats past the
    expected count are dropped up to tlast. Either case flags a length error,
    as does a beat list that ends without tlast, which is a frame closed by the
    next frame's tuser beat.
    """
    count = input_beats(n)
    flat = np.zeros(count * SAMPLES_PER_BEAT, dtype=np.int64)
    length_error = False
    seen_last = False
    for t, (_, tlast, data) in enumerate(beats):
        if t < count:
            for u in range(SAMPLES_PER_BEAT):
                field_value = (data >> (SAMPLE_BITS * u)) & 0x1F
                flat[SAMPLES_PER_BEAT * t + u] = field_value - 32 if field_value & 0x10 else field_value
        if tlast:
            length_error = t != count - 1
            seen_last = True
            break
    if not seen_last:
        length_error = True
    return flat[: n * n * BITS].reshape(n, n, BITS), length_error


def status_word(tag, hi_used, converged, aborted, len_err, failed):
    return (
        (tag & 0xFF)
        | (hi_used & 0x1F) << 8
        | int(bool(converged)) << 13
        | int(bool(aborted)) << 14
        | int(bool(len_err)) << 15
        | (failed & 0x3F) << 16
        | 1 << 31
    )


def pack_output(decision, n, r, status):
    """Data beats of the information symbols, then the status beat."""
    k = n - r
    info = np.asarray(decision, dtype=np.int64)[:k, :k].reshape(-1)
    stream = 0
    for q, symbol in enumerate(info):
        stream |= int(symbol) << (BITS * q)
    data_beats = (BITS * k * k + 63) // 64
    beats = [(0, 0, (stream >> (64 * t)) & ((1 << 64) - 1)) for t in range(data_beats)]
    beats.append((1, 1, (status & 0xFFFFFFFF) | 1 << 31 | (n & 0x3F) << 32 | (k & 0x3F) << 40))
    return beats


def unpack_output(beats, n, r):
    """(information symbols k x k, status word) from the beats of one job."""
    k = n - r
    stream = 0
    for t, (_, _, data) in enumerate(beats[:-1]):
        stream |= data << (64 * t)
    info = np.array([(stream >> (BITS * q)) & 0x3F for q in range(k * k)], dtype=np.int64)
    return info.reshape(k, k), beats[-1][2] & 0xFFFFFFFF
