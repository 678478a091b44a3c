#!/usr/bin/env python3
import os

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import msn_model as mm
import msn_sd_rx_model as rm

LINE_FILE = "rx_line_dump.txt"
CLIENT_FILE = "rx_client_dump.txt"
END_FILE = "rx_end.txt"
LATENCY_FILE = "latency_reads.txt"
COUNTERS = ("corr_ones", "corr_zeros", "uncorr", "lof", "lof_frames", "lom", "hdr_err", "prbs_err",
            "bip_err", "sd_overrun", "rx_frames", "decode_drop", "rx_words")
LATENCY_LIMIT = 3 * rm.MIN_FRAME_CYCLES + 256  # three periods of the fastest line plus 256 cycles
SETTLED_FRAMES = 3  # frame starts after a block that make its output certain


# DUMP FILES
def read_end(path: Path) -> dict:
    keys = {}
    for line in path.read_text().splitlines():
        key, sep, value = line.strip().partition("=")
        if sep:
            keys[key] = value
    return keys


def read_cycle_words(path: Path, width: int, with_user: bool = False):
    cycles, words, users = [], [], []
    with open(path) as fh:
        for n, line in enumerate(fh):
            parts = line.split()
            if not parts:
                continue
            if len(parts) != (3 if with_user else 2):
                raise ValueError(f"{path.name} line {n + 1}: {len(parts)} fields")
            cycles.append(int(parts[0]))
            words.append(parts[1].rjust(width // 4, "0"))
            if with_user:
                users.append(int(parts[2]))
    bits = mm.hex_to_bits(words, width)
    cycles = np.array(cycles, dtype=np.int64)
    if with_user:
        return cycles, bits, np.array(users, dtype=np.uint8)
    return cycles, bits


def read_latency_reads(path: Path) -> list[tuple[int, int]]:
    if not path.exists():
        return []
    reads = []
    for line in path.read_text().splitlines():
        parts = line.split()
        if len(parts) == 2:
            reads.append((int(parts[0]), int(parts[1])))
    return reads


# REPORTS
def mismatch(seed, frame, cycle, expected, got) -> str:
    return f"(seed {seed}, frame {frame}, cycle {cycle}, expected {expected}, got {got})"


def frame_text(fr: rm.SdFrame) -> str:
    mfi = fr.fields.mfi if fr.fields is not None else "?"
    return f"mfi {mfi} (line sample {fr.position})"


def word_text(word: np.ndarray, user: int) -> str:
    return f"word 0x{mm.bits_to_int(word[:32]):08x}.. tuser {user}"


def first_data_slot(count: int, slots: int = mm.SD_SLOTS) -> int:
    return next(j for j in range(slots) if (j + 1) * count // slots > j * count // slots)


# CHECKS
def output_blocks(res: rm.SdRxResult, end: dict, seed) -> tuple[list, int]:
    """Blocks followed by SETTLED_FRAMES frame starts must have been output, later complete
    blocks may have been, and CNT_RX_FRAMES tells how many were."""
    delivered = res.delivered()
    settled = sum(1 for f in delivered
                  if f.position + (SETTLED_FRAMES + 1) * rm.FRAME_SAMPLES <= res.samples)
    blocks = int(end.get("cnt_rx_frames", -1))
    if not settled <= blocks <= len(delivered):
        return [mismatch(seed, "-", end.get("snapshot_cycle", "-"),
                         f"CNT_RX_FRAMES from {settled} to {len(delivered)}", blocks)], \
            min(max(blocks, settled), len(delivered))
    return [], blocks


def compare_words(frames, got_cycles, got_words, got_users, seed) -> tuple[list, int]:
    words, users, owners = rm.expected_words(frames)
    problems = []
    common = min(len(words), len(got_words))
    for n in range(common):
        if not np.array_equal(words[n], got_words[n]) or users[n] != got_users[n]:
            fr = frames[owners[n][0]]
            diff = int(np.count_nonzero(words[n] != got_words[n]))
            got = f"{word_text(got_words[n], got_users[n])}, {diff} bits differ"
            problems.append(mismatch(seed, frame_text(fr), int(got_cycles[n]),
                                     f"client word {n} {word_text(words[n], users[n])}", got))
            break
    if len(got_words) > len(words):
        n = len(words)
        problems.append(mismatch(seed, "-", int(got_cycles[n]), f"{len(words)} client words",
                                 f"client word {n} {word_text(got_words[n], got_users[n])}"))
    elif len(words) > len(got_words):
        n = len(got_words)
        fr = frames[owners[n][0]]
        problems.append(mismatch(seed, frame_text(fr), "-",
                                 f"client word {n} {word_text(words[n], users[n])}",
                                 f"{len(got_words)} client words"))
    return problems, common


def check_latency(frames, got_cycles, compared, fixed, limit, seed) -> tuple[list, dict, list]:
    """Latency of every block with payload. The output starts a fixed time after the frame
    start, so with fixed the delay from the word holding the first header sample to the first
    client word must be the same for every block with the same first data slot. LATENCY and
    the limit count from the word holding the first block sample."""
    _, _, owners = rm.expected_words(frames)
    problems, delays, samples = [], {}, []
    for n in range(compared):
        index, word = owners[n]
        if word != 0:
            continue
        fr = frames[index]
        cycle = int(got_cycles[n])
        latency = cycle - fr.block_cycle
        samples.append((cycle, latency, fr))
        if cycle <= fr.end_cycle:
            problems.append(mismatch(seed, frame_text(fr), cycle,
                                     "first word after the whole block was received",
                                     f"latency {latency}"))
        if not fixed:
            continue
        slot = first_data_slot(fr.count)
        delay = cycle - fr.cycle
        if delays.setdefault(slot, delay) != delay:
            problems.append(mismatch(seed, frame_text(fr), cycle,
                                     f"first word {delays[slot]} cycles after the frame start, as "
                                     f"for earlier blocks with data from slot {slot}", delay))
        if latency > limit:
            problems.append(mismatch(seed, frame_text(fr), cycle, f"latency at most {limit}",
                                     latency))
    return problems, delays, samples


def check_latency_reads(reads, samples, seed) -> tuple[list, int]:
    """A LATENCY read returns the latency of the last block output before it, or of the block
    before that when the read meets an update."""
    problems, checked = [], 0
    for cycle, value in reads:
        before = [s for s in samples if s[0] < cycle]
        if not before:
            continue
        allowed = {before[-1][1]} | ({before[-2][1]} if len(before) > 1 else set())
        checked += 1
        if value not in allowed:
            fr = before[-1][2]
            problems.append(mismatch(seed, frame_text(fr), cycle,
                                     f"LATENCY {' or '.join(str(v) for v in sorted(allowed))}",
                                     value))
            break
    return problems, checked


def compare_counters(expected: dict, end: dict, seed, unpredicted=(), lines=None) -> list:
    problems = []
    cycle = end.get("snapshot_cycle", "-")
    for name in COUNTERS:
        value = expected[name]
        key = f"cnt_{name}"
        if value is None and name in unpredicted:
            lines.append(f"CNT_{name.upper()} = {end.get(key, 'missing')}, not predicted by the "
                         "model and not checked (listed for this test)")
        elif value is None:
            problems.append(mismatch(seed, "-", cycle, f"CNT_{name.upper()} predicted",
                                     "no prediction from the model"))
        elif key not in end:
            problems.append(mismatch(seed, "-", cycle, f"CNT_{name.upper()} = {value}",
                                     "no value in the dump"))
        elif int(end[key]) != value:
            problems.append(mismatch(seed, "-", cycle, f"CNT_{name.upper()} = {value}",
                                     int(end[key])))
    return problems


def check_tx_counters(end: dict, seed, lines: list) -> list:
    """Transmit counters since i_rst_n against the words the client model handed over, the
    underrun cycles the line model saw and the frame heads seen on the transmit line. A frame
    counts once the frame builder starts it, so frames that have not reached the line yet can
    add to the count."""
    problems = []
    cycle = end.get("snapshot_cycle", "-")
    for name, exact in (("words", True), ("underruns", True), ("frames", False)):
        counter, seen = end.get(f"tx_counter_{name}"), end.get(f"tx_seen_{name}")
        if counter is None or seen is None:
            problems.append(mismatch(seed, "-", cycle, f"transmit {name} counted and seen",
                                     "no value in the dump"))
            continue
        counter, seen = int(counter), int(seen)
        if counter != seen if exact else counter < seen:
            problems.append(mismatch(seed, "-", cycle,
                                     f"CNT_TX_{name.upper()} {'=' if exact else '>='} {seen}",
                                     counter))
        lines.append(f"transmit {name}: counter {counter}, seen {seen}")
    return problems


def prbs_changes(end: dict) -> list[tuple[int, int, int]]:
    """Changes of the active PRBS_CHK_EN under traffic: (new value, first, last), where the
    first client word taken (or not taken) under the new value lies between first and last."""
    changes = []
    while f"prbs_change{len(changes)}_on" in end:
        k = len(changes)
        changes.append((int(end[f"prbs_change{k}_on"]), int(end[f"prbs_change{k}_first"]),
                        int(end[f"prbs_change{k}_last"])))
    return changes


def prbs_count(words: np.ndarray, on: bool, boundaries: list[tuple[int, int]]) -> int:
    """Errors of the checker over the words when it starts on or off and changes at each
    (word, value). Every switch on makes the next word taken a load word."""
    errors, start = 0, 0 if on else None
    for word, value in boundaries + [(len(words), 0)]:
        if start is not None and not value:
            errors += rm.prbs_check(words[start:word])[0]
            start = None
        elif start is None and value:
            start = word
    return errors


def expected_prbs(frames, end: dict, lines: list) -> int | None:
    """CNT_PRBS_ERR from the model's client words when the checker took every word of the dump,
    0 when it was off, None when it was enabled in mid-run without a record of the change.
    Changes recorded under traffic are known to a range of words, so the count must be the
    same with every change at either end of its range."""
    rx_active = int(end["rx_active"])
    changes = prbs_changes(end)
    if not changes:
        if not (rx_active >> 8) & 1:
            return 0
        if end.get("prbs_from_start") != "1":
            return None
        errors, losses = rm.prbs_check(rm.expected_words(frames)[0])
        lines.append(f"PRBS31 checker model: {errors} bit errors, {losses} losses of lock")
        return errors
    if end.get("prbs_from_start") != "1" or changes[-1][0] != (rx_active >> 8) & 1:
        return None
    words = rm.expected_words(frames)[0]
    early = prbs_count(words, True, [(first, on) for on, first, _ in changes])
    late = prbs_count(words, True, [(min(last, len(words)), on) for on, _, last in changes])
    lines.append(f"PRBS31 checker model: {len(changes)} changes of PRBS_CHK_EN, {early} bit "
                 f"errors with each change at its first word, {late} at its last")
    return early if early == late else None


def evaluate(res: rm.SdRxResult, got, end: dict, args, seed) -> tuple[list, list]:
    got_cycles, got_words, got_users = got
    lines = []
    delivered = res.delivered()
    lines.append(f"frames in sync: {len(res.frames)}, blocks delivered: {len(delivered)}, "
                 f"{sum(f.uncorrectable for f in delivered)} uncorrectable, "
                 f"{sum(f.overrun for f in res.frames)} overruns, "
                 f"{res.counters['hdr_err']} header errors, {res.counters['lof']} losses")
    for event in res.events:
        if event[0] in ("sync", "loss", "presync_fail", "lock_frame_passed", "lom"):
            lines.append(f"event: {event}")

    problems, blocks = output_blocks(res, end, seed)
    frames = delivered[:blocks]

    word_problems, compared = compare_words(frames, got_cycles, got_words, got_users, seed)
    problems += word_problems
    if len(got_cycles) and int(end["snapshot_cycle"]) <= int(got_cycles[-1]):
        problems.append(mismatch(seed, "-", end["snapshot_cycle"],
                                 "counter snapshot after the last client word",
                                 "an earlier snapshot"))

    latency_problems, delays, samples = check_latency(frames, got_cycles, compared, args.latency,
                                                      args.latency_limit, seed)
    problems += latency_problems
    if args.latency:
        reads = read_latency_reads(args.dump / LATENCY_FILE)
        read_problems, checked = check_latency_reads(reads, samples, seed)
        problems += read_problems
        if not checked:
            problems.append(mismatch(seed, "-", "-", "LATENCY reads after a block output",
                                     "none"))
        for slot, delay in sorted(delays.items()):
            lines.append(f"latency: first data slot {slot}: first client word {delay} cycles "
                         "after the frame start")
        if samples:
            values = [s[1] for s in samples]
            lines.append(f"latency: {len(samples)} blocks, {min(values)} to {max(values)} cycles "
                         f"from the first block sample (limit {args.latency_limit}), "
                         f"{checked} LATENCY reads compared")
    elif samples:
        values = [s[1] for s in samples]
        lines.append(f"latency: {len(samples)} blocks, from {min(values)} to {max(values)} cycles "
                     "(irregular line, not checked)")

    expected = res.prefix_counters(blocks)
    if res.counters["lof"]:
        lines.append(f"flywheel after {res.counters['lof']} losses: CNT_LOF_FRAMES "
                     f"{expected['lof_frames']} predicted")
    expected["prbs_err"] = expected_prbs(frames, end, lines)
    problems += compare_counters(expected, end, seed, args.unpredicted.split(","), lines)
    problems += check_tx_counters(end, seed, lines)
    lines.append(f"client words: {len(got_words)} received, {len(rm.expected_words(frames)[0])} "
                 f"expected, {compared} compared, blocks output {blocks}")
    return problems, lines


def main(argv=None) -> int:
    ap = argparse.ArgumentParser(description="Compare the receive output of an SD testbench run "
                                 "with the SD receive model.")
    ap.add_argument("dump", type=Path, help="folder with the receive dump of the testbench")
    ap.add_argument("--latency", action="store_true",
                    help="the line has a regular pace: check the fixed latency on every block, "
                    "its limit and the LATENCY reads")
    ap.add_argument("--latency-limit", type=int, default=LATENCY_LIMIT)
    ap.add_argument("--unpredicted", default="", help="comma-separated counters that the model "
                    "cannot predict for this test; they are printed and not compared")
    args = ap.parse_args(argv)

    for name in (LINE_FILE, CLIENT_FILE, END_FILE):
        if not (args.dump / name).exists():
            print(f"CHECK FAILED: {args.dump / name} missing")
            return 1
    end = read_end(args.dump / END_FILE)
    seed = end.get("seed", "?")
    missing = [k for k in ("snapshot_cycle", "releases", "rx_active", "cnt_rx_frames")
               if k not in end]
    if missing:
        print(f"CHECK FAILED: {END_FILE} lacks {', '.join(missing)} (the test did not finish?)")
        return 1
    if int(end["releases"]) != 1:
        print(f"CHECK FAILED: {end['releases']} reset releases in the dump, the model takes one")
        return 1

    start = time.time()
    line_cycles, line_words = read_cycle_words(args.dump / LINE_FILE, rm.WORD_BITS)
    got = read_cycle_words(args.dump / CLIENT_FILE, mm.CLIENT_W, with_user=True)
    tol = (int(end["rx_active"]) >> 12) & 0xF
    if "tol_initial" in end:
        # tolerance changes under traffic, each from the frame the specification names
        tol = [(0, int(end["tol_initial"]))]
        k = 0
        while f"tol_change{k}_sample" in end:
            tol.append((int(end[f"tol_change{k}_sample"]), int(end[f"tol_change{k}_tol"])))
            k += 1
    res = rm.receive(line_words, line_cycles, tol)
    print(f"test: {end.get('test', '?')}, seed {seed}, tolerance {tol}")
    outcomes = [("", res)]
    if any(f.status == "uncertain" for f in res.frames):
        # frames ahead of the first decoded header of a lock: the output may hold them or not
        outcomes = [("without the frames before the first decoded header", res),
                    ("with the frames before the first decoded header",
                     rm.receive(line_words, line_cycles, tol, unknown_mode_output=True))]
    print(f"model {time.time() - start:.1f} s")

    results = []
    for name, outcome in outcomes:
        if name:
            print(f"model outcome {name}:")
        problems, lines = evaluate(outcome, got, end, args, seed)
        results.append(problems)
        for line in lines:
            print(("  " if name else "") + line)
        if not problems:
            break
    problems = results[-1] if not results[-1] else results[0]
    if problems:
        print(f"first mismatch: {problems[0]}")
        for p in problems[1:]:
            print(f"also: {p}")
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
