import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import galois
import numpy as np
import pytest

import check_sd_tx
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


# TRANSMIT FRAMES
ALIGN_WORD = 0x855E_AFFD_8042_8E3A


def plain_scrambler(length: int) -> list[int]:
    z = [1] * 23
    while len(z) < length:
        z.append(z[-23] ^ z[-18])
    return z[:length]


def plain_slots(count: int) -> list[int]:
    return [j for j in range(mm.SD_SLOTS) if (j + 1) * count // mm.SD_SLOTS > j * count // mm.SD_SLOTS]


def bits_value(bits) -> int:
    return sum(int(b) << i for i, b in enumerate(bits))


@pytest.fixture(scope="module")
def header_code():
    field = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
    code = galois.BCH(63, 45, extension_field=field)
    assert int(code.generator_poly) == mm.HDR_GEN_POLY
    return code


def test_transmit_chain_against_plain_code(sd_code, header_code):
    words = mm.client_words(0, 130, seed=4)
    counts, defects = (0, 55, 20, 55), (1, 1, 0, 0)
    tx = sm.SdTransmitter(words, user=0x1234_5678)
    scrambler = np.array(plain_scrambler(mm.SD_K * mm.SD_K), dtype=np.uint8)
    placed, previous_slots = 0, None
    for n, (count, defect) in enumerate(zip(counts, defects)):
        fr = tx.frame(count, remote_defect=defect)
        assert fr.bits.shape == (sm.FRAME_BITS,)

        # header
        header = fr.bits[:mm.HDR_W]
        assert bits_value(header[:64]) == ALIGN_WORD
        field = bits_value(header[64:109])
        assert field == n | (mm.SD_MODE << 8) | (int(n == 0) << 14) | (mm.SD_MODE << 19)
        assert not header_code.detect(header[64:127])
        assert header[64:].sum() % 2 == 0

        # block code
        block = fr.bits[mm.HDR_W:].reshape(mm.SD_N, mm.SD_N)
        check_codewords(sd_code, block)
        check_codewords(sd_code, block.T)

        # overhead and payload
        info = block[:mm.SD_K, :mm.SD_K].reshape(-1) ^ scrambler
        overhead = bits_value(info[:80])
        assert [(overhead >> s) & 0xFF for s in (0, 8, 16)] == [count] * 3
        assert (overhead >> 24) & 3 == defect
        area = info[mm.OH_W:mm.OH_W + mm.CLIENT_W * mm.SD_SLOTS].reshape(mm.SD_SLOTS, mm.CLIENT_W)
        want_bip = 0 if previous_slots is None else bits_value(
            previous_slots.reshape(-1, 8).sum(axis=0) % 2)
        assert (overhead >> 32) & 0xFF == want_bip
        assert (overhead >> 40) & 0xFF == mm.SD_MODE
        assert overhead >> 48 == 0x1234_5678
        assert not info[80:mm.OH_W].any() and not info[mm.OH_W + mm.CLIENT_W * mm.SD_SLOTS:].any()
        slots = plain_slots(count)
        assert np.array_equal(area[slots], words[placed:placed + count])
        assert not np.delete(area, slots, axis=0).any()
        placed += count
        previous_slots = area
    assert tx.placed == placed
    with pytest.raises(ValueError):
        tx.frame(55)


def test_slot_and_overhead_positions():
    words = mm.client_words(7, 55)
    fr = sm.SdTransmitter(words).frame(55, remote_defect=1)
    scrambler = np.array(plain_scrambler(mm.SD_K * mm.SD_K), dtype=np.uint8)
    for slot in (0, 17, 54):
        n = mm.OH_W + slot * mm.CLIENT_W + np.arange(mm.CLIENT_W)
        got = fr.bits[sm.slot_frame_bits(slot)] ^ scrambler[n]
        assert np.array_equal(got, words[slot])
    oh = sm.line_overhead(fr.bits[:sm.OH_FRAME_BITS])
    assert (oh.count, oh.remote_defect, oh.config_echo, oh.user) == (55, 1, mm.SD_MODE, 0)
    assert sm.info_to_frame_bit(mm.OH_W - 1) == sm.OH_FRAME_BITS - 1


# TRANSMIT CHECKER SELF-TEST
def write_tx_dump(path, counts, words, cut_bits=0, first_word=None, flip=None, defects=None,
                  client_words=None):
    """A dump of the chain, the line word k moving in cycle 3 + k and client word w taken in
    cycle 2 + w. flip is a list of stream bits to invert."""
    tx = sm.SdTransmitter(words)
    defects = defects or [int(n == 0) for n in range(len(counts))]
    stream = np.concatenate([tx.frame(c, remote_defect=d).bits for c, d in zip(counts, defects)])
    stream = stream[:len(stream) - cut_bits].copy()
    for b in flip or ():
        stream[b] ^= 1
    line = mm.pack_line(stream, mm.SD_LINE_W)[:len(stream) // mm.SD_LINE_W]
    client = words if client_words is None else client_words
    path.mkdir(parents=True, exist_ok=True)
    with open(path / "tx_line_dump.txt", "w") as fh:
        for k, h in enumerate(mm.bits_to_hex(line)):
            fh.write(f"{3 + k} {h}\n")
    with open(path / "tx_client_dump.txt", "w") as fh:
        for w, h in enumerate(mm.bits_to_hex(client)):
            fh.write(f"{2 + w} {h}\n")
    first = mm.bits_to_int(client[0][:32]) if first_word is None else first_word
    (path / "tx_end.txt").write_text(
        f"test=selftest\nseed=1\nline_words={len(line)}\nclient_words={len(client)}\n"
        f"first_word={first}\nfirst_word_cycle=2\nuser=0\nclean_line=1\n")
    return tx


def run_tx_check(path, capsys):
    code = check_sd_tx.main([str(path)])
    return code, capsys.readouterr().out


TX_COUNTS = (3, 55, 55, 40)
TX_WORDS = sum(TX_COUNTS) + 12


def test_tx_check_accepts_model_stream(tmp_path, capsys):
    write_tx_dump(tmp_path, TX_COUNTS, mm.client_words(100, TX_WORDS), cut_bits=20_000)
    code, out = run_tx_check(tmp_path, capsys)
    assert code == 0, out
    assert "complete frames: 3" in out and "first client word: index 100" in out
    assert "165 taken, 153 placed by the model, 142 compared whole" in out


def test_tx_check_catches_a_flip_in_the_first_word(tmp_path, capsys):
    bit = int(sm.slot_frame_bits(sm.data_slots(TX_COUNTS[0])[0])[9])
    write_tx_dump(tmp_path, TX_COUNTS, mm.client_words(100, TX_WORDS), flip=[bit])
    code, out = run_tx_check(tmp_path, capsys)
    assert code != 0
    assert "frame 0 (mfi 0)" in out and "bit 9" in out and "client word 0 of the dump, index 100" in out


def test_tx_check_catches_a_parity_flip(tmp_path, capsys):
    bit = sm.FRAME_BITS + mm.HDR_W + 250 * mm.SD_N + 3
    write_tx_dump(tmp_path, TX_COUNTS, mm.client_words(100, TX_WORDS), flip=[bit])
    code, out = run_tx_check(tmp_path, capsys)
    assert code != 0 and "frame 1 (mfi 1)" in out and "code parity row 250 column 3" in out
    assert "nonzero syndrome" in out


def test_tx_check_catches_a_lost_word(tmp_path, capsys):
    words = mm.client_words(100, TX_WORDS)
    dumped = np.delete(words, 30, axis=0)
    write_tx_dump(tmp_path, TX_COUNTS, words, client_words=dumped)
    code, out = run_tx_check(tmp_path, capsys)
    assert code != 0 and "frame 1 (mfi 1)" in out and "index 130" in out


def test_tx_check_wants_the_first_word_offered(tmp_path, capsys):
    write_tx_dump(tmp_path, TX_COUNTS, mm.client_words(100, TX_WORDS), first_word=99)
    code, out = run_tx_check(tmp_path, capsys)
    assert code != 0 and "client word 99 taken first after the release" in out


def test_tx_check_wants_the_defect_after_reset(tmp_path, capsys):
    write_tx_dump(tmp_path, TX_COUNTS, mm.client_words(100, TX_WORDS), defects=[0, 0, 0, 0])
    code, out = run_tx_check(tmp_path, capsys)
    assert code != 0 and "remote_defect 1 in the first frame" in out


def test_tx_check_wants_the_whole_dump(tmp_path, capsys):
    write_tx_dump(tmp_path, TX_COUNTS, mm.client_words(100, TX_WORDS))
    end = tmp_path / "tx_end.txt"
    end.write_text(end.read_text().replace("client_words=", "client_words=1"))
    code, out = run_tx_check(tmp_path, capsys)
    assert code != 0 and "CHECK FAILED" in out
    end.unlink()
    code, out = run_tx_check(tmp_path, capsys)
    assert code != 0 and "tx_end.txt missing" in out


def test_tx_check_wants_words_taken_before_they_move(tmp_path, capsys):
    write_tx_dump(tmp_path, TX_COUNTS, mm.client_words(100, TX_WORDS))
    client = tmp_path / "tx_client_dump.txt"
    lines = client.read_text().splitlines()
    lines[0] = "500 " + lines[0].split()[1]
    client.write_text("\n".join(lines) + "\n")
    code, out = run_tx_check(tmp_path, capsys)
    assert code != 0 and "client word 0 on the line after cycle 500" in out
