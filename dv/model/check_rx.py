#!/usr/bin/env python3
import os

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import msn_model as mm
from check_tx import read_test_txt


def word_index(word: np.ndarray) -> int:
    return mm.bits_to_int(word[:32])


def compare(expected: np.ndarray, gaps: list[int], got: np.ndarray, users: np.ndarray):
    """Match the received words against the expected ones, allowing unknown words at each gap."""
    cuts = [0] + sorted(gaps) + [len(expected)]
    open_end = bool(gaps) and sorted(gaps)[-1] == len(expected)
    ptr = 0
    skipped = 0
    for s in range(len(cuts) - 1):
        seg = expected[cuts[s]:cuts[s + 1]]
        if s > 0 and len(seg):
            hits = np.flatnonzero((got[ptr:] == seg[0]).all(axis=1))
            if not hits.size:
                return (f"expected word {cuts[s]} (index 0x{word_index(seg[0]):08x}) after a gap "
                        "never appears"), skipped
            skipped += int(hits[0])
            ptr += int(hits[0])
        for k in range(len(seg)):
            if ptr + k >= len(got):
                return (f"received {len(got)} words, expected word {cuts[s] + k} (index "
                        f"0x{word_index(seg[k]):08x}) missing"), skipped
            if not np.array_equal(got[ptr + k], seg[k]):
                diff = np.flatnonzero(got[ptr + k] != seg[k])
                return (f"received word {ptr + k} differs from expected word {cuts[s] + k}: "
                        f"index 0x{word_index(got[ptr + k]):08x}, expected 0x"
                        f"{word_index(seg[k]):08x}, {diff.size} bits differ, first bit "
                        f"{int(diff[0])}"), skipped
            if users[ptr + k]:
                return f"received word {ptr + k} (expected word {cuts[s] + k}) has tuser set", skipped
        ptr += len(seg)
    if ptr < len(got) and not open_end:
        return (f"{len(got) - ptr} received words after the last expected one (first index "
                f"0x{word_index(got[ptr]):08x})"), skipped
    skipped += len(got) - ptr
    return None, skipped


def main(argv=None) -> int:
    ap = argparse.ArgumentParser(description="Compare received client words with a case's expectation.")
    ap.add_argument("case", type=Path, help="case folder with rx_expect.hex and case.txt")
    ap.add_argument("dump", type=Path, help="folder with the testbench's rx_client.hex")
    args = ap.parse_args(argv)

    for p in (args.case / "rx_expect.hex", args.case / "case.txt", args.dump / "rx_client.hex"):
        if not p.exists():
            print(f"CHECK FAILED: {p} missing")
            return 1
    case = read_test_txt(args.case / "case.txt")
    expected = mm.read_client_file(args.case / "rx_expect.hex")
    got, users = mm.read_client_file(args.dump / "rx_client.hex", with_user=True)
    gap_text = case.get("expect_gaps", "none")
    gaps = [] if gap_text in ("", "none") else [int(g) for g in gap_text.split(",")]

    problem, skipped = compare(expected, gaps, got, users)
    print(f"case: {case.get('case', args.case.name)}")
    print(f"expected words: {len(expected)}, received words: {len(got)}, words at gaps: {skipped}")
    if problem:
        print(f"first mismatch: {problem}")
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
