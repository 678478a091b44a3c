import os

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np
import pytest

import check_sd
import msn_model as mm
import msn_sd_channel as ch
import msn_sd_rx_model as rm

PACE = (285, 352)  # line words per cycle at 200 Gb/s of client payload
FAST_PACE = (1, 1)
CLEAN_DB = 5.0
BEYOND_DB = 3.0


def sent_frames(count: int, seed: int, payload=(55, 54, 0, 55, 30, 55, 55, 55, 55, 55, 55, 55)):
    tx = mm.Transmitter()
    frames, first = [], 0
    for n in range(count):
        words = payload[n % len(payload)]
        frames.append(tx.frame(mm.SD_MODE, words, mm.client_words(first, words, seed),
                               user=0x1234_0000 + n))
        first += words
    return frames


def sent_words(frames) -> np.ndarray:
    return np.concatenate([f.words for f in frames if len(f.words)])


def line(frames, seed, *, ebn0_db=None, offset=0, rotation=0, pace=PACE):
    rng = np.random.default_rng(seed)
    words = rm.build_line(frames, rng, ebn0_db=ebn0_db, offset=offset, rotation=rotation)
    return words, rm.paced_cycles(len(words), *pace)


# SAMPLE LAYOUT
def test_samples_of_a_line_word():
    samples = np.arange(rm.WORD_SAMPLES, dtype=np.uint8) & 7
    word = ch.samples_to_line_bits(samples)
    assert word.size == rm.WORD_BITS
    assert int(word[3 * 5 + 2]) == 1 and int(word[3 * 5]) == 1  # sample 5 is 3'b101
    assert np.array_equal(rm.line_samples(word[None, :]), samples)


def test_paced_cycles_keep_the_frame_spacing():
    cycles = rm.paced_cycles(2000, 51, 62)
    frame_words = rm.FRAME_SAMPLES / rm.WORD_SAMPLES
    starts = [cycles[int(k * frame_words)] for k in range(15)]
    assert min(np.diff(starts)) == rm.MIN_FRAME_CYCLES
    cycles = rm.paced_cycles(2000, *PACE)
    assert abs((cycles[1026] - cycles[0]) / 10 - 126.72) < 0.5


# ROUND TRIP WITH THE ENCODER MODEL
@pytest.mark.parametrize("offset,rotation", [(0, 0), (200, 180), (639, 0), (100, 180)])
def test_clean_round_trip(offset, rotation):
    frames = sent_frames(6, seed=1)
    words, cycles = line(frames, 2, offset=offset, rotation=rotation)
    res = rm.receive(words, cycles)
    delivered = res.delivered()
    assert res.events[0][:2] == ("hunt", offset) and res.events[0][2] == rotation
    # the presync word is frame 1, which is delivered unless its alignment word straddles
    straddle = (offset + rm.FRAME_SAMPLES) % rm.WORD_SAMPLES + mm.ALIGN_W > rm.WORD_SAMPLES
    assert straddle == (offset == 200)
    first = 2 if straddle else 1
    assert [f.fields.mfi for f in delivered] == list(range(first, first + len(delivered)))
    assert all(f.rotation == rotation and not f.uncorrectable for f in delivered)
    expected = np.concatenate([frames[f.fields.mfi].words for f in delivered if f.count])
    assert np.array_equal(rm.expected_words(delivered)[0], expected)
    assert [f.overhead.user for f in delivered] == [0x1234_0000 + f.fields.mfi for f in delivered]
    c = res.counters
    assert (c["corr_ones"], c["corr_zeros"], c["uncorr"], c["hdr_err"], c["lom"], c["lof"],
            c["bip_err"], c["sd_overrun"]) == (0, 0, 0, 0, 0, 0, 0, 0)
    assert c["rx_frames"] == len(delivered) and c["rx_words"] == len(expected)


def test_noisy_round_trip_counts_every_correction():
    frames = sent_frames(5, seed=3)
    words, cycles = line(frames, 4, ebn0_db=CLEAN_DB, offset=10)
    res = rm.receive(words, cycles)
    delivered = res.delivered()
    assert len(delivered) == 3
    received = rm.line_samples(words)
    ones = zeros = 0
    for f in delivered:
        sent = frames[f.fields.mfi]
        assert np.array_equal(f.bits, sent.block)
        hard = ch.hard_bits(received[f.position + mm.HDR_W:f.position + rm.FRAME_SAMPLES])
        hard = hard.reshape(mm.SD_N, mm.SD_N)
        ones += int(np.count_nonzero((hard == 1) & (sent.block == 0)))
        zeros += int(np.count_nonzero((hard == 0) & (sent.block == 1)))
    assert ones > 0 and zeros > 0
    assert (res.counters["corr_ones"], res.counters["corr_zeros"]) == (ones, zeros)
    assert res.counters["uncorr"] == 0 and res.counters["bip_err"] == 0


