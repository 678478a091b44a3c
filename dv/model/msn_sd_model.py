from __future__ import annotations

import argparse
import os
from pathlib import Path

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

import msn_model as mm

# BEAT FORMAT
BEAT_W = 2048
ROWS_PER_BEAT = 8
BEATS = mm.SD_N // ROWS_PER_BEAT
SPLIT_ROW = mm.SD_K // ROWS_PER_BEAT * ROWS_PER_BEAT  # beat holding rows 238 and 239
IN_FILE = "sd_enc_in.hex"
OUT_FILE = "sd_enc_out.hex"


def block_to_beats(block: np.ndarray) -> np.ndarray:
    """Beat b holds rows 8b to 8b+7, row 8b+k at beat bits 256k to 256k+255."""
    return np.ascontiguousarray(np.asarray(block, dtype=np.uint8).reshape(BEATS, BEAT_W))


def beats_to_block(beats: np.ndarray) -> np.ndarray:
    return np.asarray(beats, dtype=np.uint8).reshape(mm.SD_N, mm.SD_N)


def info_positions() -> np.ndarray:
    mask = np.zeros((mm.SD_N, mm.SD_N), dtype=bool)
    mask[:mm.SD_K, :mm.SD_K] = True
    return mask


def builder_beats(info: np.ndarray, rng: np.random.Generator | None = None) -> np.ndarray:
    """Block beats as the frame builder sends them. With rng, the parity positions hold noise."""
    block = np.zeros((mm.SD_N, mm.SD_N), dtype=np.uint8)
    if rng is not None:
        block[:] = rng.integers(0, 2, block.shape, dtype=np.uint8)
    block[:mm.SD_K, :mm.SD_K] = np.asarray(info, dtype=np.uint8).reshape(mm.SD_K, mm.SD_K)
    return block_to_beats(block)


# ENCODER
def encode_beats(beats_in: np.ndarray) -> np.ndarray:
    """Coded beats for the 32 block beats of one frame. Only the information positions are read."""
    block_in = beats_to_block(beats_in)
    info = block_in[:mm.SD_K, :mm.SD_K]
    return block_to_beats(mm.sd_encode(info))


# TRANSMIT FRAMES
FRAME_BITS = mm.HDR_W + mm.SD_N * mm.SD_N
OH_FRAME_BITS = mm.HDR_W + mm.SD_N + (mm.OH_W - mm.SD_K)  # header and overhead, in frame bits


def info_to_frame_bit(n: int) -> int:
    """Frame bit of information bit n."""
    row, col = divmod(n, mm.SD_K)
    return mm.HDR_W + row * mm.SD_N + col


def slot_frame_bits(slot: int) -> np.ndarray:
    """Frame bits of the 1,024 bits of a payload slot, bit 0 first."""
    n = mm.OH_W + slot * mm.CLIENT_W + np.arange(mm.CLIENT_W)
    return mm.HDR_W + (n // mm.SD_K) * mm.SD_N + n % mm.SD_K


def data_slots(count: int) -> np.ndarray:
    return np.flatnonzero(mm.slot_map(mm.SD_SLOTS, count))


def line_overhead(frame_bits: np.ndarray) -> mm.Overhead:
    """Descrambled overhead of a frame whose first OH_FRAME_BITS bits are given."""
    n = np.arange(mm.OH_W)
    bits = np.asarray(frame_bits)[mm.HDR_W + (n // mm.SD_K) * mm.SD_N + n % mm.SD_K]
    return mm.overhead_unpack(bits ^ mm.scrambler(mm.SD_MODE)[:mm.OH_W])


class SdTransmitter:
    """Frames of one SD transmit chain from a reset. Each frame carries the next client words
    in the order the client handed them over."""

    def __init__(self, words: np.ndarray, user: int = 0) -> None:
        self.chain = mm.Transmitter()
        self.words = np.asarray(words, dtype=np.uint8).reshape(-1, mm.CLIENT_W)
        self.user = user
        self.placed = 0  # client words carried by the frames built so far
        self.frames = 0

    def frame(self, count: int, remote_defect: int = 0, remote_uncorrectable: int = 0) -> mm.Frame:
        if self.placed + count > len(self.words):
            raise ValueError(f"frame {self.frames} carries {count} words, "
                             f"{len(self.words) - self.placed} are left")
        words = self.words[self.placed:self.placed + count]
        fr = self.chain.frame(mm.SD_MODE, count, words, user=self.user,
                              remote_defect=remote_defect,
                              remote_uncorrectable=remote_uncorrectable)
        self.placed += count
        self.frames += 1
        return fr


# TEST VECTORS
def vector_blocks(count: int, seed: int) -> list[tuple[np.ndarray, np.ndarray]]:
    """Input and expected beats per block. Block 1 is all ones, block 3 has only its last
    information bit set, and every odd block carries noise in the parity positions."""
    rng = np.random.default_rng(seed)
    blocks = []
    for n in range(count):
        if n == 1:
            info = np.ones((mm.SD_K, mm.SD_K), dtype=np.uint8)
        elif n == 3:
            info = np.zeros((mm.SD_K, mm.SD_K), dtype=np.uint8)
            info[-1, -1] = 1
        else:
            info = rng.integers(0, 2, (mm.SD_K, mm.SD_K), dtype=np.uint8)
        beats_in = builder_beats(info, rng if n % 2 else None)
        blocks.append((beats_in, encode_beats(beats_in)))
    return blocks


def write_vectors(out: Path, count: int, seed: int) -> None:
    out.mkdir(parents=True, exist_ok=True)
    blocks = vector_blocks(count, seed)
    mm.write_line_file(out / IN_FILE, np.concatenate([b[0] for b in blocks]))
    mm.write_line_file(out / OUT_FILE, np.concatenate([b[1] for b in blocks]))


def read_vectors(out: Path) -> tuple[np.ndarray, np.ndarray]:
    beats_in = mm.hex_to_bits(mm.read_hex_lines(out / IN_FILE), BEAT_W)
    beats_out = mm.hex_to_bits(mm.read_hex_lines(out / OUT_FILE), BEAT_W)
    return beats_in, beats_out


def main() -> None:
    ap = argparse.ArgumentParser(description="Write SD encoder beats and their expected coding.")
    ap.add_argument("--out", type=Path, required=True, help="folder for the two beat files")
    ap.add_argument("--blocks", type=int, default=12)
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    write_vectors(args.out, args.blocks, args.seed)


if __name__ == "__main__":
    main()
