import os

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import itertools
import time
from pathlib import Path

import galois
import numpy as np
import pytest

import check_rx
import check_tx
import gen_cases
import gen_mode_cases
import msn_hd_decoder_model as dm
import msn_model as mm

HERE = Path(__file__).resolve().parent


# GALOIS REFERENCE CODES
@pytest.fixture(scope="module")
def hd_codes():
    field = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")
    return {t: galois.BCH(1023, 1023 - 10 * t, extension_field=field) for t in mm.T_VALUES}


@pytest.fixture(scope="module")
def header_code():
    field = galois.GF(2**6, irreducible_poly="x^6 + x + 1")
    return galois.BCH(63, 45, extension_field=field)


@pytest.fixture(scope="module")
def sd_code():
    field = galois.GF(2**8, irreducible_poly="x^8 + x^4 + x^3 + x^2 + 1")
    return galois.BCH(255, 239, extension_field=field)


def test_generators_match_spec(hd_codes, header_code, sd_code):
    for t, code in hd_codes.items():
        assert int(code.generator_poly) == mm.HD_GEN_POLY[t]
        assert code.d == 2 * t + 1
    assert int(header_code.generator_poly) == mm.HDR_GEN_POLY
    assert int(sd_code.generator_poly) == mm.SD_GEN_POLY


# MODE TABLE
SPEC_SLOTS = {256: (58, 56, 53), 320: (93, 90, 86), 384: (135, 132, 128),
              448: (186, 182, 177), 512: (245, 240, 235)}
SPEC_STUFF = {256: (512, 0, 512), 320: (192, 64, 960), 384: (896, 128, 384),
              448: (576, 192, 832), 512: (256, 256, 256)}
SPEC_COUNT_MAX = {256: 49, 320: 78, 384: 113, 448: 154, 512: 202}


def test_mode_table():
    for m in mm.M_VALUES:
        for n, t in enumerate(mm.T_VALUES):
            md = mm.mode_info(mm.mode_value(m, t))
            assert (md.m, md.t, md.parity) == (m, t, 10 * t + 1)
            assert md.slots == SPEC_SLOTS[m][n]
            assert md.stuff_bits == SPEC_STUFF[m][n]
            assert md.count_max == SPEC_COUNT_MAX[m]
            assert md.frame_bits == 128 + m * m
    sd = mm.mode_info(mm.SD_MODE)
    assert (sd.slots, sd.stuff_bits, sd.count_max, sd.frame_bits) == (55, 545, 55, 128 + 65536)
    assert mm.mode_info(mm.RESET_MODE).name == "m512t2"
    valid = [v for v in range(64) if mm.mode_valid(v)]
    assert sorted(valid) == sorted(mm.HD_MODES + (mm.SD_MODE,))


def test_field_word_pack():
    f = mm.Fields(mfi=0xA5, mode=0x24, chain_start=1, drain=7, next_mode=0x08)
    word = mm.fields_pack(f)
    assert word == 0xA5 | (0x24 << 8) | (1 << 14) | (7 << 15) | (0x08 << 19)
    assert mm.fields_unpack(word) == f


# HD STAIRCASE ENCODER
@pytest.mark.parametrize("mode", mm.HD_MODES, ids=mm.mode_name)
def test_hd_encoder_against_galois(mode, hd_codes):
    md = mm.mode_info(mode)
    m, t = md.m, md.t
    rng = np.random.default_rng(mode)
    prev = rng.integers(0, 2, (m, m), dtype=np.uint8)
    info = rng.integers(0, 2, (m, md.info_cols), dtype=np.uint8)
    block = mm.hd_encode(prev, info, m, t)
    comps = mm.hd_components(prev, block)
    messages = comps[:, :2 * m - 1 - 10 * t]
    reference = np.asarray(hd_codes[t].encode(messages))
    assert reference.shape == (m, 2 * m - 1)
    assert np.array_equal(comps[:, :2 * m - 1], reference)
    assert not (comps.sum(axis=1) & 1).any()
    assert not np.asarray(hd_codes[t].detect(comps[:, :2 * m - 1])).any()

    first = mm.hd_encode(None, info, m, t)
    comps = mm.hd_components(None, first)
    assert np.array_equal(comps[:, :2 * m - 1],
                          np.asarray(hd_codes[t].encode(comps[:, :2 * m - 1 - 10 * t])))


def test_hd_clean_check_sees_one_flip():
    md = mm.mode_info(mm.mode_value(320, 3))
    rng = np.random.default_rng(5)
    prev = rng.integers(0, 2, (md.m, md.m), dtype=np.uint8)
    block = mm.hd_encode(prev, rng.integers(0, 2, (md.m, md.info_cols), dtype=np.uint8), md.m, md.t)
    assert mm.hd_block_clean(prev, block, md.t)
    block[17, 200] ^= 1
    assert not mm.hd_block_clean(prev, block, md.t)


# SD PRODUCT ENCODER
def test_sd_encoder_against_galois(sd_code):
    rng = np.random.default_rng(7)
    block = mm.sd_encode(rng.integers(0, 2, mm.SD_K * mm.SD_K, dtype=np.uint8))
    for lines in (block, block.T):
        assert not np.asarray(sd_code.detect(lines[:, :255])).any()
        assert not (lines.sum(axis=1) & 1).any()
    rows = block[:mm.SD_K]
    assert np.array_equal(rows[:, :255], np.asarray(sd_code.encode(rows[:, :mm.SD_K])))


# HEADER CODE
def test_header_encode_against_galois(header_code):
    rng = np.random.default_rng(11)
    for _ in range(200):
        word = int(rng.integers(0, 1 << 25))
        bits = mm.header_encode(word)
        assert np.array_equal(bits[:64], mm.ALIGN_BITS)
        assert np.array_equal(bits[64:127], np.asarray(header_code.encode(bits[64:109])))
        assert bits[64:128].sum() % 2 == 0


