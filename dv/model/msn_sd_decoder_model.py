from __future__ import annotations

import argparse
from dataclasses import dataclass

import numpy as np

import msn_model as mm
import msn_sd_channel as ch

# CONSTANTS
N = mm.SD_N
BCH_N = N - 1
PARITY_BIT = N - 1
SOFT_MAX = 15  # 5-bit soft value
EXT_MAX = 15  # 5-bit extrinsic
METRIC_W = 7
LRP = 4
PATTERNS = 1 << LRP
T = 2
SCALE_SHIFT = 4
ALPHA = (0, 4, 6, 8, 10, 12)  # sixteenths, applied to the extrinsic of the previous half-iteration
BETA = (2, 3, 4, 5, 6, 7)  # extrinsic magnitude of a bit without a competitor
HALF_ITERATIONS = len(ALPHA)
COLUMNS, ROWS = 0, 1
ORDER = (COLUMNS, ROWS) * (HALF_ITERATIONS // 2)
NO_POSITION = -1
NO_METRIC = 1 << METRIC_W


# GF(2^8)
GF_M = 8
GF_ORDER = (1 << GF_M) - 1
GF_POLY = 0x11D


def _gf_tables() -> tuple[np.ndarray, np.ndarray]:
    exp = np.zeros(2 * GF_ORDER, dtype=np.int64)
    log = np.zeros(GF_ORDER + 1, dtype=np.int64)
    value = 1
    for i in range(GF_ORDER):
        exp[i] = value
        log[value] = i
        value <<= 1
        if value >> GF_M:
            value ^= GF_POLY
    exp[GF_ORDER:] = exp[:GF_ORDER]
    return exp, log


GF_EXP, GF_LOG = _gf_tables()


def gf_mul(a: np.ndarray, b: np.ndarray) -> np.ndarray:
    product = GF_EXP[GF_LOG[a] + GF_LOG[b]]
    return np.where((a == 0) | (b == 0), 0, product)


def gf_inv(a: np.ndarray) -> np.ndarray:
    return np.where(a == 0, 0, GF_EXP[(GF_ORDER - GF_LOG[a]) % GF_ORDER])


def _quadratic_roots() -> np.ndarray:
    """For each c, the smaller root z of z^2 + z = c, or -1 when there is none."""
    z = np.arange(GF_ORDER + 1)
    value = gf_mul(z, z) ^ z
    roots = np.full(GF_ORDER + 1, -1, dtype=np.int64)
    for root in z[::-1]:
        roots[value[root]] = root
    return roots


QUAD_ROOT = _quadratic_roots()

# alpha^e and alpha^3e for the bit at position s, e = 254 - s
_EXPONENT = BCH_N - 1 - np.arange(BCH_N)
POWER1 = GF_EXP[_EXPONENT % GF_ORDER]
POWER3 = GF_EXP[(3 * _EXPONENT) % GF_ORDER]


# SYNDROMES
def syndromes(words: np.ndarray) -> tuple[np.ndarray, np.ndarray, np.ndarray]:
    """S1, S3 of the BCH part and the parity over all 256 bits, per row of words."""
    words = np.asarray(words, dtype=np.int64)
    body = words[..., :BCH_N]
    s1 = np.bitwise_xor.reduce(body * POWER1, axis=-1)
    s3 = np.bitwise_xor.reduce(body * POWER3, axis=-1)
    return s1, s3, words.sum(axis=-1) & 1


def position_syndromes(position: np.ndarray) -> tuple[np.ndarray, np.ndarray]:
    """Contribution of one bit to S1 and S3. The parity bit and NO_POSITION add nothing."""
    inside = (position >= 0) & (position < BCH_N)
    index = np.where(inside, position, 0)
    return np.where(inside, POWER1[index], 0), np.where(inside, POWER3[index], 0)


# ALGEBRAIC DECODE
def algebraic_decode(s1: np.ndarray, s3: np.ndarray, parity: np.ndarray
                     ) -> tuple[np.ndarray, np.ndarray]:
    """Closed-form t = 2 decode of the extended code. Returns success and up to three
    positions to flip (NO_POSITION where unused), the parity bit last."""
    s1 = np.asarray(s1, dtype=np.int64)
    s3 = np.asarray(s3, dtype=np.int64)
    parity = np.asarray(parity, dtype=np.int64)
    cube = gf_mul(gf_mul(s1, s1), s1)

    # error count of the BCH part
    none = (s1 == 0) & (s3 == 0)
    single = (s1 != 0) & (s3 == cube)
    double = (s1 != 0) & (s3 != cube)

    # locators X1 = S1 z, X2 = S1 (z + 1) with z^2 + z = (S3 + S1^3) / S1^3
    c = gf_mul(s3 ^ cube, gf_inv(cube))
    z = QUAD_ROOT[c]
    double &= z >= 0
    z = np.where(z >= 0, z, 0)
    x1 = np.where(double, gf_mul(s1, z), s1)
    x2 = gf_mul(s1, z ^ 1)

    count = np.where(none, 0, np.where(single, 1, 2))
    ok = none | single | double
    extra = (parity ^ (count & 1)).astype(bool)
    ok &= count + extra <= T

    def to_position(x: np.ndarray) -> np.ndarray:
        return BCH_N - 1 - GF_LOG[np.where(x == 0, 1, x)]

    positions = np.full(s1.shape + (T + 1,), NO_POSITION, dtype=np.int64)
    positions[..., 0] = np.where(ok & (count >= 1), to_position(x1), NO_POSITION)
    positions[..., 1] = np.where(ok & (count == 2), to_position(x2), NO_POSITION)
    positions[..., 2] = np.where(ok & extra, PARITY_BIT, NO_POSITION)
    return ok, positions


def decode_words(words: np.ndarray) -> tuple[np.ndarray, np.ndarray]:
    """Hard t = 2 decode of rows of 256 bits: success and the corrected rows."""
    words = np.atleast_2d(np.asarray(words, dtype=np.uint8))
    ok, positions = algebraic_decode(*syndromes(words))
    out = words.copy()
    lanes = np.arange(words.shape[0])
    for k in range(T + 1):
        hit = ok & (positions[:, k] >= 0)
        out[lanes[hit], positions[hit, k]] ^= 1
    return ok, out


# FIXED POINT
def scale(extrinsic: np.ndarray, alpha: int) -> np.ndarray:
    """alpha/16 times the extrinsic, rounded half away from zero."""
    extrinsic = np.asarray(extrinsic, dtype=np.int32)
    magnitude = (alpha * np.abs(extrinsic) + (1 << (SCALE_SHIFT - 1))) >> SCALE_SHIFT
    return np.where(extrinsic < 0, -magnitude, magnitude).astype(np.int16)


def soft_input(channel: np.ndarray, extrinsic: np.ndarray, alpha: int) -> np.ndarray:
    return np.clip(channel + scale(extrinsic, alpha), -SOFT_MAX, SOFT_MAX).astype(np.int16)


# COMPONENT DECODE
@dataclass
class HalfResult:
    soft: np.ndarray  # (lines, 256) input of the half-iteration
    decision: np.ndarray  # (lines, 256) decided bits
    extrinsic: np.ndarray  # (lines, 256)
    found: np.ndarray  # (lines,) at least one test pattern decoded
    hard: np.ndarray  # (lines, 256) hard decisions of the input
    lrp: np.ndarray  # (lines, 4) least reliable positions, least reliable first
    ok: np.ndarray  # (lines, 16) test pattern decoded
    flips: np.ndarray  # (lines, 16, 256) candidate differs from the hard decisions
    metric: np.ndarray  # (lines, 16)


def least_reliable(magnitude: np.ndarray) -> np.ndarray:
    """The four smallest magnitudes per line, the lower position first among equals."""
    key = magnitude.astype(np.int32) * N + np.arange(N)[None, :]
    # the keys are distinct, so taking the smallest four times gives the order of a full sort
    lane = np.arange(key.shape[0])
    out = np.empty((key.shape[0], LRP), dtype=np.intp)
    for k in range(LRP):
        out[:, k] = np.argmin(key, axis=1)
        key[lane, out[:, k]] = np.iinfo(np.int32).max
    return out


def candidate_flips(lrp: np.ndarray, pattern_bits: np.ndarray, corrections: np.ndarray
                    ) -> np.ndarray:
    """(lines, 16, 256): where each candidate differs from the hard decisions."""
    lines = lrp.shape[0]
    # the last element collects unused slots
    flat = np.zeros(lines * PATTERNS * N + 1, dtype=bool)
    row = (np.arange(lines * PATTERNS) * N).reshape(lines, PATTERNS)
    for k in range(LRP):
        flat[np.where(pattern_bits[None, :, k], row + lrp[:, k:k + 1], flat.size - 1)] ^= True
    for k in range(T + 1):
        column = corrections[:, :, k]
        flat[np.where(column >= 0, row + column, flat.size - 1)] ^= True
    return flat[:-1].reshape(lines, PATTERNS, N)


def decode_lines(soft: np.ndarray, beta: int) -> HalfResult:
    """Chase-Pyndiah decode of every line (row of soft) for one half-iteration."""
    soft = np.asarray(soft, dtype=np.int16)
    lines = soft.shape[0]
    lane = np.arange(lines)[:, None]
    hard = (soft < 0).astype(np.uint8)
    magnitude = np.abs(soft).astype(np.int32)

    # test patterns: bit k of pattern j flips the k-th least reliable position
    lrp = least_reliable(magnitude)
    pattern_bits = ((np.arange(PATTERNS)[:, None] >> np.arange(LRP)[None, :]) & 1).astype(bool)
    s1, s3, parity = syndromes(hard)
    p1, p3 = position_syndromes(lrp)
    t1 = np.zeros((lines, PATTERNS), dtype=np.int64)
    t3 = np.zeros_like(t1)
    for k in range(LRP):
        t1 ^= np.where(pattern_bits[None, :, k], p1[:, k:k + 1], 0)
        t3 ^= np.where(pattern_bits[None, :, k], p3[:, k:k + 1], 0)
    t1 ^= s1[:, None]
    t3 ^= s3[:, None]
    tparity = parity[:, None] ^ (pattern_bits.sum(axis=1)[None, :] & 1)

    ok, corrections = algebraic_decode(t1, t3, tparity)

    # candidates as flips against the hard decisions
    flips = candidate_flips(lrp, pattern_bits, corrections)
    # The metric adds the magnitudes at the test positions and at the corrections, less twice
    # those of a correction that undoes a test flip. The test positions of a line are distinct,
    # and so are the corrections of a candidate.
    rows = lane * N
    used = corrections >= 0
    test_magnitude = magnitude.reshape(-1)[rows + lrp]
    correction_magnitude = np.where(used, magnitude.reshape(-1)[rows[:, :, None] + np.where(
        used, corrections, 0)], 0)
    undone = (corrections[:, :, :, None] == lrp[:, None, None, :]) & pattern_bits[None, :, None, :]
    metric = (pattern_bits[None, :, :] * test_magnitude[:, None, :]).sum(axis=2, dtype=np.int64)
    metric += correction_magnitude.sum(axis=2, dtype=np.int64)
    metric -= 2 * (undone * test_magnitude[:, None, None, :]).sum(axis=(2, 3), dtype=np.int64)
    metric = np.where(ok, metric, NO_METRIC)

    # decision, lowest pattern among equal metrics
    best = np.argmin(metric, axis=1)
    found = ok.any(axis=1)
    best_metric = metric[lane[:, 0], best]
    best_flips = flips[lane[:, 0], best] & found[:, None]
    decision = hard ^ best_flips.astype(np.uint8)

    # competitor per bit
    # A candidate differs from the decision only at a test position or a correction, so the
    # competitors are found at those positions alone and every other bit has none.
    columns = np.concatenate([lrp, corrections.reshape(lines, PATTERNS * (T + 1))], axis=1)
    at = np.where(columns >= 0, columns, 0)
    candidate_rows = (lane * PATTERNS + np.arange(PATTERNS)[None, :]) * N
    differs = (flips.reshape(-1)[candidate_rows[:, :, None] + at[:, None, :]]
               ^ best_flips.reshape(-1)[rows + at][:, None, :])
    found_at = np.where(differs & ok[:, :, None], metric[:, :, None], NO_METRIC).min(axis=1)
    competitor = np.full((lines, N + 1), NO_METRIC, dtype=found_at.dtype)
    competitor[lane, np.where(columns >= 0, columns, N)] = found_at
    competitor = competitor[:, :N]
    sign = 1 - 2 * decision.astype(np.int32)
    with_competitor = sign * (competitor - best_metric[:, None]) - soft
    extrinsic = np.where(competitor < NO_METRIC, with_competitor, beta * sign)
    extrinsic = np.where(found[:, None], extrinsic, 0)
    extrinsic = np.clip(extrinsic, -EXT_MAX, EXT_MAX).astype(np.int16)
    return HalfResult(soft, decision, extrinsic, found, hard, lrp, ok, flips, metric)


# BLOCK DECODE
@dataclass
class BlockResult:
    bits: np.ndarray  # (256, 256) final hard decisions
    corrected_ones: int
    corrected_zeros: int
    uncorrectable: bool


def block_clean(bits: np.ndarray) -> bool:
    for lines in (bits, bits.T):
        s1, s3, parity = syndromes(lines)
        if s1.any() or s3.any() or parity.any():
            return False
    return True


def decode_block(samples: np.ndarray, trace: list | None = None) -> BlockResult:
    """Six half-iterations over the 256 x 256 samples of a block. With trace, the HalfResult
    of every half-iteration is appended, its lines in the order they were decoded."""
    samples = np.asarray(samples, dtype=np.uint8).reshape(N, N)
    channel = ch.channel_values(samples)
    extrinsic = np.zeros((N, N), dtype=np.int16)
    decision = None
    for half, direction in enumerate(ORDER):
        soft = soft_input(channel, extrinsic, ALPHA[half])
        result = decode_lines(soft.T if direction == COLUMNS else soft, BETA[half])
        if trace is not None:
            trace.append(result)
        extrinsic = result.extrinsic.T if direction == COLUMNS else result.extrinsic
        decision = result.decision.T if direction == COLUMNS else result.decision

    received = ch.hard_bits(samples)
    ones = int(np.count_nonzero(received & (decision ^ 1)))
    zeros = int(np.count_nonzero((received ^ 1) & decision))
    return BlockResult(decision, ones, zeros, not block_clean(decision))


# SCHEDULE
# Cycles of the decoder's own frame starts, ticks and block output (specification, SD decoder,
# Schedule, output and latency). Loss and reset are left to the receive model.
TICK_DELAY = 24  # D_T, from the next frame start to the tick of a block
SPACING_DECODED = 112  # after the tick of a decoded or missing block
SPACING_PASSED = 80  # after the tick of a block passed on undecoded
OVERRUN_SPACING = 124  # a closer frame start is an overrun
OUTPUT_DELAY = 416  # from the frame start to the first output beat
OUTPUT_AFTER_TICK = 105  # from the tick of the next block to the first output beat
BEATS = N // 8


@dataclass
class BlockTiming:
    start: int  # f(n)
    passed: bool  # overrun, passed on undecoded
    tick: int | None  # t(n), once the next frame start is known
    output: int | None  # cycle of the first output beat


FULL_RATE = (1, 1)  # line words per cycles
PACE_200G = (285, 352)


def line_frame_starts(segments) -> list[int]:
    """Cycles of the line words holding the frame starts, each segment (frames, words, cycles)
    paced from the word after the last frame start of the segment before, as the testbench
    paces its line."""
    frame_samples = mm.HDR_W + N * N
    starts, cycle, credit, word, frame = [], 0, 0, 0, 0
    for frames, step, period in segments:
        for _ in range(frames):
            first = frame * frame_samples // mm.SD_LINE_W
            while word <= first:
                credit += step
                if credit >= period:
                    credit -= period
                    if word == first:
                        starts.append(cycle)
                    word += 1
                cycle += 1
            frame += 1
    return starts


def overruns(starts: list[int]) -> list[bool]:
    """The first frame start after a reset is never an overrun."""
    return [n > 0 and starts[n] - starts[n - 1] < OVERRUN_SPACING for n in range(len(starts))]


def tick_times(starts: list[int], passed: list[bool], last_tick: int | None = None,
               last_passed: bool = False) -> list[int]:
    """t(n) = max(f(n+1) + D_T, t(n-1) + P(n-1)) for every block whose next frame start is
    known. last_tick is the tick before block 0, if any, and last_passed tells whether its
    block was passed."""
    ticks = []
    for n in range(len(starts) - 1):
        tick = starts[n + 1] + TICK_DELAY
        if last_tick is not None:
            tick = max(tick, last_tick + (SPACING_PASSED if last_passed else SPACING_DECODED))
        ticks.append(tick)
        last_tick, last_passed = tick, passed[n]
    return ticks


def schedule(starts: list[int]) -> list[BlockTiming]:
    """Frame starts after a reset on a line without loss: whether each block is decoded, its
    tick and the cycle in which its first beat leaves, max(f(n) + 416, t(n+1) + 105)."""
    passed = overruns(starts)
    ticks = tick_times(starts, passed)
    out = []
    for n, start in enumerate(starts):
        tick = ticks[n] if n < len(ticks) else None
        output = None
        if n + 1 < len(ticks):
            output = max(start + OUTPUT_DELAY, ticks[n + 1] + OUTPUT_AFTER_TICK)
        out.append(BlockTiming(start, passed[n], tick, output))
    return out


# ERROR RATES
def measure(ebn0_db: float, blocks: int, seed: int) -> dict:
    rng = np.random.default_rng(seed)
    received_errors = output_errors = uncorrectable = 0
    for _ in range(blocks):
        block = mm.sd_encode(rng.integers(0, 2, (mm.SD_K, mm.SD_K), dtype=np.uint8))
        samples = ch.transmit(block, rng, ebn0_db=ebn0_db)
        result = decode_block(samples)
        received_errors += int(np.count_nonzero(ch.hard_bits(samples) != block))
        output_errors += int(np.count_nonzero(result.bits != block))
        uncorrectable += result.uncorrectable
    bits = blocks * N * N
    return {"ebn0_db": ebn0_db, "input_ber": received_errors / bits,
            "output_ber": output_errors / bits, "output_errors": output_errors,
            "uncorrectable": uncorrectable, "blocks": blocks}


def main() -> None:
    ap = argparse.ArgumentParser(description="SD decoder bit error rates on the AWGN channel.")
    ap.add_argument("ebn0_db", type=float, nargs="+")
    ap.add_argument("--blocks", type=int, default=20)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    for ebn0_db in args.ebn0_db:
        r = measure(ebn0_db, args.blocks, args.seed)
        print(f"Eb/N0 {r['ebn0_db']:.2f} dB: input BER {r['input_ber']:.2e}, "
              f"output BER {r['output_ber']:.2e} ({r['output_errors']} bits), "
              f"{r['uncorrectable']} of {r['blocks']} blocks uncorrectable")


if __name__ == "__main__":
    main()
