#!/usr/bin/env python3
import os
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
import argparse
import json
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import msn_hd_decoder_model as dm
import msn_model as mm


def stream(mode, frames, seed):
    tx = mm.Transmitter()
    cmax = mm.mode_info(mode).count_max
    out, n = [], 0
    for i in range(frames):
        count = 0 if i < 2 else cmax
        out.append(tx.frame(mode, count, mm.client_words(n, count, seed)))
        n += count
    bits = np.concatenate([f.bits for f in out])
    starts = np.concatenate([[0], np.cumsum([len(f.bits) for f in out])[:-1]])
    return out, bits, starts


def measure(frames, noisy, starts, cfg, lock_blocks):
    words = mm.pack_line(noisy[:len(noisy) // mm.HD_LINE_W * mm.HD_LINE_W])
    cycles = np.arange(len(words), dtype=np.int64) + 10
    res = dm.run(words, cycles, cfg)
    bit_errors = info_errors = bad_blocks = blocks = 0
    for ob in res.outputs:
        index = int(np.searchsorted(starts, ob.block.frame.position))
        assert starts[index] == ob.block.frame.position
        diff = ob.block.data() ^ frames[index].block
        blocks += 1
        bit_errors += int(diff.sum())
        md = mm.mode_info(ob.block.mode)
        info_errors += int(diff[:, :md.info_cols].sum())
        bad_blocks += int(diff.any())
    decodes = sum(log.decodes for log in res.logs)
    partial = sum(len(log.partials) for log in res.logs)
    agreed_empty = sum(1 for log in res.logs for _, dec, left in log.partials
                       if len(left) == len(dec.positions))
    partial -= agreed_empty
    cases = {}
    for log in res.logs:
        for _, dec, kept in log.conflicts:
            for case in dm.conflict_cases(dec):
                cases[case] = cases.get(case, 0) + 1
    twice = cases.get("twice", 0)
    steady_bits = steady_blocks = steady_uncorr = 0
    for i, ob in enumerate(res.outputs[lock_blocks:]):
        diff = ob.block.data() ^ frames[int(np.searchsorted(starts, ob.block.frame.position))].block
        steady_bits += int(diff.sum())
        steady_blocks += int(diff.any())
        steady_uncorr += int(ob.block.uncorrectable)
    return dict(blocks=blocks, bit_errors=bit_errors, info_errors=info_errors,
                blocks_with_errors=bad_blocks, uncorr=res.counters["uncorr"],
                decodes=decodes, dropped=res.counters["decode_drop"], partly=partial,
                fully_overtaken=agreed_empty, recorded_twice=twice,
                steady_bit_errors=steady_bits, steady_blocks_with_errors=steady_blocks,
                steady_uncorr=steady_uncorr,
                **{"case_" + k: v for k, v in sorted(cases.items())})


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--m", type=int, required=True)
    ap.add_argument("--t", type=int, required=True)
    ap.add_argument("--window", type=int, default=7)
    ap.add_argument("--passes", type=int, default=2)
    ap.add_argument("--ber", type=float, required=True)
    ap.add_argument("--frames", type=int, default=60)
    ap.add_argument("--seeds", default="1")
    args = ap.parse_args()
    mode = mm.mode_value(args.m, args.t)
    passes = [1] * 5
    passes[mm.M_VALUES.index(args.m)] = args.passes
    total = {}
    for seed in [int(s) for s in args.seeds.split(",")]:
        frames, bits, starts = stream(mode, args.frames, seed)
        noisy, _ = mm.add_errors(bits, args.ber, np.random.default_rng(1000 + seed))
        for rule in dm.CONFLICT_RULES:
            cfg = dm.DecoderConfig(window=args.window, passes=tuple(passes), engines=64,
                                   conflict=rule)
            start = time.time()
            row = measure(frames, noisy, starts, cfg, args.window + 1)
            row["seconds"] = round(time.time() - start, 1)
            print(json.dumps(dict(seed=seed, rule=rule, **row)), flush=True)
            acc = total.setdefault(rule, {})
            for k, v in row.items():
                acc[k] = acc.get(k, 0) + v
    for rule, acc in total.items():
        print(json.dumps(dict(seed="all", rule=rule, **acc)), flush=True)


if __name__ == "__main__":
    main()
