from __future__ import annotations

import argparse
import os
from pathlib import Path

# Threaded BLAS spins and stalls on a loaded machine, and every product here is small.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np

import msn_model as mm
import msn_sd_channel as ch
import msn_sd_decoder_model as dm

N = dm.N
EXT_W = 5
QUALITIES_DB = (3.0, 4.0, 4.35, 5.0, 6.0)
BLOCKS_PER_QUALITY = 2
LINES_PER_HALF = 20
RANDOM_LINES = 300
TIE_LINES = 120
FAILING_LINES = 30
PARITY_LINES = 120
PARITY_DB = 3.5
FAILING_BATCH = 2000
FAILING_TRIES = 20


def pack(values: np.ndarray, width: int) -> str:
    word = 0
    for i, value in enumerate(np.asarray(values, dtype=np.int64)):
        word |= (int(value) & ((1 << width) - 1)) << (width * i)
    return f"{word:0{(N * width + 3) // 4}x}"


class Writer:
    def __init__(self) -> None:
        self.rows: list[str] = []
        self.found = 0
        self.failed = 0
        self.parity_tested = 0
        self.tied = 0
        self.undone = 0
        self.parity_undone = 0
        self.halves = set()

    def add(self, half: int, samples: np.ndarray, extrinsic: np.ndarray) -> dm.HalfResult:
        """Decodes lines (rows of samples and extrinsic) as half-iteration half and keeps them."""
        samples = np.atleast_2d(samples).astype(np.uint8)
        extrinsic = np.atleast_2d(extrinsic).astype(np.int16)
        soft = dm.soft_input(ch.channel_values(samples), extrinsic, dm.ALPHA[half])
        result = dm.decode_lines(soft, dm.BETA[half])
        for line in range(samples.shape[0]):
            self.rows.append(" ".join((f"{half:x}", pack(samples[line], ch.SAMPLE_W),
                                       pack(extrinsic[line], EXT_W),
                                       pack(result.extrinsic[line], EXT_W),
                                       pack(result.decision[line], 1))))
        self.count(result)
        self.halves.add(half)
        return result

    def count(self, result: dm.HalfResult) -> None:
        magnitude = np.abs(result.soft.astype(np.int32))
        order = np.sort(magnitude, axis=1)
        self.found += int(result.found.sum())
        self.failed += int((~result.found).sum())
        self.parity_tested += int((result.lrp == dm.PARITY_BIT).any(axis=1).sum())
        self.tied += int((order[:, dm.LRP - 1] == order[:, dm.LRP]).sum())
        pattern_bits = (np.arange(dm.PATTERNS)[:, None] >> np.arange(dm.LRP)[None, :]) & 1
        for line in range(result.soft.shape[0]):
            undone = [j for j in range(dm.PATTERNS) if result.ok[line, j]
                      and not result.flips[line, j, result.lrp[line][pattern_bits[j] == 1]].all()]
            self.undone += bool(undone)
            self.parity_undone += any(
                dm.PARITY_BIT in result.lrp[line][pattern_bits[j] == 1]
                and not result.flips[line, j, dm.PARITY_BIT] for j in undone)


def block_lines(writer: Writer, rng: np.random.Generator, ebn0_db: float) -> None:
    """Lines of a received block, with the extrinsic values of its own earlier half-iterations."""
    block = mm.sd_encode(rng.integers(0, 2, (mm.SD_K, mm.SD_K), dtype=np.uint8))
    samples = ch.transmit(block, rng, ebn0_db=ebn0_db)
    trace: list[dm.HalfResult] = []
    dm.decode_block(samples, trace)
    for half, direction in enumerate(dm.ORDER):
        lines = np.sort(rng.choice(N, LINES_PER_HALF, replace=False))
        by_line = samples.T if direction == dm.COLUMNS else samples
        # consecutive half-iterations cross, so the lines of the last one are the transposed lines
        extrinsic = trace[half - 1].extrinsic.T if half else np.zeros((N, N), dtype=np.int16)
        result = writer.add(half, by_line[lines], extrinsic[lines])
        if not (np.array_equal(result.extrinsic, trace[half].extrinsic[lines])
                and np.array_equal(result.decision, trace[half].decision[lines])):
            raise SystemExit("line decode disagrees with the block decode")


def codeword_lines(rng: np.random.Generator, count: int) -> np.ndarray:
    """Rows of one encoded block, every one a codeword of the component code."""
    block = mm.sd_encode(rng.integers(0, 2, (mm.SD_K, mm.SD_K), dtype=np.uint8))
    return block[rng.integers(0, N, count)]


