#!/usr/bin/env python3
import os

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import dataclasses
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import gen_mode_cases
import msn_hd_decoder_model as dm
import msn_model as mm

FILE_LIMIT = 1 << 20
FLUSH_FRAMES = mm.RX_WINDOW_MAX + 2
QUIET_BEFORE_SLIP = mm.RX_WINDOW_MAX + 1
QUIET_AFTER_LOSS = mm.RX_WINDOW_MAX + 4
# frames after the last checked block, so that the window outputs it (frame b+W must arrive)
TAIL_FRAMES = mm.RX_WINDOW_DEFAULT + 1
LOCK_FRAMES = mm.RX_WINDOW_DEFAULT + 3
ROTATION_CODE = {0: 0, 90: 1, 180: 2, 270: 3}


@dataclass
class FramePlan:
    count: int = 0
    header_flips: tuple = ()
    align_flips: tuple = ()
    block_flips: tuple = ()  # (row, column) of block bits
    note: str = ""


@dataclass
class Slip:
    frame: int
    bit: int
    n: int


@dataclass
class Case:
    name: str
    mode: int
    plan: list
    offset: int = 0
    rotation: int = 0
    slips: list = field(default_factory=list)
    invalid_rate: float = 0.0
    seed: int = 1
    user: int = 0
    expect: dict = field(default_factory=dict)
    lock_only: bool = False
    notes: list = field(default_factory=list)
    engines: int = 0  # decoder case: expected output from the decoder model at E engines
    event: object = None  # decoder case: trace check that the pattern reaches its rule
    exact: bool = True  # decoder case: every unmarked block is output as sent
    unsent: tuple = ()  # decoder case: traffic frames that must not be output


# ERROR PATTERNS
def spread_flips(rng, parts: tuple) -> tuple:
    """Alignment bits to invert, given how many errors go into each 16-bit part."""
    out = []
    for q, count in enumerate(parts):
        out += (16 * q + rng.choice(16, count, replace=False)).tolist()
    return tuple(sorted(out))


def quiet(n: int) -> list:
    return [FramePlan() for _ in range(n)]


# CASES
def case_clean_m512t2() -> Case:
    mode = mm.mode_value(512, 2)
    cmax = mm.mode_info(mode).count_max
    traffic = [cmax, 178, 178, 177, 178, 178, 1, 178, 177, 178, 178, 178, 0, 178, 177, 178,
               178, 178, 177, 178]
    plan = quiet(2) + [FramePlan(c) for c in traffic] + quiet(FLUSH_FRAMES)
    return Case("rx_clean_m512t2", mode, plan, user=0x5EED_0512)


def case_rot270_straddle() -> Case:
    mode = mm.mode_value(256, 4)
    plan = quiet(2) + [FramePlan(49), FramePlan(30), FramePlan(49), FramePlan(1)] + quiet(FLUSH_FRAMES)
    return Case("rx_rot270_straddle", mode, plan, offset=mm.HD_LINE_W - 32, rotation=270,
                user=0x0270_0256,
                notes=["the alignment word of frame 0 covers bits 1248..1279 of line word 0 and "
                       "bits 0..31 of line word 1"])


OFFSETS = (0, 1, 2, 63, 64, 640, 1215, 1216, 1279)


def case_offset(offset: int, n: int) -> Case:
    mode = mm.mode_value(256, mm.T_VALUES[n % 3])
    rotation = mm.ROTATIONS[n % 4]
    return Case(f"rx_offsets/o{offset:04d}", mode, quiet(LOCK_FRAMES), offset=offset, rotation=rotation,
                user=0x0FF5_0000 + offset, lock_only=True, seed=100 + n)


def case_loss5() -> Case:
    rng = np.random.default_rng(55)
    mode = mm.mode_value(256, 2)

    def at_tol():
        return spread_flips(rng, (2, 2, 1, 1))

    def over_tol():
        return spread_flips(rng, (2, 2, 2, 1))

    plan = quiet(2)
    plan += [FramePlan(20, align_flips=at_tol(), note="6 alignment errors, good")]
    plan += [FramePlan(25, align_flips=over_tol(), note="7 alignment errors, bad") for _ in range(4)]
    plan += [FramePlan(49, note="good")]
    plan += [FramePlan(10, align_flips=at_tol(), note="6 alignment errors, good")]
    plan += [FramePlan(30, align_flips=over_tol(), note="7 alignment errors, bad") for _ in range(4)]
    plan += [FramePlan(0, align_flips=over_tol(), note="7 alignment errors, fifth bad word, loss")]
    plan += quiet(QUIET_AFTER_LOSS)
    return Case("rx_loss5", mode, plan, user=0x1055_0005,
                expect=dict(cnt_lof=1, cnt_hdr_err=0, cnt_lom=0, cnt_bip_err=0),
                notes=["RX_CFG.TOL must keep its reset value of 6, because good words carry 6 "
                       "errors and bad words 7 with every 16-bit part hit"])


