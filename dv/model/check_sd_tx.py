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
import msn_sd_model as sm
from check_sd import mismatch, read_cycle_words, read_end
from check_tx import SyndromeCheck, bit_name

LINE_FILE = "tx_line_dump.txt"
CLIENT_FILE = "tx_client_dump.txt"
END_FILE = "tx_end.txt"
FIFO_WORDS = 512
# The frame builder reads the words of a frame before the frame reaches the line, and after the
# receiver is in sync one frame can still be on its way with the defect set.
SYNC_MARGIN_CYCLES = 3 * 127


def word_tag(word: np.ndarray) -> int:
    return mm.bits_to_int(word[:32])


class SdTxCheck:
    def __init__(self, line, client, end: dict, clean: bool) -> None:
        self.word_cycles, words = line
        self.stream = words.reshape(-1)
        self.client_cycles, self.client = client
        self.seed = end.get("seed", "?")
        self.clean = clean
        self.sync_cycle = int(end["rx_sync_cycle"]) if "rx_sync_cycle" in end else None
        self.model = sm.SdTransmitter(self.client, user=int(end["user"], 0))
        self.syndromes = SyndromeCheck()
        self.problems: list[str] = []
        self.complete = 0
        self.partial_bits = 0
        self.header_only = False
        self.differing = 0
        self.compared_words = 0
        self.first_word_at = None  # frame, slot, cycle of the line word with its first bit
        self.defect_frames = 0
        self.counts: list[int] = []

    def cycle_of(self, stream_bit: int) -> int:
        return int(self.word_cycles[stream_bit // mm.SD_LINE_W])

    def frame_text(self, n: int) -> str:
        return f"{n} (mfi {n % mm.MFI_MOD})"

    def problem(self, n, cycle, expected, got) -> None:
        self.problems.append(mismatch(self.seed, "-" if n is None else self.frame_text(n), cycle,
                                      expected, got))

    # BIT COMPARE
    def describe(self, i: int, want: int, got: np.ndarray, slots: np.ndarray,
                 first: int) -> tuple[str, str]:
        """Expected and got of the first differing bit, with the client word it belongs to."""
        name = bit_name(i, mm.SD_MODE)
        expected = f"{name} = {want}"
        found = f"{int(got[i])}"
        if name.startswith("payload slot"):
            slot = int(name.split()[2])
            if slot in slots:
                k = int(np.flatnonzero(slots == slot)[0])
                w = first + k
                bits = sm.slot_frame_bits(slot)
                scr = mm.scrambler(mm.SD_MODE)
                n_first = mm.OH_W + slot * mm.CLIENT_W
                if bits[31] < len(got):
                    tag = word_tag(got[bits[:32]] ^ scr[n_first:n_first + 32])
                    found += f" (the slot holds a word with index {tag})"
                expected += (f" (client word {w} of the dump, index {word_tag(self.client[w])}, "
                             f"taken in cycle {int(self.client_cycles[w])})")
        return expected, found

    def compare(self, n: int, start: int, expected: np.ndarray, got: np.ndarray,
                slots: np.ndarray, first: int) -> None:
        diff = np.flatnonzero(expected[:len(got)] != got)
        if not diff.size:
            return
        self.differing += 1
        if self.differing > 1:
            return
        i = int(diff[0])
        want, found = self.describe(i, int(expected[i]), got, slots, first)
        word, bit = divmod(start + i, mm.SD_LINE_W)
        self.problem(n, self.cycle_of(start + i), f"{want} at line word {word} bit {bit}",
                     f"{found}, {diff.size} bits differ in the frame")

    # RULES TAKEN FROM THE LINE
    def line_count(self, n: int, start: int, oh: mm.Overhead) -> int | None:
        copies = (oh.count, oh.count_copy1, oh.count_copy2)
        if len(set(copies)) != 1:
            self.problem(n, self.cycle_of(start), "three equal copies of the payload count",
                         " ".join(str(c) for c in copies))
        count = (copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2])
        if count > mm.SD_SLOTS:
            self.problem(n, self.cycle_of(start), f"payload count at most {mm.SD_SLOTS}", count)
            return None
        return count

    def check_defect(self, n: int, start: int, defect: int, previous: int | None) -> None:
        cycle = self.cycle_of(start)
        self.defect_frames += defect
        if n == 0 and not defect:
            self.problem(n, cycle, "remote_defect 1 in the first frame after i_rst_n", 0)
        if self.clean and previous == 0 and defect:
            self.problem(n, cycle, "remote_defect 0 after its fall on a clean line", 1)
        if (self.clean and defect and self.sync_cycle is not None
                and cycle > self.sync_cycle + SYNC_MARGIN_CYCLES):
            self.problem(n, cycle, f"remote_defect 0 on the line from cycle "
                         f"{self.sync_cycle + SYNC_MARGIN_CYCLES} (receiver in sync at "
                         f"{self.sync_cycle})", 1)

    # FRAMES
    def run(self) -> None:
        total = len(self.stream)
        previous_defect = None
        n = 0
        while n * sm.FRAME_BITS < total:
            start = n * sm.FRAME_BITS
            got = self.stream[start:start + sm.FRAME_BITS]
            if len(got) < sm.OH_FRAME_BITS:
                # without the overhead the payload count is unknown, so only the header is built
                fields = mm.Fields(n % mm.MFI_MOD, mm.SD_MODE, int(n == 0), 0, mm.SD_MODE)
                self.compare(n, start, mm.header_encode(fields), got, np.zeros(0, int), 0)
                self.header_only = True
                self.partial_bits = len(got)
                break
            oh = sm.line_overhead(got)
            count = self.line_count(n, start, oh)
            if count is None:
                break
            self.counts.append(count)
            self.check_defect(n, start, oh.remote_defect, previous_defect)
            previous_defect = oh.remote_defect
            uncorrectable = 0 if self.clean else oh.remote_uncorrectable
            first = self.model.placed
            try:
                fr = self.model.frame(count, oh.remote_defect, uncorrectable)
            except ValueError as exc:
                self.problem(n, self.cycle_of(start), f"client words for the frame ({exc})",
                             f"{len(self.client)} words in the dump")
                break
            slots = sm.data_slots(count)
            self.compare(n, start, fr.bits, got, slots, first)
            self.check_words(n, start, len(got), slots, first)
            if len(got) == sm.FRAME_BITS:
                bad = self.syndromes.sd(mm.frame_block(got, mm.SD_MODE))
                if bad:
                    self.problem(n, self.cycle_of(start), "every row and column a codeword",
                                 f"{len(bad)} lines with nonzero syndrome or parity "
                                 f"(first line {bad[0]})")
                self.complete += 1
            else:
                self.partial_bits = len(got)
            n += 1

    def check_words(self, n: int, start: int, length: int, slots: np.ndarray, first: int) -> None:
        """A word cannot be on the line before it was taken, and a word counts as compared once
        its whole slot is on the line."""
        for k, slot in enumerate(slots):
            w = first + k
            bits = sm.slot_frame_bits(int(slot))
            if bits[0] >= length:
                break
            cycle = self.cycle_of(start + int(bits[0]))
            if w == 0:
                self.first_word_at = (n, int(slot), cycle, bits[-1] < length)
            if cycle <= int(self.client_cycles[w]):
                self.problem(n, cycle, f"client word {w} on the line after cycle "
                             f"{int(self.client_cycles[w])}, in which it was taken",
                             f"its slot {int(slot)} starts in cycle {cycle}")
            if bits[-1] < length:
                self.compared_words += 1

    def finish(self, end: dict) -> None:
        if self.complete == 0:
            self.problem(None, "-", "a complete transmit frame after the release", "none")
        left = len(self.client) - self.model.placed
        allowed = FIFO_WORDS + mm.SD_SLOTS * (2 if self.header_only else 1)
        if left > allowed:
            self.problem(None, "-", f"at most {allowed} client words taken and not yet on the line",
                         left)
        if "first_word" not in end:
            return
        want = int(end["first_word"])
        if not len(self.client):
            self.problem(None, "-", f"client word {want} taken first after the release",
                         "no client word in the dump")
            return
        taken = int(self.client_cycles[0])
        if word_tag(self.client[0]) != want:
            self.problem(None, taken, f"client word {want} taken first after the release",
                         f"word {word_tag(self.client[0])}")
        if "first_word_cycle" in end and taken != int(end["first_word_cycle"]):
            self.problem(None, taken, f"first client word taken in cycle {end['first_word_cycle']}",
                         f"cycle {taken}")
        if self.first_word_at is None or not self.first_word_at[3]:
            self.problem(None, taken, "the first client word after the release whole on the line",
                         "not in the dumped line")


def main(argv=None) -> int:
    ap = argparse.ArgumentParser(description="Compare the SD transmit line after a release of "
                                 "i_rst_n with the frames of the model built from the client "
                                 "words the testbench sent.")
    ap.add_argument("dump", type=Path, help="folder with the transmit dump of the testbench")
    args = ap.parse_args(argv)

    for name in (LINE_FILE, CLIENT_FILE, END_FILE):
        if not (args.dump / name).exists():
            print(f"CHECK FAILED: {args.dump / name} missing")
            return 1
    end = read_end(args.dump / END_FILE)
    missing = [k for k in ("line_words", "client_words", "user", "clean_line") if k not in end]
    if missing:
        print(f"CHECK FAILED: {END_FILE} lacks {', '.join(missing)}")
        return 1
    try:
        line = read_cycle_words(args.dump / LINE_FILE, mm.SD_LINE_W)
        client = read_cycle_words(args.dump / CLIENT_FILE, mm.CLIENT_W)
    except ValueError as exc:
        print(f"CHECK FAILED: {exc}")
        return 1
    for name, got in (("line_words", len(line[0])), ("client_words", len(client[0]))):
        if int(end[name]) != got:
            print(f"CHECK FAILED: {END_FILE} gives {name}={end[name]}, the dump holds {got}")
            return 1

    chk = SdTxCheck(line, client, end, clean=end["clean_line"] == "1")
    chk.run()
    chk.finish(end)

    print(f"test: {end.get('test', '?')}, seed {chk.seed}")
    print(f"line words: {len(line[0])}, complete frames: {chk.complete}, bits of a last partial "
          f"frame: {chk.partial_bits}{' (header only)' if chk.header_only else ''}")
    print(f"client words: {len(client[0])} taken, {chk.model.placed} placed by the model, "
          f"{chk.compared_words} compared whole")
    print(f"payload counts of the first frames: {', '.join(str(c) for c in chk.counts[:6])}")
    print(f"frames with remote_defect: {chk.defect_frames}")
    if chk.first_word_at is not None:
        frame, slot, cycle, whole = chk.first_word_at
        print(f"first client word: index {word_tag(client[1][0])} taken in cycle "
              f"{int(client[0][0])}, frame {frame} slot {slot}, on the line from cycle {cycle}"
              f"{'' if whole else ', not whole'}")
    print(f"components checked with galois: {chk.syndromes.components}")
    if chk.problems:
        print(f"first mismatch: {chk.problems[0]}")
        if chk.differing:
            print(f"frames that differ: {chk.differing}")
        for p in chk.problems[1:20]:
            print(f"also: {p}")
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
