from __future__ import annotations

from collections import deque
from dataclasses import dataclass, field
from functools import lru_cache

import numpy as np

import msn_model as mm

# CONSTANTS
L_D = 16
D_P = 20
D_H = 13
OUTPUT_OFFSET = 44
LOF_END_DELAY = 11  # g(b) to the last cycle that prepares a counted flywheel period
LOF_PREPARE = 3  # a period is prepared, and counted, this many cycles ahead of P(n)
GF_M = 10
GF_ORDER = (1 << GF_M) - 1
GF_POLY = 0x409
SYND_POWERS = (1, 3, 5, 7)
PARITY = len(SYND_POWERS)  # column of the overall parity in a syndrome row
GALOIS_CHUNK = 16384  # component rows per galois product


# GF(2^10)
def _gf_tables() -> tuple[np.ndarray, np.ndarray]:
    exp = np.zeros(2 * GF_ORDER + 2, dtype=np.int64)
    log = np.zeros(GF_ORDER + 1, dtype=np.int64)
    value = 1
    for i in range(GF_ORDER):
        exp[i] = value
        log[value] = i
        value <<= 1
        if value >> GF_M:
            value ^= GF_POLY
    exp[GF_ORDER:2 * GF_ORDER] = exp[:GF_ORDER]
    return exp, log


GF_EXP, GF_LOG = _gf_tables()


def gf_mul(a: np.ndarray, b: np.ndarray) -> np.ndarray:
    product = GF_EXP[GF_LOG[a] + GF_LOG[b]]
    return np.where((a == 0) | (b == 0), 0, product)


def gf_inv(a: np.ndarray) -> np.ndarray:
    return np.where(a == 0, 0, GF_EXP[(GF_ORDER - GF_LOG[a]) % GF_ORDER])


# COMPONENT SYNDROMES
@lru_cache(maxsize=None)
def position_powers(m: int) -> np.ndarray:
    """alpha^(k*e) for k = 1, 3, 5, 7 at every position s of a component, e = 2m-2-s."""
    e = 2 * m - 2 - np.arange(2 * m - 1)
    out = np.stack([GF_EXP[(k * e) % GF_ORDER] for k in SYND_POWERS])
    out.flags.writeable = False
    return out


@lru_cache(maxsize=None)
def _syndrome_matrix(m: int) -> np.ndarray:
    """Bits of alpha^(k*e) at every position, (2m-1) x 40, for the syndromes as GF(2) products."""
    bits = (position_powers(m)[:, :, None] >> np.arange(GF_M)) & 1
    out = np.ascontiguousarray(bits.transpose(1, 0, 2).reshape(2 * m - 1, PARITY * GF_M),
                               dtype=np.float32)
    out.flags.writeable = False
    return out


BIT_WEIGHTS = 1 << np.arange(GF_M)


def syndromes(components: np.ndarray) -> np.ndarray:
    """Rows of 2m component bits to rows of (S1, S3, S5, S7, P)."""
    comps = np.asarray(components)
    m = comps.shape[1] // 2
    out = np.zeros((comps.shape[0], PARITY + 1), dtype=np.int64)
    # float32 products are exact here, the counts stay below 1,024
    counts = comps[:, :2 * m - 1].astype(np.float32) @ _syndrome_matrix(m)
    out[:, :PARITY] = (counts.astype(np.int64) & 1).reshape(-1, PARITY, GF_M) @ BIT_WEIGHTS
    out[:, PARITY] = comps.sum(axis=1, dtype=np.int64) & 1
    return out


def syndrome_nonzero(synd: np.ndarray, t: int) -> np.ndarray:
    return (synd[..., :t] != 0).any(axis=-1) | (synd[..., PARITY] != 0)


def flip_contribution(m: int, s: int) -> np.ndarray:
    """Syndrome change when bit s of a component toggles."""
    out = np.zeros(PARITY + 1, dtype=np.int64)
    if s <= 2 * m - 2:
        out[:PARITY] = position_powers(m)[:, s]
    out[PARITY] = 1
    return out


# COMPONENT DECODE
def _berlekamp_massey(seq: np.ndarray) -> tuple[np.ndarray, np.ndarray]:
    """Connection polynomials and linear complexities of rows of syndromes S1..S2t."""
    lanes, steps = seq.shape
    width = steps + 1
    conn = np.zeros((lanes, width), dtype=np.int64)
    conn[:, 0] = 1
    prev = conn.copy()
    length = np.zeros(lanes, dtype=np.int64)
    shift = np.ones(lanes, dtype=np.int64)
    last = np.ones(lanes, dtype=np.int64)
    columns = np.arange(width)[None, :]
    for r in range(steps):
        # the discrepancy of every second step is zero for syndromes of a binary word
        if r % 2:
            shift += 1
            continue
        d = seq[:, r].copy()
        for i in range(1, r + 1):
            d ^= gf_mul(conn[:, i], seq[:, r - i])
        nonzero = d != 0
        index = columns - shift[:, None]
        shifted = np.where(index >= 0, np.take_along_axis(prev, np.clip(index, 0, None), axis=1), 0)
        updated = conn ^ gf_mul(gf_mul(d, gf_inv(last))[:, None], shifted)
        grow = nonzero & (2 * length <= r)
        prev = np.where(grow[:, None], conn, prev)
        last = np.where(grow, d, last)
        length = np.where(grow, r + 1 - length, length)
        conn = np.where(nonzero[:, None], updated, conn)
        shift = np.where(grow, 1, shift + 1)
    return conn, length


