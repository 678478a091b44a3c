from __future__ import annotations

from dataclasses import dataclass, field, replace

import numpy as np

import msn_model as mm
import msn_sd_channel as ch
import msn_sd_decoder_model as dm

# LINE
WORD_SAMPLES = mm.SD_LINE_W
WORD_BITS = WORD_SAMPLES * ch.SAMPLE_W
FRAME_SAMPLES = mm.HDR_W + mm.SD_N * mm.SD_N
BLOCK_SAMPLES = mm.SD_N * mm.SD_N
MIN_FRAME_CYCLES = dm.OVERRUN_SPACING
TICK_SPACING = dm.SPACING_DECODED  # least flywheel step
PRBS_LOSS_RUN = 64  # errored words in a row that make the checker load again
SIGN = 1 << (ch.SAMPLE_W - 1)
ROTATIONS = (0, 180)


def line_samples(words: np.ndarray) -> np.ndarray:
    """Samples of 1,920-bit receive words (rows of bits, bit 0 first), in stream order."""
    words = np.asarray(words, dtype=np.uint8)
    if words.size == 0:
        return np.zeros(0, dtype=np.uint8)
    return ch.line_bits_to_samples(words.reshape(-1))


# ALIGNMENT ON THE SIGN BITS
def _part_values(stream: np.ndarray, start: int, n: int) -> np.ndarray:
    seg = stream[start:start + n + 15].astype(np.uint32)
    v = np.zeros(n, dtype=np.uint32)
    for i in range(16):
        v |= seg[i:i + n] << np.uint32(i)
    return v


def hunt(sign: np.ndarray, start: int, chunk: int = 1 << 16):
    """First position at or after start where two of the four 16-bit parts of the alignment
    word or of its inverse match. At one position the word comes before its inverse."""
    total = len(sign)
    p = max(start, 0)
    while p + mm.ALIGN_W <= total:
        n = min(chunk, total - mm.ALIGN_W + 1 - p)
        v = _part_values(sign, p, n + 48)
        parts = [v[16 * q:16 * q + n] for q in range(4)]
        best = None
        for inverse in (0, 1):
            mask = 0xFFFF if inverse else 0
            hits = sum((parts[q] == (mm.ALIGN_PARTS[q] ^ mask)).astype(np.int8) for q in range(4))
            found = np.flatnonzero(hits >= 2)
            if found.size and (best is None or int(found[0]) < best[0]):
                best = (int(found[0]), 180 * inverse)
        if best is not None:
            return p + best[0], best[1]
        p += n
    return None


def align_errors(sign: np.ndarray, position: int) -> int | None:
    if position < 0 or position + mm.ALIGN_W > len(sign):
        return None
    return mm.hamming(sign[position:position + mm.ALIGN_W], mm.ALIGN_BITS)