def case_loss_block() -> Case:
    rng = np.random.default_rng(56)
    mode = mm.mode_value(256, 2)
    cmax = mm.mode_info(mode).count_max
    flips = random_flips(56, 3e-3, (12, 13, 14))
    plan = quiet(2) + [FramePlan(cmax) for _ in range(8)]
    plan += [FramePlan(cmax, align_flips=spread_flips(rng, (2, 2, 2, 1)),
                       note="7 alignment errors, bad") for _ in range(4)]
    plan += [FramePlan(cmax, align_flips=spread_flips(rng, (2, 2, 2, 1)),
                       note="7 alignment errors, fifth bad word, loss, no block")]
    loss = len(plan) - 1
    plan += quiet(QUIET_AFTER_LOSS) + [FramePlan(cmax) for _ in range(4)] + quiet(FLUSH_FRAMES)
    for frame, bits in flips.items():
        plan[frame] = dataclasses.replace(plan[frame], block_flips=tuple(bits))

    def loss_event(run, case):
        losses = [e[1] for e in run.rx.events if e[0] == "loss"]
        first = run.windows[0]
        if len(losses) != 1 or first.end != "loss" or first.blocks[-1].fields.mfi != loss - 1:
            raise RuntimeError(f"{case.name}: losses at {losses}, first window ends "
                               f"{first.end} after mfi {first.blocks[-1].fields.mfi}")
        last = first.blocks[-1]
        return [f"loss declared at frame {loss}, whose block is not delivered; frame "
                f"{loss - 1} leaves with {int(np.count_nonzero(last.flips))} corrections"
                f"{' and marked' if last.uncorrectable else ''}; CNT_LOF_FRAMES "
                f"{run.counters['lof_frames']}"]

    return Case("rx_loss_block", mode, plan, user=0x1055_B10C, engines=DECODER_ENGINES,
                event=loss_event, unsent=(loss,),
                notes=["the loss frame carries words and block errors, which must not reach the "
                       "client or the counters"])


def case_hdr_err() -> Case:
    rng = np.random.default_rng(77)
    mode = mm.mode_value(256, 3)

    def flips(count, allowed=range(64, 127)):
        return tuple(sorted(rng.choice(list(allowed), count, replace=False).tolist()))

    plan = quiet(2) + [
        FramePlan(49, flips(3, range(64, 109)), note="3 errors in the field word, decodes"),
        FramePlan(30, flips(4), note="4 errors, header error"),
        FramePlan(49, flips(3, range(109, 127)), note="3 errors in the BCH parity, decodes"),
        FramePlan(20, flips(3) + (127,), note="4 errors with bit 127, header error"),
        FramePlan(49, flips(2) + (127,), note="2 errors and bit 127, decodes"),
        FramePlan(40, (64, 65, 66, 67), note="4 adjacent errors, header error"),
        FramePlan(49, (127,), note="bit 127 alone, decodes"),
        FramePlan(12, flips(3), note="3 errors, decodes"),
        FramePlan(49, flips(4), note="4 errors, header error"),
        FramePlan(25, flips(4), note="4 errors, second header error in a row"),
        FramePlan(33, note="clean"),
    ] + quiet(FLUSH_FRAMES)
    return Case("rx_hdr_err", mode, plan, offset=100, invalid_rate=0.02, user=0x4D52_0003,
                expect=dict(cnt_hdr_err=5, cnt_lof=0, cnt_lom=0, cnt_bip_err=0),
                notes=["frames with header errors keep their place in the chain, so all their "
                       "words are expected",
                       "the frame with 2 errors and bit 127 decodes when the extended parity bit "
                       "counts as one of the three correctable errors"])


