#!/usr/bin/env python3
import os

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import argparse
import sys
from collections import Counter
from functools import lru_cache
from pathlib import Path

import galois
import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import msn_model as mm

IN_FLIGHT_WORDS = 512


def read_test_txt(path: Path) -> dict[str, str]:
    out = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if "=" in line and not line.lstrip().startswith("#"):
                key, value = line.split("=", 1)
                out[key.strip()] = value.strip()
    return out


# INDEPENDENT SYNDROME CHECK
# A worker runs many checks, and galois takes 0.2 to 0.4 s to build a code even once its field is
# compiled, so each code is built once per process.
@lru_cache(maxsize=None)
def hd_code(t: int):
    field = galois.GF(2**10, irreducible_poly="x^10 + x^3 + 1")
    code = galois.BCH(1023, 1023 - 10 * t, extension_field=field)
    if int(code.generator_poly) != mm.HD_GEN_POLY[t]:
        raise RuntimeError(f"galois generator for t={t} differs from the specification")
    return code


@lru_cache(maxsize=1)
def sd_code():
    field = galois.GF(2**8, irreducible_poly="x^8 + x^4 + x^3 + x^2 + 1")
    code = galois.BCH(255, 239, extension_field=field)
    if int(code.generator_poly) != mm.SD_GEN_POLY:
        raise RuntimeError("galois SD generator differs from the specification")
    return code


class SyndromeCheck:
    def __init__(self) -> None:
        self.components = 0

    def hd(self, prev_block, block, t: int) -> list[int]:
        m = block.shape[0]
        prev = np.zeros((m, m), np.uint8) if prev_block is None else prev_block
        comps = np.concatenate([prev.T, block], axis=1)
        bad = np.asarray(hd_code(t).detect(comps[:, :2 * m - 1])) | (comps.sum(axis=1) & 1 == 1)
        self.components += m
        return np.flatnonzero(bad).tolist()

    def sd(self, block) -> list[int]:
        code = sd_code()
        lines = np.concatenate([block, block.T])
        bad = np.asarray(code.detect(lines[:, :255])) | (lines.sum(axis=1) & 1 == 1)
        self.components += len(lines)
        return np.flatnonzero(bad).tolist()


def ranges(values: list[int]) -> str:
    out = []
    for v in values:
        if out and out[-1][1] == v - 1:
            out[-1][1] = v
        else:
            out.append([v, v])
    return ", ".join(f"{a}" if a == b else f"{a}..{b}" for a, b in out)


# FRAME BIT NAMES
def bit_name(i: int, mode: int | None) -> str:
    if i < 64:
        return f"alignment word bit {i}"
    if i < 109:
        return f"header field bit {i - 64}"
    if i < 127:
        return f"header BCH parity bit {i - 109}"
    if i == 127 or mode is None:
        return "header parity" if i == 127 else "block"
    md = mm.mode_info(mode)
    row, col = divmod(i - mm.HDR_W, md.m)
    if row >= md.info_rows or col >= md.info_cols:
        return f"code parity row {row} column {col}"
    n = row * md.info_cols + col
    if n < mm.OH_W:
        return f"overhead bit {n}"
    slot, bit = divmod(n - mm.OH_W, mm.CLIENT_W)
    if slot < md.slots:
        return f"payload slot {slot} bit {bit}"
    return f"stuff bit {n - mm.OH_W - mm.CLIENT_W * md.slots}"