def test_header_decode_up_to_three_errors():
    rng = np.random.default_rng(12)
    for n in range(2000):
        f = mm.Fields(int(rng.integers(256)), int(rng.choice(mm.HD_MODES)), int(rng.integers(2)),
                      int(rng.integers(9)), int(rng.choice(mm.HD_MODES)))
        clean = mm.header_encode(f)
        weight = n % 4
        where = 64 + rng.choice(64, weight, replace=False)
        bits = clean.copy()
        bits[where] ^= 1
        res = mm.header_decode(bits)
        assert res.ok and res.fields == f and res.corrected == weight
        assert sorted(res.positions) == sorted(where.tolist())


def test_header_detects_four_errors():
    rng = np.random.default_rng(13)
    for _ in range(2000):
        bits = mm.header_encode(int(rng.integers(0, 1 << 25)))
        bits[64 + rng.choice(64, 4, replace=False)] ^= 1
        assert not mm.header_decode(bits).ok


def test_header_four_errors_exhaustive_on_small_set():
    bits = mm.header_encode(mm.Fields(3, 8, 1, 0))
    for combo in itertools.combinations(range(64, 128, 3), 4):
        hit = bits.copy()
        hit[list(combo)] ^= 1
        assert not mm.header_decode(hit).ok


# SCRAMBLER, PRBS31, SLOTS
def naive_lfsr(length, a, b):
    s = [1] * a
    while len(s) < length:
        n = len(s)
        s.append(s[n - a] ^ s[n - b])
    return np.array(s[:length], dtype=np.uint8)


def test_scrambler_first_bits():
    z = mm.scrambler(mm.RESET_MODE)
    assert len(z) == mm.mode_info(mm.RESET_MODE).info_bits
    assert z[:23].all()
    assert not z[23:41].any()
    assert z[41] == 1
    assert np.array_equal(z[:20000], naive_lfsr(20000, 23, 18))
    assert np.array_equal(mm.scrambler(mm.mode_value(256, 4)), z[:len(mm.scrambler(32))])


def test_prbs31():
    gen = mm.Prbs31()
    first = gen.words(3)
    more = gen.words(40)
    seq = np.concatenate([first.reshape(-1), more.reshape(-1)])
    ref = naive_lfsr(len(seq), 31, 28)
    assert np.array_equal(seq, ref)
    assert seq[:31].all() and not seq[31:59].any()
    assert gen.position == 43 * 1024
    assert np.array_equal(gen.bits(100 * 1024 + 5, 64), mm.lfsr_sequence(100 * 1024 + 69, 31, 28)[-64:])


def test_sigma_delta_counts():
    for mode in mm.HD_MODES + (mm.SD_MODE,):
        md = mm.mode_info(mode)
        for count in range(md.count_max + 1):
            used = mm.slot_map(md.slots, count)
            assert used.sum() == count
            if count >= 2:
                gaps = np.diff(np.flatnonzero(used))
                assert gaps.max() - gaps.min() <= 1
    assert mm.slot_map(58, 58).all()
    assert np.flatnonzero(mm.slot_map(10, 3)).tolist() == [3, 6, 9]


def test_overhead_pack():
    o = mm.Overhead(count=49, remote_defect=1, remote_uncorrectable=0, bip8=0xA3,
                    config_echo=0x48, user=0xDEADBEEF)
    bits = mm.overhead_pack(o)
    assert mm.bits_to_int(bits[:8]) == 49 and mm.bits_to_int(bits[8:16]) == 49
    assert bits[24] == 1 and bits[25] == 0
    assert mm.bits_to_int(bits[32:40]) == 0xA3 and mm.bits_to_int(bits[48:80]) == 0xDEADBEEF
    back = mm.overhead_unpack(bits)
    assert (back.count, back.bip8, back.config_echo, back.user) == (49, 0xA3, 0x48, 0xDEADBEEF)
    mixed = mm.Overhead(count=0b1100, count_copy1=0b1010, count_copy2=0b0110)
    assert mm.count_majority(mm.overhead_unpack(mm.overhead_pack(mixed)), 0) == 0b1110
    assert mm.count_majority(mm.Overhead(count=50, count_copy1=50, count_copy2=50), 0) == 0


def test_bip8():
    md = mm.mode_info(mm.mode_value(256, 2))
    words = mm.client_words(0, 5)
    tx = mm.Transmitter()
    first = tx.frame(md.value, 5, words)
    second = tx.frame(md.value, 0)
    assert first.overhead.bip8 == 0
    lanes = np.bitwise_xor.reduce(words.reshape(5, -1, 8), axis=(0, 1))
    assert second.overhead.bip8 == mm.bits_to_int(lanes)


# LINE AND CHANNEL
def test_hex_round_trip(tmp_path):
    rng = np.random.default_rng(3)
    rows = rng.integers(0, 2, (4, 1280), dtype=np.uint8)
    hexes = mm.bits_to_hex(rows)
    assert all(len(h) == 320 for h in hexes)
    one = np.zeros((1, 1280), np.uint8)
    one[0, 0] = 1
    one[0, 1279] = 1
    assert mm.bits_to_hex(one)[0] == "8" + "0" * 318 + "1"
    path = tmp_path / "line.hex"
    mm.write_line_file(path, rows, comment="test", invalid_before={2: 3})
    back, valid = mm.read_line_file(path)
    assert np.array_equal(back, rows) and valid.tolist() == [1, 1, 0, 0, 0, 1, 1]


def test_rotation_inverse():
    rng = np.random.default_rng(4)
    bits = rng.integers(0, 2, 1000, dtype=np.uint8)
    i, q = bits[0::2], bits[1::2]
    r90 = mm.rotate(bits, 90)
    assert np.array_equal(r90[0::2], 1 - q) and np.array_equal(r90[1::2], i)
    for deg in mm.ROTATIONS:
        assert np.array_equal(mm.derotate(mm.rotate(bits, deg), deg), bits)
    assert np.array_equal(mm.rotate(bits, 180), 1 - bits)


