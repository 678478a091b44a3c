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
import msn_hd_decoder_model as dm
import msn_model as mm

LINE_FILE = "rx_line_dump.txt"
CLIENT_FILE = "rx_client_dump.txt"
END_FILE = "rx_end.txt"
SENT_FILE = "tx_client.hex"
COUNTERS = ("corr_ones", "corr_zeros", "uncorr", "lof", "lof_frames", "lom", "hdr_err", "prbs_err",
            "bip_err", "sd_overrun", "rx_frames", "decode_drop", "rx_words")
SETTLE_MARGIN = 256  # cycles after the last output start, on top of one frame period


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
            words.append(parts[1])
            if with_user:
                users.append(int(parts[2]))
    bits = mm.hex_to_bits(words, width)
    cycles = np.array(cycles, dtype=np.int64)
    if with_user:
        return cycles, bits, np.array(users, dtype=np.uint8)
    return cycles, bits


# COMPARISON
def word_text(word: np.ndarray, user: int) -> str:
    return f"word 0x{mm.bits_to_int(word[:32]):08x}.. tuser {user}"


def mismatch(seed, frame, cycle, expected, got) -> str:
    return f"(seed {seed}, frame {frame}, cycle {cycle}, expected {expected}, got {got})"


def frame_text(ob) -> str:
    blk = ob.block
    return (f"mfi {blk.fields.mfi} (window {ob.window} block {ob.index}, "
            f"line bit {blk.frame.position})")


def compare_words(result, got_cycles, got_words, got_users, seed) -> tuple[list, int]:
    """Word and tuser mismatches first, then a word that leaves before its block's output start."""
    words, users, owners = result.words()
    problems = []
    common = min(len(words), len(got_words))
    for n in range(common):
        ob = owners[n][0]
        if not np.array_equal(words[n], got_words[n]) or users[n] != got_users[n]:
            diff = int(np.count_nonzero(words[n] != got_words[n]))
            got = f"{word_text(got_words[n], got_users[n])}, {diff} bits differ"
            problems.append(mismatch(seed, frame_text(ob), int(got_cycles[n]),
                                     f"client word {n} {word_text(words[n], users[n])}", got))
            break
    if len(got_words) > len(words):
        n = len(words)
        problems.append(mismatch(seed, "-", int(got_cycles[n]), f"{len(words)} client words",
                                 f"client word {n} {word_text(got_words[n], got_users[n])}"))
    elif len(words) > len(got_words):
        n = len(got_words)
        ob = owners[n][0]
        problems.append(mismatch(seed, frame_text(ob), ob.block.output_cycle,
                                 f"client word {n} {word_text(words[n], users[n])}",
                                 f"{len(got_words)} client words"))
    for n in range(common):
        ob = owners[n][0]
        if got_cycles[n] <= ob.block.output_cycle:
            problems.append(mismatch(seed, frame_text(ob), int(got_cycles[n]),
                                     f"client word {n} after the block's output start in cycle "
                                     f"{ob.block.output_cycle}", "the word earlier"))
            break
    return problems, common