# CHECKER
class TxCheck:
    def __init__(self, bits, width, client, restarts_allowed, in_flight) -> None:
        self.bits = bits
        self.width = width
        self.client = client
        self.restarts_allowed = restarts_allowed
        self.in_flight = in_flight
        self.syndromes = SyndromeCheck()
        self.errors: list[str] = []
        self.first_mismatch: str | None = None
        self.first_mismatch_frame: int | None = None
        self.mismatch_frames = 0
        self.frames = 0
        self.modes = Counter()
        self.data_words = 0
        self.prbs_words = 0
        self.drains = 0
        self.restarts = 0
        self.flushed = 0
        self.ptr = 0
        self.partial_unread = None
        self.ahead = 0
        self.overhead_set = []
        self.left = 0
        self._new_segment()

    def _new_segment(self) -> None:
        self.prev = None
        self.prev_block = None
        self.bip = 0
        self.prbs = mm.Prbs31()
        self.resync_client = self.frames > 0

    def error(self, frame: int, text: str) -> None:
        self.errors.append(f"frame {frame}: {text}")

    # RULES
    def check_rules(self, n: int, f: mm.Fields, oh: mm.Overhead) -> None:
        md = mm.mode_info(f.mode)
        prev = self.prev
        if prev is None:
            if f.mfi != 0 or not f.chain_start or f.drain:
                self.error(n, f"first frame after reset has mfi {f.mfi}, chain_start "
                              f"{f.chain_start}, drain {f.drain}")
        else:
            if f.mfi != (prev.mfi + 1) % mm.MFI_MOD:
                self.error(n, f"mfi {f.mfi} after {prev.mfi}")
            if f.chain_start != int(prev.drain == 1):
                self.error(n, f"chain_start {f.chain_start} after a frame with drain {prev.drain}")
            if prev.drain == 1:
                if f.mode != prev.next:
                    self.error(n, f"mode {mm.mode_name(f.mode)} after a drain to "
                                  f"{mm.mode_name(prev.next)}")
                if f.drain:
                    self.error(n, f"drain {f.drain} in the first frame of a new mode")
            elif prev.drain > 1:
                if f.drain != prev.drain - 1:
                    self.error(n, f"drain {f.drain} after drain {prev.drain}")
                if f.mode != prev.mode or f.next != prev.next:
                    self.error(n, "mode or next_mode changed inside a drain")
            else:
                if f.drain not in (0, mm.DRAIN_FRAMES):
                    self.error(n, f"drain starts at {f.drain}")
                if f.mode != prev.mode:
                    self.error(n, f"mode changed from {mm.mode_name(prev.mode)} without a drain")
        if f.drain:
            self.drains += f.drain == mm.DRAIN_FRAMES
            if not mm.mode_valid(f.next) or f.next == f.mode:
                self.error(n, f"drain with next_mode 0x{f.next:02x}")
        elif f.next != f.mode:
            self.error(n, f"next_mode 0x{f.next:02x} differs from mode outside a drain")
        if f.reserved:
            self.error(n, "reserved header bits set")
        if oh.reserved_nonzero or oh.alarm_reserved:
            self.error(n, "reserved overhead bits set: " + ranges(self.overhead_set))

        c = oh.count
        if not oh.count == oh.count_copy1 == oh.count_copy2:
            self.error(n, f"count copies differ: {oh.count} {oh.count_copy1} {oh.count_copy2}")
        if c > min(md.slots, md.count_max):
            self.error(n, f"C = {c} above min(S, C_max) = {min(md.slots, md.count_max)}")
        prbs = bool(oh.config_echo >> 6 & 1)
        if f.drain and c:
            self.error(n, f"C = {c} in a drain frame")
        if prbs and not f.drain and c != md.count_max:
            self.error(n, f"C = {c} with PRBS on, C_max is {md.count_max}")
        echo_mode = oh.config_echo & 0x3F
        if oh.config_echo >> 7:
            self.error(n, "config_echo bit 7 set")
        if echo_mode != f.mode:
            self.error(n, f"config_echo mode 0x{echo_mode:02x} in a frame of mode 0x{f.mode:02x}")

    # RESTART SEARCH
    def restart_at(self, b: int) -> bool:
        if b % self.width or b + mm.HDR_W > len(self.bits):
            return False
        hdr = self.bits[b:b + mm.HDR_W]
        if not np.array_equal(hdr[:mm.ALIGN_W], mm.ALIGN_BITS):
            return False
        res = mm.header_decode(hdr)
        return bool(res.ok and res.corrected == 0 and res.fields.mfi == 0
                    and res.fields.chain_start and res.fields.drain == 0)

    def find_restart(self, lo: int, hi: int) -> int | None:
        first = -(-lo // self.width) * self.width
        hits = [b for b in range(first, min(hi, len(self.bits)) + 1, self.width) if self.restart_at(b)]
        return hits[-1] if hits else None

    def take_restart(self, n: int, b: int) -> None:
        self.restarts += 1
        print(f"transmit restart at line word {b // self.width} (frame {n})")
        if not self.restarts_allowed:
            self.error(n, f"transmit restarted at line word {b // self.width} but the test "
                          "declares no transmit reset (tx_srst in test.txt)")
        self._new_segment()

    def payload_words(self, n: int, count: int, prbs: bool, first_word):
        if prbs:
            self.prbs_words += count
            return self.prbs.words(count)
        if count and self.resync_client:
            # Words taken before a transmit reset and still queued are dropped by the reset.
            self.resync_client = False
            if first_word is not None:
                hits = np.flatnonzero((self.client[self.ptr:] == first_word).all(axis=1))
                if hits.size:
                    skip = int(hits[0])
                    self.flushed += skip
                    if skip > self.in_flight:
                        self.error(n, f"{skip} client words lost at a transmit reset")
                    self.ptr += skip
        words = self.client[self.ptr:self.ptr + count]
        if len(words) < count:
            self.error(n, f"needs {count} client words, only {len(words)} left in tx_client.hex")
            words = np.concatenate([words, np.zeros((count - len(words), mm.CLIENT_W), np.uint8)])
        self.ptr += count
        self.data_words += count
        return words

    def read_overhead(self, start: int, mode: int) -> mm.Overhead | None:
        md = mm.mode_info(mode)
        rows = -(-mm.OH_W // md.info_cols)
        end = start + mm.HDR_W + rows * md.m
        if end > len(self.bits):
            return None
        area = self.bits[start + mm.HDR_W:end].reshape(rows, md.m)[:, :md.info_cols].reshape(-1)
        bits = area[:mm.OH_W] ^ mm.scrambler(mode)[:mm.OH_W]
        reserved = np.zeros(mm.OH_W, bool)
        reserved[26:32] = reserved[80:] = True
        self.overhead_set = np.flatnonzero(bits.astype(bool) & reserved).tolist()
        return mm.overhead_unpack(bits)

    def compare(self, n: int, start: int, expected: np.ndarray, got: np.ndarray, mode) -> int | None:
        diff = np.flatnonzero(expected[:len(got)] != got)
        if not diff.size:
            return None
        i = int(diff[0])
        if self.first_mismatch is None:
            word, bit = divmod(start + i, self.width)
            self.first_mismatch = (f"frame {n} bit {i} ({bit_name(i, mode)}): expected "
                                   f"{int(expected[i])}, got {int(got[i])} (line word {word} bit "
                                   f"{bit}, {diff.size} bits differ in this frame)")
            self.first_mismatch_frame = n
        self.mismatch_frames += 1
        return i

    def forget_mismatch(self, n: int) -> None:
        # The frame was cut by a transmit reset, so only its bits before the restart count.
        self.mismatch_frames -= 1
        if self.first_mismatch_frame == n:
            self.first_mismatch = None
            self.first_mismatch_frame = None

    def run(self) -> None:
        total = len(self.bits)
        pos = 0
        n = 0
        while pos < total:
            avail = total - pos
            if avail < mm.HDR_W:
                k = min(avail, mm.ALIGN_W)
                if not np.array_equal(self.bits[pos:pos + k], mm.ALIGN_BITS[:k]):
                    self.error(n, "last partial header does not start with the alignment word")
                break
            hdr = self.bits[pos:pos + mm.HDR_W]
            res = mm.header_decode(hdr)
            exact = res.ok and res.corrected == 0 and np.array_equal(hdr[:mm.ALIGN_W], mm.ALIGN_BITS)
            if not exact or not mm.mode_valid(res.fields.mode):
                b = self.find_restart(pos + 1, pos + max(mm.FRAME_LENGTHS))
                if b is None:
                    word, bit = divmod(pos, self.width)
                    self.error(n, f"no valid header at line word {word} bit {bit}")
                    break
                self.take_restart(n, b)
                pos = b
                n += 1
                continue
            f = res.fields
            if (self.prev is not None and f.mfi == 0 and f.chain_start and self.prev.drain != 1
                    and self.prev.mfi != mm.MFI_MOD - 1 and self.restart_at(pos)):
                self.take_restart(n, pos)
            md = mm.mode_info(f.mode)
            if md.line_width != self.width:
                self.error(n, f"mode {md.name} on a {self.width}-bit line")
                break
            self.modes[md.name] += 1
            self.ahead = md.count_max
            oh = self.read_overhead(pos, f.mode)
            if oh is None:
                if self.compare(n, pos, mm.header_encode(f), hdr, f.mode) is not None:
                    self.error(n, "header differs from the model")
                self.partial_unread = md.count_max
                break
            self.check_rules(n, f, oh)
            prbs = bool(oh.config_echo >> 6 & 1)
            count = min(oh.count, md.slots)
            first_word = None
            if count and not prbs and self.resync_client:
                first_word = self._first_slot_word(pos, f.mode, count)
            words = self.payload_words(n, count, prbs, first_word)
            built = mm.build_frame(f, count, words, prev_block=self.prev_block,
                                   remote_defect=oh.remote_defect,
                                   remote_uncorrectable=oh.remote_uncorrectable, user=oh.user,
                                   bip_previous=self.bip, prbs=prbs, echo=oh.config_echo)
            got = self.bits[pos:pos + md.frame_bits]
            i = self.compare(n, pos, built.bits, got, f.mode)
            if i is not None:
                b = self.find_restart(pos + 1, pos + i)
                if b is not None:
                    self.forget_mismatch(n)
                    self.take_restart(n, b)
                    pos = b
                    n += 1
                    continue
                self.error(n, "frame differs from the model")
            if len(got) < md.frame_bits:
                break
            block = mm.frame_block(got, f.mode)
            if md.is_sd:
                bad = self.syndromes.sd(block)
            else:
                bad = self.syndromes.hd(None if f.chain_start else self.prev_block, block, md.t)
            if bad:
                self.error(n, f"{len(bad)} components with nonzero syndrome or parity "
                              f"(first component {bad[0]})")
            info = mm.frame_info(got, f.mode)
            self.bip = mm.bip8(info[mm.OH_W:mm.OH_W + mm.CLIENT_W * md.slots])
            self.prev = f
            self.prev_block = block
            self.frames += 1
            pos += md.frame_bits
            n += 1

    def _first_slot_word(self, pos: int, mode: int, count: int):
        md = mm.mode_info(mode)
        first = int(np.flatnonzero(mm.slot_map(md.slots, count))[0])
        lo = mm.OH_W + first * mm.CLIENT_W
        hi = lo + mm.CLIENT_W
        rows_needed = -(-hi // md.info_cols)
        end = pos + mm.HDR_W + rows_needed * md.m
        if end > len(self.bits):
            return None
        area = self.bits[pos + mm.HDR_W:end].reshape(rows_needed, md.m)[:, :md.info_cols].reshape(-1)
        return area[lo:hi] ^ mm.scrambler(mode)[lo:hi]

    def finish(self) -> None:
        left = len(self.client) - self.ptr
        # The builder reads the words of the next frame before that frame reaches the line.
        allowed = self.in_flight + self.ahead + (self.partial_unread or 0)
        if left > allowed:
            self.errors.append(f"{left} client words never reached the line (at most {allowed} "
                               "may still be in flight)")
        self.left = left


def main(argv=None) -> int:
    ap = argparse.ArgumentParser(description="Check a dumped transmit line stream against the model.")
    ap.add_argument("dir", type=Path)
    ap.add_argument("--in-flight", type=int, default=IN_FLIGHT_WORDS,
                    help="client words that may be taken but not yet on the line at the end")
    args = ap.parse_args(argv)

    line_path = args.dir / "tx_line.hex"
    client_path = args.dir / "tx_client.hex"
    for p in (line_path, client_path):
        if not p.exists():
            print(f"CHECK FAILED: {p} missing")
            return 1
    test = read_test_txt(args.dir / "test.txt")
    try:
        rows, valid = mm.read_line_file(line_path)
        client = mm.read_client_file(client_path)
    except ValueError as exc:
        print(f"CHECK FAILED: {exc}")
        return 1
    if not valid.all():
        print("CHECK FAILED: tx_line.hex holds '-' lines")
        return 1
    if rows.shape[0] == 0:
        print("CHECK FAILED: tx_line.hex holds no line words")
        return 1
    srst = test.get("tx_srst", "0")
    restarts_allowed = srst not in ("", "0", "no", "false")

    chk = TxCheck(rows.reshape(-1), rows.shape[1], client, restarts_allowed, args.in_flight)
    chk.run()
    chk.finish()

    print(f"test: {test.get('test', '?')} seed {test.get('seed', '?')}")
    print(f"line words: {rows.shape[0]} of {rows.shape[1]} bits, complete frames: {chk.frames}")
    print("frames per mode: " + ", ".join(f"{k} {v}" for k, v in sorted(chk.modes.items())))
    print(f"client words: {len(client)} taken, {chk.data_words} on the line, "
          f"{chk.left} still in flight, {chk.flushed} dropped at resets")
    print(f"PRBS words: {chk.prbs_words}, drains: {chk.drains}, restarts: {chk.restarts}")
    print(f"components checked with galois: {chk.syndromes.components}")
    if chk.errors or chk.first_mismatch:
        if chk.first_mismatch:
            print(f"first mismatch: {chk.first_mismatch}")
            print(f"frames that differ: {chk.mismatch_frames}")
        for e in chk.errors[:20]:
            print(f"error: {e}")
        if len(chk.errors) > 20:
            print(f"... {len(chk.errors) - 20} more errors")
        print("CHECK FAILED")
        return 1
    print("CHECK PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
