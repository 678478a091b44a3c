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
ROWS_PER_BEAT = 8
BEATS = N // ROWS_PER_BEAT
QUALITIES_DB = (6.0, 4.5, 3.5)  # clean, corrected, beyond correction


def hex_word(bits: np.ndarray) -> str:
    """Bit 0 of bits is the least significant bit of the word."""
    data = np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little")
    return data[::-1].tobytes().hex()


def soft_beats(samples: np.ndarray) -> list[str]:
    """Beat b holds rows 8b to 8b+7, row 8b+k at samples 256k to 256k+255."""
    rows = samples.reshape(BEATS, ROWS_PER_BEAT * N)
    return [hex_word(ch.samples_to_line_bits(beat)) for beat in rows]


def bit_beats(bits: np.ndarray) -> list[str]:
    rows = np.asarray(bits, dtype=np.uint8).reshape(BEATS, ROWS_PER_BEAT * N)
    return [hex_word(beat) for beat in rows]


def main() -> None:
    ap = argparse.ArgumentParser(description="SD decoder blocks and their decoded output.")
    ap.add_argument("--out", type=Path, required=True)
    ap.add_argument("--blocks", type=int, default=6, help="blocks per Eb/N0")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--burst", type=int, default=20, help="frames at full line rate in the "
                    "schedule (frame start, passed, first output beat)")
    args = ap.parse_args()

    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    soft, decoded, hard, results = [], [], [], []
    classes = set()
    for block_index in range(args.blocks * len(QUALITIES_DB)):
        ebn0_db = QUALITIES_DB[block_index % len(QUALITIES_DB)]
        block = mm.sd_encode(rng.integers(0, 2, (mm.SD_K, mm.SD_K), dtype=np.uint8))
        samples = ch.transmit(block, rng, ebn0_db=ebn0_db)
        result = dm.decode_block(samples)
        soft += soft_beats(samples)
        decoded += bit_beats(result.bits)
        hard += bit_beats(ch.hard_bits(samples))
        results.append(f"{result.corrected_ones} {result.corrected_zeros} {int(result.uncorrectable)}")
        if result.uncorrectable:
            classes.add("uncorrectable")
        elif result.corrected_ones + result.corrected_zeros > 0:
            classes.add("corrected")

    missing = {"uncorrectable", "corrected"} - classes
    if missing:
        raise SystemExit(f"no block of class {', '.join(sorted(missing))}")
    # a burst at full line rate between two stretches at the 200 Gb/s pace
    plan = dm.schedule(dm.line_frame_starts([(6, *dm.PACE_200G), (args.burst, *dm.FULL_RATE),
                                             (12, *dm.PACE_200G)]))
    timing = [f"{t.start} {int(t.passed)} {t.output}" for t in plan if t.output is not None]
    for name, lines in (("soft.hex", soft), ("decoded.hex", decoded), ("hard.hex", hard),
                        ("results.txt", results), ("schedule.txt", timing)):
        (args.out / name).write_text("\n".join(lines) + "\n")
    print(f"{len(results)} blocks written to {args.out}")


if __name__ == "__main__":
    main()
