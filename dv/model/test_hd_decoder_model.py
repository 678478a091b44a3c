import os

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import time

import numpy as np
import pytest

import check_dec
import msn_hd_decoder_model as dm
import msn_model as mm


# STREAMS
def transmit(mode, counts, seed=1, drains=None):
    """Frames of a transmitter from reset, with an optional mode change after frame drains[0]."""
    tx = mm.Transmitter()
    frames, sent, n = [], [], 0
    for i, count in enumerate(counts):
        words = mm.client_words(n, count, seed)
        n += count
        frames.append(tx.frame(mode, count, words))
        sent.append(words)
        if drains is not None and i == drains[0]:
            for d in range(mm.DRAIN_FRAMES, 0, -1):
                frames.append(tx.frame(mode, 0, drain=d, next_mode=drains[1]))
                sent.append(np.zeros((0, mm.CLIENT_W), np.uint8))
            mode = drains[1]
    return frames, sent


def line_bits(frames, offset=0, seed=1):
    rng = np.random.default_rng(seed)
    bits = np.concatenate([rng.integers(0, 2, offset, dtype=np.uint8)] + [f.bits for f in frames])
    starts = offset + np.concatenate([[0], np.cumsum([len(f.bits) for f in frames])[:-1]])
    return bits, starts


def receive(bits, cfg=dm.DecoderConfig(), gaps=None, **kwargs):
    """Whole line words only, one per cycle, with gaps[i] idle cycles before word i."""
    words = mm.pack_line(bits[:len(bits) // mm.HD_LINE_W * mm.HD_LINE_W])
    cycles = np.arange(len(words), dtype=np.int64) + 10
    for i, idle in (gaps or {}).items():
        cycles[i:] += idle
    return dm.run(words, cycles, cfg, **kwargs)


def payload_counts(mode, frames, loaded):
    cmax = mm.mode_info(mode).count_max
    return [0, 0] + [cmax] * loaded + [0] * (frames - loaded - 2)


def sent_words(sent, result):
    """Sent words of the frames whose blocks were output, in order."""
    by_mfi = {}
    for ob in result.outputs:
        by_mfi.setdefault(ob.block.fields.mfi, ob)
    out = [sent[mfi] for mfi in sorted(by_mfi) if len(sent[mfi])]
    return np.concatenate(out) if out else np.zeros((0, mm.CLIENT_W), np.uint8)


def assert_galois_agrees(result):
    mismatches, stats = dm.verify_captures(result.captures)
    assert not mismatches, mismatches[:3]
    return stats


# FIELD, SYNDROMES AND DECODE AGAINST GALOIS
@pytest.mark.parametrize("m,t", [(256, 2), (448, 4)])
def test_syndromes_match_galois(m, t):
    rng = np.random.default_rng(m + t)
    comps = rng.integers(0, 2, (20, 2 * m), dtype=np.uint8)
    gf = dm.galois_field()
    reference = np.asarray(gf(comps[:, :2 * m - 1].astype(np.int64)) @ dm._galois_powers(m, t))
    synd = dm.syndromes(comps)
    assert np.array_equal(synd[:, :t], reference[:, 0::2])
    assert np.array_equal(synd[:, dm.PARITY], comps.sum(axis=1) & 1)
    for s in (0, m - 1, m, 2 * m - 2, 2 * m - 1):
        flipped = comps.copy()
        flipped[:, s] ^= 1
        assert np.array_equal(dm.syndromes(flipped), synd ^ dm.flip_contribution(m, s)[None, :])


@pytest.mark.parametrize("m,t", [(256, 2), (320, 3), (512, 4)])
def test_decode_matches_galois_bch(m, t):
    rng = np.random.default_rng(10 * t + m)
    md = mm.mode_info(mm.mode_value(m, t))
    info = rng.integers(0, 2, (m, md.info_cols), dtype=np.uint8)
    prev = rng.integers(0, 2, (m, m), dtype=np.uint8)
    comps = mm.hd_components(prev, mm.hd_encode(prev, info, m, t))[:36].copy()
    first = mm.hd_components(None, mm.hd_encode(None, info, m, t))
    zero_column = np.arange(len(comps)) % 4 == 0
    comps[zero_column] = first[:len(comps)][zero_column]
    for j in range(len(comps)):
        errors = rng.choice(2 * m - 1, j % (t + 3), replace=False).tolist()
        if j % 3 == 1:
            errors[:1] = [2 * m - 1]
        comps[j, errors] ^= 1
    res = dm.decode(dm.syndromes(comps), m, t, zero_column)
    outcomes = set()
    for j in range(len(comps)):
        model = (bool(res.ok[j]), res.positions[j])
        assert model == dm.galois_reference(comps[j], m, t, zero_column[j], "bch"), j
        assert model == dm.galois_reference(comps[j], m, t, zero_column[j], "bm"), j
        outcomes.add((model[0], bool(model[1]) and model[1][-1] == 2 * m - 1))
    assert {(True, False), (True, True), (False, False)} <= outcomes


def test_galois_check_flags_a_wrong_correction():
    m, t = 384, 3
    rng = np.random.default_rng(5)
    md = mm.mode_info(mm.mode_value(m, t))
    info = rng.integers(0, 2, (m, md.info_cols), dtype=np.uint8)
    comps = mm.hd_components(None, mm.hd_encode(None, info, m, t))[:3].copy()
    comps[:, [40, 500, 700]] ^= 1
    stored = dm.syndromes(comps)
    right = (40, 500, 700)
    captures = [dm.Capture(m, t, comps[0], stored[0], False, True, right, 0),
                dm.Capture(m, t, comps[1], stored[1], False, True, (40, 500, 701), 1),
                dm.Capture(m, t, comps[2], stored[2], False, False, (), 2)]
    mismatches, stats = dm.verify_captures(captures)
    assert [(cap.cycle, what) for cap, what, _ in mismatches] == [
        (1, "galois does not confirm the correction"), (2, "the model fails where galois decodes")]
    assert stats["corrected"] == 2 and stats["failed"] == 1


def test_decode_rules_on_chosen_syndromes():
    m, t = 256, 3
    zero = np.zeros(dm.PARITY + 1, dtype=np.int64)

    # zero syndrome, parity set: only the extended parity bit flips
    only_parity = zero.copy()
    only_parity[dm.PARITY] = 1
    res = dm.decode(only_parity, m, t)
    assert res.ok[0] and res.positions[0] == (2 * m - 1,)

    # one error outside the shortened length
    outside = zero.copy()
    outside[:dm.PARITY] = [dm.GF_EXP[(k * 1000) % dm.GF_ORDER] for k in dm.SYND_POWERS]
    outside[dm.PARITY] = 1
    assert not dm.decode(outside, m, t).ok[0]
    word = np.zeros(1023, dtype=np.uint8)
    word[1022 - 1000] = 1
    decoded, count = dm.galois_code(t).decode(dm.galois_field().prime_subfield(word),
                                              output="codeword", errors=True)
    assert int(count) == 1 and not np.asarray(decoded).any()

    # t errors with odd parity need the parity bit too, one more than t
    comps = np.zeros((2, 2 * m), dtype=np.uint8)
    comps[:, [5, 300, 400]] = 1
    comps[1, 2 * m - 1] = 1
    res = dm.decode(dm.syndromes(comps), m, t)
    assert list(res.ok) == [True, False]
    assert res.positions[0] == (5, 300, 400)

    # an all-zero predecessor rejects a column-half position
    res = dm.decode(dm.syndromes(comps[:1]), m, t, zero_column=True)
    assert not res.ok[0]


# WINDOW, SCHEDULE AND OUTPUT
def test_clean_line_gives_the_payload():
    mode = mm.mode_value(384, 3)
    frames, sent = transmit(mode, payload_counts(mode, 26, 14))
    bits, _ = line_bits(frames, offset=700)
    result = receive(bits, capture=True)
    words, users, _ = result.words()
    assert len(words) == sum(len(s) for s in sent)
    assert np.array_equal(words, np.concatenate(sent)) and not users.any()
    for name, value in result.counters.items():
        if name not in ("rx_frames", "rx_words"):
            assert value == 0, name
    assert result.counters["rx_words"] == len(words)
    assert result.captures == []

    # fixed latency on a continuous line
    cfg = dm.DecoderConfig()
    latency = {ob.block.output_cycle - ob.block.cycle for ob in result.outputs}
    assert latency == {dm.output_delay(cfg.window, 384) + dm.OUTPUT_OFFSET}
    first, last = result.outputs[0].block, result.windows[0].blocks[-1]
    assert first.pred == "none" and result.windows[0].blocks[1].pred == "prev"
    assert last.output_cycle is None


@pytest.mark.parametrize("m,t", [(256, 4), (384, 3), (512, 2)])
def test_t_errors_per_component_are_corrected(m, t):
    mode = mm.mode_value(m, t)
    frames, sent = transmit(mode, payload_counts(mode, 16, 6), seed=m)
    bits, starts = line_bits(frames, offset=77)
    target = 5
    rows = np.repeat(np.arange(m), t)
    cols = (7 * rows + 37 * np.tile(np.arange(t), m)) % m
    assert (np.bincount(cols, minlength=m) == t).all()
    bits[starts[target] + mm.HDR_W + rows * m + cols] ^= 1
    result = receive(bits, capture=True)
    words, users, _ = result.words()
    assert np.array_equal(words, sent_words(sent, result)) and not users.any()
    assert result.counters["corr_ones"] + result.counters["corr_zeros"] == t * m
    assert result.counters["uncorr"] == 0 and result.counters["decode_drop"] == 0
    blk = next(b for b in result.windows[0].blocks if b.fields.mfi == target)
    assert blk.output_cycle is not None and np.count_nonzero(blk.flips) == t * m
    stats = assert_galois_agrees(result)
    assert stats["corrected"] == m and stats["failed"] == 0


def conflict_stream(seed, rate):
    mode = mm.mode_value(256, 2)
    frames, _ = transmit(mode, payload_counts(mode, 24, 12))
    bits, _ = line_bits(frames)
    noisy, _ = mm.add_errors(bits, rate, np.random.default_rng(seed))
    return frames, noisy


@pytest.mark.parametrize("rule", dm.CONFLICT_RULES)
def test_row_and_column_claim_one_bit(rule):
    frames, noisy = conflict_stream(0, 3e-3)
    result = receive(noisy, dm.DecoderConfig(conflict=rule), capture=True, trace=True)
    log = result.logs[0]
    blocks = result.windows[0].blocks
    cases = []
    for cycle, dec, kept in log.conflicts:
        if len(dec.recorded) > 2:
            continue
        for s, source in zip(dec.recorded, dec.sources):
            if s in dec.positions and source.block != dec.block and s >= 256:
                cases.append((dec, s, source, kept))
    assert cases
    assert result.counters["decode_drop"] == len(log.drops)
    for dec, s, source, kept in cases:
        # the crossing decode of the next pair commits first, and the row decode leaves the bit
        assert source.block == dec.block + 1 and source.component == s - 256
        assert dec.issue <= source.issue + dm.L_D < dec.issue + dm.L_D
        assert (kept is None) if rule == "drop" else (kept is None or s not in kept)
        row, col = dec.component, s - 256
        toggles = [t for t in log.toggles if t[1:4] == (dec.block, row, col)
                   and dec.issue <= t[0] <= dec.issue + dm.L_D]
        assert len(toggles) == 1 and toggles[0][4] is source
        if rule == "drop":
            blk = blocks[dec.block]
            sent_bit = frames[blk.fields.mfi].block[row, col]
            assert blk.received[row, col] != sent_bit and blk.data()[row, col] == sent_bit
    assert_galois_agrees(result)


def test_miscorrection_into_the_outgoing_block():
    frames, noisy = conflict_stream(9, 4.5e-3)
    result = receive(noisy, capture=True, trace=True)
    log = result.logs[0]
    blocks = result.windows[0].blocks
    found = 0
    for cycle, dec, discarded in log.discards:
        assert dec.pair == 1 and all(s < 256 for s in discarded)
        oldest = blocks[dec.block - 1]
        truth = frames[oldest.fields.mfi].block
        column = dec.component
        wrong = [s for s in discarded if oldest.received[s, column] == truth[s, column]]
        kept = [s for s in dec.positions if s >= 256]
        if not wrong or not kept:
            continue
        found += 1
        assert oldest.output_cycle is not None
        for s in wrong:
            assert oldest.flips[s, dec.component] == 0
            assert oldest.data()[s, dec.component] == truth[s, dec.component]
        for s in kept:
            assert any(t[0] == cycle and t[1:4] == (dec.block, dec.component, s - 256)
                       and t[4] is dec for t in log.toggles)
    assert found
    assert_galois_agrees(result)


def test_stall_marks_three_blocks_uncorrectable():
    mode = mm.mode_value(320, 3)
    frames, sent = transmit(mode, [0, 0] + [40] * 10 + [0] * 10)
    bits, starts = line_bits(frames)
    target = 6
    for r in range(4):
        for c in range(4):
            bits[starts[target] + mm.HDR_W + (50 + 30 * r) * 320 + 10 + 41 * c] ^= 1
    result = receive(bits, capture=True)
    marked = sorted(ob.block.fields.mfi for ob in result.outputs if ob.block.uncorrectable)
    assert marked == [target - 1, target, target + 1]
    assert result.counters["uncorr"] == 3
    assert result.counters["corr_ones"] + result.counters["corr_zeros"] == 0
    words, users, owners = result.words()
    expected = sent_words(sent, result)
    for n, (ob, _) in enumerate(owners):
        flagged = ob.block.fields.mfi in marked
        assert users[n] == flagged
        if ob.block.fields.mfi != target:
            assert np.array_equal(words[n], expected[n])
    stats = assert_galois_agrees(result)
    assert stats["failed"] > 0 and stats["corrected"] == 0


def test_above_threshold_marks_blocks():
    mode = mm.mode_value(256, 2)
    frames, _ = transmit(mode, payload_counts(mode, 20, 10))
    bits, _ = line_bits(frames)
    noisy, _ = mm.add_errors(bits, 8e-3, np.random.default_rng(4))
    result = receive(noisy, dm.DecoderConfig(engines=16), capture=True)
    assert result.counters["uncorr"] >= 8
    _, users, _ = result.words()
    assert users.sum() >= 8 * mm.mode_info(mode).count_max
    stats = assert_galois_agrees(result)
    assert stats["failed"] > stats["distinct_failed"] > 100


def test_slots_are_cut_at_the_next_period():
    mode = mm.mode_value(256, 4)
    frames, _ = transmit(mode, [0] * 14)
    bits, _ = line_bits(frames)
    noisy, _ = mm.add_errors(bits, 4e-3, np.random.default_rng(2))
    cfg = dm.DecoderConfig(engines=16)
    assert not cfg.valid()
    result = receive(noisy, cfg, trace=True)
    periods = result.windows[0].periods
    slots = result.logs[0].slots
    order = dm.slot_order(cfg.window, cfg.passes_for(256), 256, 16)
    assert len(order) == 2 * 6 * 16
    for cycle, n, k, b, j0 in slots:
        assert periods[n] <= cycle
        if n + 1 < len(periods):
            assert cycle < periods[n + 1]
        assert order[cycle - periods[n]] == (k, j0)
        assert b == n - cfg.window + 1 + k
    last = len(periods) - 1
    assert max(cycle - periods[last] for cycle, n, *_ in slots if n == last) >= len(order) - 16


def test_line_gaps_hold_the_output():
    mode = mm.mode_value(256, 3)
    frames, sent = transmit(mode, payload_counts(mode, 20, 8))
    bits, starts = line_bits(frames)
    gap_word = int(starts[12]) // mm.HD_LINE_W + 3
    result = receive(bits, gaps={gap_word: 500})
    words, _, _ = result.words()
    assert np.array_equal(words, sent_words(sent, result))
    delay = dm.output_delay(dm.DecoderConfig().window, 256) + dm.OUTPUT_OFFSET
    blocks = result.windows[0].blocks
    held = [b for b in blocks if b.output_cycle is not None and b.output_cycle > b.cycle + delay]
    assert held
    for b, blk in enumerate(blocks):
        if blk.output_cycle is not None:
            assert blk.output_cycle == max(blk.cycle + delay - dm.OUTPUT_OFFSET,
                                           blocks[b + 6].next_cycle) + dm.OUTPUT_OFFSET


def test_mode_change_discards_the_drain_blocks():
    old, new = mm.mode_value(256, 2), mm.mode_value(320, 3)
    counts = [0, 0, 30, 49, 49, 20] + [0, 40, 40, 0, 0, 0] + [0] * 8
    frames, sent = transmit(old, counts, drains=(5, new))
    bits, _ = line_bits(frames)
    result = receive(bits)
    assert [w.end for w in result.windows] == ["mode", "stream"]
    old_window = result.windows[0]
    drains = [b for b in old_window.blocks if b.fields.drain]
    assert len(drains) == 8
    assert [b.discarded for b in drains] == [False] + [True] * 7
    assert all(b.output_cycle is not None for b in old_window.blocks if not b.fields.drain)
    assert result.windows[1].blocks[0].pred == "zero"
    words, users, _ = result.words()
    assert np.array_equal(words, sent_words(sent, result)) and not users.any()
    assert len(words) == sum(counts[:12])

    # with periods too short for the slots, the last old period ends where the next would start
    noisy, _ = mm.add_errors(bits, 3e-3, np.random.default_rng(3))
    result = receive(noisy, dm.DecoderConfig(engines=16), trace=True)
    old_window, new_window = result.windows
    assert old_window.stop == old_window.blocks[-1].next_cycle + dm.D_P
    assert max(slot[0] for slot in result.logs[0].slots) == old_window.stop - 1
    assert min(slot[0] for slot in result.logs[1].slots) >= new_window.periods[0]


def test_flywheel_after_a_loss():
    mode = mm.mode_value(256, 2)
    frames, sent = transmit(mode, [0, 0] + [30] * 12 + [0] * 22)
    bits, starts = line_bits(frames)
    bad = mm.ALIGN_BITS ^ 1
    for n in range(14, 19):
        bits[starts[n]:starts[n] + mm.ALIGN_W] = bad
    result = receive(bits)
    assert result.counters["lof"] == 1
    first, second = result.windows[0], result.windows[1]

    # a count at every flywheel period start from the loss until the first block of the window
    # after the relock arrives
    step = first.blocks[-1].next_cycle - first.blocks[-1].cycle
    ticks = range(first.periods[len(first.blocks) - 1] + step, second.blocks[0].cycle, step)
    assert result.counters["lof_frames"] == len(ticks) >= mm.RX_WINDOW_DEFAULT - 1
    assert dm.lof_frames(result.windows[:1], None) is None
    assert dm.lof_frames(result.windows[:1], ticks[2]) == 2
    assert dm.lof_frames(result.windows[:1], ticks[2] + 1) == 3
    assert first.end == "loss"
    step = first.blocks[-1].next_cycle - first.blocks[-1].cycle
    tail = first.periods[len(first.blocks) - 1:]
    assert all(b - a == step for a, b in zip(tail, tail[1:])) and len(tail) == 7
    assert all(b.output_cycle is not None for b in first.blocks)
    assert second.blocks[0].cycle >= first.blocks[-1].output_cycle
    assert second.blocks[0].pred == "none"
    words, _, _ = result.words()
    assert np.array_equal(words[:12 * 30], np.concatenate(sent[2:14]))


def test_hundred_frames_m256_is_fast():
    mode = mm.mode_value(256, 4)
    frames, _ = transmit(mode, payload_counts(mode, 100, 88))
    bits, _ = line_bits(frames)
    noisy, _ = mm.add_errors(bits, 4e-3, np.random.default_rng(8))
    start = time.time(), time.process_time()
    result = receive(noisy, capture=True)
    wall, cpu = time.time() - start[0], time.process_time() - start[1]
    print(f"100 frames at mode 256: {wall:.1f} s wall, {cpu:.1f} s processor")
    words = result.words()[0]
    assert len(words) > 80 * 49
    assert cpu < 20
    assert_galois_agrees(result)


# CHECKER SELF-TEST
def write_dump(path, result, words, cycles, seed=5, engines=64, shift=0):
    path.mkdir(parents=True, exist_ok=True)
    with open(path / check_dec.LINE_FILE, "w") as fh:
        for cycle, h in zip(cycles, mm.bits_to_hex(words)):
            fh.write(f"{cycle} {h}\n")
    out, users, owners = result.words()
    with open(path / check_dec.CLIENT_FILE, "w") as fh:
        for n, h in enumerate(mm.bits_to_hex(out) if len(out) else []):
            fh.write(f"{owners[n][0].block.output_cycle + 30 + n % 40} {h} {users[n]}\n")
    lines = [f"test=selftest", f"seed={seed}", f"engines={engines}",
             f"snapshot_cycle={int(cycles[-1]) + 5000}"]
    for name in check_dec.COUNTERS:
        lines.append(f"cnt_{name}={result.counters[name] + (shift if name == 'uncorr' else 0)}")
    lines += ["rx_active=24583", "rx_passes_active=275234", "releases=1"]
    (path / check_dec.END_FILE).write_text("\n".join(lines) + "\n")


def test_check_dec_on_its_own_dump(tmp_path, capsys):
    mode = mm.mode_value(256, 3)
    frames, _ = transmit(mode, payload_counts(mode, 24, 12))
    bits, _ = line_bits(frames, offset=333)
    noisy, _ = mm.add_errors(bits, 3e-3, np.random.default_rng(6))
    words = mm.pack_line(noisy[:len(noisy) // mm.HD_LINE_W * mm.HD_LINE_W])
    cycles = np.arange(len(words)) + 40
    cycles[200:] += 17
    result = dm.run(words, cycles)
    assert result.counters["corr_ones"] > 0
    write_dump(tmp_path / "good", result, words, cycles)
    assert check_dec.main([str(tmp_path / "good")]) == 0
    assert "CHECK PASSED" in capsys.readouterr().out

    write_dump(tmp_path / "counter", result, words, cycles, shift=1)
    assert check_dec.main([str(tmp_path / "counter")]) == 1
    out = capsys.readouterr().out
    assert "first mismatch: (seed 5, frame -, cycle" in out and "CNT_UNCORR" in out

    write_dump(tmp_path / "word", result, words, cycles)
    lines = (tmp_path / "word" / check_dec.CLIENT_FILE).read_text().splitlines()
    cycle, text, user = lines[100].split()
    lines[100] = f"{cycle} {text[:-1]}{int(text[-1], 16) ^ 4:x} {user}"
    (tmp_path / "word" / check_dec.CLIENT_FILE).write_text("\n".join(lines) + "\n")
    assert check_dec.main([str(tmp_path / "word")]) == 1
    out = capsys.readouterr().out
    owner = result.words()[2][100][0].block
    assert f"first mismatch: (seed 5, frame mfi {owner.fields.mfi} " in out
    assert f"cycle {cycle}, expected client word 100 " in out and "1 bits differ" in out

    (tmp_path / "word" / check_dec.END_FILE).unlink()
    assert check_dec.main([str(tmp_path / "word")]) == 1
    assert "missing" in capsys.readouterr().out


def test_check_dec_unmarked_words_against_the_sent_ones(tmp_path, capsys, monkeypatch):
    import gen_mode_cases as gm
    gm.build_restart(tmp_path / "cases", "selftest")
    folder = tmp_path / "cases" / gm.RESTART_CASE_NAME
    line, _ = mm.read_line_file(folder / "rx_line.hex")
    # a gap in the line, because the dump spreads the first words of the blocks
    cycles = np.arange(len(line), dtype=np.int64)
    cycles[5:] += 9
    result = dm.run(line, cycles)
    write_dump(tmp_path / "dump", result, line, cycles)
    with open(tmp_path / "dump" / check_dec.END_FILE, "a") as fh:
        fh.write(f"case_dir={folder}\n")
    assert check_dec.main([str(tmp_path / "dump"), "--unmarked-sent"]) == 0
    out = capsys.readouterr().out
    assert "CHECK PASSED" in out and "marked words differ from the sent ones" in out

    # the output of the rule before the mark has a wrong unmarked word
    monkeypatch.setattr(dm, "marked_by_next", lambda blocks, b: False)
    words, users, _ = dm.run(line, cycles).words()
    problems = check_dec.unmarked_against_sent(words, users, np.arange(len(words)),
                                               folder / "tx_words.hex", 5)
    assert problems and "not sent" in problems[0]


def test_check_dec_latency_reads(tmp_path, capsys):
    mode = mm.mode_value(256, 3)
    frames, _ = transmit(mode, payload_counts(mode, 24, 12))
    bits, _ = line_bits(frames)
    words = mm.pack_line(bits[:len(bits) // mm.HD_LINE_W * mm.HD_LINE_W])
    # a gap in the line, because the dump spreads the first words of the blocks
    cycles = np.arange(len(words))
    cycles[200:] += 17
    result = dm.run(words, cycles)

    # a read a few cycles after every first word, with the latency from the line word that
    # holds the block's first bit
    def reads(path, error=0):
        write_dump(path, result, words, cycles)
        got = [int(line.split()[0]) for line in
               (path / check_dec.CLIENT_FILE).read_text().splitlines()]
        _, _, owners = result.words()
        lines = []
        for n, (ob, word) in enumerate(owners):
            if word:
                continue
            first = int(cycles[(ob.block.frame.position + mm.HDR_W) // mm.HD_LINE_W])
            k = len(lines) // 2
            lines += [f"latency_read{k}_cycle={got[n] + 5}",
                      f"latency_read{k}_value={got[n] - first + (error if k == 3 else 0)}"]
        lines.append(f"latency_reads={len(lines) // 2}")
        with open(path / check_dec.END_FILE, "a") as fh:
            fh.write("\n".join(lines) + "\n")

    reads(tmp_path / "good")
    assert check_dec.main([str(tmp_path / "good")]) == 0
    out = capsys.readouterr().out
    assert "CHECK PASSED" in out and "checked against the block output" in out

    reads(tmp_path / "bad", error=1)
    assert check_dec.main([str(tmp_path / "bad")]) == 1
    assert "expected LATENCY" in capsys.readouterr().out


# CONFLICT RULES
def test_conflict_outcome_of_each_rule():
    own = (10, 300, 400)
    for rule in dm.CONFLICT_RULES:
        assert dm.conflict_outcome(own, [], rule) == own
        assert dm.conflict_outcome(own, [10, 300, 400], rule) is None
        assert dm.conflict_outcome(own, [50, 60, 70], rule) is None

    # an own position recorded once
    assert dm.conflict_outcome(own, [300], "drop") is None
    assert dm.conflict_outcome(own, [300], "agree") == (10, 400)
    assert dm.conflict_outcome(own, [400, 10], "agree") == (300,)
    assert dm.conflict_outcome((10, 300), [300, 10], "agree") == ()

    # a position recorded twice is unchanged
    assert dm.conflict_outcome(own, [300, 300], "drop") is None
    assert dm.conflict_outcome(own, [300, 300], "agree") == own
    assert dm.conflict_outcome(own, [50, 50], "drop") == own
    assert dm.conflict_outcome(own, [50, 50], "agree") == own

    # a position that is not the decode's own
    assert dm.conflict_outcome(own, [50], "drop") == own
    assert dm.conflict_outcome(own, [50], "agree") is None
    assert dm.conflict_outcome(own, [50, 300], "agree") is None
    with pytest.raises(ValueError):
        dm.conflict_outcome(own, [], "first")


def component_flips(log, dec, m, last):
    """Positions of the decode's component toggled an odd number of times from its read cycle up
    to cycle last, inclusive."""
    out = {}
    for cycle, blk, r, c, _ in log.toggles:
        if not dec.issue <= cycle <= last:
            continue
        if blk == dec.block - 1 and c == dec.component:
            s = r
        elif blk == dec.block and r == dec.component:
            s = m + c
        else:
            continue
        out[s] = out.get(s, 0) ^ 1
    return {s for s, odd in out.items() if odd}


def expected_flips(dec, m):
    return {s for s in dec.positions if not (dec.pair == 1 and s < m)}


def agreeing_decodes(result, case):
    found = []
    for log in result.logs:
        for cycle, dec, kept in log.conflicts:
            if dm.conflict_cases(dec) == {case} and kept is not None:
                found.append((log, cycle, dec, kept))
    return found


def dr1_stream(seed, rate, rule):
    mode = mm.mode_value(256, 4)
    frames, _ = transmit(mode, payload_counts(mode, 20, 10))
    bits, _ = line_bits(frames)
    noisy, _ = mm.add_errors(bits, rate, np.random.default_rng(seed))
    cfg = dm.DecoderConfig(window=5, passes=(3, 1, 1, 1, 1), engines=64, conflict=rule)
    return receive(noisy, cfg, capture=True, trace=True)


def test_agreement_by_a_crossing_decode():
    frames, noisy = conflict_stream(0, 3e-3)
    result = receive(noisy, dm.DecoderConfig(conflict="agree"), capture=True, trace=True)
    found = agreeing_decodes(result, "crossing")
    partial = [f for f in found if f[3]]
    assert partial
    for log, cycle, dec, kept in found:
        # the crossing commit and the decode's own commit leave the engine's codeword
        assert all(src.block != dec.block for src in dec.sources)
        assert component_flips(log, dec, 256, cycle) == expected_flips(dec, 256)
        assert set(kept) == set(dec.positions) - set(dec.recorded)
        assert (cycle, dec, tuple(sorted(set(dec.recorded)))) in [
            (c, d, tuple(sorted(left))) for c, d, left in log.partials]
    assert result.counters["decode_drop"] == sum(len(log.drops) for log in result.logs)
    assert_galois_agrees(result)


def test_agreement_by_an_earlier_decode_of_the_component():
    result = dr1_stream(5, 6e-3, "agree")
    found = agreeing_decodes(result, "same")
    assert len(found) > 100
    for log, cycle, dec, kept in found:
        assert all(src.block == dec.block and src.component == dec.component
                   and src.issue < dec.issue for src in dec.sources)
        assert component_flips(log, dec, 256, cycle) == expected_flips(dec, 256)
    assert_galois_agrees(result)


def test_disagreement_is_dropped():
    frames, noisy = conflict_stream(0, 3e-3)
    for rule in dm.CONFLICT_RULES:
        result = receive(noisy, dm.DecoderConfig(conflict=rule), trace=True)
        other = [(log, cycle, dec, kept) for log in result.logs for cycle, dec, kept in log.conflicts
                 if dm.conflict_cases(dec) == {"other"}]
        assert other
        for log, cycle, dec, kept in other:
            mine = [tg for tg in log.toggles if tg[4] is dec]
            if rule == "agree":
                assert kept is None and not mine
            else:
                assert kept == dec.positions
                assert len(mine) == len(expected_flips(dec, 256))


def test_no_position_is_recorded_twice():
    # A second commit to one bit within a decode's flight would come from a decode that read
    # after the first and before it, so it records the first and never flips the bit again.
    # The twice rule of conflict_outcome is therefore reached in its unit test only.
    for rule in dm.CONFLICT_RULES:
        result = dr1_stream(6, 8e-3, rule)
        conflicts = [dec for log in result.logs for _, dec, _ in log.conflicts]
        assert len(conflicts) > 1000
        assert not any("twice" in dm.conflict_cases(dec) for dec in conflicts)


# RECEIVE COMMITS UNDER TRAFFIC
def test_receive_commits_apply_at_the_frame_and_the_empty_window():
    old, new = mm.mode_value(256, 4), mm.mode_value(256, 3)
    counts = [0, 0] + [40] * 12 + [0] * 10
    frames, _ = transmit(old, counts, drains=(13, new))
    bits, starts = line_bits(frames)
    noisy, _ = mm.add_errors(bits, 2e-3, np.random.default_rng(11))
    words = mm.pack_line(noisy[:len(noisy) // mm.HD_LINE_W * mm.HD_LINE_W])
    cycles = np.arange(len(words), dtype=np.int64)
    start_cycle = [int(s) // mm.HD_LINE_W for s in starts]
    base = dm.DecoderConfig(window=7, passes=(2, 2, 2, 2, 2))
    fewer = dm.DecoderConfig(window=7, passes=(1, 2, 2, 2, 2))
    smaller = dm.DecoderConfig(window=5, passes=(3, 3, 3, 3, 3))
    commits = [(start_cycle[6] + 25, fewer), (start_cycle[9] + 25, smaller)]
    result = dm.run(words, cycles, base, trace=True, commits=commits)
    first, second = result.windows[:2]
    assert first.cfg == base and first.changes == [(start_cycle[7] + dm.D_P, fewer)]
    assert second.cfg == smaller and second.blocks[0].fields.mode == new

    # two passes before the change, one after it, every slot of a period issued
    per_period = {}
    for cycle, n, *_ in result.logs[0].slots:
        per_period.setdefault(first.periods[n], set()).add(cycle - first.periods[n])
    sweep = 6 * 256 // 64
    for start, offsets in per_period.items():
        if start < start_cycle[7] + dm.D_P:
            assert max(offsets) < 2 * sweep and max(offsets) >= sweep
        else:
            assert max(offsets) < sweep
    assert any(start >= start_cycle[7] + dm.D_P for start in per_period)
    assert max(cycle - second.periods[n] for cycle, n, *_ in result.logs[1].slots) < 3 * 16


def test_rejected_receive_sets_change_nothing():
    mode = mm.mode_value(512, 4)
    frames, _ = transmit(mode, [0, 0] + [100] * 6 + [0] * 10)
    bits, starts = line_bits(frames)
    words = mm.pack_line(bits[:len(bits) // mm.HD_LINE_W * mm.HD_LINE_W])
    cycles = np.arange(len(words), dtype=np.int64) + 300
    base = dm.DecoderConfig()
    legal = dm.DecoderConfig(window=6, passes=(2, 3, 3, 4, 5))
    rejected = [dm.DecoderConfig(window=8), dm.DecoderConfig(window=4, passes=(1,) * 5),
                dm.DecoderConfig(window=9, passes=(1,) * 5),
                dm.DecoderConfig(passes=(2, 2, 0, 3, 4)),
                dm.DecoderConfig(window=6, passes=(2, 3, 3, 4, 6))]
    assert legal.valid() and not any(cfg.valid() for cfg in rejected)

    # before the first block the last legal set holds, whatever is rejected after it
    commits = [(10, rejected[0]), (20, legal)] + [(30 + n, cfg) for n, cfg in enumerate(rejected)]
    result = dm.run(words, cycles, base, commits=commits)
    assert result.windows[0].cfg == legal and not result.windows[0].changes

    # in sync a rejected set neither applies at the frame nor waits for an empty window
    late = [(int(starts[4]) // mm.HD_LINE_W + 300 + 40, cfg) for cfg in rejected]
    result = dm.run(words, cycles, base, commits=late)
    assert result.windows[0].cfg == base and not result.windows[0].changes


# HEADER ERRORS AND HEADER DECISIONS
def test_a_header_error_marks_its_block():
    mode = mm.mode_value(320, 3)
    frames, sent = transmit(mode, [0, 0] + [40] * 12 + [0] * 10)
    bits, starts = line_bits(frames)
    target = 6
    bits[starts[target] + np.array([70, 80, 90, 100])] ^= 1
    result = receive(bits)
    # the frame keeps the chain and pairs with its predecessor, which is marked too
    assert result.counters["hdr_err"] == 1 and result.counters["uncorr"] == 2
    words, users, owners = result.words()
    assert np.array_equal(words, sent_words(sent, result))
    for n, (ob, _) in enumerate(owners):
        assert users[n] == (ob.block.fields.mfi in (target - 1, target))
        assert ob.block.uncorrectable == (ob.block.fields.mfi in (target - 1, target))


@pytest.mark.parametrize("first_decoded", [False, True])
def test_far_end_restart_marks_the_block_before_the_failed_header(monkeypatch, first_decoded):
    import gen_mode_cases as gm
    line, steps, first, switch, sent, starts, changed, _ = gm.restart_line(
        first_decoded=first_decoded)
    cycles = np.arange(len(line), dtype=np.int64)

    def last_old(result):
        return next(ob for ob in result.outputs if ob.block.frame.position == starts[first - 1])

    def wrong_words(ob):
        return sum(not np.array_equal(ob.words[n], sent[first - 1][n]) for n in range(ob.count))

    result = dm.run(line, cycles)
    ob = last_old(result)
    window = result.windows[0]
    assert window.blocks[ob.index + 1].frame.header_error
    assert window.blocks[ob.index + 1].pred == "prev"
    assert [tuple(rc) for rc in np.argwhere(ob.block.flips)] == changed
    assert wrong_words(ob) > 0 and ob.block.uncorrectable
    assert not ob.block.frame.header_error
    # every syndrome of its own pair and of the pair with the new block is zero at its check
    assert not result.counters["decode_drop"]

    # without the mark the wrong block leaves unmarked
    monkeypatch.setattr(dm, "marked_by_next", lambda blocks, b: False)
    before = dm.run(line, cycles)
    ob = last_old(before)
    assert wrong_words(ob) > 0 and not ob.block.uncorrectable
    assert before.counters["uncorr"] == result.counters["uncorr"] - 1


def test_a_header_error_marks_the_window_opener_and_nothing_before_it():
    old, new = mm.mode_value(256, 2), mm.mode_value(256, 4)
    frames, sent = transmit(old, [0, 0, 30, 49, 49, 20, 10] + [0] * 12, drains=(6, new))
    bits, starts = line_bits(frames)
    first_new = 7 + mm.DRAIN_FRAMES
    # the first new frame keeps its header, the second loses it
    bits[starts[first_new + 1] + np.array([70, 80, 90, 100])] ^= 1
    result = receive(bits)
    window = result.windows[1]
    assert window.blocks[0].pred == "zero" and window.blocks[1].frame.header_error
    marked = [ob.block.fields.mfi for ob in result.outputs if ob.block.uncorrectable]
    assert marked == [first_new, first_new + 1]
    assert result.counters["uncorr"] == 2 and result.counters["hdr_err"] == 1


def test_a_split_header_holds_the_output_and_the_old_window():
    old, new = mm.mode_value(256, 2), mm.mode_value(256, 4)
    counts = [0, 0, 30, 49, 49, 20, 10] + [0] * 12
    frames, sent = transmit(old, counts, drains=(6, new))
    first_new = 7 + mm.DRAIN_FRAMES
    offset = (mm.HD_LINE_W - 64 - sum(len(f.bits) for f in frames[:first_new])) % mm.HD_LINE_W
    bits, starts = line_bits(frames, offset=offset)
    header_word = (starts[first_new] + mm.HDR_W - 1) // mm.HD_LINE_W
    assert header_word == starts[first_new] // mm.HD_LINE_W + 1
    gap = 300
    result = receive(bits, gaps={header_word: gap})
    old_window = result.windows[0]
    last = old_window.blocks[-1]
    header_cycle = header_word + 10 + gap
    assert last.next_header == header_cycle
    assert old_window.stop == header_cycle + dm.D_H > last.next_cycle + dm.D_P

    assert all(blk.output_cycle is None or blk.output_cycle < old_window.stop
               for blk in old_window.blocks)
    words, users, _ = result.words()
    assert np.array_equal(words, sent_words(sent, result)) and not users.any()

    # without a mode change, block b waits for the header decision of frame b+W
    frames, sent = transmit(old, [0, 0] + [30] * 14 + [0] * 8)
    target = 12
    offset = (mm.HD_LINE_W - 64 - sum(len(f.bits) for f in frames[:target])) % mm.HD_LINE_W
    bits, starts = line_bits(frames, offset=offset)
    header_word = (starts[target] + mm.HDR_W - 1) // mm.HD_LINE_W
    result = receive(bits, gaps={header_word: gap})
    window = result.windows[0]
    w = dm.DecoderConfig().window
    b = next(n for n, blk in enumerate(window.blocks) if blk.fields.mfi == target - w)
    assert window.blocks[b].output_cycle == header_word + 10 + gap + dm.D_H
    assert window.blocks[b - 1].output_cycle < header_word + 10
    words, users, _ = result.words()
    assert np.array_equal(words, sent_words(sent, result)) and not users.any()


def split_mode_change(gap, rate=3e-3, seed=5):
    """A t change at m = 320 whose first new header is split by gap idle cycles, with line
    errors, and the cycles c(n), h(n) of that first new frame."""
    old, new = mm.mode_value(320, 2), mm.mode_value(320, 4)
    cmax = mm.mode_info(old).count_max
    frames, sent = transmit(old, [0, 0, cmax, 61, cmax, 70, cmax] + [0] * 12, drains=(6, new))
    first_new = 7 + mm.DRAIN_FRAMES
    offset = (mm.HD_LINE_W - 64 - sum(len(f.bits) for f in frames[:first_new])) % mm.HD_LINE_W
    bits, starts = line_bits(frames, offset=offset)
    noisy, _ = mm.add_errors(bits, rate, np.random.default_rng(seed))
    header_word = (starts[first_new] + mm.HDR_W - 1) // mm.HD_LINE_W
    assert header_word == starts[first_new] // mm.HD_LINE_W + 1
    result = receive(noisy, gaps={header_word: gap}, trace=True)
    assert [w.end for w in result.windows] == ["mode", "stream"]
    assert result.counters["hdr_err"] == 0
    return result, header_word + 9, header_word + 10 + gap



def relock_line(m):
    """A loss at frame 18 with a relock in the quiet frames after it."""
    mode = mm.mode_value(m, 2)
    frames, _ = transmit(mode, [0, 0] + [30] * 12 + [0] * 22)
    bits, starts = line_bits(frames)
    for n in range(14, 19):
        bits[starts[n]:starts[n] + mm.ALIGN_W] = mm.ALIGN_BITS ^ 1
    return bits


@pytest.mark.parametrize("m,rows", [(256, 8), (320, 5), (448, 4)])
def test_lof_frames_end_at_the_first_beat_of_the_new_window(m, rows):
    bits = relock_line(m)
    base = receive(bits)
    first, second = base.windows
    block = second.blocks[0]  # the first block after the relock that opens a window
    step = first.blocks[-1].next_cycle - first.blocks[-1].cycle
    last_start = first.periods[len(first.blocks) - 1]
    flywheel = [last_start + k * step for k in range(1, 200)]

    # g(b), the word that completes row R - 1, with words taken from cycle 10
    rows_word = (block.frame.position + mm.HDR_W + rows * m - 1) // mm.HD_LINE_W
    assert block.rows_cycle == rows_word + 10

    # A gap ahead of the relock frame moves g(b) so that the first flywheel period beyond it is
    # prepared in cycle g(b) + 11, where it still counts, or g(b) + 12, where it does not.
    counted = next(k for k, start in enumerate(flywheel) if start - 3 > block.rows_cycle + 11)
    idle = flywheel[counted] - 3 - (block.rows_cycle + 11)
    gap_word = block.frame.position // mm.HD_LINE_W
    for extra, after_entry, expected in ((idle, 11, counted + 1), (idle - 1, 12, counted)):
        result = receive(bits, gaps={gap_word: extra})
        entry = result.windows[1].blocks[0].rows_cycle
        assert entry == block.rows_cycle + extra
        assert flywheel[counted] - 3 == entry + after_entry
        assert result.counters["lof_frames"] == expected, after_entry

    # an RX soft reset ends the count with the period prepared in its first cycle
    reset = flywheel[counted] - 3
    assert dm.lof_frames(base.windows[:1], None, reset=reset) == counted + 1
    assert dm.lof_frames(base.windows[:1], None, reset=reset - 1) == counted


def test_the_last_old_period_runs_until_the_header_decision():
    gap = 70
    result, first_cycle, header_cycle = split_mode_change(gap)
    old_window = result.windows[0]
    log = result.logs[0]
    last = len(old_window.periods)
    cfg = dm.DecoderConfig()
    start = first_cycle + dm.D_P
    assert old_window.stop == dm.mode_end(first_cycle, header_cycle) == header_cycle + dm.D_H
    assert old_window.last_period == start

    # the period of the last drain block issues from c(n) + D_P until E(n), in its own order
    order = dm.slot_order(cfg.window, cfg.passes_for(320), 320, cfg.engines)
    tail = [slot for slot in log.slots if slot[1] == last]
    assert tail and min(s[0] for s in tail) >= start
    assert max(s[0] for s in tail) < old_window.stop
    for cycle, n, k, b, j0 in tail:
        assert order[cycle - start] == (k, j0)
        assert b == n - cfg.window + 1 + k
    blocks = old_window.blocks
    span = min(len(order), old_window.stop - start)
    expected = [i for i, (k, _) in enumerate(order[:span])
                if blocks[last - cfg.window + 1 + k].pred != "none"]
    assert sorted(cycle - start for cycle, *_ in tail) == expected
    assert all(cycle < start for cycle, n, *_ in log.slots if n == last - 1)

    # its decodes change only discarded blocks, and their drops count
    late = [dec for _, dec, _ in log.drops if dec.period == last]
    assert late
    assert sum(blk.drops for win in result.windows for blk in win.blocks) \
        == result.counters["decode_drop"] == sum(len(lg.drops) for lg in result.logs)
    touched = {blk for _, blk, _, _, dec in log.toggles if dec.period == last}
    assert touched and all(old_window.blocks[b].output_cycle is None for b in touched)
    assert all(old_window.blocks[b].discarded for b in touched)

    # the same line without the gap ends the old mode at c(n) + D_P, and only the drops differ
    plain, first_plain, header_plain = split_mode_change(0)
    assert plain.windows[0].last_period is None
    assert plain.windows[0].stop == first_plain + dm.D_P
    assert not [slot for slot in plain.logs[0].slots if slot[1] == last]
    words, users, _ = result.words()
    plain_words, plain_users, _ = plain.words()
    assert np.array_equal(words, plain_words) and np.array_equal(users, plain_users)
    counters = dict(result.counters, decode_drop=None)
    assert counters == dict(plain.counters, decode_drop=None)
    assert result.counters["decode_drop"] == plain.counters["decode_drop"] + len(late)


def test_a_late_header_decision_ends_the_old_mode_early():
    c = 1000
    assert dm.mode_end(c, c + 1) == c + dm.D_P
    assert dm.mode_end(c, c + dm.D_P - 3 - dm.D_H) == c + dm.D_P
    assert dm.mode_end(c, c + dm.D_P - 2 - dm.D_H) == c + dm.D_P - 2
    assert dm.mode_end(c, c + dm.D_P - dm.D_H) == c + dm.D_P
    assert dm.mode_end(c, c + dm.D_P + 1 - dm.D_H) == c + dm.D_P + 1

    # with slots that fill the period, the period before the last drain block is cut at E(n)
    old, new = mm.mode_value(256, 2), mm.mode_value(320, 3)
    frames, _ = transmit(old, [0, 0, 30, 49, 49, 20] + [0] * 10, drains=(5, new))
    first_new = 6 + mm.DRAIN_FRAMES
    offset = (mm.HD_LINE_W - 64 - sum(len(f.bits) for f in frames[:first_new])) % mm.HD_LINE_W
    bits, starts = line_bits(frames, offset=offset)
    noisy, _ = mm.add_errors(bits, 3e-3, np.random.default_rng(3))
    header_word = (starts[first_new] + mm.HDR_W - 1) // mm.HD_LINE_W
    gap = dm.D_P - 2 - dm.D_H - 1
    result = receive(noisy, dm.DecoderConfig(engines=16), gaps={header_word: gap}, trace=True)
    old_window = result.windows[0]
    first_cycle = header_word + 9
    assert old_window.stop == first_cycle + dm.D_P - 2
    assert old_window.last_period is None
    assert max(slot[0] for slot in result.logs[0].slots) == old_window.stop - 1