def test_beyond_correction_marks_blocks_and_counts_bip():
    frames = sent_frames(4, seed=5)
    words, cycles = line(frames, 6, ebn0_db=BEYOND_DB, offset=0)
    res = rm.receive(words, cycles)
    delivered = res.delivered()
    assert delivered and all(f.uncorrectable for f in delivered)
    assert res.counters["uncorr"] == len(delivered)
    users = rm.expected_words(delivered)[1]
    assert users.all()


def test_fast_frames_are_overruns_passed_on_undecoded():
    frames = sent_frames(6, seed=7)
    words, _ = line(frames, 8, ebn0_db=CLEAN_DB)
    # words up to frame 3 arrive at full rate, then at the 200 Gb/s pace
    fast = int(3.5 * rm.FRAME_SAMPLES / rm.WORD_SAMPLES)
    cycles = np.concatenate([np.arange(fast), fast + 50 + rm.paced_cycles(len(words) - fast,
                                                                          *PACE)])
    res = rm.receive(words, cycles)
    overrun = [f for f in res.frames if f.overrun]
    assert [f.fields.mfi for f in overrun] == [2, 3]
    for f in overrun:
        assert f.uncorrectable and f.corrected_ones == 0 and f.corrected_zeros == 0
        assert np.array_equal(f.bits, ch.hard_bits(rm.line_samples(words)[
            f.position + mm.HDR_W:f.position + rm.FRAME_SAMPLES]).reshape(mm.SD_N, mm.SD_N))
    assert res.counters["sd_overrun"] == 2
    assert not any(f.uncorrectable for f in res.delivered() if not f.overrun)


