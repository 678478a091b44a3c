import math
import os
import time

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import galois
import numba
import numpy as np
import pytest

import msn_model as mm
import msn_sd_channel as ch
import msn_sd_decoder_model as dm

# galois decodes batches in numba threads, which stall for minutes on a loaded machine
numba.set_num_threads(1)

WATERFALL_DB = 4.35  # decodes succeed and fail in about equal numbers
CLEAN_DB = 5.0
BEYOND_DB = 3.0
CHECKED_LINES = 8  # per half-iteration, against the line reference


@pytest.fixture(scope="module")
def sd_code():
    field = galois.GF(2**8, irreducible_poly="x^8 + x^4 + x^3 + x^2 + 1")
    code = galois.BCH(255, 239, extension_field=field)
    assert int(code.generator_poly) == mm.SD_GEN_POLY
    return code


def encoded_block(rng: np.random.Generator) -> np.ndarray:
    return mm.sd_encode(rng.integers(0, 2, (mm.SD_K, mm.SD_K), dtype=np.uint8))


def reliable_samples(block: np.ndarray) -> np.ndarray:
    return ((block.astype(np.uint8) << 2) | 3).astype(np.uint8)


# INDEPENDENT REFERENCES
def galois_decode(code, words: np.ndarray) -> tuple[np.ndarray, np.ndarray]:
    """Extended BCH(256,239) decode: galois corrects the first 255 bits, then the parity bit is
    flipped when the overall parity still fails, and more than two flips in all is a failure."""
    words = np.asarray(words, dtype=np.uint8)
    decoded, errors = code.decode(words[:, :dm.BCH_N], output="codeword", errors=True)
    decoded = np.asarray(decoded, dtype=np.uint8)
    errors = np.asarray(errors, dtype=np.int64)
    extra = (words.sum(axis=1, dtype=np.int64) + errors) & 1
    ok = (errors >= 0) & (errors + extra <= dm.T)
    out = np.concatenate([decoded, (words[:, dm.PARITY_BIT] ^ extra)[:, None]], axis=1)
    return ok, out.astype(np.uint8)


def reference_line(code, soft: np.ndarray, beta: int) -> tuple[list, list]:
    """One Chase-Pyndiah line decode, written out position by position."""
    soft = [int(v) for v in soft]
    hard = [1 if v < 0 else 0 for v in soft]
    magnitude = [abs(v) for v in soft]
    lrp = sorted(range(dm.N), key=lambda i: (magnitude[i], i))[:dm.LRP]
    words = []
    for j in range(dm.PATTERNS):
        word = list(hard)
        for k in range(dm.LRP):
            if (j >> k) & 1:
                word[lrp[k]] ^= 1
        words.append(word)
    ok, decoded = galois_decode(code, np.array(words))

    candidates = []
    for j in range(dm.PATTERNS):
        if ok[j]:
            metric = sum(magnitude[i] for i in range(dm.N) if decoded[j][i] != hard[i])
            candidates.append((metric, j, decoded[j].tolist()))
    if not candidates:
        return hard, [0] * dm.N

    best_metric, _, decision = min(candidates)
    extrinsic = []
    for i in range(dm.N):
        sign = 1 - 2 * decision[i]
        competitors = [m for m, _, c in candidates if c[i] != decision[i]]
        if competitors:
            value = sign * (min(competitors) - best_metric) - soft[i]
        else:
            value = beta * sign
        extrinsic.append(max(-dm.EXT_MAX, min(dm.EXT_MAX, value)))
    return decision, extrinsic