def next_word(sample: int) -> int:
    return (sample // WORD_SAMPLES + 1) * WORD_SAMPLES


# RECEIVED FRAME
@dataclass
class SdFrame:
    position: int  # first header sample in the receive stream
    rotation: int
    cycle: int  # cycle of the word holding the first header sample
    block_cycle: int | None  # cycle of the word holding frame sample 128
    end_cycle: int | None  # cycle of the word holding the last sample of the frame
    align_errors: int
    run: int  # sync run, one per lock
    header_ok: bool = False
    decoded: mm.Fields | None = None
    fields: mm.Fields | None = None
    header_error: bool = False
    overrun: bool = False
    status: str = "delivered"
    reason: str = ""
    bits: np.ndarray | None = None  # block output
    corrected_ones: int = 0
    corrected_zeros: int = 0
    uncorrectable: bool = False
    count: int = 0
    words: np.ndarray | None = None
    overhead: mm.Overhead | None = None
    bip: int | None = None

    @property
    def delivered(self) -> bool:
        return self.status == "delivered"


@dataclass
class SdRxResult:
    frames: list[SdFrame] = field(default_factory=list)
    events: list[tuple] = field(default_factory=list)
    counters: dict[str, int | None] = field(default_factory=dict)
    samples: int = 0

    def delivered(self) -> list[SdFrame]:
        return [f for f in self.frames if f.delivered]

    def prefix_counters(self, blocks: int) -> dict[str, int | None]:
        """Counters when only the first blocks delivered frames have been output. Counters of
        the aligner and the header checks do not depend on the output."""
        out = dict(self.counters)
        for name in ("corr_ones", "corr_zeros", "uncorr", "rx_frames", "rx_words", "bip_err"):
            out[name] = 0
        before = None
        for f in self.delivered()[:blocks]:
            out["corr_ones"] += f.corrected_ones
            out["corr_zeros"] += f.corrected_zeros
            out["uncorr"] += int(f.uncorrectable)
            out["rx_frames"] += 1
            out["rx_words"] += f.count
            if pairs(before, f):
                out["bip_err"] += bin((f.overhead.bip8 ^ before.bip) & 0xFF).count("1")
            before = f
        return out


def pairs(before: SdFrame | None, f: SdFrame) -> bool:
    """Whether block f forms a pair with the block output before it, so its bip8 is compared."""
    if before is None or before.run != f.run or before.header_error or f.header_error:
        return False
    if f.overhead is None or before.fields is None or f.fields is None:
        return False
    # A decoded chain_start stands even in a header whose index is not confirmed, because only
    # the index is replaced by the prediction. A confirmed jump leaves the indices apart.
    return not f.fields.chain_start and f.fields.mfi == (before.fields.mfi + 1) % mm.MFI_MOD


# RECEIVER
class SdReceiver:
    """Receive path of the SD build at transaction level: alignment on the sign bits, header
    tracking, the block decode of the decoder model, descrambling and payload extraction.

    A frame that starts less than MIN_FRAME_CYCLES after the frame before it in the same sync
    run is an overrun, and its hard decisions are output. The specification leaves open
    whether the frames of a sync run before its first decoded header are output, because the
    receive mode is not known yet. They are 'uncertain' unless unknown_mode_output is set, in
    which case they are decoded as SD blocks. Frames cut off by the end of the stream are
    'incomplete'.
    """

    def __init__(self, tol: int | list[tuple[int, int]] = mm.RX_TOL_DEFAULT,
                 unknown_mode_output: bool = False) -> None:
        # A tolerance schedule lists (stream sample, TOL) pairs, each applied at the boundary of
        # the frame that starts at its sample. The word of that frame is judged before the set is
        # applied, so a word takes the TOL of the last pair before its first sample.
        self.schedule = sorted(tol) if isinstance(tol, list) else [(0, tol)]
        self.unknown_mode_output = unknown_mode_output

    def tol_at(self, position: int) -> int:
        tol = self.schedule[0][1]
        for sample, value in self.schedule:
            if sample >= position:
                break
            tol = value
        return tol

    def run(self, samples: np.ndarray, word_cycles) -> SdRxResult:
        samples = np.asarray(samples, dtype=np.uint8)
        cycles = np.asarray(word_cycles, dtype=np.int64)
        if len(samples) != len(cycles) * WORD_SAMPLES:
            raise ValueError(f"{len(samples)} samples for {len(cycles)} line words")
        res = SdRxResult(counters=dict(corr_ones=0, corr_zeros=0, uncorr=0, lof=0, lof_frames=0,
                                       lom=0, hdr_err=0, prbs_err=0, bip_err=0, sd_overrun=0,
                                       rx_frames=0, decode_drop=0, rx_words=0),
                         samples=len(samples))
        sign = (samples >> 2) & 1
        inverse = sign ^ 1
        total = len(samples)
        start = 0
        run = 0
        while True:
            found = hunt(sign, start)
            if found is None:
                break
            p, rot = found
            res.events.append(("hunt", p, rot))
            stream = inverse if rot == 180 else sign
            lock = None
            end_of_stream = False
            for length in mm.FRAME_LENGTHS:
                e = align_errors(stream, p + length)
                if e is None:
                    end_of_stream = True
                    break
                if e <= self.tol_at(p + length):
                    lock = (p + length, length)
                    break
            if lock is None:
                if end_of_stream:
                    break
                res.events.append(("presync_fail", p, rot))
                start = next_word(p + mm.FRAME_LENGTHS[-1] + mm.ALIGN_W - 1)
                continue
            res.events.append(("sync", lock[0], rot, lock[1]))
            loss_at = self._sync(samples, stream, cycles, lock[0], lock[1], rot, run, res)
            run += 1
            if loss_at is None:
                break
            start = next_word(loss_at + mm.ALIGN_W - 1)
        self._finish(res)
        return res

    def _sync(self, samples, stream, cycles, position, length, rot, run, res) -> int | None:
        total = len(stream)
        bad = 0
        first = True
        prev = None
        jump = None
        rx_mode = None
        last_start = None

        # An alignment word that straddles two line words has passed with the word before.
        if position // WORD_SAMPLES != (position + mm.ALIGN_W - 1) // WORD_SAMPLES:
            res.events.append(("lock_frame_passed", position))
            position += length
            first = False
        else:
            first = True
        while position + mm.ALIGN_W <= total:
            e = align_errors(stream, position)
            if not first:
                bad = bad + 1 if e > self.tol_at(position) else 0
            first = False
            if bad == mm.LOSS_BAD_WORDS:
                res.counters["lof"] += 1
                res.events.append(("loss", position, run, self._loss_start(cycles, position)))
                return position
            if position + mm.HDR_W > total:
                break
            cycle = int(cycles[position // WORD_SAMPLES])
            block_word = (position + mm.HDR_W) // WORD_SAMPLES
            last_word = (position + length - 1) // WORD_SAMPLES
            fr = SdFrame(position, rot, cycle,
                         int(cycles[block_word]) if block_word < len(cycles) else None,
                         int(cycles[last_word]) if last_word < len(cycles) else None, e, run)

            # OVERRUN
            if last_start is not None and cycle - last_start < MIN_FRAME_CYCLES:
                fr.overrun = True
                res.counters["sd_overrun"] += 1
            last_start = cycle

            # HEADER
            hbits = stream[position:position + mm.HDR_W]
            hdr = mm.header_decode(hbits)
            fr.header_ok = hdr.ok
            predicted = None if prev is None else mm.Fields((prev.mfi + 1) % mm.MFI_MOD,
                                                            mm.SD_MODE, 0, 0, mm.SD_MODE)
            problem = "no decode"
            if hdr.ok:
                problem = "" if hdr.fields.mode == mm.SD_MODE else "not the SD mode"
            fields = None
            if problem:
                fr.header_error = True
                res.counters["hdr_err"] += 1
                res.events.append(("hdr_err", position, problem))
                fields = predicted
            else:
                fr.decoded = hdr.fields
                fields = hdr.fields
                if predicted is not None and fields.mfi != predicted.mfi:
                    res.counters["lom"] += 1
                    res.events.append(("lom", position, fields.mfi, predicted.mfi))
                    number = len(res.frames)
                    if jump is not None and fields.mfi == (jump[1] + number - jump[0]) % mm.MFI_MOD:
                        jump = None
                        res.events.append(("jump", position, fields.mfi))
                    else:
                        jump = (number, fields.mfi)
                        fields = replace(fields, mfi=predicted.mfi)
                elif predicted is not None:
                    jump = None
                if rx_mode is None:
                    rx_mode = mm.SD_MODE
                    res.events.append(("mode", position, rx_mode))
            fr.fields = fields
            if rx_mode is None and not self.unknown_mode_output:
                fr.status, fr.reason = "uncertain", "mode unknown"
            elif position + length > total:
                fr.status, fr.reason = "incomplete", "frame runs past the end of the stream"
            else:
                self._decode(fr, samples, position, rot)
            res.frames.append(fr)
            if fields is not None:
                prev = fields
            position += length
        return None

    @staticmethod
    def _loss_start(cycles: np.ndarray, position: int) -> int | None:
        """Cycle of the word holding the first sample of the loss frame when its alignment word
        ends in the next word, because the decoder then takes that frame start into the flywheel
        step. None when the word ends in the word of the first sample."""
        first_word = position // WORD_SAMPLES
        if (position + mm.ALIGN_W - 1) // WORD_SAMPLES == first_word:
            return None
        return int(cycles[first_word])

    @staticmethod
    def _decode(fr: SdFrame, samples: np.ndarray, position: int, rot: int) -> None:
        block = samples[position + mm.HDR_W:position + FRAME_SAMPLES]
        if rot == 180:
            block = block ^ SIGN
        if fr.overrun:
            bits = ch.hard_bits(block).reshape(mm.SD_N, mm.SD_N)
            fr.bits, fr.uncorrectable = bits, True
        else:
            result = dm.decode_block(block)
            fr.bits = result.bits
            fr.corrected_ones = result.corrected_ones
            fr.corrected_zeros = result.corrected_zeros
            fr.uncorrectable = result.uncorrectable
        info = mm.info_from_block(fr.bits, mm.SD_MODE) ^ mm.scrambler(mm.SD_MODE)
        fr.overhead = mm.overhead_unpack(info[:mm.OH_W])
        fr.count = mm.count_majority(fr.overhead, mm.SD_MODE)
        fr.words = mm.extract_payload(info, mm.SD_MODE, fr.count)
        fr.bip = mm.bip8(info[mm.OH_W:mm.OH_W + mm.CLIENT_W * mm.SD_SLOTS])

    @staticmethod
    def _finish(res: SdRxResult) -> None:
        res.counters.update(res.prefix_counters(len(res.delivered())))
        res.counters["lof_frames"] = lof_frames(res)


# DECODER TICKS
# The decoder's frame start follows the line word holding the first sample of the frame by a
# fixed delay, so ticks are counted here in the cycles of those words and the delay drops out.
def run_ticks(frames: list[SdFrame], last_tick: int | None = None) -> list[int]:
    """Tick of every block of a sync run whose next frame start is known."""
    return dm.tick_times([f.cycle for f in frames], [f.overrun for f in frames], last_tick)


def flywheel_step(frames: list[SdFrame], loss_start: int | None = None) -> int:
    """max(112, f(L) - f(L-1)). f(L) is the start of the loss frame itself when its alignment word
    ends in the word after its first sample (loss_start), and of the frame before it otherwise."""
    if loss_start is not None:
        return max(TICK_SPACING, loss_start - frames[-1].cycle)
    return max(TICK_SPACING, frames[-1].cycle - frames[-2].cycle)


def lof_frames(res: SdRxResult) -> int | None:
    """CNT_LOF_FRAMES: flywheel ticks after a loss that find no complete block, up to and
    including a tick in the cycle of the first frame start of the next sync run. The first
    flywheel tick takes the last block received before the loss. A flywheel that runs to the
    end of the dump is not predicted."""
    runs: dict[int, list[SdFrame]] = {}
    for f in res.frames:
        runs.setdefault(f.run, []).append(f)
    total = 0
    last_tick = None
    for event in res.events:
        if event[0] != "loss":
            continue
        frames = runs.get(event[2], [])
        after = runs.get(event[2] + 1)
        if len(frames) < 2 or not after:
            return None
        ticks = run_ticks(frames, last_tick)
        step = flywheel_step(frames, event[3])
        last_tick = ticks[-1] + step  # takes the last block
        while last_tick + step <= after[0].cycle:
            last_tick += step
            total += 1
    return total


def receive(words: np.ndarray, word_cycles, tol: int | list[tuple[int, int]] = mm.RX_TOL_DEFAULT,
            unknown_mode_output: bool = False) -> SdRxResult:
    return SdReceiver(tol, unknown_mode_output).run(line_samples(words), word_cycles)


def prbs_check(words: np.ndarray) -> tuple[int, int]:
    """Bit errors and reloads after lock of the receive PRBS31 checker over client words taken
    from a load on. Each word is predicted from the 31 bits before it, predicted bits are fed
    back, and the 64th errored word in a row makes the next word a load word."""
    errors = losses = run = 0
    state = None
    lock = False
    for word in np.asarray(words, dtype=np.uint8):
        if state is None:
            state = word[mm.CLIENT_W - mm.PRBS_LEN:].copy()
            continue
        seq = np.zeros(mm.PRBS_LEN + mm.CLIENT_W, dtype=np.uint8)
        seq[:mm.PRBS_LEN] = state
        mm._lfsr_extend(seq, mm.PRBS_LEN, seq.size, mm.PRBS_LEN, mm.PRBS_TAP)
        predicted = seq[mm.PRBS_LEN:]
        state = predicted[mm.CLIENT_W - mm.PRBS_LEN:].copy()
        mismatches = int(np.count_nonzero(predicted != word))
        errors += mismatches
        if mismatches == 0:
            lock, run = True, 0
            continue
        run += 1
        if run == PRBS_LOSS_RUN:
            losses += int(lock)
            lock, run, state = False, 0, None
    return errors, losses


def expected_words(frames: list[SdFrame]) -> tuple[np.ndarray, np.ndarray, list]:
    """Client words of the frames, their tuser and (frame, word) of each."""
    words, users, owners = [], [], []
    for n, f in enumerate(frames):
        if f.count:
            words.append(f.words)
            users += [int(f.uncorrectable)] * f.count
            owners += [(n, k) for k in range(f.count)]
    out = np.concatenate(words) if words else np.zeros((0, mm.CLIENT_W), np.uint8)
    return out, np.array(users, dtype=np.uint8), owners


# TEST LINES
def paced_cycles(words: int, step: int, period: int, first: int = 0) -> np.ndarray:
    """Cycles of line words sent at step words per period cycles, as the testbench paces them."""
    cycles, credit, cycle = [], 0, first
    while len(cycles) < words:
        credit += step
        if credit >= period:
            credit -= period
            cycles.append(cycle)
        cycle += 1
    return np.array(cycles, dtype=np.int64)


def build_line(frames: list[mm.Frame], rng: np.random.Generator, *, ebn0_db: float | None,
               offset: int = 0, rotation: int = 0) -> np.ndarray:
    """Receive words of transmitted frames: quantized AWGN (or full-reliability samples without
    noise), random samples ahead of the first frame and an optional sign inversion."""
    bits = np.concatenate([f.bits for f in frames])
    if ebn0_db is None:
        samples = ((bits.astype(np.uint8) << 2) | (ch.LEVELS - 1)).astype(np.uint8)
    else:
        samples = ch.transmit(bits, rng, ebn0_db=ebn0_db)
    if rotation == 180:
        samples = samples ^ SIGN
    lead = rng.integers(0, 1 << ch.SAMPLE_W, offset, dtype=np.uint8)
    samples = np.concatenate([lead, samples])
    usable = len(samples) // WORD_SAMPLES * WORD_SAMPLES
    return ch.samples_to_line_bits(samples[:usable]).reshape(-1, WORD_BITS)
