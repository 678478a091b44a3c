import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import galois
import numpy as np
import pytest

import msn_model as mm
import msn_sd_model as sm

MIN_PRODUCT_WEIGHT = 36  # extended BCH(256,239) has distance 6, the product code 6 x 6


@pytest.fixture(scope="module")
def sd_code():
    field = galois.GF(2**8, irreducible_poly="x^8 + x^4 + x^3 + x^2 + 1")
    code = galois.BCH(255, 239, extension_field=field)
    assert int(code.generator_poly) == mm.SD_GEN_POLY
    return code


@pytest.fixture(scope="module")
def vectors():
    return sm.vector_blocks(6, seed=7)


def check_codewords(code, lines: np.ndarray) -> None:
    """Every line is a BCH(255,239) codeword followed by its even parity bit."""
    assert not np.asarray(code.detect(lines[:, :mm.SD_N - 1])).any()
    assert not (lines.sum(axis=1) & 1).any()


# CODEWORDS
def test_every_row_and_column_is_a_codeword(sd_code, vectors):
    for beats_in, beats_out in vectors:
        block = sm.beats_to_block(beats_out)
        check_codewords(sd_code, block)
        check_codewords(sd_code, block.T)


def test_systematic_against_galois_encode(sd_code, vectors):
    for beats_in, beats_out in vectors:
        block = sm.beats_to_block(beats_out)
        rows = block[:mm.SD_K]
        assert np.array_equal(rows[:, :mm.SD_N - 1], np.asarray(sd_code.encode(rows[:, :mm.SD_K])))
        cols = block.T
        assert np.array_equal(cols[:, :mm.SD_N - 1], np.asarray(sd_code.encode(cols[:, :mm.SD_K])))
        mask = sm.info_positions()
        assert np.array_equal(block[mask], sm.beats_to_block(beats_in)[mask])


def test_corner_from_rows_and_columns(sd_code, vectors):
    block = sm.beats_to_block(vectors[0][1])
    parity_rows = block[mm.SD_K:, :]
    assert np.array_equal(parity_rows[:, :mm.SD_N - 1],
                          np.asarray(sd_code.encode(parity_rows[:, :mm.SD_K])))
    assert not (parity_rows.sum(axis=1) & 1).any()


def test_single_information_bit_weight(sd_code):
    rng = np.random.default_rng(3)
    for _ in range(4):
        info = np.zeros((mm.SD_K, mm.SD_K), dtype=np.uint8)
        info[rng.integers(mm.SD_K), rng.integers(mm.SD_K)] = 1
        block = sm.beats_to_block(sm.encode_beats(sm.builder_beats(info)))
        check_codewords(sd_code, block)
        check_codewords(sd_code, block.T)
        assert block.sum() >= MIN_PRODUCT_WEIGHT


# BEAT FORMAT
def test_beat_layout():
    assert (sm.BEATS, sm.SPLIT_ROW) == (32, 232)
    assert sm.ROWS_PER_BEAT * mm.SD_N == sm.BEAT_W
    block = np.arange(mm.SD_N * mm.SD_N).reshape(mm.SD_N, mm.SD_N) % 2
    beats = sm.block_to_beats(block)
    for b, k, c in ((0, 0, 0), (5, 3, 17), (29, 7, 255), (31, 7, 0)):
        assert beats[b, k * mm.SD_N + c] == block[b * sm.ROWS_PER_BEAT + k, c]
    assert np.array_equal(sm.beats_to_block(beats), block)


def test_parity_positions_are_not_read():
    rng = np.random.default_rng(5)
    info = rng.integers(0, 2, (mm.SD_K, mm.SD_K), dtype=np.uint8)
    clean = sm.builder_beats(info)
    noisy = sm.builder_beats(info, rng)
    assert not np.array_equal(clean, noisy)
    assert not sm.beats_to_block(clean)[~sm.info_positions()].any()
    assert np.array_equal(sm.encode_beats(clean), sm.encode_beats(noisy))


def test_split_beat_holds_last_information_row_and_first_parity_row(sd_code):
    info = np.zeros((mm.SD_K, mm.SD_K), dtype=np.uint8)
    info[-1, 0] = 1
    beats = sm.encode_beats(sm.builder_beats(info))
    split = sm.SPLIT_ROW // sm.ROWS_PER_BEAT
    assert not beats[:split].any()
    assert beats[split, 6 * mm.SD_N] == 1  # row 238, column 0
    column = sm.beats_to_block(beats)[:, 0]
    assert np.array_equal(column[:mm.SD_N - 1], np.asarray(sd_code.encode(column[:mm.SD_K])))


# VECTOR FILES
def test_vector_files_round_trip(tmp_path, sd_code):
    sm.write_vectors(tmp_path, 4, seed=11)
    beats_in, beats_out = sm.read_vectors(tmp_path)
    assert beats_in.shape == beats_out.shape == (4 * sm.BEATS, sm.BEAT_W)
    for n, (want_in, want_out) in enumerate(sm.vector_blocks(4, seed=11)):
        assert np.array_equal(beats_in[n * sm.BEATS:(n + 1) * sm.BEATS], want_in)
        assert np.array_equal(beats_out[n * sm.BEATS:(n + 1) * sm.BEATS], want_out)
        block = sm.beats_to_block(want_out)
        check_codewords(sd_code, block)
        check_codewords(sd_code, block.T)