def test_hunt_two_of_four_rule():
    rng = np.random.default_rng(8)
    bits = rng.integers(0, 2, 4000, dtype=np.uint8)
    word = mm.ALIGN_BITS.copy()
    one_part = word.copy()
    one_part[[3, 20, 40]] ^= 1
    two_parts = word.copy()
    two_parts[[3, 20]] ^= 1
    bits[500:564] = one_part
    bits[1500:1564] = 1 - two_parts
    streams = {0: bits, 90: mm.derotate(bits, 90)}
    assert mm.hunt(streams, 0) == (1500, 180)
    bits[900:964] = mm.rotate(word, 90)
    streams = {0: bits, 90: mm.derotate(bits, 90)}
    assert mm.hunt(streams, 0) == (900, 90)
    assert mm.hunt(streams, 901) == (1500, 180)


# ROUND TRIP
def make_stream(mode, counts, seed=1, user=0):
    tx = mm.Transmitter()
    frames, sent, n = [], [], 0
    for c in counts:
        words = mm.client_words(n, c, seed)
        n += c
        fr = tx.frame(mode, c, words, user=user)
        frames.append(fr.bits)
        sent.append(words)
    return np.concatenate(frames), sent


@pytest.mark.parametrize("mode,offset,rotation",
                         [(mm.mode_value(256, 3), 1248, 270), (mm.mode_value(320, 2), 1, 90),
                          (mm.mode_value(256, 4), 0, 180)])