def test_slip_loses_frame_after_five_bad_words_and_relocks():
    frames = sent_frames(16, seed=9)
    words, cycles = line(frames, 10)
    samples = rm.line_samples(words)
    cut = int(3.3 * rm.FRAME_SAMPLES)
    samples = np.concatenate([samples[:cut], samples[cut + 3:]])
    usable = len(samples) // rm.WORD_SAMPLES * rm.WORD_SAMPLES
    res = rm.SdReceiver().run(samples[:usable], cycles[:usable // rm.WORD_SAMPLES])
    assert res.counters["lof"] == 1
    loss = next(e for e in res.events if e[0] == "loss")
    assert loss[1] == 8 * rm.FRAME_SAMPLES  # frames 4 to 8 have bad words, 8 is the fifth
    runs = {f.run for f in res.delivered()}
    assert runs == {0, 1}
    # flywheel ticks every 128 cycles from the tick of frame 6: the first takes frame 7, the
    # next two come before the lock frame (stream frame 11, whose word straddles) and count
    frames_run0 = [f for f in res.frames if f.run == 0]
    lock = next(f for f in res.frames if f.run == 1)
    step = frames_run0[-1].cycle - frames_run0[-2].cycle
    ticks = [frames_run0[-1].cycle + rm.dm.TICK_DELAY + k * step for k in range(2, 5)]
    assert sum(t <= lock.cycle for t in ticks) == res.counters["lof_frames"] == 2
    # blocks received after the slip and before the loss are decoded where the frame was
    flywheel = [f for f in res.delivered() if f.run == 0 and f.position > cut]
    assert len(flywheel) == 4 and all(f.uncorrectable for f in flywheel)


def test_flywheel_counts_ticks_without_a_block_up_to_the_next_frame_start():
    run0 = [rm.SdFrame(0, 0, c, None, None, 0, 0) for c in (100, 226, 353)]
    res = rm.SdRxResult(frames=list(run0), events=[("loss", 0, 0, None)])
    assert rm.lof_frames(res) is None  # no relock before the end
    # ticks at 377 (frame 353), then 504 (takes the last block), 631, 758, 885, and a tick in
    # the cycle of the frame start counts
    for start, expected in ((630, 0), (631, 1), (757, 1), (758, 2), (886, 3)):
        res.frames = run0 + [rm.SdFrame(0, 0, start, None, None, 0, 1)]
        assert rm.lof_frames(res) == expected, start
    # decoded blocks hold the ticks of a fast run back by the 112-cycle spacing, and the
    # flywheel step is at least 112
    fast = [rm.SdFrame(0, 0, c, None, None, 0, 0) for c in (0, 103, 206, 309)]
    assert rm.run_ticks(fast) == [127, 239, 351]
    res = rm.SdRxResult(frames=fast + [rm.SdFrame(0, 0, 800, None, None, 0, 1)],
                        events=[("loss", 0, 0, None)])
    assert rm.lof_frames(res) == 3  # 463 takes the last block, 575, 687 and 799 count
    # passed blocks only keep the next tick 80 cycles away
    for f in fast[1:]:
        f.overrun = True
    assert rm.run_ticks(fast) == [127, 239, 333]
    assert rm.lof_frames(res) == 3  # 445, then 557, 669 and 781



def test_flywheel_step_takes_the_loss_frame_when_its_alignment_word_straddles():
    # frame starts 126 and 127 cycles apart, and the loss frame 128 after the last one
    run0 = [rm.SdFrame(0, 0, c, None, None, 0, 0) for c in (100, 226, 353)]
    assert rm.run_ticks(run0) == [250, 377]
    assert rm.flywheel_step(run0) == 127
    assert rm.flywheel_step(run0, 481) == 128

    # ticks 504, 631, 758 with the word inside one line word, 505, 633, 761 with it straddling
    for loss_start, relock, expected in ((None, 631, 1), (None, 632, 1), (481, 632, 0),
                                         (481, 633, 1), (481, 760, 1), (481, 761, 2)):
        res = rm.SdRxResult(frames=run0 + [rm.SdFrame(0, 0, relock, None, None, 0, 1)],
                            events=[("loss", 0, 0, loss_start)])
        assert rm.lof_frames(res) == expected, (loss_start, relock)

    # the loss frame start is kept only when the word ends in the next line word
    cycles = np.arange(10, dtype=np.int64) * 2 + 7
    inside = 3 * rm.WORD_SAMPLES - mm.ALIGN_W
    assert rm.SdReceiver._loss_start(cycles, inside) is None
    assert rm.SdReceiver._loss_start(cycles, inside + 1) == int(cycles[2])


def test_loss_frame_straddling_two_line_words_gives_its_start():
    frames = sent_frames(16, seed=9)
    offset = 600 - 8 * rm.FRAME_SAMPLES % rm.WORD_SAMPLES  # frame 8 starts at sample 600 of a word
    words, cycles = line(frames, 10, offset=offset)
    samples = rm.line_samples(words)
    for n in range(4, 9):
        start = offset + n * rm.FRAME_SAMPLES
        samples[start:start + mm.ALIGN_W] ^= rm.SIGN
    res = rm.SdReceiver().run(samples, cycles)
    loss = next(e for e in res.events if e[0] == "loss")
    assert loss[1] == offset + 8 * rm.FRAME_SAMPLES
    assert loss[3] == int(cycles[loss[1] // rm.WORD_SAMPLES])
    run0 = [f for f in res.frames if f.run == 0]
    assert rm.flywheel_step(run0, loss[3]) == max(112, loss[3] - run0[-1].cycle)


def test_tolerance_applied_at_a_boundary_judges_the_next_frame_on():
    frames = sent_frames(14, seed=18)
    for n in range(4, 9):
        frames[n].bits[[3, 10, 17, 24]] ^= 1  # four errors in the alignment words of frames 4 to 8
    words, cycles = line(frames, 19)
    assert rm.receive(words, cycles).counters["lof"] == 0
    strict = rm.receive(words, cycles, [(0, 6), (3 * rm.FRAME_SAMPLES, 2)])
    assert strict.counters["lof"] == 1
    assert next(e for e in strict.events if e[0] == "loss")[1] == 8 * rm.FRAME_SAMPLES
    at_frame = rm.receive(words, cycles, [(0, 6), (4 * rm.FRAME_SAMPLES, 2)])
    assert at_frame.counters["lof"] == 0
    early = rm.receive(words, cycles, [(0, 6), (4 * rm.FRAME_SAMPLES - 1, 2)])
    assert early.counters["lof"] == 1


def test_prbs_checker_counts_each_error_once_and_reloads():
    words = mm.Prbs31().words(200)
    assert rm.prbs_check(words) == (0, 0)
    hit = words.copy()
    hit[5, [0, 100, 1023]] ^= 1
    hit[9, 7] ^= 1
    assert rm.prbs_check(hit) == (4, 0)
    # 64 words of another phase make the next word a load word, and the count goes on from there
    shifted = np.concatenate([words[:20], mm.Prbs31().words(300)[200:264], words[100:130]])
    errors, losses = rm.prbs_check(shifted)
    assert losses == 1
    assert errors == int(np.count_nonzero(shifted[20:84] != words[20:84]))


def test_checker_compares_the_prbs_count_and_the_transmit_counters(tmp_path, capsys):
    tx = mm.Transmitter()
    frames = [tx.frame(mm.SD_MODE, 55, prbs=True) for _ in range(8)]
    frames[3].bits[mm.HDR_W + mm.SD_N * 6 + 5] ^= 1  # one corrected bit
    words, cycles = line(frames, 21)
    res = rm.receive(words, cycles)
    write_dump(tmp_path, words, cycles, res)
    end = tmp_path / check_sd.END_FILE
    text = end.read_text().replace("rx_active=24583", "rx_active=24839") + "prbs_from_start=1\n"
    end.write_text(text)
    assert check_sd.main([str(tmp_path)]) == 0
    end.write_text(text.replace("cnt_prbs_err=0", "cnt_prbs_err=1"))
    assert check_sd.main([str(tmp_path)]) == 1
    end.write_text(text.replace("tx_counter_frames=9", "tx_counter_frames=7"))
    assert check_sd.main([str(tmp_path)]) == 1
    end.write_text(text.replace("tx_seen_words=600\n", ""))
    assert check_sd.main([str(tmp_path)]) == 1
    assert "CNT_TX_FRAMES >= 8" in capsys.readouterr().out


def test_prbs_count_follows_the_changes_of_the_checker_enable():
    words = mm.Prbs31().words(400)
    words[[20, 150, 300], 5] ^= 1
    end = {"rx_active": str(24583 | 1 << 8), "prbs_from_start": "1"}
    assert check_sd.prbs_count(words, True, []) == 3
    # off from word 100 to 200: the error in word 150 is not taken, 200 is a load word
    assert check_sd.prbs_count(words, True, [(100, 0), (200, 1)]) == 2
    words[200, 1000] ^= 1  # in the state bits of the load word
    assert check_sd.prbs_count(words, True, [(100, 0), (200, 1)]) > 100
    words[200, 1000] ^= 1
    frames = [rm.SdFrame(0, 0, 0, None, None, 0, 0, count=400, words=words)]
    end.update(prbs_change0_on="0", prbs_change0_first="90", prbs_change0_last="110",
               prbs_change1_on="1", prbs_change1_first="180", prbs_change1_last="210")
    lines = []
    assert check_sd.expected_prbs(frames, end, lines) == 2
    # a change whose range holds an errored word leaves the count open
    end["prbs_change1_first"] = "140"
    assert check_sd.expected_prbs(frames, end, lines) is None
    end["prbs_change1_first"] = "180"
    end["rx_active"] = "24583"  # the last change must leave the active value
    assert check_sd.expected_prbs(frames, end, lines) is None


def test_index_jump_counts_twice():
    tx = mm.Transmitter()
    frames = [tx.frame(mm.SD_MODE) for _ in range(4)]
    tx.mfi = 40
    frames += [tx.frame(mm.SD_MODE) for _ in range(3)]
    words, cycles = line(frames, 11)
    res = rm.receive(words, cycles)
    assert res.counters["lom"] == 2
    assert [f.fields.mfi for f in res.delivered()] == [1, 2, 3, 4, 41]



def frames_with_bip_errors(errors: dict[int, int], jump_at: int | None = None) -> list:
    """Clean frames whose bip8 field is wrong by the given mask at the given frames."""
    tx = mm.Transmitter()
    frames = []
    for n in range(8):
        if n == jump_at:
            tx.mfi = 40
        tx.bip ^= errors.get(n, 0)
        frames.append(tx.frame(mm.SD_MODE))
    return frames


def test_unconfirmed_chain_start_header_is_not_compared_with_the_block_before():
    frames = frames_with_bip_errors({2: 0x01, 4: 0x0F, 5: 0x07})
    frames[4].bits[:mm.HDR_W] = mm.header_encode(mm.Fields(200, mm.SD_MODE, 1, 0, mm.SD_MODE))
    words, cycles = line(frames, 12)
    res = rm.receive(words, cycles)
    assert res.counters["lom"] == 1 and res.counters["hdr_err"] == 0
    assert [f.fields.mfi for f in res.delivered()] == [1, 2, 3, 4, 5, 6]
    assert res.counters["bip_err"] == 1 + 3


def test_confirmed_jump_starts_a_new_bip_comparison():
    frames = frames_with_bip_errors({4: 0x03, 5: 0x0F, 6: 0x01}, jump_at=4)
    words, cycles = line(frames, 13)
    res = rm.receive(words, cycles)
    assert res.counters["lom"] == 2
    assert [f.fields.mfi for f in res.delivered()] == [1, 2, 3, 4, 41, 42]
    assert res.counters["bip_err"] == 2 + 1


# CHECKER
def write_dump(folder, words, cycles, res, *, blocks=None, corrupt=False, latency_reads=None):
    """Client words a fixed time after each frame start and, unless given, one LATENCY read of
    the last block at the end."""
    delivered = res.delivered()
    blocks = len(delivered) if blocks is None else blocks
    latency = 500
    if latency_reads is None:
        last = [f for f in delivered[:blocks] if f.count][-1]
        latency_reads = [(int(cycles[-1]) + 1000, last.cycle + latency - last.block_cycle)]
    with open(folder / check_sd.LINE_FILE, "w") as fh:
        for cycle, hexword in zip(cycles, mm.bits_to_hex(words)):
            fh.write(f"{cycle} {hexword}\n")
    client_words, users, owners = rm.expected_words(delivered[:blocks])
    with open(folder / check_sd.CLIENT_FILE, "w") as fh:
        for n, hexword in enumerate(mm.bits_to_hex(client_words) if len(client_words) else []):
            f = delivered[owners[n][0]]
            if corrupt and n == 7:
                hexword = hexword[:-1] + ("0" if hexword[-1] != "0" else "1")
            fh.write(f"{f.cycle + latency + owners[n][1]} {hexword} {users[n]}\n")
    counters = res.prefix_counters(blocks)
    with open(folder / check_sd.END_FILE, "w") as fh:
        fh.write("test=unit\nseed=1\nreleases=1\nrx_active=24583\n")
        fh.write(f"snapshot_cycle={int(cycles[-1]) + 2000}\n")
        for name, value in counters.items():
            fh.write(f"cnt_{name}={value}\n")
        for name, counted, seen in (("words", 600, 600), ("underruns", 0, 0), ("frames", 9, 8)):
            fh.write(f"tx_counter_{name}={counted}\ntx_seen_{name}={seen}\n")
    with open(folder / check_sd.LATENCY_FILE, "w") as fh:
        for cycle, value in latency_reads:
            fh.write(f"{cycle} {value}\n")


def test_checker_passes_a_matching_dump_and_reports_a_bad_word(tmp_path, capsys):
    frames = sent_frames(8, seed=12)
    words, cycles = line(frames, 13, ebn0_db=CLEAN_DB, offset=300)
    res = rm.receive(words, cycles)
    write_dump(tmp_path, words, cycles, res)
    assert check_sd.main([str(tmp_path), "--latency"]) == 0
    write_dump(tmp_path, words, cycles, res, blocks=len(res.delivered()) - 1)
    assert check_sd.main([str(tmp_path), "--latency"]) == 0
    write_dump(tmp_path, words, cycles, res, corrupt=True)
    assert check_sd.main([str(tmp_path)]) == 1
    out = capsys.readouterr().out
    assert "first mismatch: (seed 1, frame mfi" in out and "client word 7" in out


def test_checker_rejects_too_few_blocks_and_a_wrong_latency(tmp_path):
    frames = sent_frames(8, seed=14)
    words, cycles = line(frames, 15)
    res = rm.receive(words, cycles)
    write_dump(tmp_path, words, cycles, res, blocks=2)
    assert check_sd.main([str(tmp_path)]) == 1
    write_dump(tmp_path, words, cycles, res)
    assert check_sd.main([str(tmp_path), "--latency"]) == 0
    assert check_sd.main([str(tmp_path), "--latency", "--latency-limit", "400"]) == 1
    write_dump(tmp_path, words, cycles, res, latency_reads=[(int(cycles[-1]) + 1000, 1)])
    assert check_sd.main([str(tmp_path), "--latency"]) == 1


def test_checker_takes_either_output_before_the_first_decoded_header(tmp_path):
    frames = sent_frames(8, seed=16)
    frames[1].bits[64:68] ^= 1  # four errors, the header of the lock frame does not decode
    words, cycles = line(frames, 17)
    res = rm.receive(words, cycles)
    assert [f.status for f in res.frames[:2]] == ["uncertain", "delivered"]
    assert res.counters["hdr_err"] == 1
    write_dump(tmp_path, words, cycles, res)
    assert check_sd.main([str(tmp_path), "--latency"]) == 0
    both = rm.receive(words, cycles, unknown_mode_output=True)
    assert both.delivered()[0].fields is None and both.delivered()[0].count == 54
    write_dump(tmp_path, words, cycles, both)
    assert check_sd.main([str(tmp_path), "--latency"]) == 0