@lru_cache(maxsize=None)
def _root_exponents(degree: int, count: int) -> np.ndarray:
    """log of alpha^(-i*e) for every coefficient i up to degree and every e below count."""
    e = np.arange(count)
    out = (np.arange(degree + 1)[:, None] * (GF_ORDER - e)[None, :]) % GF_ORDER
    out.flags.writeable = False
    return out


def _roots(conn: np.ndarray, degree: int, count: int) -> np.ndarray:
    """Boolean (lanes, count): the locator vanishes at alpha^(-e) for e below count."""
    exponents = _root_exponents(degree, count)
    logs = GF_LOG[conn]
    value = np.zeros((conn.shape[0], count), dtype=np.int64)
    for i in range(degree + 1):
        # both logs are below GF_ORDER, and GF_EXP repeats, so the sum needs no reduction
        term = GF_EXP[logs[:, i][:, None] + exponents[i][None, :]]
        value ^= np.where(conn[:, i][:, None] == 0, 0, term)
    return value == 0


@dataclass
class DecodeResult:
    ok: np.ndarray  # decode succeeded
    positions: list  # per lane, the component positions to flip (empty on failure)


def decode(synd: np.ndarray, m: int, t: int, zero_column=None) -> DecodeResult:
    """Engine decode of rows (S1, S3, S5, S7, P) as the specification defines its outcome."""
    synd = np.atleast_2d(np.asarray(synd, dtype=np.int64))
    lanes = synd.shape[0]
    if zero_column is None:
        zero_column = False
    zero_column = np.broadcast_to(zero_column, lanes)

    # full syndrome sequence, S_2i = S_i^2
    seq = np.zeros((lanes, 2 * t), dtype=np.int64)
    for n in range(t):
        seq[:, 2 * n] = synd[:, n]
    for i in range(2, 2 * t + 1, 2):
        seq[:, i - 1] = gf_mul(seq[:, i // 2 - 1], seq[:, i // 2 - 1])

    conn, length = _berlekamp_massey(seq)
    ok = length <= t
    # a root outside the shortened length leaves fewer than nu roots inside it
    roots = np.zeros((lanes, 2 * m - 1), dtype=bool)
    if ok.any():
        roots[ok] = _roots(conn[ok, :t + 1], t, 2 * m - 1)
    ok &= roots.sum(axis=1) == length
    extra = (synd[:, PARITY] ^ (length & 1)).astype(bool)
    ok &= length + extra <= t

    positions = []
    for lane in range(lanes):
        if not ok[lane]:
            positions.append(())
            continue
        e = np.flatnonzero(roots[lane])
        pos = sorted((2 * m - 2 - e).tolist()) + ([2 * m - 1] if extra[lane] else [])
        if zero_column[lane] and pos and pos[0] < m:
            ok[lane] = False
            positions.append(())
            continue
        positions.append(tuple(pos))
    return DecodeResult(ok, positions)


# CONFIGURATION
@dataclass(frozen=True)
class DecoderConfig:
    window: int = mm.RX_WINDOW_DEFAULT
    passes: tuple = (2, 2, 3, 3, 4)  # by m select, as in RX_PASSES
    engines: int = 64
    tol: int = mm.RX_TOL_DEFAULT
    prbs_check: bool = False
    conflict: str = "agree"  # conflict rule, "agree" as specified or "drop" as before

    @classmethod
    def from_registers(cls, rx_active: int, rx_passes_active: int, engines: int) -> DecoderConfig:
        passes = tuple((rx_passes_active >> (4 * n)) & 0xF for n in range(len(mm.M_VALUES)))
        return cls(window=rx_active & 0xF, passes=passes, engines=engines,
                   tol=(rx_active >> 12) & 0xF, prbs_check=bool((rx_active >> 8) & 1))

    def passes_for(self, m: int) -> int:
        return self.passes[mm.M_VALUES.index(m)]

    def valid(self) -> bool:
        if not mm.RX_WINDOW_MIN <= self.window <= mm.RX_WINDOW_MAX:
            return False
        return all(p >= 1 and p * (self.window - 1) * mm.HD_LINE_W <= self.engines * m
                   for p, m in zip(self.passes, mm.M_VALUES))


# CONFLICT RULES
CONFLICT_RULES = ("drop", "agree")


def conflict_outcome(positions: tuple, recorded: list, rule: str) -> tuple | None:
    """Positions a decode commits given the positions recorded in flight, None when dropped.

    "agree" is the specified rule. A position recorded once has changed in flight and must be
    one of the decode's own, which is then left out. A position recorded twice is unchanged.
    "drop" is the earlier rule, which drops the decode on any recorded own position. Both drop
    a decode with more than two recordings.
    """
    if rule not in CONFLICT_RULES:
        raise ValueError(f"unknown conflict rule {rule!r}")
    if len(recorded) > 2:
        return None
    own = set(positions)
    if rule == "drop":
        return None if own.intersection(recorded) else tuple(positions)
    flipped = {s for s in recorded if recorded.count(s) % 2}
    if not flipped <= own:
        return None
    return tuple(s for s in positions if s not in flipped)


CONFLICT_CASES = ("crossing", "same", "twice", "other", "many")


def conflict_cases(dec: Decode) -> set:
    """Kinds of recordings a decode met in flight.

    "crossing" and "same" are a recorded own position flipped once by a crossing decode or by an
    earlier decode of the same component, "twice" a position recorded twice, "other" a position
    recorded once that is not the decode's own, and "many" more than two recordings.
    """
    cases = set()
    if len(dec.recorded) > 2:
        cases.add("many")
    for s, source in zip(dec.recorded, dec.sources):
        if dec.recorded.count(s) % 2 == 0:
            cases.add("twice")
        elif s not in dec.positions:
            cases.add("other")
        elif source.block == dec.block and source.component == dec.component:
            cases.add("same")
        else:
            cases.add("crossing")
    return cases


def slot_order(window: int, passes: int, m: int, engines: int) -> list:
    """(pair k, first component) of every slot of a period, in issue order."""
    pairs = list(range(1, window, 2)) + list(range(2, window, 2))
    sweep = [(k, j0) for k in pairs for j0 in range(0, m, engines)]
    return sweep * passes


def entry_rows(m: int) -> int:
    """R, the rows of a block received before its first beat goes to the decoder."""
    return {256: 8, 320: 5}.get(m, 4)


def output_delay(window: int, m: int) -> int:
    return -(-window * (mm.HDR_W + m * m) // mm.HD_LINE_W)


# WINDOW BLOCKS
@dataclass
class Block:
    frame: mm.RxFrame
    cycle: int  # c(n)
    next_cycle: int | None  # c(n+1), from the expected start of the next frame
    next_header: int | None  # h(n+1), the word that completes the next header
    received: np.ndarray
    pred: str  # "prev", "zero" (chain start) or "none" (the pair does not exist)
    flips: np.ndarray = None
    uncorrectable: bool = False
    output_cycle: int | None = None
    discarded: bool = False
    drops: int = 0  # decodes of its own pair dropped by the conflict rule
    rows_cycle: int | None = None  # g(n), cycle of the word that completes row R - 1

    def __post_init__(self) -> None:
        if self.flips is None:
            self.flips = np.zeros_like(self.received)

    @property
    def fields(self) -> mm.Fields:
        return self.frame.fields

    @property
    def mode(self) -> int:
        return self.frame.fields.mode

    def data(self) -> np.ndarray:
        return self.received ^ self.flips

    def corrected(self) -> tuple[int, int]:
        ones = int(np.count_nonzero(self.flips & self.received))
        return ones, int(np.count_nonzero(self.flips)) - ones


@dataclass
class Window:
    blocks: list
    end: str  # "stream", "loss" or "mode"
    periods: list = field(default_factory=list)  # P(n), flywheel periods included
    stop: int | None = None  # E(n) when a mode change ends the window
    last_period: int | None = None  # P(n) of the last drain block, when it starts before E(n)
    cfg: DecoderConfig | None = None  # receive set when the window opens
    changes: list = field(default_factory=list)  # (first period start, set) of later commits


@dataclass
class Decode:
    block: int  # row block of the pair
    component: int
    positions: tuple
    issue: int
    period: int
    pair: int  # k in the issuing period
    recorded: list = field(default_factory=list)  # positions flipped in flight
    sources: list = field(default_factory=list)  # the decode behind each recorded position


@dataclass
class Capture:
    """A nonzero-syndrome decode as issued, for the independent check."""
    m: int
    t: int
    bits: np.ndarray  # the 2m component bits at the read
    stored: np.ndarray  # the syndrome row the engine read
    zero_column: bool
    ok: bool
    positions: tuple
    cycle: int


@dataclass
class WindowLog:
    decodes: int = 0
    failures: int = 0
    flips: int = 0
    drops: list = field(default_factory=list)  # (commit cycle, dropped decode, recorded positions)
    partials: list = field(default_factory=list)  # (commit cycle, decode, positions left out)
    conflicts: list = field(default_factory=list)  # (commit cycle, decode, committed or None)
    discards: list = field(default_factory=list)  # (commit cycle, decode, discarded positions)
    toggles: list | None = None  # (commit cycle, block, row, column, decode) when traced
    slots: list | None = None  # (cycle, period, pair k, row block, first component) when traced
    last_cycle: int = 0


# WINDOW SIMULATION
class WindowRun:
    def __init__(self, win: Window, cfg: DecoderConfig, capture: list | None = None,
                 trace: bool = False) -> None:
        self.win = win
        self.blocks = win.blocks
        mode = self.blocks[0].mode
        md = mm.mode_info(mode)
        self.m, self.t = md.m, md.t
        self.cfg = win.cfg or cfg
        self.conflict = cfg.conflict
        self.capture = capture
        self.synd: dict[int, np.ndarray] = {}
        self.inflight: dict[tuple, list] = {}
        self.outcomes = {False: {}, True: {}}  # (ok, positions) by syndrome row, per zero_column
        self.log = WindowLog(toggles=[] if trace else None, slots=[] if trace else None)

    # syndromes of pair b (rows of block b, columns of its predecessor), formed on first use
    def pair_syndromes(self, b: int) -> np.ndarray:
        if b not in self.synd:
            self.synd[b] = syndromes(self.component_bits(b))
        return self.synd[b]

    def component_bits(self, b: int, rows=slice(None)) -> np.ndarray:
        blk = self.blocks[b]
        own = blk.data()[rows]
        if blk.pred == "prev":
            before = self.blocks[b - 1].data().T[rows]
        else:
            before = np.zeros_like(own)
        return np.concatenate([before, own], axis=-1)

    def pair_exists(self, b: int) -> bool:
        return 0 <= b < len(self.blocks) and self.blocks[b].pred != "none"

    def run(self) -> WindowLog:
        w, m, e = self.cfg.window, self.m, self.cfg.engines
        periods = self.win.periods
        starts = periods + ([self.win.last_period] if self.win.last_period is not None else [])
        stop = self.win.stop
        events = []
        for n, start in enumerate(starts):
            current = self.cfg
            for first, new in self.win.changes:
                if start >= first:
                    current = new
            order = slot_order(w, current.passes_for(m), m, e)
            limit = starts[n + 1] if n + 1 < len(starts) else stop
            if limit is not None and stop is not None:
                limit = min(limit, stop)
            for i, (k, j0) in enumerate(order):
                cycle = start + i
                if limit is not None and cycle >= limit:
                    break
                b = n - w + 1 + k
                if self.pair_exists(b):
                    events.append((cycle, 1, (n, k, b, j0)))
        for b, blk in enumerate(self.blocks):
            blk.output_cycle = output_cycle(self.win, b, self.cfg)
            if blk.output_cycle is not None:
                events.append((periods[b + w - 1] + L_D, 0, b))
            elif self.win.end == "mode":
                blk.discarded = True
        events.sort(key=lambda ev: (ev[0], ev[1]))

        pending = deque()
        for cycle, kind, data in events:
            while pending and pending[0][0] < cycle:
                self.commit(*pending.popleft())
            if kind == 0:
                self.check(data)
            else:
                slot = self.issue(cycle, *data)
                if slot:
                    pending.append((cycle + L_D, slot))
            self.log.last_cycle = max(self.log.last_cycle, cycle)
        while pending:
            self.commit(*pending.popleft())
        return self.log

    def issue(self, cycle: int, n: int, k: int, b: int, j0: int) -> list:
        m, t = self.m, self.t
        j1 = min(j0 + self.cfg.engines, m)
        if self.log.slots is not None:
            self.log.slots.append((cycle, n, k, b, j0))
        synd = self.pair_syndromes(b)[j0:j1]
        busy = np.flatnonzero(syndrome_nonzero(synd, t))
        if busy.size == 0:
            return []
        zero_column = self.blocks[b].pred == "zero"
        ok, positions = self.decode_rows(synd[busy], zero_column)
        self.log.decodes += busy.size
        self.log.failures += ok.count(False)
        if self.capture is not None:
            bits = self.component_bits(b, j0 + busy)
            for n_lane, lane in enumerate(busy):
                self.capture.append(Capture(m, t, bits[n_lane].astype(np.uint8), synd[lane].copy(),
                                            zero_column, ok[n_lane], positions[n_lane], cycle))
        slot = []
        for n_lane, lane in enumerate(busy):
            if ok[n_lane] and positions[n_lane]:
                dec = Decode(b, j0 + int(lane), positions[n_lane], cycle, n, k)
                self.inflight.setdefault((b, dec.component), []).append(dec)
                slot.append(dec)
        return slot

    def decode_rows(self, synd: np.ndarray, zero_column: bool) -> tuple[list, list]:
        # A component that fails is issued again in every pass with the same syndromes, so
        # outcomes are kept by syndrome row and only new rows are decoded.
        known = self.outcomes[zero_column]
        keys = [row.tobytes() for row in synd]
        new = [n for n, key in enumerate(keys) if key not in known]
        if new:
            res = decode(synd[new], self.m, self.t, zero_column)
            for n_new, n in enumerate(new):
                known[keys[n]] = (bool(res.ok[n_new]), res.positions[n_new])
        outcomes = [known[key] for key in keys]
        return [o[0] for o in outcomes], [o[1] for o in outcomes]

    def commit(self, cycle: int, slot: list) -> None:
        m = self.m
        self.log.last_cycle = max(self.log.last_cycle, cycle)
        for dec in slot:
            self.inflight[(dec.block, dec.component)].remove(dec)
        for dec in slot:
            kept = conflict_outcome(dec.positions, dec.recorded, self.conflict)
            if dec.recorded:
                self.log.conflicts.append((cycle, dec, kept))
            if kept is None:
                self.blocks[dec.block].drops += 1
                self.log.drops.append((cycle, dec, tuple(dec.recorded)))
                continue
            if len(kept) < len(dec.positions):
                self.log.partials.append((cycle, dec, tuple(s for s in dec.positions
                                                            if s not in kept)))
            discarded = []
            for s in kept:
                if dec.pair == 1 and s < m:
                    discarded.append(s)
                    continue
                if s < m:
                    self.toggle(cycle, dec, dec.block - 1, s, dec.component)
                else:
                    self.toggle(cycle, dec, dec.block, dec.component, s - m)
            if discarded:
                self.log.discards.append((cycle, dec, tuple(discarded)))

    def toggle(self, cycle: int, source: Decode, blk: int, r: int, c: int) -> None:
        m = self.m
        self.blocks[blk].flips[r, c] ^= 1
        self.log.flips += 1
        if self.log.toggles is not None:
            self.log.toggles.append((cycle, blk, r, c, source))
        if self.blocks[blk].pred != "none":
            self.update(blk, r, m + c, source)
        if blk + 1 < len(self.blocks) and self.blocks[blk + 1].pred == "prev":
            self.update(blk + 1, c, r, source)

    def update(self, b: int, j: int, s: int, source: Decode) -> None:
        if b in self.synd:
            self.synd[b][j] ^= flip_contribution(self.m, s)
        for dec in self.inflight.get((b, j), ()):
            dec.recorded.append(s)
            dec.sources.append(source)

    def check(self, b: int) -> None:
        flag = False
        for q in (b, b + 1):
            if q == b + 1 and not (q < len(self.blocks) and self.blocks[q].pred == "prev"):
                continue
            if self.pair_exists(q) and syndrome_nonzero(self.pair_syndromes(q), self.t).any():
                flag = True
        self.blocks[b].uncorrectable = (flag or self.blocks[b].frame.header_error
                                        or marked_by_next(self.blocks, b))


def header_marked(run: DecoderRun, ob: OutputBlock) -> bool:
    """An output block is marked by the header rules alone, whatever its syndromes."""
    blocks = run.windows[ob.window].blocks
    return ob.block.frame.header_error or marked_by_next(blocks, ob.index)


def marked_by_next(blocks: list, b: int) -> bool:
    """Block b pairs with a successor whose header was a header error.

    Such a successor may be the first block of another chain read in the old layout, so the
    decodes of the pair can flip bits of block b. A successor with chain_start, or one that does
    not pair, never marks block b.
    """
    return (b + 1 < len(blocks) and blocks[b + 1].pred == "prev"
            and blocks[b + 1].frame.header_error)


# RECEIVE SETS
class Settings:
    """Receive sets of the windows, from the commits (cycle of the write, set) of a test.

    A set outside the configuration limit is rejected at its commit and changes nothing. A set
    with the active W applies at the next frame start after its commit, so its passes hold from
    the period that starts D_P later. A set that changes W is held, with all its passes, until
    the window is empty and applies to the next window.
    """

    def __init__(self, cfg: DecoderConfig, commits) -> None:
        self.active = cfg
        self.held = None
        self.commits = sorted((c for c in commits or [] if c[1].valid()), key=lambda c: c[0])
        self.last = None

    def _within(self, win: Window, end: int | None) -> None:
        while self.commits and (end is None or self.commits[0][0] < end):
            cycle, new = self.commits.pop(0)
            if new.window != self.active.window:
                self.held = new
                continue
            later = [blk.cycle for blk in win.blocks if blk.cycle > cycle]
            if later:
                win.changes.append((later[0] + D_P, new))
            self.active = new

    def open(self, win: Window) -> DecoderConfig:
        start = win.blocks[0].cycle
        if self.last is not None:
            self._within(self.last, start)
        else:
            while self.commits and self.commits[0][0] < start:
                self.active = self.commits.pop(0)[1]
        if self.held is not None:
            self.active, self.held = self.held, None
        win.cfg = self.active
        self.last = win
        return win.cfg

    def close(self) -> None:
        if self.last is not None:
            self._within(self.last, None)


# WINDOWS FROM THE RECEIVE MODEL
def _runs(rx: mm.RxResult) -> tuple[list, list]:
    syncs = [e[1] for e in rx.events if e[0] == "sync"]
    losses = [e[1] for e in rx.events if e[0] == "loss"]
    return syncs, losses


def build_windows(rx: mm.RxResult, bits: np.ndarray, word_cycles: np.ndarray,
                  cfg: DecoderConfig, commits=None) -> tuple[list, list]:
    settings = Settings(cfg, commits)
    syncs, losses = _runs(rx)
    total = len(bits)
    derotated = {}
    notes = []

    def cycle_of(bit: int) -> int | None:
        return int(word_cycles[bit // mm.HD_LINE_W]) if 0 <= bit < total else None

    # blocks of each sync run
    runs = [[] for _ in syncs]
    for f in rx.frames:
        if f.fields is None or f.status == "incomplete" or f.reason == "loss":
            continue
        if f.rotation not in derotated:
            derotated[f.rotation] = mm.derotate(bits, f.rotation)
        md = mm.mode_info(f.fields.mode)
        received = mm.frame_block(derotated[f.rotation][f.position:f.position + md.frame_bits],
                                  f.fields.mode).copy()
        run_index = int(np.searchsorted(syncs, f.position, side="right")) - 1
        rows_end = f.position + mm.HDR_W + entry_rows(md.m) * md.m - 1
        runs[run_index].append(Block(f, cycle_of(f.position), cycle_of(f.position + f.frame_bits),
                                     cycle_of(f.position + f.frame_bits + mm.HDR_W - 1),
                                     received, "none", rows_cycle=cycle_of(rows_end)))

    windows = []
    hold_until = None
    for r, blocks in enumerate(runs):
        run_end = syncs[r + 1] if r + 1 < len(syncs) else total
        lost = any(syncs[r] <= p < run_end for p in losses)
        if hold_until is not None:
            skipped = [blk for blk in blocks if blk.cycle < hold_until]
            if skipped:
                notes.append(f"{len(skipped)} blocks after the relock at bit {syncs[r]} arrive "
                             "before the window has emptied and are skipped")
            blocks = blocks[len(skipped):]
        hold_until = None
        run_windows = []
        for blk in blocks:
            if not run_windows or run_windows[-1].blocks[-1].mode != blk.mode:
                run_windows.append(Window([], "mode"))
            win = run_windows[-1]
            previous = win.blocks[-1] if win.blocks else None
            if blk.fields.chain_start:
                blk.pred = "zero"
            elif (previous is not None and not blk.frame.new_pairing
                  and blk.fields.mfi == (previous.fields.mfi + 1) % mm.MFI_MOD):
                blk.pred = "prev"
            win.blocks.append(blk)
        if run_windows:
            run_windows[-1].end = "loss" if lost else "stream"
        for win in run_windows:
            _periods(win, settings.open(win))
        windows += run_windows
        if lost and run_windows:
            win = run_windows[-1]
            hold_until = output_cycle(win, len(win.blocks) - 1, win.cfg)
    settings.close()
    return windows, notes


def output_cycle(win: Window, b: int, cfg: DecoderConfig) -> int | None:
    """Start of the output of block b, None when the block is never output."""
    last = b + cfg.window - 1
    if last >= len(win.periods):
        return None
    blk = win.blocks[b]
    delay = output_delay(cfg.window, mm.mode_info(blk.mode).m)
    start = max(blk.cycle + delay, win.periods[last] - D_P) + OUTPUT_OFFSET
    # the header decision of frame b+W, unless period b+W-1 is a flywheel period
    if last < len(win.blocks):
        if win.blocks[last].next_header is None:
            return None
        start = max(start, win.blocks[last].next_header + D_H)
    return start


def mode_end(first: int, header: int) -> int:
    """E(n) from c(n) and h(n) of the first frame of the new mode.

    The decoder prepares a period three cycles ahead of its start, so a header decision that
    comes later than that ends the old mode at the decision, even before c(n) + D_P.
    """
    if header + D_H <= first + D_P - 3:
        return first + D_P
    return header + D_H


def _periods(win: Window, cfg: DecoderConfig) -> None:
    blocks = win.blocks
    for n, blk in enumerate(blocks):
        if win.end == "mode" and n == len(blocks) - 1:
            win.stop = mode_end(blk.next_cycle, blk.next_header)
            # A gap inside the new header lets the period of the last drain block start. Its
            # slots decode only blocks that are discarded, but their drops still count.
            if win.stop > blk.next_cycle + D_P:
                win.last_period = blk.next_cycle + D_P
            return
        if blk.next_cycle is None:
            return
        win.periods.append(blk.next_cycle + D_P)
    if win.end == "loss":
        # flywheel at the last frame period until the last block has left
        last = blocks[-1]
        step = last.next_cycle - last.cycle
        for k in range(1, cfg.window):
            win.periods.append(win.periods[-1] + step)


# EGRESS AND COUNTERS
@dataclass
class OutputBlock:
    window: int
    index: int
    block: Block
    words: np.ndarray
    count: int
    bip: int


@dataclass
class DecoderRun:
    rx: mm.RxResult
    windows: list
    logs: list
    outputs: list
    counters: dict
    captures: list | None
    notes: list = field(default_factory=list)

    def words(self) -> tuple[np.ndarray, np.ndarray, list]:
        """Client words in order, their tuser bits and (output block, word) per word."""
        words, users, owners = [], [], []
        for ob in self.outputs:
            if ob.count:
                words.append(ob.words)
                users += [int(ob.block.uncorrectable)] * ob.count
                owners += [(ob, n) for n in range(ob.count)]
        out = np.concatenate(words) if words else np.zeros((0, mm.CLIENT_W), np.uint8)
        return out, np.array(users, dtype=np.uint8), owners

    def last_activity(self) -> int:
        """Latest cycle of a decode, commit or block output start."""
        cycles = [log.last_cycle + L_D for log in self.logs]
        cycles += [ob.block.output_cycle for ob in self.outputs]
        return max(cycles, default=0)


def lof_frames(windows: list, until: int | None, reset: int | None = None) -> int | None:
    """CNT_LOF_FRAMES: flywheel periods after each loss, each counted in cycle P(n) - 3.

    The block b that opens the next window ends the count, and a period prepared in or before
    cycle g(b) + 11 still counts. Without a next window an RX soft reset whose first cycle is
    reset ends the count in the same way, and otherwise the periods that start before cycle until
    count. None when a loss is still counting and neither is known.
    """
    count = 0
    for w, win in enumerate(windows):
        if win.end != "loss" or not win.periods or win.blocks[-1].next_cycle is None:
            continue
        last = win.blocks[-1]
        step = last.next_cycle - last.cycle
        first = win.periods[len(win.blocks) - 1]
        later = [nxt.blocks[0] for nxt in windows[w + 1:] if nxt.blocks]

        # last cycle in which a period start still counts
        if later:
            end = later[0].rows_cycle + LOF_END_DELAY + LOF_PREPARE
        elif reset is not None:
            end = reset + LOF_PREPARE
        elif until is not None:
            end = until - 1
        else:
            return None
        if end > first:
            count += (end - first) // step
    return count


def egress(windows: list, rx: mm.RxResult, cfg: DecoderConfig,
           until: int | None = None) -> tuple[list, dict, list]:
    notes = []
    counters = dict(corr_ones=0, corr_zeros=0, uncorr=0, lof=rx.counters["lof"],
                    lof_frames=lof_frames(windows, until), lom=rx.counters["lom"],
                    hdr_err=rx.counters["hdr_err"], prbs_err=0, bip_err=0, sd_overrun=0,
                    rx_frames=0, decode_drop=0, rx_words=0)
    if counters["lof_frames"] is None:
        notes.append("CNT_LOF_FRAMES is not predicted without the snapshot cycle")
    if cfg.prbs_check:
        counters["prbs_err"] = None
        notes.append("the PRBS31 checker is not modelled")
    outputs = []
    for w, win in enumerate(windows):
        counters["decode_drop"] += sum(blk.drops for blk in win.blocks)
        before = None
        for b, blk in enumerate(win.blocks):
            if blk.output_cycle is None:
                before = None
                continue
            mode = blk.mode
            md = mm.mode_info(mode)
            info = mm.info_from_block(blk.data(), mode) ^ mm.scrambler(mode)
            oh = mm.overhead_unpack(info[:mm.OH_W])
            count = mm.count_majority(oh, mode)
            ob = OutputBlock(w, b, blk, mm.extract_payload(info, mode, count), count,
                             mm.bip8(info[mm.OH_W:mm.OH_W + mm.CLIENT_W * md.slots]))
            ones, zeros = blk.corrected()
            counters["corr_ones"] += ones
            counters["corr_zeros"] += zeros
            counters["uncorr"] += int(blk.uncorrectable)
            counters["rx_frames"] += 1
            counters["rx_words"] += count
            # compared only with the predecessor the block is paired with
            if (before is not None and blk.pred == "prev" and not before.block.frame.header_error
                    and not blk.frame.header_error):
                counters["bip_err"] += bin((oh.bip8 ^ before.bip) & 0xFF).count("1")
            outputs.append(ob)
            before = ob
    return outputs, counters, notes


def run(line_words: np.ndarray, word_cycles, cfg: DecoderConfig = DecoderConfig(),
        capture: bool = False, trace: bool = False, until: int | None = None,
        commits=None) -> DecoderRun:
    """Receive and decode a line given as valid words with the cycle in which each was taken.

    commits holds (cycle, set) of receive commits made after the start, cfg is the set before.
    """
    words = np.asarray(line_words, dtype=np.uint8)
    bits = words.reshape(-1)
    cycles = np.asarray(word_cycles, dtype=np.int64)
    if len(cycles) != len(words):
        raise ValueError(f"{len(words)} line words but {len(cycles)} cycles")
    rx = mm.Receiver(cfg.tol).run(bits)
    windows, notes = build_windows(rx, bits, cycles, cfg, commits)
    captures = [] if capture else None
    logs = [WindowRun(win, cfg, captures, trace).run() for win in windows]
    outputs, counters, egress_notes = egress(windows, rx, cfg, until)
    return DecoderRun(rx, windows, logs, outputs, counters, captures, notes + egress_notes)


# INDEPENDENT CHECK WITH GALOIS
@lru_cache(maxsize=1)
def galois_field():
    import galois
    return galois.GF(2**GF_M, irreducible_poly="x^10 + x^3 + 1")


@lru_cache(maxsize=None)
def galois_code(t: int):
    import galois
    return galois.BCH(1023, 1023 - GF_M * t, extension_field=galois_field())


@lru_cache(maxsize=None)
def _galois_powers(m: int, t: int):
    gf = galois_field()
    e = 2 * m - 2 - np.arange(2 * m - 1)
    return gf(2) ** np.outer(e, np.arange(1, 2 * t + 1))


def _galois_syndromes(bits: np.ndarray, m: int, t: int) -> np.ndarray:
    """S1 to S2t of rows of component bits, by galois field arithmetic."""
    gf = galois_field()
    bits = np.asarray(bits)
    out = np.zeros((len(bits), 2 * t), dtype=np.int64)
    # in chunks, because a run above the correction limit captures some 10^5 decodes at m = 512
    for first in range(0, len(bits), GALOIS_CHUNK):
        rows = bits[first:first + GALOIS_CHUNK, :2 * m - 1].astype(np.int64)
        out[first:first + GALOIS_CHUNK] = np.asarray(gf(rows) @ _galois_powers(m, t))
    return out


def _galois_bm_decode(seq: np.ndarray, m: int, t: int) -> list:
    """BCH part of the decode of syndrome rows: error positions, or None on failure.

    galois' Berlekamp-Massey gives the characteristic polynomial, whose roots are the error
    locators alpha^e, and galois evaluates it at every nonzero field element.
    """
    import galois
    gf = galois_field()
    out = [None] * len(seq)
    pending, coefs = [], []
    field_rows = gf(seq)
    for n, row in enumerate(seq):
        if not row.any():
            out[n] = []
            continue
        locator = galois.berlekamp_massey(field_rows[n], output="characteristic")
        if locator.degree > t:
            continue
        pending.append((n, int(locator.degree)))
        coefs.append(np.concatenate([np.zeros(t - locator.degree, np.int64),
                                     np.asarray(locator.coeffs, dtype=np.int64)]))
    exponents = np.arange(GF_ORDER)
    points = gf(2) ** exponents
    for first in range(0, len(pending), 2048):
        chunk = pending[first:first + 2048]
        coef = gf(np.stack(coefs[first:first + 2048]))
        value = gf.Zeros((len(chunk), GF_ORDER))
        for i in range(t + 1):
            value = value * points[None, :] + coef[:, i:i + 1]
        zero = np.asarray(value) == 0
        for row, (n, degree) in enumerate(chunk):
            roots = exponents[zero[row]]
            if len(roots) == degree and not (roots > 2 * m - 2).any():
                out[n] = sorted((2 * m - 2 - roots).tolist())
    return out


def _apply_rules(found, parity: int, m: int, t: int, zero_column: bool):
    if found is None:
        return False, ()
    degree = len(found)
    extra = parity ^ (degree & 1)
    if degree + extra > t:
        return False, ()
    positions = tuple(found) + ((2 * m - 1,) if extra else ())
    if zero_column and positions and positions[0] < m:
        return False, ()
    return True, positions


def galois_reference(bits: np.ndarray, m: int, t: int, zero_column: bool, method: str = "bm"):
    """(ok, positions) of a component decode computed with galois alone.

    "bm" runs galois' Berlekamp-Massey and root search, "bch" galois' BCH decoder, which is
    exact but takes about 30 ms a word.
    """
    bits = np.asarray(bits, dtype=np.uint8)
    parity = int(bits.sum()) & 1
    if method == "bch":
        decoded, count = galois_code(t).decode(galois_field().prime_subfield(bits[:2 * m - 1]),
                                               output="codeword", errors=True)
        found = None
        if int(count) >= 0:
            found = np.flatnonzero(np.asarray(decoded) ^ bits[:2 * m - 1]).tolist()
    else:
        found = _galois_bm_decode(_galois_syndromes(bits[None, :], m, t), m, t)[0]
    return _apply_rules(found, parity, m, t, zero_column)


def verify_captures(captures: list, method: str = "bm") -> tuple[list, dict]:
    """Check every captured decode with galois. Returns mismatches and statistics.

    Decodes that corrected are checked by the syndromes S1 to S2t of the corrected word in galois'
    field arithmetic, the parity checks of galois' BCH code, whose construction alone takes longer
    than a whole check. By unique decoding within t errors, galois' decoder returns the same word.
    Failed decodes are decoded again from their syndromes by galois, one run per distinct
    syndrome. A component read again with the same bits, as a failed one is in every pass, has its
    galois syndromes computed once.
    """
    mismatches = []
    stats = dict(decodes=len(captures), corrected=0, failed=0, distinct_failed=0)
    groups: dict[tuple, list] = {}
    for cap in captures:
        groups.setdefault((cap.m, cap.t), []).append(cap)
    for (m, t), caps in groups.items():
        # distinct component bits
        row_of, rows = {}, []
        inverse = np.empty(len(caps), dtype=np.int64)
        for n, cap in enumerate(caps):
            index = row_of.setdefault(cap.bits.tobytes(), len(rows))
            if index == len(rows):
                rows.append(cap.bits)
            inverse[n] = index
        bits = np.stack(rows)
        seq = _galois_syndromes(bits, m, t)[inverse]
        parity = (bits.sum(axis=1) & 1)[inverse]

        # stored syndromes
        stored = np.stack([cap.stored for cap in caps])
        differ = (stored[:, :t] != seq[:, 0::2]).any(axis=1) | (stored[:, PARITY] != parity)
        for n in np.flatnonzero(differ):
            expected = list(seq[n, 0::2]) + [parity[n]]
            mismatches.append((caps[n], "stored syndrome differs from the component bits",
                               tuple(expected)))

        # corrected decodes, one corrected word per distinct bits and positions
        good = [n for n, c in enumerate(caps) if c.ok]
        if good:
            fixed_of, fixed = {}, []
            fixed_index = np.empty(len(good), dtype=np.int64)
            for row, n in enumerate(good):
                key = (int(inverse[n]), caps[n].positions)
                index = fixed_of.setdefault(key, len(fixed))
                if index == len(fixed):
                    word = bits[inverse[n]].copy()
                    word[list(caps[n].positions)] ^= 1
                    fixed.append(word)
                fixed_index[row] = index
            residual = np.asarray(_galois_syndromes(np.stack(fixed), m, t)).any(axis=1)[fixed_index]
            for row, n in enumerate(good):
                cap = caps[n]
                pos = cap.positions
                degree = len([s for s in pos if s < 2 * m - 1])
                extra = int(parity[n]) ^ (degree & 1)
                if (residual[row] or degree + extra > t or (2 * m - 1 in pos) != bool(extra)
                        or (cap.zero_column and pos and pos[0] < m)):
                    mismatches.append((cap, "galois does not confirm the correction",
                                       galois_reference(cap.bits, m, t, cap.zero_column, method)))
            stats["corrected"] += len(good)

        # failed decodes, one galois decode per distinct syndrome
        row_keys = {}

        def key(n: int) -> tuple:
            row = int(inverse[n])
            if row not in row_keys:
                row_keys[row] = (tuple(int(v) for v in seq[n]), int(parity[n]))
            return row_keys[row] + (caps[n].zero_column,)

        seen = {}
        failed = [n for n, c in enumerate(caps) if not c.ok]
        for n in failed:
            seen.setdefault(key(n), n)
        keys = list(seen)
        if method == "bch":
            reference = [galois_reference(caps[seen[k]].bits, m, t, k[2], method) for k in keys]
        else:
            # the syndromes alone decide galois' decode, the parity and zero column only its rules
            first = {}
            for k in keys:
                first.setdefault(k[0], seen[k])
            found = dict(zip(first, _galois_bm_decode(seq[list(first.values())], m, t)))
            reference = [_apply_rules(found[k[0]], k[1], m, t, k[2]) for k in keys]
        outcome = dict(zip(keys, reference))
        for n in failed:
            result = outcome[key(n)]
            if result[0]:
                mismatches.append((caps[n], "the model fails where galois decodes", result))
        stats["failed"] += len(failed)
        stats["distinct_failed"] += len(seen)
    return mismatches, stats