def test_round_trip(tmp_path, mode, offset, rotation):
    md = mm.mode_info(mode)
    counts = [0, 0, md.count_max, 17, 5] + [0] * 10
    stream, sent = make_stream(mode, counts + [0], user=0x1234)
    rng = np.random.default_rng(9)
    end = offset + len(stream) - md.frame_bits
    line = mm.pack_line(mm.rotate(mm.start_offset(stream, offset, rng), rotation))
    line = line[:-(-end // mm.HD_LINE_W)]
    path = tmp_path / "rx_line.hex"
    mm.write_line_file(path, line, invalid_before={3: 1})
    words, _ = mm.read_line_file(path)
    res = mm.receive(words.reshape(-1))
    assert res.events[0] == ("hunt", offset, rotation)
    assert res.counters["hdr_err"] == 0 and res.counters["lof"] == 0
    expected, gaps = res.expected()
    assert not gaps
    assert np.array_equal(expected, np.concatenate(sent[2:5]))
    assert [f.fields.mfi for f in res.frames if f.status != "incomplete"] == list(range(1, len(counts)))


def test_alignment_loss_on_fifth_bad_word():
    mode = mm.mode_value(256, 2)
    stream, _ = make_stream(mode, [0] * 20)
    md = mm.mode_info(mode)
    bad = mm.ALIGN_BITS.copy()
    bad[[0, 1, 16, 17, 32, 33, 48]] ^= 1
    for n in (3, 4, 5, 6, 10, 11, 12, 13, 14):
        stream[n * md.frame_bits:n * md.frame_bits + 64] = bad
    res = mm.receive(stream)
    losses = [e for e in res.events if e[0] == "loss"]
    assert losses == [("loss", 14 * md.frame_bits)]
    assert res.counters["lof"] == 1
    assert mm.receive(stream, tol=7).counters["lof"] == 0


def test_channel_errors_and_slip():
    rng = np.random.default_rng(21)
    bits = np.zeros(200000, np.uint8)
    noisy, count = mm.add_errors(bits, 1e-2, rng)
    assert count == int(noisy.sum()) and 1700 < count < 2300
    assert len(mm.bit_slip(bits, 1000, 7, rng)) == len(bits) + 7
    cut = mm.bit_slip(np.arange(20, dtype=np.uint8), 5, -3, rng)
    assert cut.tolist() == [0, 1, 2, 3, 4] + list(range(8, 20))


def test_relock_after_a_slip():
    mode = mm.mode_value(256, 2)
    md = mm.mode_info(mode)
    stream, _ = make_stream(mode, [0] * 24)
    slipped = mm.bit_slip(stream, 6 * md.frame_bits + 5000, -2, np.random.default_rng(1))
    res = mm.receive(slipped)
    assert res.counters["lof"] == 1 and res.counters["sync"] == 2
    loss = [e for e in res.events if e[0] == "loss"][0]
    assert loss[1] == 11 * md.frame_bits
    relock = [e for e in res.events if e[0] == "hunt"][1]
    assert relock[1] == 12 * md.frame_bits - 2
    garbage = [f.fields.mfi for f in res.frames if f.status == "garbage"]
    assert garbage[0] == 6 and len(garbage) == 5


def test_header_errors_keep_the_chain():
    mode = mm.mode_value(256, 2)
    md = mm.mode_info(mode)
    stream, sent = make_stream(mode, [0, 0, 10, 10, 10] + [0] * 10)
    for n, flips in ((2, [64, 70, 100, 127]), (3, [65, 66, 67])):
        base = n * md.frame_bits
        stream[[base + f for f in flips]] ^= 1
    res = mm.receive(stream)
    assert res.counters["hdr_err"] == 1 and res.counters["lom"] == 0
    expected, _ = res.expected()
    assert np.array_equal(expected, np.concatenate(sent[2:5]))


def test_receiver_follows_a_drain():
    old, new = mm.mode_value(256, 2), mm.mode_value(320, 4)
    tx = mm.Transmitter()
    bits, sent, n = [], [], 0
    plan = [(old, 0, 0), (old, 0, 0), (old, 30, 0)] + [(old, 0, d) for d in range(8, 0, -1)]
    plan += [(new, 40, 0), (new, 12, 0)] + [(new, 0, 0)] * 10
    for mode, count, drain in plan:
        w = mm.client_words(n, count)
        n += count
        sent.append(w)
        bits.append(tx.frame(mode, count, w, drain=drain, next_mode=new if drain else None).bits)
    stream = np.concatenate(bits)
    headers = [sum(len(b) for b in bits[:i]) for i in (4, 6, 8)]
    for h in headers:
        stream[h + 64:h + 68] ^= 1
    res = mm.receive(stream)
    assert res.counters["mode_change"] == 1 and res.counters["hdr_err"] == 3
    assert res.counters["lof"] == 0
    expected, gaps = res.expected()
    assert not gaps and np.array_equal(expected, np.concatenate(sent))


def test_first_decoded_header_delivers_its_block():
    mode = mm.mode_value(256, 2)
    stream, sent = make_stream(mode, [0, 30, 12] + [0] * 10)
    res = mm.receive(stream)
    assert res.frames[0].position == mm.mode_info(mode).frame_bits
    assert res.frames[0].status == "delivered"
    expected, gaps = res.expected()
    assert not gaps and np.array_equal(expected, np.concatenate(sent[1:3]))


def test_straddled_presync_word_passes_its_frame():
    mode = mm.mode_value(256, 2)
    md = mm.mode_info(mode)
    stream, sent = make_stream(mode, [20] * 16)
    for offset, straddles in ((833, True), (832, False)):
        presync = offset + md.frame_bits
        assert (presync % mm.HD_LINE_W + mm.ALIGN_W > mm.HD_LINE_W) == straddles
        res = mm.receive(np.concatenate([np.zeros(offset, np.uint8), stream]))
        assert [e for e in res.events if e[0] == "sync"] == [("sync", presync, 0, md.frame_bits)]
        lock = 2 if straddles else 1
        assert res.frames[0].position == offset + lock * md.frame_bits
        assert len(res.frames) == len(sent) - lock
        expected, gaps = res.expected()
        assert not gaps and np.array_equal(expected[:40], np.concatenate(sent[lock:lock + 2]))


def test_header_counts_once_its_bits_are_in():
    mode = mm.mode_value(256, 2)
    stream, _ = make_stream(mode, [0] * 6)
    for tail, hdr_err, lom in ((64, 0, 0), (127, 0, 0), (128, 0, 1), (700, 0, 1)):
        res = mm.receive(np.concatenate([stream, np.zeros(tail, np.uint8)]))
        assert (res.counters["hdr_err"], res.counters["lom"]) == (hdr_err, lom), tail
        assert res.counters["lof"] == 0
    quiet = mm.header_encode(mm.Fields(6, mode))
    res = mm.receive(np.concatenate([stream, quiet, np.zeros(300, np.uint8)]))
    assert res.counters["hdr_err"] == 0 and res.counters["lom"] == 0
    assert res.frames[-1].status == "incomplete" and res.frames[-1].fields.mfi == 6
    other = mm.header_encode(mm.Fields(6, mm.mode_value(256, 3)))
    res = mm.receive(np.concatenate([stream, other]))
    assert res.counters["hdr_err"] == 1 and res.counters["lom"] == 0


def set_header(stream, mode, frame, fields):
    base = frame * mm.mode_info(mode).frame_bits
    stream[base:base + mm.HDR_W] = mm.header_encode(fields)


def test_index_jump_needs_confirmation():
    mode = mm.mode_value(256, 2)
    stream, sent = make_stream(mode, [0, 0, 10, 10, 10, 10] + [0] * 10)
    set_header(stream, mode, 3, mm.Fields(90, mode))
    res = mm.receive(stream)
    assert res.counters["lom"] == 1 and res.counters["hdr_err"] == 0
    assert [f.fields.mfi for f in res.frames] == list(range(1, 16))
    assert np.array_equal(res.expected()[0], np.concatenate(sent[2:6]))

    stream, sent = make_stream(mode, [0, 0, 10, 10, 10, 10] + [0] * 10)
    for n in range(3, 16):
        set_header(stream, mode, n, mm.Fields(n + 87, mode))
    stream[4 * 65664 + 64:4 * 65664 + 68] ^= 1
    res = mm.receive(stream)
    assert res.counters["lom"] == 2 and res.counters["hdr_err"] == 1
    mfi = [f.fields.mfi for f in res.frames]
    assert mfi == [1, 2, 3, 4] + list(range(92, 103))
    assert res.frames[4].new_pairing and res.frames[4].status == "delivered"
    assert np.array_equal(res.expected()[0], np.concatenate(sent[2:6]))

    stream, _ = make_stream(mode, [0] * 12)
    set_header(stream, mode, 3, mm.Fields(90, mode))
    set_header(stream, mode, 4, mm.Fields(40, mode))
    res = mm.receive(stream)
    assert res.counters["lom"] == 2
    assert [f.fields.mfi for f in res.frames][:5] == [1, 2, 3, 4, 5]


def test_decoded_header_with_a_wrong_mode_is_a_header_error():
    mode = mm.mode_value(256, 2)
    wrong = (mm.mode_value(320, 2), mm.mode_value(256, 4), mm.SD_MODE, 0x0E, 0x30)
    for n, other in enumerate(wrong):
        stream, sent = make_stream(mode, [0, 0, 10, 10, 10] + [0] * 10)
        set_header(stream, mode, 3, mm.Fields(3, other))
        res = mm.receive(stream)
        assert res.counters["hdr_err"] == 1 and res.counters["lom"] == 0, hex(other)
        assert np.array_equal(res.expected()[0], np.concatenate(sent[2:5]))
    stream, _ = make_stream(mode, [0] * 12)
    set_header(stream, mode, 1, mm.Fields(1, mm.mode_value(512, 2)))
    res = mm.receive(stream)
    assert res.counters["hdr_err"] == 1
    assert res.frames[0].fields is None and res.frames[1].fields.mfi == 2


# MODE CHANGE WITHOUT AN AGREED COUNTDOWN
LOST = (64, 65, 66, 67)  # four errors, so the header does not decode


def change_stream(old, new, before, after, lost=(), restart=False, seed=3):
    """Frames of old, a drain to new (or a far-end restart into it) and frames of new.

    lost holds frame numbers whose headers get four errors. Returns the stream, the words
    of every frame, the frame start bits and the number of the first new frame.
    """
    tx = mm.Transmitter()
    plan = [(old, c, 0) for c in before]
    if not restart:
        plan += [(old, 0, d) for d in range(mm.DRAIN_FRAMES, 0, -1)]
    first_new = len(plan)
    plan += [(new, c, 0) for c in after]
    bits, sent, n = [], [], 0
    for i, (mode, count, drain) in enumerate(plan):
        if restart and i == first_new:
            tx.reset()
        words = mm.client_words(n, count, seed)
        n += count
        sent.append(words)
        fr = tx.frame(mode, count, words, drain=drain, next_mode=new if drain else None)
        bits.append(fr.bits)
    starts = np.concatenate([[0], np.cumsum([len(b) for b in bits])[:-1]])
    stream = np.concatenate(bits)
    for i in lost:
        stream[[starts[i] + b for b in LOST]] ^= 1
    return stream, sent, starts, first_new


def words_of(sent, frames):
    return np.concatenate([sent[i] for i in frames if len(sent[i])])


def frame_at(res, start):
    return next(f for f in res.frames if f.position == start)


def fields_of(f, mfi, mode, chain_start=0, drain=0):
    return (f.mfi, f.mode, f.chain_start, f.drain, f.next) == (mfi, mode, chain_start, drain, mode)


OLD_T2, NEW_T4 = mm.mode_value(320, 2), mm.mode_value(320, 4)
BEFORE = [0, 0, 40, 41, 0]
AFTER = [60, 61, 62, 63, 0, 0] + [0] * 10
FIRST_NEW = len(BEFORE) + mm.DRAIN_FRAMES
DRAINS = dict(zip(range(mm.DRAIN_FRAMES, 0, -1), range(len(BEFORE), FIRST_NEW)))


@pytest.mark.parametrize("left", range(mm.DRAIN_FRAMES, 0, -1))
def test_one_drain_header_and_the_first_new_header_switch(left):
    lost = [i for d, i in DRAINS.items() if d != left]
    stream, sent, starts, first = change_stream(OLD_T2, NEW_T4, BEFORE, AFTER, lost)
    res = mm.receive(stream)
    assert res.counters["hdr_err"] == 7 and res.counters["lom"] == 0
    assert res.counters["mode_change"] == 1 and res.counters["lof"] == 0
    assert ("mode_one_drain", starts[first], NEW_T4) in res.events
    switch = frame_at(res, starts[first])
    assert fields_of(switch.fields, first, NEW_T4, 1, 0) and not switch.header_error
    # frames ahead of the decoded drain header are predicted as normal frames
    drains = [frame_at(res, starts[i]).fields.drain for i in DRAINS.values()]
    assert drains == [d if d <= left else 0 for d in DRAINS]
    expected, gaps = res.expected()
    assert not gaps and np.array_equal(expected, words_of(sent, range(len(sent))))


@pytest.mark.parametrize("left", (8, 3, 1))
def test_one_drain_header_and_a_lost_first_new_header(left):
    lost = [i for d, i in DRAINS.items() if d != left]
    stream, sent, starts, first = change_stream(OLD_T2, NEW_T4, BEFORE, AFTER, lost + [FIRST_NEW])
    res = mm.receive(stream)
    # 7 drain headers, the lost new header and the first of the adjacent pair
    assert res.counters["hdr_err"] == 9 and res.counters["lom"] == 0
    assert res.counters["mode_change"] == 1
    assert ("mode_adjacent", starts[first + 2], NEW_T4) in res.events
    assert not any(e[0] == "mode_one_drain" for e in res.events)
    for i in (first, first + 1):
        f = frame_at(res, starts[i])
        assert f.header_error and f.fields.mode == OLD_T2 and f.fields.mfi == i
        assert f.fields.chain_start == 0 and f.status == "discarded"
    switch = frame_at(res, starts[first + 2])
    assert fields_of(switch.fields, first + 2, NEW_T4, 0, 0)
    assert switch.new_pairing and not switch.header_error and switch.status == "delivered"
    assert fields_of(frame_at(res, starts[first + 3]).fields, first + 3, NEW_T4)
    expected, gaps = res.expected()
    kept = [i for i in range(len(sent)) if i not in (first, first + 1)]
    assert not gaps and np.array_equal(expected, words_of(sent, kept))


@pytest.mark.parametrize("chain_start,mfi_step,switch_at", [(0, 0, 1), (1, 5, 2)])
def test_single_drain_switch_needs_chain_start_and_the_index(chain_start, mfi_step, switch_at):
    lost = [i for d, i in DRAINS.items() if d != 4]
    stream, sent, starts, first = change_stream(OLD_T2, NEW_T4, BEFORE, AFTER, lost)
    header = mm.Fields(first + mfi_step, NEW_T4, chain_start)
    stream[starts[first]:starts[first] + mm.HDR_W] = mm.header_encode(header)
    res = mm.receive(stream)
    assert not any(e[0] == "mode_one_drain" for e in res.events)
    assert ("mode_adjacent", starts[first + switch_at], NEW_T4) in res.events
    assert res.counters["hdr_err"] == 7 + switch_at and res.counters["lom"] == 0
    assert frame_at(res, starts[first]).header_error


def test_no_drain_header_left():
    drains = list(DRAINS.values())
    stream, sent, starts, first = change_stream(OLD_T2, NEW_T4, BEFORE, AFTER, drains)
    res = mm.receive(stream)
    assert res.counters["hdr_err"] == 9 and res.counters["lom"] == 0
    assert res.counters["mode_change"] == 1
    assert ("mode_adjacent", starts[first + 1], NEW_T4) in res.events
    # the drain frames carry the old mode on as normal frames
    old = [frame_at(res, starts[i]).fields for i in drains + [first]]
    assert all(f.mode == OLD_T2 and f.drain == 0 and f.chain_start == 0 for f in old)
    assert [f.mfi for f in old] == list(range(len(BEFORE), first + 1))
    statuses = [frame_at(res, starts[i]).status for i in range(first - 4, first + 2)]
    assert statuses == ["discarded"] * 5 + ["delivered"]
    switch = frame_at(res, starts[first + 1])
    assert fields_of(switch.fields, first + 1, NEW_T4) and switch.new_pairing
    expected, gaps = res.expected()
    kept = [i for i in range(len(sent)) if i != first]
    assert not gaps and np.array_equal(expected, words_of(sent, kept))


def test_one_lost_drain_header_keeps_a_normal_switch():
    for lost in (len(BEFORE), len(BEFORE) + 4, FIRST_NEW - 1):
        stream, sent, starts, first = change_stream(OLD_T2, NEW_T4, BEFORE, AFTER, [lost])
        res = mm.receive(stream)
        assert res.counters["hdr_err"] == 1 and res.counters["mode_change"] == 1
        assert not any(e[0] in ("mode_one_drain", "mode_adjacent") for e in res.events)
        assert fields_of(frame_at(res, starts[first]).fields, first, NEW_T4, 1, 0)
        expected, gaps = res.expected()
        assert not gaps and np.array_equal(expected, words_of(sent, range(len(sent))))


def test_far_end_restart_into_another_t():
    before = [0, 0] + [40] * 12
    stream, sent, starts, first = change_stream(OLD_T2, NEW_T4, before, AFTER, restart=True)
    res = mm.receive(stream)
    assert res.counters["hdr_err"] == 1 and res.counters["lom"] == 0
    assert res.counters["mode_change"] == 1 and res.counters["lof"] == 0
    restarted = frame_at(res, starts[first])
    assert restarted.header_error and fields_of(restarted.fields, first, OLD_T2)
    switch = frame_at(res, starts[first + 1])
    assert fields_of(switch.fields, 1, NEW_T4) and switch.new_pairing
    assert [f.fields.mfi for f in res.frames[first + 1:first + 6]] == [2, 3, 4, 5, 6]
    statuses = [frame_at(res, starts[i]).status for i in range(first - 7, first + 1)]
    assert statuses == ["uncertain"] * 3 + ["discarded"] * 5
    status = {starts.tolist().index(f.position): f.status for f in res.frames}
    delivered = [i for i in sorted(status) if status[i] == "delivered"]
    assert delivered[:5] == [1, 2, 3, 4, 5] and delivered[5:8] == [first + 1, first + 2, first + 3]
    expected, gaps = res.expected()
    assert not gaps and np.array_equal(expected, words_of(sent, delivered))


def test_new_mode_headers_in_frames_that_are_not_adjacent():
    old, other, third = OLD_T2, NEW_T4, mm.mode_value(320, 3)
    cases = [
        ({4: (4, other), 6: (6, other)}, ()),  # old header between them
        ({4: (4, other), 6: (5, other)}, (5,)),  # indices one apart, a lost header between
        ({4: (4, other), 5: (6, other)}, ()),  # adjacent frames, indices two apart
        ({4: (4, other), 5: (5, third)}, ()),  # adjacent frames, two different modes
        ({4: (4, mm.mode_value(384, 4)), 5: (5, mm.mode_value(384, 4))}, ()),  # another m
    ]
    for headers, lost in cases:
        stream, sent = make_stream(old, [0, 0, 10, 10, 10, 10, 10, 10] + [0] * 10)
        for frame, (mfi, mode) in headers.items():
            set_header(stream, old, frame, mm.Fields(mfi, mode))
        for frame in lost:
            base = frame * mm.mode_info(old).frame_bits
            stream[[base + b for b in LOST]] ^= 1
        res = mm.receive(stream)
        assert res.counters["mode_change"] == 0, headers
        assert res.counters["hdr_err"] == len(headers) + len(lost) and res.counters["lom"] == 0
        assert [f.fields.mfi for f in res.frames] == list(range(1, 18))
        assert all(f.fields.mode == old for f in res.frames)
        expected, gaps = res.expected()
        assert not gaps and np.array_equal(expected, np.concatenate(sent[2:8]))


def test_decoder_discards_the_old_window_at_an_adjacent_switch():
    old, new = mm.mode_value(256, 2), mm.mode_value(256, 3)
    before = [0, 0, 40, 40, 0]
    after = [30] * 12 + [0] * 10
    first = len(before) + mm.DRAIN_FRAMES
    # no two decoded new headers are neighbours before first + 10, so the first new blocks leave
    lost = list(range(len(before), first)) + [first + 1, first + 3, first + 5, first + 7, first + 8]
    stream, sent, starts, _ = change_stream(old, new, before, after, lost, seed=5)
    words = mm.pack_line(stream)[:len(stream) // mm.HD_LINE_W]
    run = dm.run(words, np.arange(len(words)) + 10)
    assert run.rx.counters["mode_change"] == 1
    assert ("mode_adjacent", starts[first + 10], new) in run.rx.events
    assert [w.end for w in run.windows] == ["mode", "stream"]
    old_window, new_window = run.windows
    tail = old_window.blocks[-mm.RX_WINDOW_DEFAULT:]
    assert all(b.discarded for b in tail)
    assert all(b.output_cycle is not None for b in old_window.blocks[:-mm.RX_WINDOW_DEFAULT])
    index = {int(p): i for i, p in enumerate(starts)}
    output = [index[ob.block.frame.position] for ob in run.outputs]
    assert output == list(range(1, first + 3)) + list(range(first + 10, first + 15))
    gone = [ob.block for ob in run.outputs if first <= index[ob.block.frame.position] < first + 10]
    assert all(b.mode == old and not b.discarded for b in gone)
    # read against the columns of drain 1 instead of zeros, the first new block cannot be clean
    assert gone[0].uncorrectable
    got, users, owners = run.words()
    gone_ids = {id(b) for b in gone}
    clean = [n for n, (ob, _) in enumerate(owners) if id(ob.block) not in gone_ids]
    kept = [i for i in range(len(sent)) if i < first or i >= first + 10]
    assert np.array_equal(got[clean], words_of(sent, kept)) and not users[clean].any()


def test_mode_lost_countdown_case(tmp_path):
    written = gen_mode_cases.build(tmp_path)
    assert all(size < gen_cases.FILE_LIMIT for _, size in written)
    folder = tmp_path / gen_mode_cases.CASE_NAME
    keys = check_tx.read_test_txt(folder / "case.txt")
    assert keys["expect_cnt_hdr_err"] == "17" and keys["expect_cnt_lom"] == "0"
    assert keys["expect_rx_mode"] == "0x02" and keys["expect_switch_frames"] == "13,27"
    words = mm.read_client_file(folder / "rx_expect.hex")
    assert len(words) == int(keys["expect_words"]) == int(keys["tx_words"]) - 50 - 51
    line, valid = mm.read_line_file(folder / "rx_line.hex")
    assert valid.all() and np.array_equal(mm.receive(line.reshape(-1)).expected()[0], words)


def test_relock_shorter_case(tmp_path):
    gen_mode_cases.build_relock(tmp_path, "selftest")
    keys = check_tx.read_test_txt(tmp_path / gen_mode_cases.RELOCK_CASE_NAME / "case.txt")
    assert keys["expect_cnt_lof"] == "1" and keys["expect_rx_mode"] == "0x00"
    assert int(keys["expect_words"]) < int(keys["tx_words"])
    text = (tmp_path / gen_mode_cases.RELOCK_CASE_NAME / "case.txt").read_text()
    assert "are skipped, and CNT_LOF_FRAMES counts" in text


def test_header_prediction_case(tmp_path):
    case = gen_cases.case_hdr_predict()
    gen_cases.write_case(case, tmp_path / case.name, "selftest")
    keys = check_tx.read_test_txt(tmp_path / case.name / "case.txt")
    assert keys["expect_cnt_hdr_err"] == "1" and keys["expect_cnt_uncorr"] == "2"
    assert keys["expect_words"] == keys["tx_words"]


def test_hunt_resumes_with_the_next_word():
    longest = mm.FRAME_LENGTHS[-1]
    bits = np.zeros(longest + 4000, np.uint8)
    bits[:64] = mm.ALIGN_BITS
    same_word = longest + 70
    next_word = mm.next_word(longest + 63)
    assert same_word < next_word
    bits[same_word:same_word + 64] = mm.ALIGN_BITS
    bits[next_word + 3:next_word + 67] = mm.ALIGN_BITS
    res = mm.receive(bits)
    hunts = [e for e in res.events if e[0] == "hunt"]
    assert hunts[:2] == [("hunt", 0, 0), ("hunt", next_word + 3, 0)]


def test_bip_comparison_and_its_skip_rule():
    mode = mm.mode_value(256, 2)
    md = mm.mode_info(mode)
    tx = mm.Transmitter()
    frames, bips = [], []
    for n in range(14):
        f = mm.Fields(n, mode, int(n == 0))
        wrong = 0x05 if n in (4, 8) else 0
        fr = mm.build_frame(f, 20, mm.client_words(20 * n, 20), prev_block=tx.prev_block,
                            bip_previous=tx.bip ^ wrong)
        tx.prev_block, tx.bip = fr.block, fr.bip
        frames.append(fr.bits)
    stream = np.concatenate(frames)
    assert mm.receive(stream).counters["bip_err"] == 4
    stream[7 * md.frame_bits + 64:7 * md.frame_bits + 68] ^= 1
    assert mm.receive(stream).counters["bip_err"] == 2


def test_case_streams_end_with_the_predicted_header():
    case = gen_cases.case_loss5()
    line, _, sent, starts = gen_cases.build(case)
    res = gen_cases.expect(case, line, sent, starts)
    last = res.frames[-1]
    assert line.size - last.position >= mm.HDR_W
    assert last.status == "incomplete" and not last.header_error
    assert last.decoded == last.fields and last.fields.mfi == len(case.plan)


def test_hundred_frames_m512_is_fast():
    mode = mm.mode_value(512, 2)
    start = time.process_time()
    tx = mm.Transmitter()
    stream = np.concatenate([tx.frame(mode, 202, mm.client_words(n * 202, 202)).bits
                             for n in range(100)])
    mm.pack_line(stream)
    assert time.process_time() - start < 20


# TRANSMIT CHECKER SELF-TEST
def write_tx_dump(path, frames, client, extra_client=0, test_lines=()):
    path.mkdir(parents=True, exist_ok=True)
    stream = np.concatenate(frames)
    line = mm.pack_line(stream)[:len(stream) // 1280]
    mm.write_line_file(path / "tx_line.hex", line)
    words = np.concatenate(client + [mm.client_words(90000, extra_client)])
    mm.write_client_file(path / "tx_client.hex", words)
    (path / "test.txt").write_text("test=selftest\nseed=1\n" + "".join(f"{l}\n" for l in test_lines))


def run_check(path, capsys):
    code = check_tx.main([str(path)])
    return code, capsys.readouterr().out


def transmit_sequence():
    old, new = mm.mode_value(256, 2), mm.mode_value(320, 3)
    tx = mm.Transmitter()
    frames, client, n = [], [], 0
    for count in (40, 49, 3):
        w = mm.client_words(n, count)
        n += count
        client.append(w)
        frames.append(tx.frame(old, count, w, user=0xCAFE).bits)
    for d in range(8, 0, -1):
        frames.append(tx.frame(old, 0, drain=d, next_mode=new, user=0xBEEF).bits)
    for count in (78, 60):
        w = mm.client_words(n, count)
        n += count
        client.append(w)
        frames.append(tx.frame(new, count, w, remote_defect=1).bits)
    frames.append(tx.frame(new, 78, prbs=True).bits)
    frames.append(tx.frame(new, 78, prbs=True).bits)
    return frames, client


def test_check_tx_accepts_model_stream(tmp_path, capsys):
    frames, client = transmit_sequence()
    write_tx_dump(tmp_path, frames, client, extra_client=30)
    code, out = run_check(tmp_path, capsys)
    assert code == 0, out
    assert "CHECK PASSED" in out


def test_check_tx_bounds_the_words_in_flight(tmp_path, capsys):
    frames, client = transmit_sequence()
    cmax = mm.mode_info(mm.mode_value(320, 3)).count_max
    write_tx_dump(tmp_path, frames, client, extra_client=512 + cmax)
    code, out = run_check(tmp_path, capsys)
    assert code == 0, out
    write_tx_dump(tmp_path, frames, client, extra_client=513 + cmax)
    code, out = run_check(tmp_path, capsys)
    assert code != 0 and f"{513 + cmax} client words never reached the line" in out


def test_check_tx_locates_a_flipped_bit(tmp_path, capsys):
    frames, client = transmit_sequence()
    frames[4] = frames[4].copy()
    frames[4][5000] ^= 1
    write_tx_dump(tmp_path, frames, client)
    code, out = run_check(tmp_path, capsys)
    assert code != 0
    assert "first mismatch: frame 4 bit 5000" in out


def test_check_tx_catches_a_lost_word(tmp_path, capsys):
    frames, client = transmit_sequence()
    client[1] = np.concatenate([client[1][:10], mm.client_words(77777, 1), client[1][10:]])
    write_tx_dump(tmp_path, frames, client)
    code, out = run_check(tmp_path, capsys)
    assert code != 0
    assert "first mismatch: frame 1 " in out


def test_check_tx_wants_the_frame_mode_in_config_echo(tmp_path, capsys):
    frames, client = transmit_sequence()
    tx = mm.Transmitter()
    rebuilt = []
    old, new = mm.mode_value(256, 2), mm.mode_value(320, 3)
    for n, (count, drain) in enumerate([(40, 0), (49, 0), (3, 0)] + [(0, d) for d in range(8, 0, -1)]):
        words = client[n] if n < 3 else None
        echo = mm.config_echo(new, False) if drain == 4 else None
        rebuilt.append(tx.frame(old, count, words, drain=drain, next_mode=new if drain else None,
                                user=0xCAFE if n < 3 else 0xBEEF, echo=echo).bits)
    write_tx_dump(tmp_path, rebuilt + frames[11:], client)
    code, out = run_check(tmp_path, capsys)
    assert code != 0 and "frame 7: config_echo mode 0x12 in a frame of mode 0x00" in out


def test_check_tx_on_the_sd_line(tmp_path, capsys, sd_code):
    tx = mm.Transmitter()
    frames, client = [], []
    for n, count in enumerate((55, 20, 0)):
        w = mm.client_words(100 * n, count)
        client.append(w)
        frames.append(tx.frame(mm.SD_MODE, count, w).bits)
    tmp_path.mkdir(exist_ok=True)
    stream = np.concatenate(frames)
    mm.write_line_file(tmp_path / "tx_line.hex", mm.pack_line(stream, mm.SD_LINE_W)[:len(stream) // 640])
    mm.write_client_file(tmp_path / "tx_client.hex", np.concatenate(client))
    code, out = run_check(tmp_path, capsys)
    assert code == 0, out
    assert "SD 3" in out and "components checked with galois: 1024" in out


def restart_dump(path, declare):
    mode = mm.mode_value(256, 2)
    tx = mm.Transmitter()
    frames, client, n = [], [], 0
    for count in (30, 49, 49, 49):
        w = mm.client_words(n, count)
        n += count
        client.append(w)
        frames.append(tx.frame(mode, count, w).bits)
    first = np.concatenate(frames)
    cut = (len(first) - 20000) // 1280 * 1280
    client.append(mm.client_words(n, 7))
    n += 7
    tx = mm.Transmitter()
    frames = [first[:cut]]
    for count in (12, 49):
        w = mm.client_words(n, count)
        n += count
        client.append(w)
        frames.append(tx.frame(mode, count, w).bits)
    write_tx_dump(path, frames, client, test_lines=["tx_srst=1"] if declare else [])


def test_check_tx_follows_a_transmit_reset(tmp_path, capsys):
    restart_dump(tmp_path, declare=True)
    code, out = run_check(tmp_path, capsys)
    assert code == 0, out
    assert "restarts: 1" in out and "7 dropped at resets" in out


def test_check_tx_rejects_an_undeclared_restart(tmp_path, capsys):
    restart_dump(tmp_path, declare=False)
    code, out = run_check(tmp_path, capsys)
    assert code != 0 and "declares no transmit reset" in out


def test_check_tx_fails_without_data(tmp_path, capsys):
    (tmp_path / "tx_line.hex").write_text("")
    (tmp_path / "tx_client.hex").write_text("")
    code, out = run_check(tmp_path, capsys)
    assert code != 0 and "CHECK FAILED" in out


# RECEIVE CASES
CASES = HERE.parent / "tests" / "cases"


def strip_comments(path):
    return [l for l in path.read_text().splitlines() if not l.startswith(("//", "#"))]


def test_committed_cases_are_current(tmp_path):
    assert gen_cases.main(["--out", str(tmp_path)]) == 0
    made = sorted(p.relative_to(tmp_path) for p in tmp_path.rglob("*") if p.is_file())
    assert made, "no cases generated"
    for rel in made:
        committed = CASES / rel
        assert committed.exists(), f"{rel} is not committed"
        assert strip_comments(committed) == strip_comments(tmp_path / rel), f"{rel} is stale"
        assert committed.stat().st_size < gen_cases.FILE_LIMIT


def test_case_files_carry_their_command():
    files = [p for p in CASES.rglob("*") if p.is_file()]
    assert files
    for p in files:
        first = p.read_text().splitlines()[0]
        assert "dv/model/gen_cases.py" in first and first[:2] in ("//", "# ")


def test_check_rx_compare_rules():
    expected = mm.client_words(0, 12)
    users = np.zeros(20, np.uint8)
    garbage = mm.client_words(5000, 3)
    problem, _ = check_rx.compare(expected, [], expected, users)
    assert problem is None
    problem, _ = check_rx.compare(expected, [], expected[1:], users)
    assert problem and "differs" in problem
    problem, _ = check_rx.compare(expected, [], np.concatenate([expected, garbage]), users)
    assert problem and "after the last expected" in problem
    with_gap = np.concatenate([expected[:5], garbage, expected[5:]])
    problem, skipped = check_rx.compare(expected, [5], with_gap, users)
    assert problem is None and skipped == 3
    flagged = users.copy()
    flagged[7] = 1
    problem, _ = check_rx.compare(expected, [5], with_gap, flagged)
    assert problem is None
    flagged[9] = 1
    problem, _ = check_rx.compare(expected, [5], with_gap, flagged)
    assert problem and "tuser" in problem


def test_check_rx_on_a_case(tmp_path, capsys):
    case = CASES / "rx_rot270_straddle"
    words = mm.read_client_file(case / "rx_expect.hex")
    mm.write_client_file(tmp_path / "rx_client.hex", words, np.zeros(len(words), np.uint8))
    assert check_rx.main([str(case), str(tmp_path)]) == 0
    mm.write_client_file(tmp_path / "rx_client.hex", words[:-1], np.zeros(len(words) - 1, np.uint8))
    assert check_rx.main([str(case), str(tmp_path)]) == 1
    assert "missing" in capsys.readouterr().out