def case_slip() -> Case:
    mode = mm.mode_value(256, 2)
    plan = quiet(2) + [FramePlan(c) for c in (49, 44, 45, 44)] + quiet(QUIET_BEFORE_SLIP)
    first = len(plan)
    plan += quiet(5 + QUIET_AFTER_LOSS) + [FramePlan(c) for c in (45, 44, 49, 44)]
    plan += quiet(QUIET_BEFORE_SLIP)
    second = len(plan)
    plan += quiet(5 + QUIET_AFTER_LOSS) + [FramePlan(c) for c in (44, 45, 44, 49)]
    plan += quiet(FLUSH_FRAMES)
    return Case("rx_slip", mode, plan, slips=[Slip(first, 30000, 5), Slip(second, 41000, -3)],
                user=0x511F_0256, expect=dict(cnt_lof=2),
                notes=["frames near each slip carry no payload, because the blocks decoded "
                       "together with the corrupt blocks are not predicted yet",
                       "words from the corrupt blocks themselves may appear at each gap"])


# DECODER CASES
# Each pattern was found by a seeded search over the decoder model and is kept as a list. The
# event check regenerates the proof from the model trace, so a pattern that no longer reaches
# its rule fails the generation.
def same_bit_claims(run, m: int) -> list:
    """(later decode, crossing decode, bit, toggles of the bit) for every DR-2 claim."""
    out = []
    for log in run.logs:
        for _, dec, _ in log.conflicts:
            if len(dec.recorded) > 2:
                continue
            for s, src in zip(dec.recorded, dec.sources):
                if s not in dec.positions or src.block == dec.block:
                    continue
                bit = (dec.block - 1, s, dec.component) if s < m else (dec.block, dec.component,
                                                                        s - m)
                toggles = sum(1 for tg in log.toggles if tg[1:4] == bit)
                out.append((dec, src, bit, toggles))
    return out


def same_bit_event(same_cycle: bool):
    def check(run, case):
        m = mm.mode_info(case.mode).m
        for dec, src, bit, toggles in same_bit_claims(run, m):
            if (dec.issue == src.issue + dm.L_D) == same_cycle and toggles == 1:
                return [f"pair of window block {dec.block} component {dec.component} read in "
                        f"cycle {dec.issue}, pair of block {src.block} component {src.component} "
                        f"issued in cycle {src.issue} and committed in {src.issue + dm.L_D}, "
                        f"both claim block {bit[0]} bit {bit[1]}:{bit[2]}, which flips once, and "
                        f"the later decode commits only its other positions"]
        raise RuntimeError(f"{case.name}: no same-bit claim "
                           f"{'in the commit cycle' if same_cycle else 'in flight'}")
    return check


def disagreement_event(run, case):
    for log in run.logs:
        for cycle, dec, kept in log.conflicts:
            if dm.conflict_cases(dec) == {"other"} and kept is None:
                return [f"pair of window block {dec.block} component {dec.component} read in "
                        f"cycle {dec.issue} records position {dec.recorded[0]}, which is not one "
                        f"of its positions {dec.positions}, and is dropped in cycle {cycle}"]
    raise RuntimeError(f"{case.name}: no decode dropped for a disagreeing commit")


def all_events(*checks):
    def check(run, case):
        return [note for event in checks for note in event(run, case)]
    return check


def outgoing_miscorrection(run, case):
    m = mm.mode_info(case.mode).m
    clean = build(dataclasses.replace(case, plan=[dataclasses.replace(p, block_flips=())
                                                  for p in case.plan]))[0].reshape(-1)
    for win, log in zip(run.windows, run.logs):
        for _, dec, positions in log.discards:
            old = win.blocks[dec.block - 1]
            for s in positions:
                at = old.frame.position + mm.HDR_W + s * m + dec.component
                # nothing else flips a block that has left, so its final data is the data at
                # the discard
                if old.data()[s, dec.component] == clean[at]:
                    return [f"pair 1 decode of window block {dec.block} component {dec.component} in "
                            f"cycle {dec.issue} miscorrects block {dec.block - 1} bit "
                            f"{s}:{dec.component}, which has left the window, so the flip is "
                            f"discarded and its other flips commit"]
    raise RuntimeError(f"{case.name}: no miscorrection into the outgoing block")


def decoder_case(name: str, flips: dict, event, exact: bool = True) -> Case:
    mode = mm.mode_value(256, 2)
    count = mm.mode_info(mode).count_max
    plan = quiet(2) + [FramePlan(count) for _ in range(6)] + quiet(FLUSH_FRAMES)
    for frame, bits in flips.items():
        plan[frame] = dataclasses.replace(plan[frame], block_flips=tuple(bits))
    return Case(name, mode, plan, user=0xDEC0_0256, engines=DECODER_ENGINES, event=event,
                exact=exact)


