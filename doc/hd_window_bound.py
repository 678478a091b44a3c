#!/usr/bin/env python3

import argparse
import math

ROWS_PER_BEAT = {256: 8, 320: 5, 384: 4, 448: 4, 512: 4}
LEAD = {256: 7, 320: 11, 384: 9, 448: 13, 512: 11}  # first_beat_lead() of msn_hd_window_out
READY_DELAY = 3  # last fill read to ready_r
SCHEDULED_PHASES = (7, 8)  # P(n) + 24 + delta against the first commit read in P(n) + 17
LINES = 128
TILE = 64
LINE_BITS = 1280


def frame_period(m):
    return (128 + m * m) / LINE_BITS


def legal_configs(m, engines):
    for window in range(5, 9):
        passes = 1
        while passes * (window - 1) * LINE_BITS <= engines * m:
            yield window, passes
            passes += 1


# Cycles count from the one in which i_out_start is high. The output starts `phase` cycles after
# the first commit read of its period, and the next period's commits follow `period` cycles later.
def busy_groups(m, engines, slots, period, phase, horizon):
    sweep = m // engines
    busy = [None] * horizon
    for base in (-phase, period - phase):
        for s in range(slots):
            c = base + s
            if 0 <= c < horizon:
                busy[c] = ((s % sweep) * engines % LINES) // engines
    return busy


# Cycles from each band turning ready to its first beat
def band_slacks(m, engines, busy, lead, fills=None):
    if fills is None:
        fills = []
    bands = m // TILE
    rows = ROWS_PER_BEAT[m]
    groups = LINES // engines
    half = groups // 2
    targets = [(bands + 1) // 2 if g < half else bands // 2 for g in range(groups)]
    slacks = []
    start = 1
    for band in range(bands):
        if band >= 2:
            release = lead + (TILE * (band - 1) - 1) // rows
            start = max(start, release)
        count = [0] * groups
        row_due = [g // half == band % 2 for g in range(groups)]
        cycle = start
        while True:
            taken = busy[cycle] if cycle < len(busy) else None
            for g in range(groups):
                if g != taken:
                    count[g] = min(count[g] + 1, targets[g])
                    row_due[g] = False
            if count == targets and not any(row_due):
                break
            cycle += 1
        due = lead + TILE * band // rows
        slacks.append(due - cycle - READY_DELAY)
        fills.append(cycle - start + 1)
        start = cycle + 1
    return slacks


# Worst slack of band 0 and of the later bands over every period and phase, the longest fill,
# and the phases at floor(T) that reach the worst slack
def bound(m, engines, slots, lead):
    least = math.floor(frame_period(m))
    horizon = lead + m // ROWS_PER_BEAT[m] + 2
    first = later = scheduled = None
    fills = []
    at_least = {}
    for period in range(least, least + horizon + 1):
        for phase in range(period):
            busy = busy_groups(m, engines, slots, period, phase, horizon)
            slack = band_slacks(m, engines, busy, lead, fills)
            first = slack[0] if first is None else min(first, slack[0])
            later = min(slack[1:]) if later is None else min(later, min(slack[1:]))
            if period == least:
                at_least[phase] = min(slack)
            if period <= least + 1 and phase in SCHEDULED_PHASES:
                scheduled = min(slack) if scheduled is None else min(scheduled, min(slack))
    worst = min(first, later)
    phases = [p for p, s in at_least.items() if s == worst]
    return first, later, scheduled, max(fills), phases


def ranges(values):
    spans = []
    for v in values:
        if spans and v == spans[-1][1] + 1:
            spans[-1][1] = v
        else:
            spans.append([v, v])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


def main():
    parser = argparse.ArgumentParser(description="Band-fill bound of the HD window output")
    parser.add_argument("--engines", type=int, default=64)
    args = parser.parse_args()
    engines = args.engines

    print(f"E = {engines}, slack in cycles")
    print(f"{'m':>4} {'W':>2} {'passes':>6} {'N':>4} {'fill':>4} {'band 0':>6} {'later':>5} "
          f"{'sched':>5}")
    summary = {}
    for m in ROWS_PER_BEAT:
        cache = {}
        for window, passes in legal_configs(m, engines):
            slots = passes * (window - 1) * m // engines
            if slots not in cache:
                cache[slots] = bound(m, engines, slots, LEAD[m])
            first, later, scheduled, fill, phases = cache[slots]
            print(f"{m:>4} {window:>2} {passes:>6} {slots:>4} {fill:>4} {first:>6} {later:>5} "
                  f"{scheduled:>5}")
            row = summary.setdefault(m, {"configs": 0, "slots": [], "results": []})
            row["configs"] += 1
            row["slots"].append((slots, window, passes, phases))
            row["results"].append((fill, first, later, scheduled))

    print()
    print(f"{'m':>4} {'configs':>7} {'N':>8} {'fill':>4} {'lead':>4} {'band 0':>6} {'later':>5} "
          f"{'sched':>5}")
    for m, row in summary.items():
        results = row["results"]
        slot_values = [s[0] for s in row["slots"]]
        span = f"{min(slot_values)}-{max(slot_values)}"
        print(f"{m:>4} {row['configs']:>7} {span:>8} {max(r[0] for r in results):>4} "
              f"{LEAD[m]:>4} {min(r[1] for r in results):>6} {min(r[2] for r in results):>5} "
              f"{min(r[3] for r in results):>5}")

    print()
    for m, row in summary.items():
        slots, window, passes, phases = max(row["slots"])
        print(f"m = {m}, N = {slots} (W = {window}, passes = {passes}), worst phases at floor(T): "
              f"{ranges(phases)}")


if __name__ == "__main__":
    main()