def write_vectors(out: Path, seed: int) -> Writer:
    rng = np.random.default_rng(seed)
    writer = Writer()

    # received blocks at several channel qualities
    for ebn0_db in QUALITIES_DB:
        for _ in range(BLOCKS_PER_QUALITY):
            block_lines(writer, rng, ebn0_db)

    # any sample and extrinsic value
    for _ in range(RANDOM_LINES):
        writer.add(int(rng.integers(0, dm.HALF_ITERATIONS)), rng.integers(0, 8, N),
                   rng.integers(-dm.EXT_MAX, dm.EXT_MAX + 1, N))

    # few reliability levels, so the fourth and fifth least reliable positions tie
    for n in range(TIE_LINES):
        word = codeword_lines(rng, 1)[0] ^ (rng.random(N) < 0.01).astype(np.uint8)
        levels = rng.integers(0, 2, N) if n % 2 else np.zeros(N, dtype=np.int64)
        extrinsic = rng.choice([0, 1, -1, 8, -8], N) if n % 3 == 0 else np.zeros(N)
        writer.add(n % dm.HALF_ITERATIONS, (word << 2) | levels, extrinsic)

    # reliable words far from any codeword, kept when no test pattern decodes
    failing = 0
    for _ in range(FAILING_TRIES):
        words = codeword_lines(rng, FAILING_BATCH)
        for word in words:
            word[rng.choice(N, int(rng.integers(3, 9)), replace=False)] ^= 1
        levels = np.full((FAILING_BATCH, N), 3)
        for level in levels:
            level[rng.choice(N, dm.LRP, replace=False)] = rng.integers(0, 3, dm.LRP)
        samples = (words << 2) | levels
        soft = dm.soft_input(ch.channel_values(samples), np.zeros((FAILING_BATCH, N)), 0)
        keep = ~dm.decode_lines(soft, dm.BETA[0]).found
        for line in np.flatnonzero(keep)[:FAILING_LINES - failing]:
            writer.add(failing % dm.HALF_ITERATIONS, samples[line], np.zeros(N))
            failing += 1
        if failing == FAILING_LINES:
            break

    # the parity position among the least reliable, held there by an extrinsic value against
    # its sample, so that decodes undo its test flip
    words = codeword_lines(rng, PARITY_LINES)
    samples = ch.transmit(words, rng, ebn0_db=PARITY_DB)
    samples[:, dm.PARITY_BIT] &= 1 << (ch.SAMPLE_W - 1)
    sign = 1 - 2 * words.astype(np.int64)
    agree = np.where(rng.random(words.shape) < 0.8, 1, -1)
    extrinsic = agree * sign * rng.integers(0, 6, words.shape)
    extrinsic[:, dm.PARITY_BIT] = -sign[:, dm.PARITY_BIT] * rng.integers(2, 6, PARITY_LINES)
    for n in range(PARITY_LINES):
        writer.add(1 + n % (dm.HALF_ITERATIONS - 1), samples[n], extrinsic[n])

    # the all-zero line, the all-one codeword and the parity position alone in doubt
    for half in range(dm.HALF_ITERATIONS):
        writer.add(half, np.zeros(N), np.zeros(N))
        writer.add(half, np.full(N, 3), np.full(N, dm.EXT_MAX))
        writer.add(half, np.full(N, 7), np.full(N, -dm.EXT_MAX))
        edge = np.full(N, 3)
        edge[dm.PARITY_BIT] = 4
        writer.add(half, edge, np.zeros(N))

    out.mkdir(parents=True, exist_ok=True)
    (out / "sd_engine_lines.hex").write_text("\n".join(writer.rows) + "\n")
    return writer


def main() -> None:
    ap = argparse.ArgumentParser(description="Write SD engine line vectors from the decoder model.")
    ap.add_argument("--out", type=Path, required=True, help="folder for sd_engine_lines.hex")
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    writer = write_vectors(args.out, args.seed)
    print(f"{len(writer.rows)} lines: {writer.found} decoded, {writer.failed} with no decode, "
          f"{writer.tied} with a tie at the fourth position, {writer.parity_tested} testing the "
          f"parity position, {writer.undone} where a decode undoes a test flip, "
          f"{writer.parity_undone} of them at the parity position")
    if writer.halves != set(range(dm.HALF_ITERATIONS)) or min(
            writer.failed, writer.tied, writer.parity_tested, writer.undone,
            writer.parity_undone) == 0:
        raise SystemExit("a line class is missing from the vectors")


if __name__ == "__main__":
    main()