DECODER_ENGINES = 64
def random_flips(seed: int, rate: float, frames: tuple) -> dict:
    rng = np.random.default_rng([seed, 0xDEC])
    m = mm.mode_info(mm.mode_value(256, 2)).m
    flips = {}
    for f in frames:
        bits = rng.choice(m * m, rng.binomial(m * m, rate), replace=False)
        flips[f] = sorted((int(b) // m, int(b) % m) for b in bits)
    return flips


DR2_IN_FLIGHT = {
    4: [(33, 5), (33, 15), (33, 71), (33, 190), (102, 71), (102, 190), (231, 15), (231, 71),
        (231, 190)],
    5: [(5, 164), (15, 151), (190, 218)],
}
DR2_SAME_CYCLE = {
    4: [(16, 14), (16, 164), (16, 247), (83, 91), (83, 164), (83, 247), (137, 91), (137, 164),
        (140, 91), (140, 164), (140, 247)],
    5: [(14, 225), (164, 56), (247, 211)],
}
# errors in the last traffic frame that make a crossing decode commit a position that a decode
# of the component in flight did not find
DR2_DISAGREE = random_flips(68, 6e-3, (7,))
MISCORRECTION = random_flips(2, 1e-2, (4, 5))


# HEADER PREDICTION INSIDE A DECODED CHAIN
# Every traffic frame at m = 256, t = 4 carries block errors, and one header in the middle has four
# errors. Its frame keeps the predicted index, so its block keeps both pairs and is corrected like
# the others, and still leaves marked together with the block before it.
HDR_PREDICT_RATE = 6e-3
HDR_PREDICT_FRAME = 7


def hdr_predict_event(run, case):
    flips = {i: p.block_flips for i, p in enumerate(case.plan) if p.block_flips}
    for log, win in zip(run.logs, run.windows):
        for b, blk in enumerate(win.blocks):
            if not blk.frame.header_error:
                continue
            before, after = win.blocks[b - 1], win.blocks[b + 1]
            got = {i: sorted(map(tuple, np.argwhere(x.flips).tolist()))
                   for i, x in ((case_frame(case, blk), blk), (case_frame(case, before), before))}
            if (blk.pred != "prev" or after.pred != "prev" or not blk.uncorrectable
                    or not before.uncorrectable or before.frame.header_error
                    or any(got[i] != sorted(flips[i]) for i in got)):
                raise RuntimeError(f"{case.name}: header error block pairs {before.pred}/"
                                   f"{blk.pred}/{after.pred}, marks {before.uncorrectable} "
                                   f"{blk.uncorrectable}, flips {[len(v) for v in got.values()]}")
            rows = sum(1 for tg in log.toggles if tg[1] == b and tg[4].block == b)
            columns = sum(1 for tg in log.toggles if tg[1] == b and tg[4].block == b + 1)
            if not rows or not columns:
                raise RuntimeError(f"{case.name}: {rows} row and {columns} column corrections in "
                                   "the block with the header error")
            return [f"the header of frame {HDR_PREDICT_FRAME} fails and is predicted, so its "
                    f"block pairs on both sides: {rows} flips come from its own row components "
                    f"and {columns} from the column components of the next pair, and it "
                    f"leaves with every error corrected and marked, as does the block of frame "
                    f"{HDR_PREDICT_FRAME - 1}"]
    raise RuntimeError(f"{case.name}: no block with a header error")


def case_frame(case, blk) -> int:
    return int(blk.frame.position - case.offset) // mm.mode_info(case.mode).frame_bits


def case_hdr_predict() -> Case:
    rng = np.random.default_rng(78)
    mode = mm.mode_value(256, 4)
    count = mm.mode_info(mode).count_max
    frames = tuple(range(3, 12))
    plan = quiet(2) + [FramePlan(count) for _ in range(10)] + quiet(FLUSH_FRAMES)
    for frame, bits in random_flips(78, HDR_PREDICT_RATE, frames).items():
        plan[frame] = dataclasses.replace(plan[frame], block_flips=tuple(bits))
    hit = tuple(sorted(rng.choice(np.arange(64, 127), 4, replace=False).tolist()))
    plan[HDR_PREDICT_FRAME] = dataclasses.replace(plan[HDR_PREDICT_FRAME], header_flips=hit,
                                                  note="4 header errors, predicted")
    return Case("rx_hdr_predict", mode, plan, user=0x4D52_0256, engines=DECODER_ENGINES,
                event=hdr_predict_event,
                notes=["the block with the header error and the block before it leave marked "
                       "although every error of both is corrected"])


def all_cases() -> dict:
    cases = {c.name: c for c in (case_clean_m512t2(), case_rot270_straddle(), case_loss5(),
                                 case_hdr_err(), case_slip(), case_loss_block(),
                                 case_hdr_predict())}
    cases["rx_offsets"] = [case_offset(o, n) for n, o in enumerate(OFFSETS)]
    for case in (decoder_case("dec_dr2_flight", {**DR2_IN_FLIGHT, **DR2_DISAGREE},
                              all_events(same_bit_event(False), disagreement_event)),
                 decoder_case("dec_dr2_same", DR2_SAME_CYCLE, same_bit_event(True)),
                 decoder_case("dec_miscorrect", MISCORRECTION, outgoing_miscorrection,
                              exact=False)):
        cases[case.name] = case
    return cases


COMMITTED = ("rx_rot270_straddle", "rx_loss5", "rx_hdr_err")
BUILD_TIME = ("rx_clean_m512t2", "rx_slip", "rx_offsets", "dec_dr2_flight", "dec_dr2_same",
              "dec_miscorrect", "rx_loss_block", "rx_hdr_predict")


# STREAM BUILD
def build(case: Case):
    rng = np.random.default_rng([case.seed, 7])
    tx = mm.Transmitter()
    frames, sent, starts = [], [], []
    n_words = 0
    pos = 0
    for plan in case.plan:
        words = mm.client_words(n_words, plan.count, case.seed)
        n_words += plan.count
        fr = tx.frame(case.mode, plan.count, words, user=case.user)
        bits = fr.bits.copy()
        bits[list(plan.align_flips) + list(plan.header_flips)] ^= 1
        md = mm.mode_info(case.mode)
        bits[[mm.HDR_W + r * md.m + c for r, c in plan.block_flips]] ^= 1
        frames.append(bits)
        sent.append(words)
        starts.append(pos)
        pos += len(bits)

    # The receiver decodes every header whose 128 bits arrive, so the rest of the last line
    # word carries the start of one more quiet frame rather than padding.
    frames.append(tx.frame(case.mode, 0, user=case.user).bits)
    stream = mm.start_offset(np.concatenate(frames), case.offset, rng)
    stream = mm.rotate(stream, case.rotation)
    for slip in sorted(case.slips, key=lambda s: -s.frame):
        stream = mm.bit_slip(stream, case.offset + starts[slip.frame] + mm.HDR_W + slip.bit,
                             slip.n, rng)
    rx_starts = []
    for s in starts:
        shift = sum(slip.n for slip in case.slips if starts[slip.frame] + mm.HDR_W + slip.bit < s)
        rx_starts.append(case.offset + s + shift)
    end = rx_starts[-1] + len(frames[-2])
    line = stream[:-(-end // mm.HD_LINE_W) * mm.HD_LINE_W].reshape(-1, mm.HD_LINE_W)
    invalid = {}
    if case.invalid_rate:
        for w in np.flatnonzero(rng.random(len(line)) < case.invalid_rate):
            invalid[int(w)] = int(rng.integers(1, 4))
    return line, invalid, sent, rx_starts


def expect(case: Case, line: np.ndarray, sent: list, starts: list):
    res = mm.receive(line.reshape(-1))
    hunts = [e for e in res.events if e[0] == "hunt"]
    if not hunts or hunts[0][1:] != (case.offset, case.rotation):
        raise RuntimeError(f"{case.name}: first hunt match {hunts[:1]}, expected offset "
                           f"{case.offset} rotation {case.rotation}")
    index = {p: i for i, p in enumerate(starts)}
    delivered = set()
    for f in res.frames if not case.engines else ():
        tx_index = index.get(f.position)
        if f.status == "delivered":
            if tx_index is None or not np.array_equal(f.words, sent[tx_index]):
                raise RuntimeError(f"{case.name}: delivered frame at bit {f.position} does not "
                                   "carry the words sent in it")
            delivered.add(tx_index)
        elif tx_index is not None and case.plan[tx_index].count:
            raise RuntimeError(f"{case.name}: frame {tx_index} carries words but its delivery is "
                               f"not specified ({f.reason})")
    lost = [i for i, p in enumerate(case.plan) if p.count and i not in delivered]
    if lost and not case.engines:
        raise RuntimeError(f"{case.name}: traffic frames {lost} are not delivered by the model")
    sync = [e[1] for e in res.events if e[0] == "sync"]
    checked = [i for i, p in enumerate(case.plan) if p.count]
    checked += [(sync[0] - case.offset) // mm.mode_info(case.mode).frame_bits] if sync else []
    tail = len(case.plan) - 1 - max(checked)
    if tail < TAIL_FRAMES:
        raise RuntimeError(f"{case.name}: {tail} frames after the last checked block, the window "
                           f"needs {TAIL_FRAMES} to output it")
    return res


DECODER_COUNTERS = ("corr_ones", "corr_zeros", "uncorr", "decode_drop", "rx_frames", "rx_words",
                    "hdr_err", "lof", "lof_frames", "lom", "bip_err")


# The testbench plays one line word a cycle, so the word index is the cycle for the model.
def expect_decoder(case: Case, line: np.ndarray, sent: list, starts: list):
    run = dm.run(line, np.arange(len(line)), dm.DecoderConfig(engines=case.engines), trace=True)
    words, users, owners = run.words()
    output = {ob.block.frame.position for ob in run.outputs}
    lost = [i for i, p in enumerate(case.plan) if p.count and starts[i] not in output
            and i not in case.unsent]
    if lost:
        raise RuntimeError(f"{case.name}: traffic frames {lost} are not output by the decoder model")
    sent_out = [i for i in case.unsent if starts[i] in output]
    if sent_out:
        raise RuntimeError(f"{case.name}: frames {sent_out} are output by the decoder model")
    notes = case.event(run, case)
    wrong = sorted({starts.index(ob.block.frame.position) for ob, n in owners
                    if not ob.block.uncorrectable
                    and not np.array_equal(ob.words[n], sent[starts.index(ob.block.frame.position)][n])})
    if wrong and case.exact:
        raise RuntimeError(f"{case.name}: frames {wrong} are output wrong and not marked")
    notes += [f"frame {i} is output wrong and not marked (undetected miscorrection)" for i in wrong]
    counters = {f"cnt_{k}": run.counters[k] for k in DECODER_COUNTERS}
    return words, users, counters, notes


def header_marks(line: np.ndarray, invalid: dict) -> dict:
    """Frame position to the mark of the header rules, for every block the decoder model
    outputs, with the line cycles of the idle words."""
    cycles = np.arange(len(line), dtype=np.int64)
    for word, idle in invalid.items():
        cycles[word:] += idle
    run = dm.run(line, cycles)
    return {ob.block.frame.position: dm.header_marked(run, ob) for ob in run.outputs}


def write_case(case: Case, folder: Path, command: str) -> list:
    line, invalid, sent, starts = build(case)
    res = expect(case, line, sent, starts)
    if case.engines:
        if invalid:
            raise RuntimeError(f"{case.name}: a decoder case plays one word a cycle")
        words, users, decoder_counters, decoder_notes = expect_decoder(case, line, sent, starts)
        gaps = []
    else:
        words, gaps = res.expected()
        # A block with a header error is uncorrectable whatever its syndromes, and so is the
        # block before it when the two pair. The pairing comes from the decoder model.
        marks = header_marks(line, invalid)
        users = np.array([int(f.header_error or marks.get(f.position, False)) for f in res.frames
                          if f.status == "delivered" for _ in range(f.count)], np.uint8)
    folder.mkdir(parents=True, exist_ok=True)
    mm.write_line_file(folder / "rx_line.hex", line, comment=command, invalid_before=invalid)
    mm.write_client_file(folder / "rx_expect.hex", words, users, comment=command)

    md = mm.mode_info(case.mode)
    sync = [e for e in res.events if e[0] == "sync"]
    lines = [
        f"# {command}",
        f"case={case.name}",
        f"mode=0x{case.mode:02x}",
        f"mode_name={md.name}",
        f"frames={len(case.plan)}",
        f"frame_bits={md.frame_bits}",
        f"line_words={len(line)}",
        f"invalid_cycles={sum(invalid.values())}",
        f"offset={case.offset}",
        f"rotation={case.rotation}",
        f"slips={' '.join(f'{s.frame}:{s.bit}:{s.n:+d}' for s in case.slips) or 'none'}",
        f"rx_cfg=reset values (WINDOW {mm.RX_WINDOW_DEFAULT}, TOL {mm.RX_TOL_DEFAULT})",
        f"tx_words={sum(p.count for p in case.plan)}",
        f"expect_words={len(words)}",
        f"expect_gaps={','.join(str(g) for g in gaps) or 'none'}",
        f"expect_sync_frame={(sync[0][1] - case.offset) // md.frame_bits if sync else 'none'}",
        f"expect_rx_state=2",
        f"expect_rx_rotation={ROTATION_CODE[case.rotation]}",
        f"expect_rx_mode=0x{case.mode:02x}",
        f"expect_rx_oh_user=0x{case.user:08x}",
    ]
    exp = dict(cnt_hdr_err=0, cnt_lof=0, cnt_lom=0, cnt_bip_err=0)
    if case.slips or case.engines:
        exp = {}
    exp.update(case.expect)
    for key in ("cnt_hdr_err", "cnt_lof", "cnt_lom", "cnt_bip_err"):
        if key in exp and exp[key] != res.counters[key[4:]]:
            raise RuntimeError(f"{case.name}: model counts {key} = {res.counters[key[4:]]}, "
                               f"plan expects {exp[key]}")
    if case.engines:
        exp.update(decoder_counters)
    elif not gaps:
        exp["cnt_rx_words"] = len(words)
        exp["cnt_uncorr"] = sum(1 for f in res.frames if f.status == "delivered"
                                and (f.header_error or marks.get(f.position, False)))
    lines += [f"expect_{k}={v}" for k, v in sorted(exp.items())]
    if case.lock_only:
        lines.append("note=no payload, so only the receive state and counters are checked")
    lines += [f"note={n}" for n in case.notes]
    if case.engines:
        lines.append(f"engines={case.engines}")
        lines += [f"model={n}" for n in decoder_notes]
    for i, p in enumerate(case.plan):
        if p.note or p.header_flips or p.align_flips or p.block_flips:
            what = [p.note] if p.note else []
            if p.align_flips:
                what.append("alignment bits " + " ".join(map(str, p.align_flips)))
            if p.header_flips:
                what.append("header bits " + " ".join(map(str, p.header_flips)))
            if p.block_flips:
                what.append("block bits " + " ".join(f"{r}:{c}" for r, c in p.block_flips))
            lines.append(f"frame_{i}={'; '.join(what)}")
    (folder / "case.txt").write_text("\n".join(lines) + "\n")
    out = []
    for name in ("rx_line.hex", "rx_expect.hex", "case.txt"):
        size = (folder / name).stat().st_size
        out.append((folder / name, size))
    return out


def main(argv=None) -> int:
    ap = argparse.ArgumentParser(description="Write receive-side test cases from the model.")
    ap.add_argument("cases", nargs="*", help="case names (default: the committed set)")
    ap.add_argument("--out", type=Path, help="folder that receives one folder per case")
    ap.add_argument("--build-time", action="store_true", help="write the large cases instead")
    ap.add_argument("--list", action="store_true")
    args = ap.parse_args(argv)

    cases = all_cases()
    if args.list:
        for name in cases:
            print(name, "(committed)" if name in COMMITTED else "(build time)")
        return 0
    if args.out is None:
        ap.error("--out is required")
    names = args.cases or (BUILD_TIME if args.build_time else COMMITTED)
    command = " ".join(["python3", "dv/model/gen_cases.py"] + (argv if argv is not None else sys.argv[1:]))
    status = 0
    for name in names:
        if name not in cases:
            print(f"unknown case {name}")
            return 1
        group = cases[name] if isinstance(cases[name], list) else [cases[name]]
        for case in group:
            folder = args.out / case.name
            for path, size in write_case(case, folder, command):
                flag = "  over 1 MB" if size >= FILE_LIMIT else ""
                print(f"{path} {size} bytes{flag}")
                if flag and name in COMMITTED:
                    status = 1
    if args.build_time and not args.cases:
        for path, size in (gen_mode_cases.build(args.out, command)
                           + gen_mode_cases.build_relock(args.out, command)):
            print(f"{path} {size} bytes")
    return status


if __name__ == "__main__":
    sys.exit(main())