def reference_soft(samples: np.ndarray, extrinsic: np.ndarray, alpha: int) -> np.ndarray:
    sign = np.where(samples & 4, -1, 1)
    channel = sign * (2 * (samples & 3).astype(np.int32) + 1)
    scaled = np.sign(extrinsic) * ((alpha * np.abs(extrinsic.astype(np.int32)) + 8) // 16)
    return np.clip(channel + scaled, -15, 15)


# ALGEBRAIC DECODE
def test_closed_form_against_galois(sd_code):
    rng = np.random.default_rng(21)
    words = []
    for errors in range(5):
        for _ in range(60):
            info = rng.integers(0, 2, (1, mm.SD_K), dtype=np.uint8)
            word = np.asarray(sd_code.encode(info), dtype=np.uint8)[0]
            word = np.append(word, word.sum() & 1)
            word[rng.choice(dm.N, errors, replace=False)] ^= 1
            words.append(word)
    words = np.array(words)
    words[:8, dm.PARITY_BIT] ^= 1  # the parity bit alone
    ok, out = dm.decode_words(words)
    want_ok, want = galois_decode(sd_code, words)
    assert np.array_equal(ok, want_ok)
    assert np.array_equal(out[ok], want[ok])
    assert np.array_equal(out[~ok], words[~ok])
    assert ok[:180].all() and not ok[180:240].any()  # up to two errors decode, three never do


def test_quadratic_table():
    z = np.arange(256)
    c = dm.gf_mul(z, z) ^ z
    roots = dm.QUAD_ROOT[c]
    assert np.array_equal(dm.gf_mul(roots, roots) ^ roots, c)
    assert (dm.QUAD_ROOT >= 0).sum() == 128  # half the field has trace 0


def test_every_decode_of_a_block(sd_code):
    rng = np.random.default_rng(5)
    block = encoded_block(rng)
    samples = ch.transmit(block, rng, ebn0_db=WATERFALL_DB)
    trace = []
    dm.decode_block(samples, trace)
    assert len(trace) == dm.HALF_ITERATIONS

    extrinsic = np.zeros((dm.N, dm.N), dtype=np.int16)
    outcomes = set()
    for half, result in enumerate(trace):
        columns = dm.ORDER[half] == dm.COLUMNS
        soft = reference_soft(samples, extrinsic, dm.ALPHA[half])
        lines = soft.T if columns else soft
        assert np.array_equal(result.soft, lines)

        # every test word of the half-iteration through galois
        positions = np.broadcast_to(np.arange(dm.N), lines.shape)
        lrp = np.lexsort((positions, np.abs(lines)), axis=1)[:, :dm.LRP]
        assert np.array_equal(result.lrp, lrp)
        hard = (lines < 0).astype(np.uint8)
        words = np.repeat(hard[:, None, :], dm.PATTERNS, axis=1)
        for j in range(dm.PATTERNS):
            for k in range(dm.LRP):
                if (j >> k) & 1:
                    words[np.arange(dm.N), j, lrp[:, k]] ^= 1
        ok, decoded = galois_decode(sd_code, words.reshape(-1, dm.N))
        ok = ok.reshape(dm.N, dm.PATTERNS)
        assert np.array_equal(result.ok, ok)
        candidates = (hard[:, None, :] ^ result.flips).reshape(-1, dm.N)
        assert np.array_equal(candidates[ok.ravel()], decoded[ok.ravel()])
        outcomes.update(ok.sum(axis=1).tolist())

        # whole lines against the reference: failing, corrected and random ones
        failing = np.flatnonzero(~result.found)
        corrected = np.flatnonzero((result.decision != hard).any(axis=1))
        chosen = np.concatenate([failing[:2], corrected[:2],
                                 rng.choice(dm.N, CHECKED_LINES - 4, replace=False)])
        for line in chosen:
            decision, line_extrinsic = reference_line(sd_code, lines[line], dm.BETA[half])
            assert result.decision[line].tolist() == decision
            assert result.extrinsic[line].tolist() == line_extrinsic
        extrinsic = result.extrinsic.T if columns else result.extrinsic
    assert 0 in outcomes and max(outcomes) > dm.PATTERNS // 2


def test_least_reliable_tie_rule():
    magnitude = np.full((1, dm.N), 9)
    magnitude[0, [200, 7, 100, 50, 3]] = [2, 4, 2, 4, 4]
    assert dm.least_reliable(magnitude)[0].tolist() == [100, 200, 3, 7]


# FIXED POINT
def test_scale_rounds_half_away_from_zero():
    assert dm.scale(np.array([15, -15, 1, -1, 2, -2, 0]), 8).tolist() == [8, -8, 1, -1, 1, -1, 0]
    assert dm.scale(np.array([15, -15, 3, -3]), 12).tolist() == [11, -11, 2, -2]
    assert dm.scale(np.array([1, -1]), 4).tolist() == [0, 0]
    soft = dm.soft_input(np.array([7, -7, 7]), np.array([15, -15, -15]), 12)
    assert soft.tolist() == [15, -15, -4]


def test_constants():
    assert dm.ORDER == (dm.COLUMNS, dm.ROWS) * 3
    assert dm.ALPHA[0] == 0
    assert list(dm.ALPHA) == sorted(dm.ALPHA) and list(dm.BETA) == sorted(dm.BETA)
    assert max(dm.BETA) <= dm.EXT_MAX
    # a candidate differs from the hard decisions in at most 4 + 3 positions
    assert (dm.LRP + dm.T + 1) * dm.SOFT_MAX < dm.NO_METRIC


# BLOCK DECODE
def test_clean_block():
    rng = np.random.default_rng(1)
    block = encoded_block(rng)
    levels = rng.integers(0, 4, block.shape, dtype=np.uint8)
    for samples in (reliable_samples(block), reliable_samples(block) & (4 | levels)):
        result = dm.decode_block(samples)
        assert np.array_equal(result.bits, block)
        assert (result.corrected_ones, result.corrected_zeros) == (0, 0)
        assert not result.uncorrectable


def test_directed_errors_counted_by_direction():
    rng = np.random.default_rng(2)
    block = encoded_block(rng)
    samples = reliable_samples(block)
    ones = np.argwhere(block == 0)[rng.choice(int((block == 0).sum()), 40, replace=False)]
    zeros = np.argwhere(block == 1)[rng.choice(int((block == 1).sum()), 25, replace=False)]
    for r, c in ones:
        samples[r, c] = 4 | rng.integers(0, 2)  # received 1, weak
    for r, c in zeros:
        samples[r, c] = rng.integers(0, 2)  # received 0, weak
    result = dm.decode_block(samples)
    assert np.array_equal(result.bits, block)
    assert (result.corrected_ones, result.corrected_zeros) == (40, 25)
    assert not result.uncorrectable


def test_correctable_noise():
    rng = np.random.default_rng(3)
    for _ in range(4):
        block = encoded_block(rng)
        samples = ch.transmit(block, rng, ebn0_db=CLEAN_DB)
        received = ch.hard_bits(samples)
        assert (received != block).sum() > 300
        result = dm.decode_block(samples)
        assert np.array_equal(result.bits, block)
        assert not result.uncorrectable
        assert result.corrected_ones == int(((received == 1) & (block == 0)).sum())
        assert result.corrected_zeros == int(((received == 0) & (block == 1)).sum())


def test_beyond_correction_is_flagged():
    rng = np.random.default_rng(4)
    for _ in range(3):
        block = encoded_block(rng)
        samples = ch.transmit(block, rng, ebn0_db=BEYOND_DB)
        result = dm.decode_block(samples)
        assert result.uncorrectable
        assert not dm.block_clean(result.bits)
        received = ch.hard_bits(samples)
        assert result.corrected_ones == int(((received == 1) & (result.bits == 0)).sum())
        assert result.corrected_zeros == int(((received == 0) & (result.bits == 1)).sum())


def test_flag_follows_final_syndromes():
    rng = np.random.default_rng(6)
    block = encoded_block(rng)
    assert dm.block_clean(block)
    for r, c in ((0, 0), (255, 255), (17, 255), (255, 3)):
        bad = block.copy()
        bad[r, c] ^= 1
        assert not dm.block_clean(bad)


def test_deterministic():
    first = ch.transmit(encoded_block(np.random.default_rng(8)), np.random.default_rng(9),
                        ebn0_db=WATERFALL_DB)
    second = ch.transmit(encoded_block(np.random.default_rng(8)), np.random.default_rng(9),
                         ebn0_db=WATERFALL_DB)
    assert np.array_equal(first, second)
    a, b = dm.decode_block(first), dm.decode_block(second)
    assert np.array_equal(a.bits, b.bits)
    assert (a.corrected_ones, a.corrected_zeros, a.uncorrectable) == \
        (b.corrected_ones, b.corrected_zeros, b.uncorrectable)


def test_hundred_blocks_are_fast():
    rng = np.random.default_rng(12)
    block = encoded_block(rng)
    blocks = [ch.transmit(block, rng, ebn0_db=WATERFALL_DB) for _ in range(100)]
    start = time.process_time()
    for samples in blocks:
        dm.decode_block(samples)
    assert time.process_time() - start < 60


# CHANNEL
def test_quantizer_thresholds():
    received = np.array([0.0, 0.2499, 0.25, 0.5, 0.7499, 0.75, 3.0, -0.0001, -0.25, -0.6, -2.0])
    assert ch.quantize(received).tolist() == [0, 0, 1, 2, 2, 3, 3, 4, 5, 6, 7]
    assert ch.channel_values(np.arange(8)).tolist() == [1, 3, 5, 7, -1, -3, -5, -7]
    assert ch.hard_bits(np.arange(8)).tolist() == [0, 0, 0, 0, 1, 1, 1, 1]


def test_channel_error_rate():
    rng = np.random.default_rng(10)
    bits = rng.integers(0, 2, 400_000, dtype=np.uint8)
    esn0_db = ch.esn0_from_ebn0(4.0)
    samples = ch.transmit(bits, rng, esn0_db=esn0_db)
    rate = np.mean(ch.hard_bits(samples) != bits)
    expected = 0.5 * math.erfc(1.0 / (ch.noise_sigma(esn0_db) * math.sqrt(2.0)))
    assert abs(rate - expected) < 0.1 * expected
    assert abs(ch.esn0_from_ebn0(4.0) - (4.0 + 10 * np.log10((239 / 256) ** 2))) < 1e-12


def test_line_packing():
    rng = np.random.default_rng(11)
    samples = rng.integers(0, 8, 1000, dtype=np.uint8)
    words = ch.pack_samples(samples)
    assert words.shape == (2, 1920)
    assert words[0, 3 * 5 + 2] == samples[5] >> 2
    assert words[1, 0] == samples[640] & 1
    assert np.array_equal(ch.line_bits_to_samples(words.ravel())[:1000], samples)


# SCHEDULE
FULL_RATE = dm.FULL_RATE
PACE_200G = dm.PACE_200G


def test_frame_starts_at_full_rate_and_at_the_200g_pace():
    starts = dm.line_frame_starts([(10, *PACE_200G), (10, *FULL_RATE)])
    assert 124 < min(np.diff(starts[:10])) and max(np.diff(starts[:10])) <= 128
    assert set(np.diff(starts[9:])) == {102, 103}


def test_first_frame_start_after_a_reset_is_never_an_overrun():
    assert dm.overruns([0, 50, 180, 300]) == [False, True, False, True]


def test_isolated_overrun_passes_one_block_and_keeps_the_latency():
    starts = [0, 126, 253, 356, 483, 609, 736]
    timing = dm.schedule(starts)
    assert [t.passed for t in timing] == [False, False, False, True, False, False, False]
    assert timing[2].tick == 253 + 103 + dm.TICK_DELAY + 9  # held back by the 112 cycles
    assert all(t.output == t.start + dm.OUTPUT_DELAY for t in timing if t.output is not None)


@pytest.mark.parametrize("burst", [3, 20, 40])
def test_sustained_overrun_passes_every_later_block_at_the_fixed_latency(burst):
    starts = dm.line_frame_starts([(6, *PACE_200G), (burst, *FULL_RATE), (24, *PACE_200G)])
    timing = dm.schedule(starts)
    passed = [t.passed for t in timing]
    assert passed == [False] * 6 + [True] * burst + [False] * 24
    outputs = [t.output for t in timing if t.output is not None]
    assert len(outputs) == len(starts) - 2
    assert all(t.output == t.start + dm.OUTPUT_DELAY for t in timing if t.output is not None)
    assert max(t.tick - starts[n + 1] - dm.TICK_DELAY for n, t in enumerate(timing[:-1])) <= 20
    assert min(np.diff(outputs)) - dm.BEATS >= 70


def test_a_112_cycle_spacing_after_passed_blocks_would_fall_behind(monkeypatch):
    starts = dm.line_frame_starts([(6, *PACE_200G), (20, *FULL_RATE), (24, *PACE_200G)])
    monkeypatch.setattr(dm, "SPACING_PASSED", dm.SPACING_DECODED)
    late = [t.output - t.start for t in dm.schedule(starts) if t.output is not None]
    assert max(late) > dm.OUTPUT_DELAY + 100
