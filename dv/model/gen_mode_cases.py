#!/usr/bin/env python3
import os

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import msn_hd_decoder_model as dm
import msn_model as mm

CASE_NAME = "rx_mode_lost_countdown"
GAP_CASE_NAME = "rx_mode_gap"
GAP_CYCLES = 80  # idle cycles after the header of the first new-mode frame
SPLIT_CASE_NAME = "rx_mode_split_header"
SPLIT_CYCLES = 400  # idle cycles inside the header of the first new-mode frame
SPLIT_NOISY_CASE_NAME = "rx_mode_split_noisy"
SPLIT_NOISY_CYCLES = 70  # puts the second-pass row commits of the last old block after the gap
SPLIT_NOISY_RATE = 3e-3  # block bit errors of the noisy split-header case
RISE_CASE_NAME = "rx_mode_t_rise"
RISE_ALTERNATING = mm.RX_WINDOW_MAX + 3  # new frames without two adjacent decoded headers, odd
NOISY_CASE_NAME = "rx_mode_lost_noisy"
RESTART_CASE_NAME = "rx_mode_restart_hdr_err"
RESTART_DECODED_CASE_NAME = "rx_mode_restart_hdr_dec"
RESTART_ROW = 100  # row of the last old block that the mismatched pair changes
RESTART_GROUP = 2  # slot of the mismatched pair whose decodes change it
RESTART_SPARE = 8  # error columns beyond the 21 that the row syndromes need
NOISY_RATE = 1e-3  # block bit errors of the noisy lost-countdown case
FLUSH_FRAMES = mm.RX_WINDOW_MAX + 2
USER = 0x3200_0204
LOST_ERRORS = 4


@dataclass
class Step:
    mode: int
    count: int = 0
    drain: int = 0
    next_mode: int | None = None
    lost: bool = False
    restart: bool = False  # the far end restarts from reset before this frame
    note: str = ""


# SWITCH KEYS
# For each switch, the line word holding the first header bit of the first frame of the new
# mode and the word that completes the header of the frame after it, so the testbench can
# place RX_MODE_CHANGE between them.
def switch_keys(steps: list, starts: list, switches: list, res: mm.RxResult) -> list:
    changes = [e[1] for e in res.events if e[0] == "mode_change"]
    if changes != [starts[n] for n in switches]:
        raise RuntimeError(f"the receive model switches at line bits {changes}, the plan at "
                           f"{[starts[n] for n in switches]}")
    words = [f"{starts[n] // mm.HD_LINE_W}:{(starts[n + 1] + mm.HDR_W - 1) // mm.HD_LINE_W}"
             for n in switches]
    return [f"expect_rx_mode_changes={len(switches)}",
            f"expect_switch_frames={','.join(str(n) for n in switches)}",
            f"expect_switch_words={','.join(words)}",
            f"expect_switch_modes={','.join(f'0x{steps[n].mode:02x}' for n in switches)}"]


# FRAME PLAN
def plan() -> tuple[list, dict]:
    t2, t4 = mm.mode_value(320, 2), mm.mode_value(320, 4)
    cmax = mm.mode_info(t2).count_max
    steps = [Step(t2), Step(t2)]
    steps += [Step(t2, c) for c in (cmax, 61, cmax)]

    # to t = 4 with one drain header left
    kept = 3
    for d in range(mm.DRAIN_FRAMES, 0, -1):
        what = "decodes" if d == kept else "4 header errors"
        steps.append(Step(t2, 0, d, t4, lost=d != kept, note=f"drain {d} to t=4, {what}"))
    first_t4 = len(steps)
    steps.append(Step(t4, cmax, note="first t=4 frame, decodes, switch by the single drain header"))
    steps += [Step(t4, c) for c in (70, cmax, 45)]

    # back to t = 2 with every drain header and the first new header lost
    for d in range(mm.DRAIN_FRAMES, 0, -1):
        steps.append(Step(t4, 0, d, t2, lost=True, note=f"drain {d} to t=2, 4 header errors"))
    first_t2 = len(steps)
    steps.append(Step(t2, 50, lost=True, note="first t=2 frame, 4 header errors, discarded"))
    steps.append(Step(t2, 51, note="second t=2 frame, decodes as a header error, discarded"))
    steps.append(Step(t2, cmax, note="third t=2 frame, switch by two adjacent headers"))
    steps += [Step(t2, c) for c in (66, cmax)]
    steps += [Step(t2) for _ in range(FLUSH_FRAMES)]
    marks = dict(first_t4=first_t4, first_t2=first_t2, switch_t2=first_t2 + 2,
                 discarded=(first_t2, first_t2 + 1))
    return steps, marks