def first_data_slot(count: int, slots: int) -> int:
    return next(j for j in range(slots) if (j + 1) * count // slots > j * count // slots)


def check_latency(result, got_cycles, compared, seed) -> tuple[list, dict]:
    """Every block's first word at the same delay after its output start, per mode and first data
    slot (the slot moves with the payload count)."""
    _, _, owners = result.words()
    delays = {}
    for n in range(compared):
        ob, word = owners[n]
        if word != 0:
            continue
        blk = ob.block
        key = (blk.mode, first_data_slot(ob.count, mm.mode_info(blk.mode).slots))
        delay = int(got_cycles[n]) - blk.output_cycle
        if delays.setdefault(key, delay) != delay:
            return [mismatch(seed, frame_text(ob), int(got_cycles[n]),
                             f"first word {delays[key]} cycles after the output start, as for "
                             f"earlier blocks of mode 0x{key[0]:02x} with data from slot {key[1]}",
                             f"{delay} cycles")], delays
    return [], delays


def latency_samples(result, got_cycles, compared, line_cycles) -> list:
    """(first word cycle, LATENCY expected for it, output start after the first block bit, output
    block) of every block with payload. LATENCY counts from the line word holding frame bit 128."""
    _, _, owners = result.words()
    samples = []
    for n in range(compared):
        ob, word = owners[n]
        if word != 0:
            continue
        first_bit = ob.block.frame.position + mm.HDR_W
        line_cycle = int(line_cycles[first_bit // mm.HD_LINE_W])
        samples.append((int(got_cycles[n]), int(got_cycles[n]) - line_cycle,
                        ob.block.output_cycle - line_cycle, ob))
    return samples


def check_latency_reads(end: dict, samples: list, limit, seed) -> tuple[list, int, dict]:
    """A LATENCY read returns the latency of the last block with payload whose first word came
    before it, or of the block before that when the read meets an update. On a continuous line
    every value must also be within the limit of the specification, (W + 1) T + 256."""
    problems, checked, values = [], 0, {}
    for i in range(int(end["latency_reads"])):
        cycle = int(end[f"latency_read{i}_cycle"])
        value = int(end[f"latency_read{i}_value"])
        before = [s for s in samples if s[0] < cycle]
        if not before:
            continue
        allowed = {s[1] for s in before[-2:]}
        checked += 1
        ob = before[-1][3]
        if value not in allowed:
            problems.append(mismatch(seed, frame_text(ob), cycle,
                                     f"LATENCY {' or '.join(str(v) for v in sorted(allowed))}",
                                     value))
            break
        if limit is not None and value > limit(ob.block.mode):
            problems.append(mismatch(seed, frame_text(ob), cycle,
                                     f"LATENCY at most {limit(ob.block.mode)}", value))
            break
        match = before[-1] if before[-1][1] == value else before[-2]
        values.setdefault((match[3].block.mode, match[2], value - match[2]), 0)
        values[(match[3].block.mode, match[2], value - match[2])] += 1
    return problems, checked, values


def output_errors(got_words: np.ndarray, sent_path: Path) -> str:
    """Residual bit errors of the client output against the words taken by the transmitter.
    Reported only, the model decides the result."""
    sent = mm.read_client_file(sent_path)
    if len(sent) == 0 or len(got_words) == 0:
        return f"output bit errors: no words to compare ({len(got_words)} received, {len(sent)} sent)"
    # A wrong payload count shifts every later word, so follow the word index in bits 31:0 when it
    # names a sent word closer than the one in line.
    weights = 1 << np.arange(32, dtype=np.int64)
    index = got_words[:, :32].astype(np.int64) @ weights - int(sent[0, :32] @ weights)
    offset, errors, differ = 0, 0, 0
    for n, word in enumerate(got_words):
        here = n + offset
        bits = np.count_nonzero(word != sent[here]) if here < len(sent) else mm.CLIENT_W
        named = int(index[n])
        if named != here and 0 <= named < len(sent):
            other = np.count_nonzero(word != sent[named])
            if other < bits:
                offset, bits = named - n, other
        errors += int(bits)
        differ += int(bits != 0)
    text = f"output bit errors: {errors} in {len(got_words)} words ({differ} words differ)"
    if len(sent) != len(got_words):
        text += f", {len(sent)} words sent"
    return text


def unmarked_against_sent(got_words, got_users, got_cycles, sent_path: Path, seed) -> list:
    """Every received word without tuser must be the sent word named by its index in bits 31:0,
    whatever the model expects."""
    if not sent_path.exists():
        return [mismatch(seed, "-", "-", f"sent words in {sent_path}", "no file")]
    sent = mm.read_client_file(sent_path)
    weights = 1 << np.arange(32, dtype=np.int64)
    first = int(sent[0, :32] @ weights)
    unmarked, marked_wrong = 0, 0
    problems = []
    for n, word in enumerate(got_words):
        index = int(word[:32] @ weights) - first
        same = 0 <= index < len(sent) and np.array_equal(word, sent[index])
        if got_users[n]:
            marked_wrong += int(not same)
            continue
        unmarked += 1
        if not same and not problems:
            problems.append(mismatch(seed, "-", int(got_cycles[n]),
                                     f"unmarked client word {n} equal to the sent word {index}",
                                     f"{word_text(word, 0)}, not sent"))
    print(f"sent words: {unmarked} unmarked words checked against {sent_path.name}, "
          f"{marked_wrong} marked words differ from the sent ones")
    if unmarked == 0:
        problems.append(mismatch(seed, "-", "-", "unmarked words to check", "none"))
    return problems


def compare_counters(result, end: dict, seed, unpredicted=()) -> list:
    problems = []
    cycle = end.get("snapshot_cycle", "-")
    for name in COUNTERS:
        expected = result.counters[name]
        key = f"cnt_{name}"
        if expected is None and name in unpredicted:
            print(f"CNT_{name.upper()} = {end.get(key, 'missing')}, not predicted by the model "
                  "and not checked (listed for this test)")
        elif expected is None:
            problems.append(mismatch(seed, "-", cycle, f"CNT_{name.upper()} predicted",
                                     "no prediction from the model"))
        elif key not in end:
            problems.append(mismatch(seed, "-", cycle, f"CNT_{name.upper()} = {expected}",
                                     "no value in the dump"))
        elif int(end[key]) != expected:
            problems.append(mismatch(seed, "-", cycle, f"CNT_{name.upper()} = {expected}",
                                     f"{int(end[key])}"))
    return problems


def main(argv=None) -> int:
    ap = argparse.ArgumentParser(description="Compare the receive output of a testbench run with "
                                 "the HD decoder model.")
    ap.add_argument("dump", type=Path, help="folder with the receive dump of the testbench")
    ap.add_argument("--galois", choices=("bm", "bch"), default="bm",
                    help="galois reference for failed decodes: Berlekamp-Massey and root search "
                    "(default) or the BCH decoder, which takes about 30 ms a word")
    ap.add_argument("--unpredicted", default="", help="comma-separated counters that the model "
                    "cannot predict for this test (CNT_LOF_FRAMES after a loss); they are printed "
                    "and not compared")
    ap.add_argument("--sent", type=Path,
                    help="client words given to the transmitter; the model output must be their "
                    "start (error-free or correctable line)")
    ap.add_argument("--unmarked-sent", action="store_true",
                    help="also compare every received word without tuser with the sent word of "
                    "its index, from tx_words.hex in the case folder named in the dump")
    args = ap.parse_args(argv)

    for name in (LINE_FILE, CLIENT_FILE, END_FILE):
        if not (args.dump / name).exists():
            print(f"CHECK FAILED: {args.dump / name} missing")
            return 1
    end = read_end(args.dump / END_FILE)
    seed = end.get("seed", "?")
    needed = ("snapshot_cycle", "engines", "rx_active", "rx_passes_active", "releases")
    missing = [k for k in needed if k not in end]
    if missing:
        print(f"CHECK FAILED: {END_FILE} lacks {', '.join(missing)} (the test did not finish?)")
        return 1
    if int(end["releases"]) != 1:
        print(f"CHECK FAILED: {end['releases']} reset releases in the dump, the model takes one")
        return 1

    start = time.time()
    line_cycles, line_words = read_cycle_words(args.dump / LINE_FILE, mm.HD_LINE_W)
    got_cycles, got_words, got_users = read_cycle_words(args.dump / CLIENT_FILE, mm.CLIENT_W,
                                                        with_user=True)
    cfg = dm.DecoderConfig.from_registers(int(end["rx_active"]), int(end["rx_passes_active"]),
                                          int(end["engines"]))
    # a test that commits receive sets under traffic lists them, with the set before the first
    commits = []
    if "rx_commits" in end:
        cfg = dm.DecoderConfig.from_registers(int(end["rx_initial_active"]),
                                              int(end["rx_initial_passes"]), int(end["engines"]))
        for n in range(int(end["rx_commits"])):
            commits.append((int(end[f"rx_commit{n}_cycle"]), dm.DecoderConfig.from_registers(
                int(end[f"rx_commit{n}_cfg"]), int(end[f"rx_commit{n}_passes"]),
                int(end["engines"]))))
    result = dm.run(line_words, line_cycles, cfg, capture=True,
                    until=int(end["snapshot_cycle"]), commits=commits)
    model_time = time.time() - start
    mismatches, stats = dm.verify_captures(result.captures, args.galois)
    galois_time = time.time() - start - model_time

    print(f"test: {end.get('test', '?')}, seed {seed}, engines {cfg.engines}, window {cfg.window}, "
          f"passes {'/'.join(str(p) for p in cfg.passes)}"
          + ("" if cfg.valid() else " (outside the configuration limit, slots are cut at the "
             "next period)"))
    if commits:
        sets = ", ".join(f"W {w.cfg.window} passes {'/'.join(str(p) for p in w.cfg.passes)}"
                         for w in result.windows if w.cfg is not None)
        print(f"receive commits: {len(commits)}, {sum(not c[1].valid() for c in commits)} "
              f"rejected by the model; sets of the windows: {sets or 'none'}")
    print(f"line words: {len(line_words)}, blocks: {sum(len(w.blocks) for w in result.windows)} in "
          f"{len(result.windows)} windows, blocks output: {len(result.outputs)}")
    print(f"decodes: {stats['decodes']} with nonzero syndrome, {stats['corrected']} corrected, "
          f"{stats['failed']} failed ({stats['distinct_failed']} distinct), "
          f"{result.counters['decode_drop']} dropped")
    drops = result.counters["decode_drop"]
    rate = f"{drops / stats['decodes']:.2e}" if stats["decodes"] else "-"
    print(f"decode drop rate (DR-11): {drops} / {stats['decodes']} = {rate}")
    kinds = {}
    for log in result.logs:
        for _, dec, _ in log.conflicts:
            for kind in dm.conflict_cases(dec):
                kinds[kind] = kinds.get(kind, 0) + 1
    partials = sum(len(log.partials) for log in result.logs)
    print(f"conflicts: {', '.join(f'{k} {kinds.get(k, 0)}' for k in dm.CONFLICT_CASES)}, "
          f"{partials} decodes committed in part or overtaken")
    print(f"model {model_time:.1f} s, galois check {galois_time:.1f} s")
    for note in result.notes:
        print(f"note: {note}")

    problems = []
    for cap, what, reference in mismatches[:5]:
        problems.append(mismatch(seed, "-", cap.cycle, f"galois {reference}",
                                 f"model ({cap.ok}, {cap.positions}): {what}, m {cap.m} t {cap.t}"))
    if len(mismatches) > 5:
        problems.append(f"{len(mismatches) - 5} more decodes disagree with galois")

    settle = result.last_activity() + int(np.ceil(max(
        (mm.mode_info(ob.block.mode).cycles for ob in result.outputs), default=0))) + SETTLE_MARGIN
    if int(end["snapshot_cycle"]) < settle:
        problems.append(mismatch(seed, "-", end["snapshot_cycle"],
                                 f"counter snapshot after cycle {settle}", "an earlier snapshot"))

    word_problems, compared = compare_words(result, got_cycles, got_words, got_users, seed)
    problems += word_problems
    # The specification fixes the latency for a continuous line only. With gaps a block's output
    # waits for its last decode period, and its words can queue behind the previous block's.
    if np.any(np.diff(line_cycles) != 1):
        delays = {}
        print("latency: not checked, the line has gaps")
    else:
        latency_problems, delays = check_latency(result, got_cycles, compared, seed)
        problems += latency_problems
    for (mode, slot), delay in sorted(delays.items()):
        print(f"latency: mode 0x{mode:02x}, first data slot {slot}: first word {delay} cycles "
              "after the output start")

    # LATENCY reads of the run, against the measured latency of the block before each read
    if "latency_reads" in end:
        def limit(mode):
            md = mm.mode_info(mode)
            return int(np.floor((cfg.window + 1) * (mm.HDR_W + md.m * md.m) / mm.HD_LINE_W)) + 256
        samples = latency_samples(result, got_cycles, compared, line_cycles)
        read_problems, checked, values = check_latency_reads(
            end, samples, None if np.any(np.diff(line_cycles) != 1) else limit, seed)
        problems += read_problems
        print(f"LATENCY: {end['latency_reads']} reads, {checked} checked against the block "
              "output before them")
        for (mode, start, delay), count in sorted(values.items()):
            print(f"LATENCY: mode 0x{mode:02x}: {start + delay} cycles in {count} reads, the output "
                  f"start {start} cycles after the block's first bit and the first word {delay} "
                  "cycles later")
        if checked == 0:
            problems.append(mismatch(seed, "-", "-", "LATENCY reads after a block output",
                                     f"{end['latency_reads']} reads, none after a block"))
    elif end.get("test") == "rx_loopback":
        problems.append(mismatch(seed, "-", "-", "LATENCY reads in the dump", "none"))
    problems += compare_counters(result, end, seed, args.unpredicted.split(","))
    if args.unmarked_sent:
        if "case_dir" not in end:
            problems.append(mismatch(seed, "-", "-", "case_dir in the dump", "none"))
        else:
            problems += unmarked_against_sent(got_words, got_users, got_cycles,
                                              Path(end["case_dir"]) / "tx_words.hex", seed)

    if args.sent is not None:
        sent = mm.read_client_file(args.sent)
        words, users, _ = result.words()
        if len(words) > len(sent) or not np.array_equal(words, sent[:len(words)]) or users.any():
            problems.append(f"model output is not the start of {args.sent.name}")
        else:
            print(f"model output: the first {len(words)} of {len(sent)} sent words, no tuser")

    print(f"client words: {len(got_words)} received, {len(result.words()[0])} expected, "
          f"{compared} compared")
    if (args.dump / SENT_FILE).exists():
        print(output_errors(got_words, args.dump / SENT_FILE))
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