# STREAM BUILD
def build_line(steps: list, seed: int = 11, offset: int = 0, error_rate: float = 0.0):
    rng = np.random.default_rng([seed, 320])
    noise = np.random.default_rng([seed, 320, 1])
    tx = mm.Transmitter()
    frames, sent, starts, flips = [], [], [], []
    n_words = 0
    position = offset
    for step in steps:
        if step.restart:
            tx.reset()
        words = mm.client_words(n_words, step.count, seed)
        n_words += step.count
        fr = tx.frame(step.mode, step.count, words, drain=step.drain, next_mode=step.next_mode,
                      user=USER)
        bits = fr.bits.copy()
        hit = ()
        if step.lost:
            hit = tuple(sorted(rng.choice(np.arange(64, mm.HDR_W), LOST_ERRORS,
                                          replace=False).tolist()))
            bits[list(hit)] ^= 1
        # block bits only, so the headers decode as planned
        if error_rate:
            bits[mm.HDR_W:] ^= (noise.random(len(bits) - mm.HDR_W) < error_rate).astype(np.uint8)
        frames.append(bits)
        sent.append(words)
        starts.append(position)
        flips.append(hit)
        position += len(bits)

    # The receiver decodes every header whose 128 bits arrive, so the last line word carries
    # the start of one more quiet frame rather than padding.
    frames.append(tx.frame(steps[-1].mode, 0, user=USER).bits)
    lead = np.random.default_rng([seed, offset]).integers(0, 2, offset, dtype=np.uint8)
    stream = np.concatenate([lead] + frames)
    end = starts[-1] + len(frames[-2])
    line = stream[:-(-end // mm.HD_LINE_W) * mm.HD_LINE_W].reshape(-1, mm.HD_LINE_W)
    return line, sent, starts, flips


# EXPECTATION
def expect(steps: list, marks: dict, line: np.ndarray, sent: list, starts: list):
    res = mm.receive(line.reshape(-1))
    index = {p: i for i, p in enumerate(starts)}
    problems = []
    hunts = [e for e in res.events if e[0] == "hunt"]
    if not hunts or hunts[0][1:] != (0, 0):
        problems.append(f"first hunt match {hunts[:1]}, expected offset 0 rotation 0")
    switches = [(e[0], index.get(e[1])) for e in res.events
                if e[0] in ("mode_one_drain", "mode_adjacent")]
    if switches != [("mode_one_drain", marks["first_t4"]), ("mode_adjacent", marks["switch_t2"])]:
        problems.append(f"mode switches {switches}")
    if res.counters["mode_change"] != 2:
        problems.append(f"{res.counters['mode_change']} mode changes, expected 2")
    delivered = []
    for f in res.frames:
        i = index.get(f.position)
        if f.status == "delivered":
            if i is None or not np.array_equal(f.words, sent[i]):
                problems.append(f"delivered frame at bit {f.position} does not carry its words")
            delivered.append(i)
        elif f.status == "discarded" and i in marks["discarded"]:
            continue
        elif i is not None and steps[i].count:
            problems.append(f"frame {i} carries words but is {f.status} ({f.reason})")
    lost = [i for i, s in enumerate(steps) if s.count and i not in delivered
            and i not in marks["discarded"]]
    if lost:
        problems.append(f"traffic frames {lost} are not delivered")
    words, gaps = res.expected()
    if gaps:
        problems.append(f"gaps at words {gaps}")

    # the decoder model must give the same words, marked only by the header rules
    run = dm.run(line, np.arange(len(line), dtype=np.int64))
    got, users, owners = run.words()
    if not np.array_equal(got, words):
        problems.append("the HD decoder model outputs other words than the receive model")
    if [bool(u) for u in users] != [dm.header_marked(run, ob) for ob, _ in owners]:
        problems.append("the HD decoder model marks other words than the header rules")
    marked = sum(1 for ob in run.outputs if dm.header_marked(run, ob))
    if run.counters["uncorr"] != marked or run.counters["hdr_err"] != res.counters["hdr_err"]:
        problems.append(f"decoder model counters {run.counters}")
    if problems:
        raise RuntimeError(f"{CASE_NAME}: " + "; ".join(problems))
    return res, words, run


# LOST COUNTDOWN WITH LINE ERRORS
# The frame plan of the lost-countdown case with binary-symmetric errors in every block, so the
# engines correct across both switches while the old blocks are discarded.
def build_noisy(out_dir, command: str) -> list:
    steps, marks = plan()
    line, sent, starts, _ = build_line(steps, error_rate=NOISY_RATE)
    res = mm.receive(line.reshape(-1))
    index = {p: i for i, p in enumerate(starts)}
    switches = [(e[0], index.get(e[1])) for e in res.events
                if e[0] in ("mode_one_drain", "mode_adjacent")]
    if switches != [("mode_one_drain", marks["first_t4"]), ("mode_adjacent", marks["switch_t2"])]:
        raise RuntimeError(f"{NOISY_CASE_NAME}: mode switches {switches}")
    run = dm.run(line, np.arange(len(line), dtype=np.int64))
    words, users, owners = run.words()
    if run.counters["hdr_err"] != res.counters["hdr_err"]:
        raise RuntimeError(f"{NOISY_CASE_NAME}: decoder model counters {run.counters}")
    if run.counters["corr_ones"] + run.counters["corr_zeros"] == 0:
        raise RuntimeError(f"{NOISY_CASE_NAME}: no bit corrected")
    for ob, n in owners:
        i = starts.index(ob.block.frame.position)
        if i in marks["discarded"]:
            raise RuntimeError(f"{NOISY_CASE_NAME}: words of discarded frame {i} are output")
    wrong = sum(1 for ob, n in owners if not ob.block.uncorrectable and not np.array_equal(
        ob.words[n], sent[starts.index(ob.block.frame.position)][n]))
    notes = [f"binary-symmetric errors at {NOISY_RATE:g} in the block bits of every frame, "
             "none in the headers, so the switches fall on the frames of the error-free case",
             "the expected words come from the HD decoder model",
             f"{int(users.sum())} expected words carry tuser, and {wrong} unmarked words differ "
             "from the sent ones"]
    return write_decoder_case(Path(out_dir) / NOISY_CASE_NAME, NOISY_CASE_NAME, steps, line, {},
                              run, notes, command,
                              ["offset=0"] + switch_keys(steps, starts, [marks["first_t4"],
                                                                         marks["switch_t2"]], res))


# GAP AFTER THE FIRST NEW HEADER
# A normal countdown from t = 2 to t = 4 at m = 320. The line stops for GAP_CYCLES after the word
# that completes the header of the first t = 4 frame, so that frame's first beat reaches the
# decoder long after the old window's next output would start.
def gap_plan() -> tuple[list, int]:
    t2, t4 = mm.mode_value(320, 2), mm.mode_value(320, 4)
    cmax = mm.mode_info(t2).count_max
    steps = [Step(t2), Step(t2)] + [Step(t2, c) for c in (cmax, 61, cmax, 70, cmax)]
    steps += [Step(t2, 0, d, t4) for d in range(mm.DRAIN_FRAMES, 0, -1)]
    first_t4 = len(steps)
    steps.append(Step(t4, cmax, note=f"first t=4 frame, {GAP_CYCLES} idle cycles after its header"))
    steps += [Step(t4, c) for c in (70, cmax, 45, cmax)]
    steps += [Step(t4) for _ in range(FLUSH_FRAMES)]
    return steps, first_t4


def build_gap(out_dir, command: str) -> list:
    folder = Path(out_dir) / GAP_CASE_NAME
    steps, first_t4 = gap_plan()
    line, sent, starts, _ = build_line(steps)
    gap_word = (starts[first_t4] + mm.HDR_W - 1) // mm.HD_LINE_W + 1
    cycles = np.arange(len(line), dtype=np.int64)
    cycles[gap_word:] += GAP_CYCLES
    run = dm.run(line, cycles)
    words, users, _ = run.words()
    res = mm.receive(line.reshape(-1))
    if res.counters["mode_change"] != 1 or run.counters["uncorr"] or users.any():
        raise RuntimeError(f"{GAP_CASE_NAME}: {res.counters['mode_change']} mode changes, "
                           f"decoder model counters {run.counters}")
    traffic = [i for i, s in enumerate(steps) if s.count and i >= first_t4]
    if not np.array_equal(words[-sum(steps[i].count for i in traffic):],
                          np.concatenate([sent[i] for i in traffic])):
        raise RuntimeError(f"{GAP_CASE_NAME}: the t=4 words are not delivered")

    folder.mkdir(parents=True, exist_ok=True)
    mm.write_line_file(folder / "rx_line.hex", line, comment=command,
                       invalid_before={gap_word: GAP_CYCLES})
    mm.write_client_file(folder / "rx_expect.hex", words, users, comment=command)
    md = mm.mode_info(steps[0].mode)
    counters = dict(cnt_hdr_err=run.counters["hdr_err"], cnt_lof=run.counters["lof"],
                    cnt_lom=run.counters["lom"], cnt_bip_err=run.counters["bip_err"],
                    cnt_rx_words=len(words))
    lines = [
        f"# {command}",
        f"case={GAP_CASE_NAME}",
        f"mode=0x{steps[0].mode:02x}",
        f"mode_name={md.name}",
        f"modes={mm.mode_name(steps[0].mode)} {mm.mode_name(steps[-1].mode)}",
        f"frames={len(steps)}",
        f"frame_bits={md.frame_bits}",
        f"line_words={len(line)}",
        f"invalid_cycles={GAP_CYCLES}",
        "offset=0",
        "rotation=0",
        "slips=none",
        f"rx_cfg=reset values (WINDOW {mm.RX_WINDOW_DEFAULT}, TOL {mm.RX_TOL_DEFAULT})",
        f"tx_words={sum(s.count for s in steps)}",
        f"expect_words={len(words)}",
        "expect_gaps=none",
        "expect_rx_state=2",
        "expect_rx_rotation=0",
        f"expect_rx_mode=0x{steps[-1].mode:02x}",
        f"expect_rx_oh_user=0x{USER:08x}",
    ] + switch_keys(steps, starts, [first_t4], res)
    lines += [f"expect_{k}={v}" for k, v in sorted(counters.items())]
    lines += [
        f"note=the idle cycles come before line word {gap_word}, so the header of frame "
        f"{first_t4} decodes on time and its first beat follows the gap",
        "note=the expected words come from the HD decoder model with the line cycles of the gap, "
        "because the old blocks that leave before the switch depend on the timing",
    ]
    (folder / "case.txt").write_text("\n".join(lines) + "\n")
    return [(folder / name, (folder / name).stat().st_size)
            for name in ("rx_line.hex", "rx_expect.hex", "case.txt")]


# TIMED CASES FROM THE DECODER MODEL
def write_decoder_case(folder: Path, name: str, steps: list, line, gaps: dict, run, notes: list,
                       command: str, extra: list) -> list:
    words, users, _ = run.words()
    folder.mkdir(parents=True, exist_ok=True)
    mm.write_line_file(folder / "rx_line.hex", line, comment=command, invalid_before=gaps)
    mm.write_client_file(folder / "rx_expect.hex", words, users, comment=command)
    md = mm.mode_info(steps[0].mode)
    counters = {f"cnt_{k}": run.counters[k] for k in
                ("hdr_err", "lof", "lom", "bip_err", "uncorr", "corr_ones", "corr_zeros",
                 "decode_drop", "rx_frames")}
    counters["cnt_rx_words"] = len(words)
    lines = [
        f"# {command}",
        f"case={name}",
        f"mode=0x{steps[0].mode:02x}",
        f"mode_name={md.name}",
        f"modes={mm.mode_name(steps[0].mode)} {mm.mode_name(steps[-1].mode)}",
        f"frames={len(steps)}",
        f"frame_bits={md.frame_bits}",
        f"line_words={len(line)}",
        f"invalid_cycles={sum(gaps.values())}",
        "rotation=0",
        "slips=none",
        f"rx_cfg=reset values (WINDOW {mm.RX_WINDOW_DEFAULT}, TOL {mm.RX_TOL_DEFAULT})",
        f"tx_words={sum(s.count for s in steps)}",
        f"expect_words={len(words)}",
        "expect_gaps=none",
        "expect_rx_state=2",
        "expect_rx_rotation=0",
        f"expect_rx_mode=0x{steps[-1].mode:02x}",
        f"expect_rx_oh_user=0x{USER:08x}",
    ] + extra
    lines += [f"expect_{k}={v}" for k, v in sorted(counters.items())]
    lines += [f"note={n}" for n in notes]
    lines += [f"frame_{i}={step.note}" for i, step in enumerate(steps) if step.note]
    (folder / "case.txt").write_text("\n".join(lines) + "\n")
    return [(folder / n, (folder / n).stat().st_size)
            for n in ("rx_line.hex", "rx_expect.hex", "case.txt")]


# A t rise at m = 320 whose countdown is lost, followed by new frames whose headers decode only
# in every other frame, so no two adjacent headers decode for RISE_ALTERNATING frames. The new
# blocks that leave before the switch are read in the t = 2 layout and must be marked.
def rise_plan() -> tuple[list, int, int]:
    t2, t4 = mm.mode_value(320, 2), mm.mode_value(320, 4)
    cmax = mm.mode_info(t2).count_max
    steps = [Step(t2), Step(t2)] + [Step(t2, c) for c in (cmax, 61, cmax, 70)]
    steps += [Step(t2, 0, d, t4, lost=True, note=f"drain {d} to t=4, 4 header errors")
              for d in range(mm.DRAIN_FRAMES, 0, -1)]
    first_t4 = len(steps)
    for n in range(RISE_ALTERNATING):
        lost = n % 2 == 0
        steps.append(Step(t4, cmax, lost=lost, note=f"t=4 frame {n}, "
                          + ("4 header errors" if lost else "decodes, header error")))
    steps.append(Step(t4, 60, note="decodes, first of two adjacent t=4 headers"))
    switch = len(steps)
    steps.append(Step(t4, cmax, note="decodes, switch to t=4"))
    steps += [Step(t4, c) for c in (70, cmax, 45)]
    steps += [Step(t4) for _ in range(FLUSH_FRAMES)]
    return steps, first_t4, switch


def build_rise(out_dir, command: str) -> list:
    steps, first_t4, switch = rise_plan()
    line, sent, starts, flips = build_line(steps)
    res = mm.receive(line.reshape(-1))
    index = {p: i for i, p in enumerate(starts)}
    switches = [(e[0], index.get(e[1])) for e in res.events
                if e[0] in ("mode_one_drain", "mode_adjacent")]
    if switches != [("mode_adjacent", switch)]:
        raise RuntimeError(f"{RISE_CASE_NAME}: mode switches {switches}")
    run = dm.run(line, np.arange(len(line), dtype=np.int64))
    words, users, owners = run.words()
    early = [ob for ob in run.outputs if starts.index(ob.block.frame.position) in
             range(first_t4, switch)]
    if not early or not all(ob.block.uncorrectable and ob.block.frame.header_error
                            for ob in early):
        raise RuntimeError(f"{RISE_CASE_NAME}: new blocks output before the switch "
                           f"{[starts.index(ob.block.frame.position) for ob in early]} not marked")
    after = [i for i, s in enumerate(steps) if s.count and i >= switch]
    if not np.array_equal(words[-sum(steps[i].count for i in after):],
                          np.concatenate([sent[i] for i in after])) or users[-1]:
        raise RuntimeError(f"{RISE_CASE_NAME}: the t=4 words after the switch are not delivered")
    for ob, n in owners:
        if not ob.block.uncorrectable and not np.array_equal(
                ob.words[n], sent[starts.index(ob.block.frame.position)][n]):
            raise RuntimeError(f"{RISE_CASE_NAME}: an unmarked word differs from the sent one")
    left = sorted(starts.index(ob.block.frame.position) for ob in early)
    notes = [f"t=4 frames {left[0]} to {left[-1]} leave the window before the switch at frame "
             f"{switch}, read in the t=2 layout, and every word of them carries tuser",
             "the expected words come from the HD decoder model"]
    return write_decoder_case(Path(out_dir) / RISE_CASE_NAME, RISE_CASE_NAME, steps, line, {},
                              run, notes, command,
                              ["offset=0"] + switch_keys(steps, starts, [switch], res))


# A normal countdown from t = 2 to t = 4 at m = 320 whose first new header is split over two
# line words, with idle cycles between them, so the header decision of that frame comes long
# after its frame start.
def split_line(name: str, idle: int, error_rate: float = 0.0):
    steps, first_t4 = gap_plan()
    steps[first_t4].note = f"first t=4 frame, {idle} idle cycles inside its header"
    start = build_line(steps)[2][first_t4]
    offset = (mm.HD_LINE_W - 64 - start) % mm.HD_LINE_W
    line, sent, starts, _ = build_line(steps, offset=offset, error_rate=error_rate)
    first_word = starts[first_t4] // mm.HD_LINE_W
    gap_word = (starts[first_t4] + mm.HDR_W - 1) // mm.HD_LINE_W
    if gap_word != first_word + 1:
        raise RuntimeError(f"{name}: the header of frame {first_t4} is not split")
    cycles = np.arange(len(line), dtype=np.int64)
    cycles[gap_word:] += idle
    return steps, first_t4, offset, line, sent, starts, first_word, gap_word, cycles


def build_split(out_dir, command: str) -> list:
    steps, first_t4, offset, line, sent, starts, first_word, gap_word, cycles = split_line(
        SPLIT_CASE_NAME, SPLIT_CYCLES)
    run = dm.run(line, cycles)
    words, users, _ = run.words()
    res = mm.receive(line.reshape(-1))
    if res.counters["mode_change"] != 1 or run.counters["uncorr"] or users.any():
        raise RuntimeError(f"{SPLIT_CASE_NAME}: {res.counters['mode_change']} mode changes, "
                           f"decoder model counters {run.counters}")
    traffic = [i for i, s in enumerate(steps) if s.count and i >= first_t4]
    if not np.array_equal(words[-sum(steps[i].count for i in traffic):],
                          np.concatenate([sent[i] for i in traffic])):
        raise RuntimeError(f"{SPLIT_CASE_NAME}: the t=4 words are not delivered")
    notes = [f"header bits 0 to 63 of frame {first_t4} end line word {first_word}, and the "
             f"{SPLIT_CYCLES} idle cycles come before line word {gap_word}, which holds the rest",
             "the expected words come from the HD decoder model with the line cycles of the gap"]
    return write_decoder_case(Path(out_dir) / SPLIT_CASE_NAME, SPLIT_CASE_NAME, steps, line,
                              {gap_word: SPLIT_CYCLES}, run, notes, command,
                              [f"offset={offset}"] + switch_keys(steps, starts, [first_t4], res))


# The same countdown with errors in every block and a shorter gap inside the first new header.
# The old mode then runs the period of its last drain block from c(n) + D_P until the header
# decision, and row flips of that block by its second pass commit just after the first beat of
# the new block, whose pair entry was cleared by the chain restart.
def build_split_noisy(out_dir, command: str) -> list:
    name = SPLIT_NOISY_CASE_NAME
    steps, first_t4, offset, line, sent, starts, first_word, gap_word, cycles = split_line(
        name, SPLIT_NOISY_CYCLES, SPLIT_NOISY_RATE)
    run = dm.run(line, cycles, trace=True)
    res = mm.receive(line.reshape(-1))
    if res.counters["mode_change"] != 1 or run.counters["hdr_err"]:
        raise RuntimeError(f"{name}: {res.counters['mode_change']} mode changes, "
                           f"decoder model counters {run.counters}")
    old = run.windows[0]
    last = len(old.blocks) - 1
    if old.last_period is None:
        raise RuntimeError(f"{name}: the period of the last drain block does not start")
    late = [dec for _, dec, _ in run.logs[0].drops if dec.issue >= old.last_period]
    rows = [cycle for cycle, blk, _, _, dec in run.logs[0].toggles
            if blk == last and dec.issue >= old.last_period and cycle >= cycles[gap_word]]
    if not late or not rows:
        raise RuntimeError(f"{name}: {len(late)} drops and {len(rows)} row flips of the last "
                           "drain block after the gap in its own period")
    if run.counters["corr_ones"] + run.counters["corr_zeros"] == 0:
        raise RuntimeError(f"{name}: no bit corrected")
    notes = [f"header bits 0 to 63 of frame {first_t4} end line word {first_word}, and the "
             f"{SPLIT_NOISY_CYCLES} idle cycles come before line word {gap_word}, which holds "
             "the rest",
             f"binary-symmetric errors at {SPLIT_NOISY_RATE:g} in the block bits of every "
             "frame, none in the headers",
             f"the last old period runs from cycle {old.last_period} to {old.stop - 1} of the "
             f"line cycles, where {len(late)} of its decodes are dropped, and {len(rows)} row "
             f"flips of the block of frame {first_t4 - 1} commit after the gap",
             "the expected words come from the HD decoder model with the line cycles of the gap"]
    return write_decoder_case(Path(out_dir) / name, name, steps, line,
                              {gap_word: SPLIT_NOISY_CYCLES}, run, notes, command,
                              [f"offset={offset}"] + switch_keys(steps, starts, [first_t4], res))


# FAR-END RESTART WITH A FAILED FIRST HEADER
# The far end restarts from reset into t = 4 at m = 320 without a drain. The first new header
# has four errors, so its block keeps the t = 2 chain and pairs with the last old block. The
# block bits of that first new frame carry errors chosen so that the mismatched pair decodes to
# exactly one flip in each of six components of one slot. The six flips fall into one row of the
# last old block and form a codeword of its own row component, so every syndrome of both pairs
# is zero afterwards. Without the mark of the paired header error the old block would leave
# unmarked with six wrong bits. The new headers then decode only in every other frame, so the
# switch comes after the old block has left. In the second case the first new header decodes
# with chain_start and the other mode, which makes it a header error all the same.
def restart_plan(first_decoded: bool = False) -> tuple[list, int, int]:
    t2, t4 = mm.mode_value(320, 2), mm.mode_value(320, 4)
    cmax = mm.mode_info(t2).count_max
    steps = [Step(t2), Step(t2)] + [Step(t2, c) for c in (cmax, 61, cmax, 70, cmax)]
    steps[-1].note = "last t=2 frame, its block pairs with the first t=4 block"
    first_t4 = len(steps)
    for n in range(RISE_ALTERNATING + int(first_decoded)):
        lost = n % 2 == int(first_decoded)
        steps.append(Step(t4, cmax, lost=lost, restart=n == 0, note=f"t=4 frame {n}"
                          + (", far-end restart, chain_start" if n == 0 else "")
                          + (", 4 header errors" if lost else ", decodes, header error")))
    steps.append(Step(t4, 60, note="decodes, first of two adjacent t=4 headers"))
    switch = len(steps)
    steps.append(Step(t4, cmax, note="decodes, switch to t=4"))
    steps += [Step(t4, c) for c in (70, cmax, 45)]
    steps += [Step(t4) for _ in range(FLUSH_FRAMES)]
    return steps, first_t4, switch


def _gf2_solve_basis(rows: np.ndarray) -> tuple[list, np.ndarray]:
    """Indices of len(rows[0]) independent rows of a GF(2) matrix and the inverse of that square
    submatrix."""
    n = rows.shape[1]
    chosen, reduced, combos = [], [], []
    for i, row in enumerate(rows):
        vec, combo = row.copy(), np.zeros(n, np.uint8)
        for basis, mix, pivot in reduced:
            if vec[pivot]:
                vec ^= basis
                combo ^= mix
        pivots = np.flatnonzero(vec)
        if not pivots.size:
            continue
        combo[len(chosen)] ^= 1
        chosen.append(i)
        reduced.append((vec, combo, int(pivots[0])))
        if len(chosen) == n:
            break
    if len(chosen) < n:
        raise RuntimeError("error columns do not span the syndrome space")
    square = rows[chosen].astype(np.int64)
    # invert by elimination on [square | I]
    work = np.concatenate([square, np.eye(n, dtype=np.int64)], axis=1) % 2
    for col in range(n):
        pivot = col + int(np.flatnonzero(work[col:, col])[0])
        work[[col, pivot]] = work[[pivot, col]]
        for r in range(n):
            if r != col and work[r, col]:
                work[r] ^= work[col]
    return chosen, work[:, n:].astype(np.uint8)


def syndrome_bits(m: int) -> np.ndarray:
    """(2m, 21) GF(2) syndrome of a t = 2 component per position: S1 and S3 bits, then P."""
    powers = dm.position_powers(m)
    out = np.zeros((2 * m, 2 * dm.GF_M + 1), np.uint8)
    for n in range(2):
        out[:2 * m - 1, n * dm.GF_M:(n + 1) * dm.GF_M] = \
            (powers[n][:, None] >> np.arange(dm.GF_M)) & 1
    out[:, -1] = 1
    return out


def restart_columns(m: int, row: int, group: int, seed: int) -> list:
    """Six columns of one slot whose bits in a row form a codeword of the row component."""
    rng = np.random.default_rng([seed, row, group])
    span = np.arange(group * 64, min(group + 1, m // 64) * 64)
    for _ in range(20000):
        picked = sorted(rng.choice(span, 4, replace=False).tolist())
        comp = np.zeros((1, 2 * m), np.uint8)
        comp[0, [m + c for c in picked]] = 1
        res = dm.decode(dm.syndromes(comp), m, 2)
        if not res.ok[0] or len(res.positions[0]) != 2:
            continue
        more = [s - m for s in res.positions[0]]
        if all(span[0] <= c <= span[-1] and c not in picked for c in more):
            return sorted(picked + more)
    raise RuntimeError(f"{RESTART_CASE_NAME}: no weight-6 row codeword in slot {group}")


def restart_errors(old_block: np.ndarray, row: int, columns: list, seed: int) -> np.ndarray:
    """Errors in the first new block so that, read against the last old block in the t = 2
    layout, component j has zero syndrome, or one error at bit (row, j) of the old block for j in
    columns. Every error column of the new block fails to decode in the next pair, so none of its
    decodes flips a bit of the new block back."""
    m = old_block.shape[0]
    bits = syndrome_bits(m)
    high, low = bits[:m], bits[m:]
    target = (old_block.T.astype(np.int64) @ high) % 2
    target[columns] ^= high[row]
    rng = np.random.default_rng([seed, m])
    for _ in range(200):
        used = np.sort(rng.choice(m, 2 * dm.GF_M + 1 + RESTART_SPARE, replace=False))
        try:
            chosen, inverse = _gf2_solve_basis(low[used])
        except RuntimeError:
            continue
        right = np.zeros((2 * dm.GF_M + 1, len(used)), np.int64)
        right[:, chosen] = inverse
        free = [i for i in range(len(used)) if i not in chosen]
        null = np.zeros((len(free), len(used)), np.int64)
        for n, i in enumerate(free):
            null[n, i] = 1
            null[n, chosen] = (low[used[i]].astype(np.int64) @ inverse) % 2
        for _ in range(50):
            mix = rng.integers(0, 2, (m, len(free)))
            part = (target @ right + mix @ null) % 2
            comp = np.zeros((len(used), 2 * m), np.uint8)
            comp[:, :m] = part.T
            synd = dm.syndromes(comp)
            busy = dm.syndrome_nonzero(synd, 2)
            if dm.decode(synd[busy], m, 2).ok.any():
                continue
            errors = np.zeros((m, m), np.uint8)
            errors[:, used] = part
            return errors
    raise RuntimeError(f"{RESTART_CASE_NAME}: no error pattern found")


def restart_line(seed: int = 11, first_decoded: bool = False):
    """Line of the restart case, with (steps, first_t4, switch, sent, starts, changed bits)."""
    steps, first_t4, switch = restart_plan(first_decoded)
    line, sent, starts, flips = build_line(steps, seed=seed)
    m = mm.mode_info(steps[0].mode).m
    flat = line.reshape(-1)
    old_at = starts[first_t4 - 1] + mm.HDR_W
    new_at = starts[first_t4] + mm.HDR_W
    old_block = flat[old_at:old_at + m * m].reshape(m, m)
    columns = restart_columns(m, RESTART_ROW, RESTART_GROUP, seed)
    errors = restart_errors(old_block, RESTART_ROW, columns, seed)
    flat[new_at:new_at + m * m] ^= errors.reshape(-1)
    changed = [(RESTART_ROW, c) for c in columns]
    return line, steps, first_t4, switch, sent, starts, changed, int(errors.sum())


def build_restart(out_dir, command: str, first_decoded: bool = False) -> list:
    name = RESTART_DECODED_CASE_NAME if first_decoded else RESTART_CASE_NAME
    line, steps, first_t4, switch, sent, starts, changed, error_count = \
        restart_line(first_decoded=first_decoded)
    res = mm.receive(line.reshape(-1))
    index = {p: i for i, p in enumerate(starts)}
    switches = [(e[0], index.get(e[1])) for e in res.events
                if e[0] in ("mode_one_drain", "mode_adjacent")]
    if switches != [("mode_adjacent", switch)]:
        raise RuntimeError(f"{name}: mode switches {switches}")
    run = dm.run(line, np.arange(len(line), dtype=np.int64))
    words, users, owners = run.words()
    old = next((ob for ob in run.outputs if ob.block.frame.position == starts[first_t4 - 1]), None)
    if old is None or not old.block.uncorrectable or old.block.frame.header_error:
        raise RuntimeError(f"{name}: the last t=2 block is not output marked")
    wrong = [(r, c) for r, c in changed if old.block.flips[r, c]]
    if wrong != changed or int(old.block.flips.sum()) != len(changed):
        raise RuntimeError(f"{name}: the last t=2 block leaves with flips at "
                           f"{np.argwhere(old.block.flips).tolist()}, expected {changed}")
    for ob, n in owners:
        if not ob.block.uncorrectable and not np.array_equal(
                ob.words[n], sent[starts.index(ob.block.frame.position)][n]):
            raise RuntimeError(f"{name}: an unmarked word differs from the sent one")
    after = [i for i, s in enumerate(steps) if s.count and i >= switch]
    if not np.array_equal(words[-sum(steps[i].count for i in after):],
                          np.concatenate([sent[i] for i in after])) or users[-1]:
        raise RuntimeError(f"{name}: the t=4 words after the switch are not "
                           "delivered")
    how = "decodes with the other mode" if first_decoded else "fails"
    notes = [f"frame {first_t4} is the first after a far-end restart into t=4, and its header "
             f"{how}, so it is a header error and its block pairs with the block of frame "
             f"{first_t4 - 1} in the t=2 layout",
             f"{error_count} block bits of frame {first_t4} are inverted so that the decodes of "
             f"that pair flip bits {' '.join(f'{r}:{c}' for r, c in changed)} of the block of "
             f"frame {first_t4 - 1}, a codeword of its row component, and leave every syndrome "
             "of both pairs zero",
             f"the block of frame {first_t4 - 1} is output with these six wrong bits and must be "
             "marked, because the frame after it had a header error and pairs with it",
             "the expected words come from the HD decoder model"]
    folder = Path(out_dir) / name
    files = write_decoder_case(folder, name, steps, line, {}, run, notes, command,
                               ["offset=0"] + switch_keys(steps, starts, [switch], res))
    # the sent words, against which check_dec --unmarked-sent compares every unmarked word
    mm.write_client_file(folder / "tx_words.hex", np.concatenate(sent), comment=command)
    return files + [(folder / "tx_words.hex", (folder / "tx_words.hex").stat().st_size)]


# ROW DECODING OF A CHAIN-START BLOCK
# A normal countdown from t = 3 to t = 2 at m = 256. The first t = 2 block carries three errors in
# column 5, more than its column component corrects, and only the row components of its pair with
# the all-zero predecessor, one error each, can remove them.
CHAIN_CASE_NAME = "rx_chain_start_rows"
CHAIN_ERRORS = ((10, 5), (20, 5), (30, 5))


def chain_plan() -> tuple[list, int]:
    t3, t2 = mm.mode_value(256, 3), mm.mode_value(256, 2)
    cmax3, cmax2 = mm.mode_info(t3).count_max, mm.mode_info(t2).count_max
    steps = [Step(t3), Step(t3)] + [Step(t3, c) for c in (cmax3, 40, cmax3)]
    steps += [Step(t3, 0, d, t2) for d in range(mm.DRAIN_FRAMES, 0, -1)]
    first_t2 = len(steps)
    steps.append(Step(t2, cmax2, note="first t=2 frame, chain_start, block errors at "
                      + " ".join(f"{r}:{c}" for r, c in CHAIN_ERRORS)))
    steps += [Step(t2, c) for c in (37, cmax2, 45, cmax2)]
    steps += [Step(t2) for _ in range(FLUSH_FRAMES)]
    return steps, first_t2


def build_chain_start(out_dir, command: str) -> list:
    name = CHAIN_CASE_NAME
    steps, first_t2 = chain_plan()
    line, sent, starts, _ = build_line(steps)
    m = mm.mode_info(steps[first_t2].mode).m
    flat = line.reshape(-1)
    for r, c in CHAIN_ERRORS:
        flat[starts[first_t2] + mm.HDR_W + r * m + c] ^= 1

    # the column component alone must fail
    column = np.zeros((1, 2 * m), np.uint8)
    column[0, [r for r, _ in CHAIN_ERRORS]] = 1
    if dm.decode(dm.syndromes(column), m, 2).ok[0]:
        raise RuntimeError(f"{name}: the column component decodes the three errors")

    res = mm.receive(flat)
    run = dm.run(line, np.arange(len(line), dtype=np.int64), trace=True)
    words, users, owners = run.words()
    found = None
    for win, log in zip(run.windows, run.logs):
        if win.blocks[0].frame.position == starts[first_t2]:
            found = (win, log)
    if found is None:
        raise RuntimeError(f"{name}: no window opens at frame {first_t2}")
    win, log = found
    blk = win.blocks[0]
    rows = sorted((tg[2], tg[3]) for tg in log.toggles if tg[1] == 0 and tg[4].block == 0)
    if (not blk.fields.chain_start or blk.pred != "zero" or rows != sorted(CHAIN_ERRORS)
            or blk.uncorrectable or blk.output_cycle is None):
        raise RuntimeError(f"{name}: chain-start block pred {blk.pred}, row flips {rows}, "
                           f"marked {blk.uncorrectable}")
    if res.counters["mode_change"] != 1 or users.any() or run.counters["uncorr"]:
        raise RuntimeError(f"{name}: {res.counters['mode_change']} mode changes, decoder model "
                           f"counters {run.counters}")
    for ob, n in owners:
        if not np.array_equal(ob.words[n], sent[starts.index(ob.block.frame.position)][n]):
            raise RuntimeError(f"{name}: an output word differs from the sent one")
    traffic = [i for i, s in enumerate(steps) if s.count and i >= first_t2]
    if not np.array_equal(words[-sum(steps[i].count for i in traffic):],
                          np.concatenate([sent[i] for i in traffic])):
        raise RuntimeError(f"{name}: the t=2 words are not delivered")
    notes = [f"frame {first_t2} is the first t=2 frame after the countdown and has chain_start, "
             "so its block pairs with an all-zero predecessor",
             f"its bits {' '.join(f'{r}:{c}' for r, c in CHAIN_ERRORS)} are inverted, three "
             "errors in column 5, which its t=2 column component cannot correct",
             "the row components of the chain-start pair flip all three, and the block leaves "
             "unmarked with the words sent",
             "the expected words come from the HD decoder model"]
    return write_decoder_case(Path(out_dir) / name, name, steps, line, {}, run, notes, command,
                              ["offset=0"] + switch_keys(steps, starts, [first_t2], res))


# RELOCK INTO A SHORTER FRAME
# The far end restarts from m = 512 into m = 256 without a drain, with the receiver at W = 7. The
# alignment words of the short frames miss the expected positions, so the aligner declares a loss
# on the fifth bad word and relocks at m = 256 while the old blocks still flywheel out. The blocks
# that arrive before the window has emptied are skipped and count in CNT_LOF_FRAMES. The line is
# over the size limit of a committed case, so build() leaves it out and its callers add it.
RELOCK_CASE_NAME = "rx_relock_shorter"
RELOCK_NEW_FRAMES = 64  # m = 256 frames, enough for the skipped ones and a full new window


def relock_plan() -> tuple[list, int]:
    long_mode, short_mode = mm.mode_value(512, 2), mm.mode_value(256, 2)
    cmax_long, cmax_short = mm.mode_info(long_mode).count_max, mm.mode_info(short_mode).count_max
    steps = [Step(long_mode), Step(long_mode)]
    steps += [Step(long_mode, c) for c in (cmax_long, 150, cmax_long, 99, cmax_long)]
    steps += [Step(long_mode), Step(long_mode)]
    restart = len(steps)
    for n in range(RELOCK_NEW_FRAMES):
        steps.append(Step(short_mode, cmax_short if n % 3 else 30, restart=n == 0,
                          note="far-end restart at m=256, no drain" if n == 0 else ""))
    steps += [Step(short_mode) for _ in range(FLUSH_FRAMES)]
    return steps, restart


def build_relock(out_dir, command: str) -> list:
    name = RELOCK_CASE_NAME
    steps, restart = relock_plan()
    line, sent, starts, _ = build_line(steps)
    res = mm.receive(line.reshape(-1))
    events = [e[0] for e in res.events if e[0] in ("sync", "loss")]
    if events != ["sync", "loss", "sync"]:
        raise RuntimeError(f"{name}: receive events {events}")
    run = dm.run(line, np.arange(len(line), dtype=np.int64))
    words, users, owners = run.words()
    if len(run.windows) != 2 or run.windows[0].end != "loss":
        raise RuntimeError(f"{name}: windows {[w.end for w in run.windows]}")
    old, new = run.windows
    relock = [e[1] for e in res.events if e[0] == "sync"][-1]
    skipped = [f for f in run.rx.frames if f.fields is not None and f.status != "incomplete"
               and relock <= f.position < new.blocks[0].frame.position]
    left = max(ob.block.output_cycle for ob in run.outputs if ob.window == 0)
    if not skipped or new.blocks[0].cycle < left:
        raise RuntimeError(f"{name}: {len(skipped)} blocks skipped, the new window opens in cycle "
                           f"{new.blocks[0].cycle} before the last old output in cycle {left}")
    if not run.counters["lof_frames"]:
        raise RuntimeError(f"{name}: no frame counts in CNT_LOF_FRAMES")
    output = {ob.block.frame.position for ob in run.outputs}
    old_traffic = [i for i in range(restart) if steps[i].count]
    if any(starts[i] not in output for i in old_traffic):
        raise RuntimeError(f"{name}: m=512 traffic frames are not all output")
    for ob, n in owners:
        i = starts.index(ob.block.frame.position) if ob.block.frame.position in starts else None
        if i is not None and i < restart and (ob.block.uncorrectable
                                              or not np.array_equal(ob.words[n], sent[i][n])):
            raise RuntimeError(f"{name}: m=512 frame {i} is output wrong or marked")
    after = [i for i in range(restart, len(steps)) if starts[i] >= new.blocks[0].frame.position
             and steps[i].count]
    if not np.array_equal(words[-sum(steps[i].count for i in after):],
                          np.concatenate([sent[i] for i in after])) or users[-1]:
        raise RuntimeError(f"{name}: the m=256 words of the new window are not delivered")
    notes = [f"frame {restart} is the first after a far-end restart into m=256 without a drain",
             f"the aligner loses frame at m=512 and relocks at m=256, and {len(skipped)} m=256 "
             f"blocks arrive before the last old block leaves in cycle {left}, so they are "
             f"skipped, and CNT_LOF_FRAMES counts the {run.counters['lof_frames']} flywheel "
             "periods of the old length without a block",
             "every m=512 traffic block is output unmarked with the words sent, and the new "
             f"window opens with the block of frame {starts.index(new.blocks[0].frame.position)}",
             "the blocks read at m=512 positions after the restart carry header errors and leave "
             "marked",
             "the expected words come from the HD decoder model"]
    return write_decoder_case(Path(out_dir) / name, name, steps, line, {}, run, notes, command,
                              ["offset=0"])


# FAR-END RESTART IN THE SAME MODE
# The receiver locks, and some frames later the far end restarts from reset at a frame boundary and
# sends a new chain in the same mode: index 0, chain_start, a block encoded against the all-zero
# predecessor. Index 0 contradicts the prediction, counts in CNT_LOM and keeps the predicted index,
# while its chain_start pairs its block with the all-zero block. Index 1 confirms the jump, counts
# again and starts a new pairing. The window holds old blocks across the restart. Each case is
# (name, m, frames after the lock frame before the restart, block bit error rate).
SAME_RESTART_CASES = (("rx_restart_256", 256, 6, 0.0), ("rx_restart_256_noisy", 256, 6, 1e-3),
                      ("rx_restart_320", 320, 5, 0.0), ("rx_restart_320_noisy", 320, 5, 8e-4))
SAME_RESTART_NEW_FRAMES = 12
SAME_RESTART_SEED = 23


def same_restart_plan(m: int, old_frames: int) -> tuple[list, int]:
    mode = mm.mode_value(m, 2)
    cmax = mm.mode_info(mode).count_max
    steps = [Step(mode), Step(mode, note="lock frame")]
    steps += [Step(mode, cmax if n % 2 else 20 + 4 * n) for n in range(old_frames)]
    restart = len(steps)
    for n in range(SAME_RESTART_NEW_FRAMES):
        steps.append(Step(mode, cmax if n % 3 else 30 + n, restart=n == 0,
                          note="far-end restart in the same mode, index 0, chain_start"
                          if n == 0 else ""))
    steps += [Step(mode) for _ in range(FLUSH_FRAMES)]
    return steps, restart


def build_same_restart(out_dir, command: str, name: str, m: int, old_frames: int,
                       error_rate: float) -> list:
    steps, restart = same_restart_plan(m, old_frames)
    line, sent, starts, _ = build_line(steps, seed=SAME_RESTART_SEED, error_rate=error_rate)
    res = mm.receive(line.reshape(-1))
    index = {p: i for i, p in enumerate(starts)}
    events = [(e[0], index.get(e[1])) for e in res.events
              if e[0] in ("sync", "loss", "lom", "jump", "hdr_err", "mode_change")]
    planned = [("sync", 1), ("lom", restart), ("lom", restart + 1), ("jump", restart + 1)]
    if events != planned:
        raise RuntimeError(f"{name}: receive events {events}, planned {planned}")
    run = dm.run(line, np.arange(len(line), dtype=np.int64))
    words, users, owners = run.words()
    if len(run.windows) != 1:
        raise RuntimeError(f"{name}: {len(run.windows)} windows")
    blocks = {index.get(b.frame.position): b for b in run.windows[0].blocks}
    pairing = [(blocks[i].fields.chain_start, blocks[i].pred) for i in (restart - 1, restart,
                                                                        restart + 1, restart + 2)]
    if pairing != [(0, "prev"), (1, "zero"), (0, "none"), (0, "prev")]:
        raise RuntimeError(f"{name}: chain_start and pairing around the restart {pairing}")
    output = {ob.block.frame.position for ob in run.outputs}
    traffic = [i for i, s in enumerate(steps) if s.count]
    if any(i < 1 or starts[i] not in output for i in traffic):
        raise RuntimeError(f"{name}: traffic frames are not all output")
    marked = sum(1 for ob in run.outputs if ob.block.uncorrectable)
    wrong = sum(1 for ob, n in owners if not ob.block.uncorrectable and not np.array_equal(
        ob.words[n], sent[index[ob.block.frame.position]][n]))
    if not np.array_equal(words, np.concatenate([sent[i] for i in traffic])) and not error_rate:
        raise RuntimeError(f"{name}: the words sent are not delivered")
    if error_rate:
        corrected = run.counters["corr_ones"] + run.counters["corr_zeros"]
        if not corrected or 2 * marked >= len(run.outputs) or wrong:
            raise RuntimeError(f"{name}: {corrected} corrections, {marked} of {len(run.outputs)} "
                               f"blocks marked, {wrong} unmarked words wrong")
    elif marked or users.any() or run.counters["corr_ones"] + run.counters["corr_zeros"]:
        raise RuntimeError(f"{name}: decoder model counters {run.counters} on a clean line")
    notes = [f"frame {restart} is the first after a far-end restart in the same mode at a frame "
             "boundary, with index 0 and chain_start, and its block pairs with the all-zero block",
             f"index 0 and index 1 of frames {restart} and {restart + 1} both count in CNT_LOM, "
             f"and the block of frame {restart + 1} starts a new pairing",
             f"the window holds the blocks of frames 1 to {restart - 1} at the restart",
             (f"binary-symmetric errors at {error_rate:g} in the block bits of every frame, none "
              f"in the headers, {marked} of {len(run.outputs)} blocks marked"
              if error_rate else "clean line"),
             "the expected words come from the HD decoder model"]
    folder = Path(out_dir) / name
    files = write_decoder_case(folder, name, steps, line, {}, run, notes, command, ["offset=0"])
    # the sent words, against which check_dec --unmarked-sent compares every unmarked word
    mm.write_client_file(folder / "tx_words.hex", np.concatenate(sent), comment=command)
    return files + [(folder / "tx_words.hex", (folder / "tx_words.hex").stat().st_size)]


def build_same_restarts(out_dir, command: str) -> list:
    files = []
    for name, m, old_frames, error_rate in SAME_RESTART_CASES:
        files += build_same_restart(out_dir, command, name, m, old_frames, error_rate)
    return files


# CASE FILES
def build(out_dir, command: str | None = None) -> list:
    """Write the case folders under out_dir and return (path, size) of each file."""
    folder = Path(out_dir) / CASE_NAME
    if command is None:
        command = f"python3 dv/model/gen_mode_cases.py --out {out_dir}"
    steps, marks = plan()
    line, sent, starts, flips = build_line(steps)
    res, words, run = expect(steps, marks, line, sent, starts)

    folder.mkdir(parents=True, exist_ok=True)
    mm.write_line_file(folder / "rx_line.hex", line, comment=command)
    mm.write_client_file(folder / "rx_expect.hex", words, run.words()[1], comment=command)

    first = steps[0].mode
    last = steps[-1].mode
    md = mm.mode_info(first)
    sync = [e for e in res.events if e[0] == "sync"]
    counters = dict(cnt_hdr_err=res.counters["hdr_err"], cnt_lof=res.counters["lof"],
                    cnt_lom=res.counters["lom"], cnt_bip_err=res.counters["bip_err"],
                    cnt_rx_words=len(words))
    for name in ("uncorr", "corr_ones", "corr_zeros", "decode_drop", "rx_frames"):
        counters[f"cnt_{name}"] = run.counters[name]
    lines = [
        f"# {command}",
        f"case={CASE_NAME}",
        f"mode=0x{first:02x}",
        f"mode_name={md.name}",
        f"modes={' '.join(mm.mode_name(m) for m in (first, steps[marks['first_t4']].mode, last))}",
        f"frames={len(steps)}",
        f"frame_bits={md.frame_bits}",
        f"line_words={len(line)}",
        "invalid_cycles=0",
        "offset=0",
        "rotation=0",
        "slips=none",
        f"rx_cfg=reset values (WINDOW {mm.RX_WINDOW_DEFAULT}, TOL {mm.RX_TOL_DEFAULT})",
        f"tx_words={sum(s.count for s in steps)}",
        f"expect_words={len(words)}",
        "expect_gaps=none",
        f"expect_sync_frame={sync[0][1] // md.frame_bits if sync else 'none'}",
        "expect_rx_state=2",
        "expect_rx_rotation=0",
        f"expect_rx_mode=0x{last:02x}",
        f"expect_rx_oh_user=0x{USER:08x}",
    ] + switch_keys(steps, starts, [marks["first_t4"], marks["switch_t2"]], res)
    lines += [f"expect_{k}={v}" for k, v in sorted(counters.items())]
    lines += [
        "note=the t=4 switch is taken at the first t=4 frame from the single decoded drain "
        "header, the t=2 switch at the second of two adjacent decoded t=2 headers",
        "note=the first two t=2 frames carry words that must never appear, because their "
        "blocks are in the window as t=4 blocks at the switch and are discarded",
        f"note=CNT_RX_FRAMES leaves out the last {mm.RX_WINDOW_DEFAULT} blocks of each mode, "
        "which are discarded at the switch or stay in the window when the line stops",
    ]
    for i, step in enumerate(steps):
        if step.note or flips[i]:
            what = [step.note] if step.note else []
            if flips[i]:
                what.append("header bits " + " ".join(map(str, flips[i])))
            lines.append(f"frame_{i}={'; '.join(what)}")
    (folder / "case.txt").write_text("\n".join(lines) + "\n")
    return [(folder / name, (folder / name).stat().st_size)
            for name in ("rx_line.hex", "rx_expect.hex", "case.txt")] + build_gap(out_dir, command) \
        + build_rise(out_dir, command) + build_split(out_dir, command) \
        + build_split_noisy(out_dir, command) \
        + build_noisy(out_dir, command) + build_restart(out_dir, command) \
        + build_restart(out_dir, command, first_decoded=True) \
        + build_chain_start(out_dir, command) + build_same_restarts(out_dir, command)


def main(argv=None) -> int:
    ap = argparse.ArgumentParser(description=f"Write the {CASE_NAME} receive case.")
    ap.add_argument("--out", type=Path, required=True, help="folder that receives the case folder")
    args = ap.parse_args(argv)
    command = " ".join(["python3", "dv/model/gen_mode_cases.py"]
                       + (argv if argv is not None else sys.argv[1:]))
    for path, size in build(args.out, command) + build_relock(args.out, command):
        print(f"{path} {size} bytes")
    return 0


if __name__ == "__main__":
    sys.exit(main())
