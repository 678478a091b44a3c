from __future__ import annotations

import itertools
from dataclasses import dataclass, field, replace
from functools import lru_cache

import numpy as np

# CONSTANTS
CLIENT_W = 1024
HD_LINE_W = 1280
SD_LINE_W = 640
HDR_W = 128
ALIGN_W = 64
OH_W = 256
FIELD_W = 45
MFI_MOD = 256
DRAIN_FRAMES = 8
ALIGN_WORD = 0x855E_AFFD_8042_8E3A
ALIGN_PARTS = tuple((ALIGN_WORD >> (16 * q)) & 0xFFFF for q in range(4))

HDR_GEN_POLY = 0x782CF
HDR_PARITY_W = 18
HDR_CORRECT = 3

HD_GEN_POLY = {2: 0x10_1877, 3: 0x50A9_1113, 4: 0x182_EBE9_1E9B}
SD_GEN_POLY = 0x1_6F63
SD_N = 256
SD_K = 239
SD_SLOTS = 55

M_VALUES = (256, 320, 384, 448, 512)
T_VALUES = (2, 3, 4)
SD_MODE = 0b000001
RESET_MODE = 0b001000

SCR_LEN, SCR_TAP = 23, 18
PRBS_LEN, PRBS_TAP = 31, 28

RX_TOL_DEFAULT = 6
RX_WINDOW_DEFAULT = 7
RX_WINDOW_MIN = 5
RX_WINDOW_MAX = 8
LOSS_BAD_WORDS = 5


# BIT HELPERS
def int_to_bits(value: int, width: int) -> np.ndarray:
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def bits_to_int(bits) -> int:
    value = 0
    for i, b in enumerate(np.asarray(bits, dtype=np.uint8).tolist()):
        value |= b << i
    return value


def hamming(a: np.ndarray, b: np.ndarray) -> int:
    return int(np.count_nonzero(a != b))


ALIGN_BITS = int_to_bits(ALIGN_WORD, ALIGN_W)


def _gf2_mod(value: int, poly: int) -> int:
    degree = poly.bit_length() - 1
    while value.bit_length() - 1 >= degree:
        value ^= poly << (value.bit_length() - 1 - degree)
    return value


def _power_remainders(poly: int, count: int) -> np.ndarray:
    degree = poly.bit_length() - 1
    out = np.zeros(count, dtype=np.int64)
    r = 1
    for e in range(count):
        out[e] = r
        r <<= 1
        if (r >> degree) & 1:
            r ^= poly
    return out


def _lfsr_extend(seq: np.ndarray, filled: int, length: int, a: int, b: int) -> None:
    # Squaring the recurrence k times gives s_n = s_(n-a*2^k) ^ s_(n-b*2^k), so long runs go at once.
    i = max(filled, a)
    while i < length:
        step = 1
        while a * step * 2 <= i:
            step *= 2
        big_a, big_b = a * step, b * step
        n = min(big_b, length - i)
        seq[i:i + n] = seq[i - big_a:i - big_a + n] ^ seq[i - big_b:i - big_b + n]
        i += n


def lfsr_sequence(length: int, a: int, b: int) -> np.ndarray:
    seq = np.zeros(max(length, a), dtype=np.uint8)
    seq[:a] = 1
    _lfsr_extend(seq, a, length, a, b)
    return seq[:length]


# MODE TABLE
@dataclass(frozen=True)
class Mode:
    value: int
    code: int
    m: int
    t: int
    parity: int
    info_cols: int
    info_rows: int
    info_bits: int
    slots: int
    stuff_bits: int
    frame_bits: int
    line_width: int
    cycles: float
    count_max: int

    @property
    def is_sd(self) -> bool:
        return self.code == 1

    @property
    def name(self) -> str:
        return "SD" if self.is_sd else f"m{self.m}t{self.t}"


def mode_value(m: int, t: int) -> int:
    return (M_VALUES.index(m) << 1) | (T_VALUES.index(t) << 4)


def mode_valid(value: int) -> bool:
    value &= 0x3F
    if value & 1:
        return value == SD_MODE
    return ((value >> 1) & 7) <= 4 and ((value >> 4) & 3) <= 2


@lru_cache(maxsize=None)
def mode_info(value: int) -> Mode:
    if not mode_valid(value):
        raise ValueError(f"invalid mode 0x{value:02x}")
    if value == SD_MODE:
        info_bits = SD_K * SD_K
        frame_bits = HDR_W + SD_N * SD_N
        return Mode(value, 1, SD_N, 2, SD_N - SD_K, SD_K, SD_K, info_bits, SD_SLOTS,
                    info_bits - OH_W - CLIENT_W * SD_SLOTS, frame_bits, SD_LINE_W,
                    frame_bits / SD_LINE_W, SD_SLOTS)
    m = M_VALUES[(value >> 1) & 7]
    t = T_VALUES[(value >> 4) & 3]
    p = 10 * t + 1
    k = m - p
    info_bits = m * k
    slots = (info_bits - OH_W) // CLIENT_W
    frame_bits = HDR_W + m * m
    cycles = frame_bits / HD_LINE_W
    return Mode(value, 0, m, t, p, k, m, info_bits, slots, info_bits - OH_W - CLIENT_W * slots,
                frame_bits, HD_LINE_W, cycles, int(cycles) - 2)


HD_MODES = tuple(mode_value(m, t) for m in M_VALUES for t in T_VALUES)
FRAME_LENGTHS = tuple(HDR_W + m * m for m in M_VALUES)


def mode_name(value: int) -> str:
    return mode_info(value).name if mode_valid(value) else f"invalid(0x{value:02x})"


# HEADER FIELDS
@dataclass(frozen=True)
class Fields:
    mfi: int
    mode: int
    chain_start: int = 0
    drain: int = 0
    next_mode: int | None = None
    reserved: int = 0

    @property
    def next(self) -> int:
        return self.mode if self.next_mode is None else self.next_mode


def fields_pack(f: Fields) -> int:
    return ((f.mfi & 0xFF) | ((f.mode & 0x3F) << 8) | ((f.chain_start & 1) << 14)
            | ((f.drain & 0xF) << 15) | ((f.next & 0x3F) << 19) | ((f.reserved & 0xFFFFF) << 25))


def fields_unpack(word: int) -> Fields:
    return Fields(mfi=word & 0xFF, mode=(word >> 8) & 0x3F, chain_start=(word >> 14) & 1,
                  drain=(word >> 15) & 0xF, next_mode=(word >> 19) & 0x3F,
                  reserved=(word >> 25) & 0xFFFFF)


# HEADER CODE
# Column s holds x^(62-s) mod g, so header bit 64+s lines up with column s.
_HDR_COLUMNS = _power_remainders(HDR_GEN_POLY, 63)[::-1].copy()
_HDR_H = ((_HDR_COLUMNS[None, :] >> np.arange(HDR_PARITY_W)[:, None]) & 1).astype(np.uint8)


def header_parity(word: int) -> int:
    message = 0
    for k in range(FIELD_W):
        message |= ((word >> k) & 1) << (FIELD_W - 1 - k)
    return _gf2_mod(message << HDR_PARITY_W, HDR_GEN_POLY)


def header_encode(f: Fields | int) -> np.ndarray:
    word = fields_pack(f) if isinstance(f, Fields) else int(f)
    bits = np.zeros(HDR_W, dtype=np.uint8)
    bits[:ALIGN_W] = ALIGN_BITS
    bits[64:64 + FIELD_W] = int_to_bits(word, FIELD_W)
    rem = header_parity(word)
    bits[109:127] = int_to_bits(rem, HDR_PARITY_W)[::-1]
    bits[127] = bits[64:127].sum() & 1
    return bits


@lru_cache(maxsize=1)
def _header_table() -> np.ndarray:
    # Every pattern of up to three errors has its own syndrome because the code distance is 7.
    table = np.full(1 << HDR_PARITY_W, -1, dtype=np.int32)
    table[0] = 0
    cols = [int(c) for c in _HDR_COLUMNS]
    for weight in (1, 2, 3):
        for combo in itertools.combinations(range(63), weight):
            syndrome = 0
            code = 0
            for n, s in enumerate(combo):
                syndrome ^= cols[s]
                code |= (s + 1) << (6 * n)
            if table[syndrome] != -1:
                raise AssertionError("header code syndromes collide")
            table[syndrome] = code
    return table


@dataclass(frozen=True)
class HeaderResult:
    ok: bool
    fields: Fields | None
    corrected: int
    positions: tuple = ()


def header_decode(hbits: np.ndarray) -> HeaderResult:
    """Decode header bits 64..127 (hbits holds all 128 header bits)."""
    word = np.asarray(hbits[64:127], dtype=np.uint8)
    syndrome = int(bits_to_int((_HDR_H.astype(np.int64) @ word) & 1))
    code = int(_header_table()[syndrome])
    if code < 0:
        return HeaderResult(False, None, -1)
    positions = [((code >> (6 * n)) & 0x3F) - 1 for n in range(3) if (code >> (6 * n)) & 0x3F]
    overall = (int(word.sum()) + int(hbits[127])) & 1
    parity_error = overall ^ (len(positions) & 1)
    if len(positions) + parity_error > HDR_CORRECT:
        return HeaderResult(False, None, -1)
    fixed = word.copy()
    fixed[positions] ^= 1
    f = fields_unpack(bits_to_int(fixed[:FIELD_W]))
    return HeaderResult(True, f, len(positions) + parity_error,
                        tuple(64 + s for s in positions) + ((127,) if parity_error else ()))


# OVERHEAD
@dataclass(frozen=True)
class Overhead:
    count: int = 0
    count_copy1: int | None = None
    count_copy2: int | None = None
    remote_defect: int = 0
    remote_uncorrectable: int = 0
    alarm_reserved: int = 0
    bip8: int = 0
    config_echo: int = 0
    user: int = 0
    reserved_nonzero: bool = False


def overhead_pack(o: Overhead) -> np.ndarray:
    c1 = o.count if o.count_copy1 is None else o.count_copy1
    c2 = o.count if o.count_copy2 is None else o.count_copy2
    value = ((o.count & 0xFF) | ((c1 & 0xFF) << 8) | ((c2 & 0xFF) << 16)
             | ((o.remote_defect & 1) << 24) | ((o.remote_uncorrectable & 1) << 25)
             | ((o.alarm_reserved & 0x3F) << 26) | ((o.bip8 & 0xFF) << 32)
             | ((o.config_echo & 0xFF) << 40) | ((o.user & 0xFFFF_FFFF) << 48))
    return int_to_bits(value, OH_W)


def overhead_unpack(bits: np.ndarray) -> Overhead:
    value = bits_to_int(bits[:80])
    return Overhead(count=value & 0xFF, count_copy1=(value >> 8) & 0xFF,
                    count_copy2=(value >> 16) & 0xFF, remote_defect=(value >> 24) & 1,
                    remote_uncorrectable=(value >> 25) & 1, alarm_reserved=(value >> 26) & 0x3F,
                    bip8=(value >> 32) & 0xFF, config_echo=(value >> 40) & 0xFF,
                    user=(value >> 48) & 0xFFFF_FFFF, reserved_nonzero=bool(bits[80:OH_W].any()))


def count_majority(o: Overhead, mode: int) -> int:
    a, b, c = o.count, o.count_copy1, o.count_copy2
    value = (a & b) | (a & c) | (b & c)
    return 0 if value > mode_info(mode).count_max else value


def config_echo(mode: int, prbs: bool) -> int:
    return (mode & 0x3F) | (int(bool(prbs)) << 6)


# SCRAMBLER AND PRBS
@lru_cache(maxsize=1)
def _scrambler_master() -> np.ndarray:
    longest = max(mode_info(v).info_bits for v in HD_MODES + (SD_MODE,))
    seq = lfsr_sequence(longest, SCR_LEN, SCR_TAP)
    seq.flags.writeable = False
    return seq


@lru_cache(maxsize=None)
def scrambler(mode: int) -> np.ndarray:
    return _scrambler_master()[:mode_info(mode).info_bits]


class Prbs31:
    def __init__(self) -> None:
        self._seq = np.zeros(1 << 16, dtype=np.uint8)
        self._seq[:PRBS_LEN] = 1
        self._filled = PRBS_LEN
        self.position = 0

    def _ensure(self, length: int) -> None:
        if length <= self._filled:
            return
        if length > self._seq.size:
            grown = np.zeros(max(length, 2 * self._seq.size), dtype=np.uint8)
            grown[:self._filled] = self._seq[:self._filled]
            self._seq = grown
        _lfsr_extend(self._seq, self._filled, length, PRBS_LEN, PRBS_TAP)
        self._filled = length

    def bits(self, start: int, length: int) -> np.ndarray:
        self._ensure(start + length)
        return self._seq[start:start + length].copy()

    def words(self, count: int) -> np.ndarray:
        out = self.bits(self.position, count * CLIENT_W).reshape(count, CLIENT_W)
        self.position += count * CLIENT_W
        return out


# SIGMA-DELTA SLOT MAP
def slot_map(slots: int, count: int) -> np.ndarray:
    j = np.arange(slots, dtype=np.int64)
    return ((j + 1) * count) // slots > (j * count) // slots


def bip8(slot_area: np.ndarray) -> int:
    # eight lanes at a time, as the bytes of 64-bit words
    words = np.ascontiguousarray(slot_area, dtype=np.uint8).reshape(-1, 8).view(np.uint64)
    lanes = np.bitwise_xor.reduce(words[:, 0]).reshape(1).view(np.uint8)
    return bits_to_int(lanes)


# HD STAIRCASE CODE
# The GF(2) products run as float32 matrix products, which are exact because no sum reaches 1,024.
# As int16 products they bypass BLAS and took 4 to 13 ms a block, against under 1 ms in float32.
# The scripts set one BLAS thread before NumPy loads, because threaded BLAS spins on a loaded
# machine and made these products 60 times slower.
@lru_cache(maxsize=None)
def _hd_matrices(m: int, t: int) -> tuple[np.ndarray, np.ndarray]:
    gen = HD_GEN_POLY[t]
    r = 10 * t
    k = m - r - 1
    rems = _power_remainders(gen, 2 * m - 1)
    exps = 2 * m - 2 - np.arange(m + k)
    a = ((rems[exps][None, :] >> (r - 1 - np.arange(r))[:, None]) & 1).astype(np.float32)
    return np.ascontiguousarray(a[:, :m].T), np.ascontiguousarray(a[:, m:].T)


def hd_encode(prev_block: np.ndarray | None, info: np.ndarray, m: int, t: int) -> np.ndarray:
    """Staircase block from its information bits (m x k) and the previous block."""
    r = 10 * t
    k = m - r - 1
    a_col, a_row = _hd_matrices(m, t)
    info = np.asarray(info, dtype=np.uint8).reshape(m, k)
    acc = info.astype(np.float32) @ a_row
    total = info.sum(axis=1, dtype=np.int32)
    if prev_block is not None:
        col = np.asarray(prev_block).T
        acc += col.astype(np.float32) @ a_col
        total += col.sum(axis=1, dtype=np.int32)
    parity = (acc.astype(np.int32) & 1).astype(np.uint8)
    block = np.empty((m, m), dtype=np.uint8)
    block[:, :k] = info
    block[:, k:m - 1] = parity
    block[:, m - 1] = (total + parity.sum(axis=1, dtype=np.int32)) & 1
    return block


def hd_components(prev_block: np.ndarray | None, block: np.ndarray) -> np.ndarray:
    m = block.shape[0]
    prev = np.zeros((m, m), np.uint8) if prev_block is None else prev_block
    return np.concatenate([prev.T, block], axis=1)


def hd_block_clean(prev_block: np.ndarray | None, block: np.ndarray, t: int) -> bool:
    m = block.shape[0]
    k = m - 10 * t - 1
    return bool(np.array_equal(hd_encode(prev_block, block[:, :k], m, t), block))


# SD PRODUCT CODE
@lru_cache(maxsize=1)
def _sd_matrix() -> np.ndarray:
    r = SD_N - 1 - SD_K
    rems = _power_remainders(SD_GEN_POLY, SD_N - 1)
    exps = SD_N - 2 - np.arange(SD_K)
    a = ((rems[exps][None, :] >> (r - 1 - np.arange(r))[:, None]) & 1).astype(np.float32)
    return np.ascontiguousarray(a.T)


def sd_encode(info: np.ndarray) -> np.ndarray:
    a = _sd_matrix()
    block = np.zeros((SD_N, SD_N), dtype=np.uint8)
    block[:SD_K, :SD_K] = np.asarray(info, dtype=np.uint8).reshape(SD_K, SD_K)
    rows = (block[:SD_K, :SD_K].astype(np.float32) @ a).astype(np.int32)
    block[:SD_K, SD_K:SD_N - 1] = rows & 1
    block[:SD_K, SD_N - 1] = block[:SD_K, :SD_N - 1].sum(axis=1) & 1
    cols = (block[:SD_K, :].T.astype(np.float32) @ a).astype(np.int32)
    block[SD_K:SD_N - 1, :] = (cols & 1).T
    block[SD_N - 1, :] = block[:SD_N - 1, :].sum(axis=0) & 1
    return block


# INFORMATION BITS
def info_from_block(block: np.ndarray, mode: int) -> np.ndarray:
    md = mode_info(mode)
    return block[:md.info_rows, :md.info_cols].reshape(-1)


def frame_block(frame_bits: np.ndarray, mode: int) -> np.ndarray:
    md = mode_info(mode)
    return np.asarray(frame_bits[HDR_W:md.frame_bits]).reshape(md.m, md.m)


# FRAME BUILDER
@dataclass
class Frame:
    bits: np.ndarray
    block: np.ndarray
    fields: Fields
    overhead: Overhead
    bip: int
    words: np.ndarray


def build_frame(fields: Fields, count: int, words: np.ndarray | None, *, prev_block=None,
                remote_defect=0, remote_uncorrectable=0, user=0, bip_previous=0, prbs=False,
                echo=None) -> Frame:
    md = mode_info(fields.mode)
    if not 0 <= count <= md.slots:
        raise ValueError(f"payload count {count} outside 0..{md.slots}")
    words = np.zeros((0, CLIENT_W), np.uint8) if words is None else np.asarray(words, np.uint8)
    if words.shape != (count, CLIENT_W):
        raise ValueError(f"need {count} client words, got {words.shape}")
    oh = Overhead(count=count, remote_defect=remote_defect,
                  remote_uncorrectable=remote_uncorrectable, bip8=bip_previous,
                  config_echo=config_echo(fields.mode, prbs) if echo is None else echo, user=user)
    info = np.zeros(md.info_bits, dtype=np.uint8)
    info[:OH_W] = overhead_pack(oh)
    slot_area = info[OH_W:OH_W + CLIENT_W * md.slots]
    slot_area.reshape(md.slots, CLIENT_W)[slot_map(md.slots, count)] = words
    bip = bip8(slot_area)
    info ^= scrambler(fields.mode)
    if md.is_sd:
        block = sd_encode(info)
    else:
        prev = None if fields.chain_start else prev_block
        block = hd_encode(prev, info.reshape(md.m, md.info_cols), md.m, md.t)
    bits = np.concatenate([header_encode(fields), block.reshape(-1)])
    return Frame(bits, block, fields, oh, bip, words)


def frame_info(frame_bits: np.ndarray, mode: int) -> np.ndarray:
    """Descrambled information bits of a frame."""
    return info_from_block(frame_block(frame_bits, mode), mode) ^ scrambler(mode)


def extract_payload(info: np.ndarray, mode: int, count: int) -> np.ndarray:
    md = mode_info(mode)
    slots = info[OH_W:OH_W + CLIENT_W * md.slots].reshape(md.slots, CLIENT_W)
    return slots[slot_map(md.slots, count)]


# TRANSMITTER
class Transmitter:
    """Frame sequence of one transmit path from reset."""

    def __init__(self) -> None:
        self.reset()

    def reset(self) -> None:
        self.mfi = 0
        self.prev_block = None
        self.prev_mode = None
        self.prev_drain = 0
        self.bip = 0
        self.prbs = Prbs31()

    def frame(self, mode: int, count: int = 0, words=None, *, prbs=False, drain=0,
              next_mode=None, user=0, remote_defect=0, remote_uncorrectable=0,
              echo=None) -> Frame:
        chain_start = int(self.prev_mode is None or self.prev_mode != mode or self.prev_drain == 1)
        if prbs and words is None:
            words = self.prbs.words(count)
        f = Fields(self.mfi, mode, chain_start, drain, mode if next_mode is None else next_mode)
        fr = build_frame(f, count, words, prev_block=self.prev_block, remote_defect=remote_defect,
                         remote_uncorrectable=remote_uncorrectable, user=user,
                         bip_previous=self.bip, prbs=prbs, echo=echo)
        self.mfi = (self.mfi + 1) % MFI_MOD
        self.prev_block = fr.block
        self.prev_mode = mode
        self.prev_drain = drain
        self.bip = fr.bip
        return fr


def client_words(start: int, count: int, seed: int = 1) -> np.ndarray:
    """Recognizable client words: the word index in bits 31:0 and seeded noise above."""
    out = np.random.default_rng([seed, start]).integers(0, 2, (count, CLIENT_W), dtype=np.uint8)
    index = np.arange(start, start + count, dtype=np.uint64)
    out[:, :32] = ((index[:, None] >> np.arange(32, dtype=np.uint64)) & 1).astype(np.uint8)
    return out


# LINE WORDS AND HEX FILES
def pack_line(bits: np.ndarray, width: int = HD_LINE_W) -> np.ndarray:
    n = -(-len(bits) // width)
    out = np.zeros(n * width, dtype=np.uint8)
    out[:len(bits)] = bits
    return out.reshape(n, width)


def bits_to_hex(rows: np.ndarray) -> list[str]:
    rows = np.atleast_2d(rows)
    packed = np.packbits(rows[:, ::-1], axis=1, bitorder="big")
    return [r.tobytes().hex() for r in packed]


def _is_hex(text: str) -> bool:
    try:
        bytes.fromhex(text)
    except ValueError:
        return False
    return True


def hex_to_bits(lines: list[str], width: int) -> np.ndarray:
    if not lines:
        return np.zeros((0, width), dtype=np.uint8)
    digits = width // 4
    for n, line in enumerate(lines):
        if len(line) != digits:
            raise ValueError(f"word {n + 1}: {len(line)} hex digits, expected {digits}")
    try:
        raw = bytes.fromhex("".join(lines))
    except ValueError:
        bad = next(n for n, line in enumerate(lines) if not _is_hex(line))
        raise ValueError(f"word {bad + 1} holds digits that are not hex (x or z bits?)") from None
    raw = np.frombuffer(raw, dtype=np.uint8).reshape(len(lines), -1)
    return np.unpackbits(raw, axis=1, bitorder="big")[:, ::-1].copy()


def read_hex_lines(path) -> list[str]:
    out = []
    with open(path) as fh:
        for line in fh:
            s = line.strip()
            if s and not s.startswith("//") and not s.startswith("#"):
                out.append(s)
    return out


def read_line_file(path, width: int | None = None) -> tuple[np.ndarray, np.ndarray]:
    """Line words and a valid flag per cycle ('-' lines are cycles with valid low)."""
    lines = read_hex_lines(path)
    valid = np.array([s != "-" for s in lines], dtype=bool)
    words = [s for s in lines if s != "-"]
    if width is None:
        width = 4 * len(words[0]) if words else HD_LINE_W
    return hex_to_bits(words, width), valid


def write_line_file(path, rows: np.ndarray, comment: str | None = None,
                    invalid_before: dict[int, int] | None = None) -> None:
    hexes = bits_to_hex(rows)
    invalid_before = invalid_before or {}
    with open(path, "w") as fh:
        if comment:
            fh.write(f"// {comment}\n")
        for n, h in enumerate(hexes):
            fh.write("-\n" * invalid_before.get(n, 0))
            fh.write(h + "\n")


def read_client_file(path, with_user: bool = False):
    words, users = [], []
    for s in read_hex_lines(path):
        parts = s.split()
        words.append(parts[0])
        users.append(int(parts[1]) if len(parts) > 1 else 0)
    bits = hex_to_bits(words, CLIENT_W)
    return (bits, np.array(users, dtype=np.uint8)) if with_user else bits


def write_client_file(path, words: np.ndarray, users=None, comment: str | None = None) -> None:
    with open(path, "w") as fh:
        if comment:
            fh.write(f"// {comment}\n")
        for n, h in enumerate(bits_to_hex(words) if len(words) else []):
            fh.write(h if users is None else f"{h} {int(users[n])}")
            fh.write("\n")


# CHANNEL
def rotate(bits: np.ndarray, degrees: int) -> np.ndarray:
    """Carrier rotation, (I, Q) -> (NOT Q, I) per 90 degrees on bits 2k, 2k+1."""
    out = np.array(bits, dtype=np.uint8, copy=True)
    n = len(out) & ~1
    for _ in range((degrees // 90) % 4):
        i = out[0:n:2].copy()
        out[0:n:2] = 1 - out[1:n:2]
        out[1:n:2] = i
    return out


def derotate(bits: np.ndarray, degrees: int) -> np.ndarray:
    """Receive derotation: 90 takes (I, Q) = (Q_rx, NOT I_rx), 180 and 270 invert as well."""
    out = np.array(bits, dtype=np.uint8, copy=True)
    n = len(out) & ~1
    if degrees in (90, 270):
        i = out[0:n:2].copy()
        out[0:n:2] = out[1:n:2]
        out[1:n:2] = 1 - i
    if degrees in (180, 270):
        out ^= 1
    return out


def add_errors(bits: np.ndarray, rate: float, rng: np.random.Generator) -> tuple[np.ndarray, int]:
    flips = (rng.random(len(bits)) < rate).astype(np.uint8)
    return bits ^ flips, int(flips.sum())


def bit_slip(bits: np.ndarray, position: int, n: int, rng: np.random.Generator) -> np.ndarray:
    """Insert n bits at position (n > 0) or delete -n bits from it (n < 0)."""
    if n >= 0:
        return np.concatenate([bits[:position], rng.integers(0, 2, n, dtype=np.uint8),
                               bits[position:]])
    return np.concatenate([bits[:position], bits[position - n:]])


def start_offset(bits: np.ndarray, n: int, rng: np.random.Generator) -> np.ndarray:
    return np.concatenate([rng.integers(0, 2, n, dtype=np.uint8), bits])


# RECEIVE ALIGNMENT
ROTATIONS = (0, 90, 180, 270)


def _part_values(stream: np.ndarray, start: int, n: int) -> np.ndarray:
    seg = stream[start:start + n + 15].astype(np.uint32)
    v = np.zeros(n, dtype=np.uint32)
    for i in range(16):
        v |= seg[i:i + n] << np.uint32(i)
    return v


def hunt(streams: dict[int, np.ndarray], start: int, chunk: int = 1 << 16):
    """First position at or after start where two of the four 16-bit parts match."""
    total = len(streams[0])
    p = max(start, 0)
    while p + ALIGN_W <= total:
        n = min(chunk, total - ALIGN_W + 1 - p)
        best = None
        for base in (0, 90):
            v = _part_values(streams[base], p, n + 48)
            parts = [v[16 * q:16 * q + n] for q in range(4)]
            for inverse in (0, 1):
                mask = 0xFFFF if inverse else 0
                hits = sum((parts[q] == (ALIGN_PARTS[q] ^ mask)).astype(np.int8) for q in range(4))
                found = np.flatnonzero(hits >= 2)
                if found.size:
                    cand = (int(found[0]), base + 180 * inverse)
                    if best is None or cand < best:
                        best = cand
        if best is not None:
            return p + best[0], best[1]
        p += n
    return None


def align_errors(derotated: np.ndarray, position: int) -> int | None:
    if position < 0 or position + ALIGN_W > len(derotated):
        return None
    return hamming(derotated[position:position + ALIGN_W], ALIGN_BITS)


# RECEIVER
@dataclass
class RxFrame:
    position: int
    rotation: int
    align_errors: int
    bad_run: int
    header_ok: bool
    header_corrected: int
    fields: Fields | None
    decoded: Fields | None
    frame_bits: int
    header_error: bool = False
    new_pairing: bool = False
    mode_run: int = 0  # mode switches before this frame
    count: int = 0
    words: np.ndarray | None = None
    overhead: Overhead | None = None
    bip: int | None = None
    clean: bool | None = None
    status: str = "delivered"
    reason: str = ""


@dataclass
class RxResult:
    frames: list[RxFrame] = field(default_factory=list)
    events: list[tuple] = field(default_factory=list)
    counters: dict[str, int | None] = field(default_factory=dict)

    def expected(self):
        """Delivered words in order, with the word indices at which unknown words may appear."""
        words, gaps = [], []
        for f in self.frames:
            if f.status == "delivered":
                if f.count:
                    words.append(f.words)
            elif f.status == "garbage":
                total = sum(len(w) for w in words)
                if not gaps or gaps[-1] != total:
                    gaps.append(total)
        out = np.concatenate(words) if words else np.zeros((0, CLIENT_W), np.uint8)
        return out, gaps


def next_word(bit: int, width: int = HD_LINE_W) -> int:
    """First bit of the line word after the one that holds the given bit."""
    return (bit // width + 1) * width


class Receiver:
    """Receive path at transaction level: aligner, header tracking and payload extraction.

    Frames whose delivery the specification leaves open are marked 'uncertain', frames
    that need the HD decoder (nonzero syndromes) 'garbage', old-mode blocks that a switch
    without an agreed countdown finds in the smallest window 'discarded', and a frame cut
    off by the end of the stream 'incomplete'. The bip_err counter is None when a comparison
    needs the HD decoder.
    """

    def __init__(self, tol: int = RX_TOL_DEFAULT) -> None:
        self.tol = tol

    def run(self, bits: np.ndarray) -> RxResult:
        bits = np.asarray(bits, dtype=np.uint8)
        res = RxResult(counters=dict(hdr_err=0, lof=0, lom=0, bip_err=0, sync=0, mode_change=0))
        streams = {0: bits, 90: derotate(bits, 90)}
        derot = {}
        total = len(bits)
        start = 0
        last_loss = None
        while True:
            found = hunt(streams, start)
            if found is None:
                break
            p, rot = found
            res.events.append(("hunt", p, rot))
            if rot not in derot:
                derot[rot] = derotate(bits, rot)
            d = derot[rot]
            lock = None
            end_of_stream = False
            for length in FRAME_LENGTHS:
                e = align_errors(d, p + length)
                if e is None:
                    end_of_stream = True
                    break
                if e <= self.tol:
                    lock = (p + length, length)
                    break
            if lock is None:
                if end_of_stream:
                    break
                res.events.append(("presync_fail", p, rot))
                start = next_word(p + FRAME_LENGTHS[-1] + ALIGN_W - 1)
                continue
            res.counters["sync"] += 1
            res.events.append(("sync", lock[0], rot, lock[1]))
            loss_at = self._sync(d, lock[0], lock[1], rot, res, last_loss)
            if loss_at is None:
                break
            last_loss = loss_at
            start = next_word(loss_at + ALIGN_W - 1)
        self._mark_windows(res, total)
        return res

    @staticmethod
    def _predict(prev: Fields | None, switch: int | None) -> Fields | None:
        if prev is None:
            return None
        mfi = (prev.mfi + 1) % MFI_MOD
        if prev.drain == 1 and switch is not None:
            return Fields(mfi, switch, 1, 0, switch)
        if prev.drain > 1:
            return Fields(mfi, prev.mode, 0, prev.drain - 1, prev.next)
        return Fields(mfi, prev.mode, 0, 0, prev.mode)

    @staticmethod
    def _header_problem(decoded: Fields, predicted: Fields | None, in_use: int) -> str:
        if not mode_valid(decoded.mode):
            return "invalid mode"
        md = mode_info(decoded.mode)
        if md.is_sd:
            return "SD mode on the HD line"
        if md.frame_bits != in_use:
            return "m differs from the frame length in use"
        if predicted is not None and decoded.mode != predicted.mode:
            return "mode differs from the receive mode"
        return ""

    @staticmethod
    def _single_drain_switch(decoded: Fields, predicted: Fields, next_mode: int,
                             in_use: int) -> bool:
        # With one decoded drain header, the first new header must confirm the switch itself.
        if decoded.mode != next_mode or not mode_valid(next_mode):
            return False
        md = mode_info(next_mode)
        return (not md.is_sd and md.frame_bits == in_use and decoded.mode != predicted.mode
                and decoded.chain_start == 1 and decoded.mfi == predicted.mfi)

    @staticmethod
    def _discard_old_blocks(before: list[RxFrame], mode_run: int) -> None:
        # Every W discards the last RX_WINDOW_MIN old blocks, and a larger W up to
        # RX_WINDOW_MAX, so only the nearest ones are known to be discarded.
        old = [f for f in before if f.fields is not None and f.mode_run == mode_run]
        for k, f in enumerate(reversed(old[-RX_WINDOW_MAX:]), start=1):
            if k <= RX_WINDOW_MIN:
                f.status, f.reason = "discarded", "old-mode block in the window at a switch"
            elif f.status == "delivered" and f.count:
                f.status, f.reason = "uncertain", "output at a switch depends on the window size"

    @staticmethod
    def _compare_bip(before: RxFrame | None, fr: RxFrame, res: RxResult) -> None:
        # only a frame that pairs with the one before it is compared
        if before is None or before.header_error or fr.header_error or before.fields is None:
            return
        if (fr.fields.chain_start or fr.new_pairing or fr.fields.mode != before.fields.mode
                or fr.fields.mfi != (before.fields.mfi + 1) % MFI_MOD):
            return
        if res.counters["bip_err"] is None:
            return
        if not (before.clean and fr.clean):
            res.counters["bip_err"] = None
            return
        res.counters["bip_err"] += bin((fr.overhead.bip8 ^ before.bip) & 0xFF).count("1")

    def _sync(self, d, position, length, rot, res, last_loss):
        total = len(d)
        bad = 0
        first = True
        rx_mode = None
        prev = None
        prev_frame = None
        switch = None
        drain_seen = []
        jump = None
        other = None  # (frame number, fields) of a decoded header that carries another mode
        run_start = len(res.frames)

        # An alignment word that straddles two line words has passed with the word before.
        if position // HD_LINE_W != (position + ALIGN_W - 1) // HD_LINE_W:
            res.events.append(("lock_frame_passed", position))
            position += length
            first = False
        while position + ALIGN_W <= total:
            e = align_errors(d, position)
            if not first:
                bad = bad + 1 if e > self.tol else 0
            first = False
            if bad == LOSS_BAD_WORDS:
                res.counters["lof"] += 1
                res.events.append(("loss", position))
                if position + length <= total:
                    res.frames.append(RxFrame(position, rot, e, bad, False, -1, None, None,
                                              length, status="uncertain", reason="loss",
                                              mode_run=res.counters["mode_change"]))
                return position
            if position + HDR_W > total:
                break
            hdr = header_decode(d[position:position + HDR_W])
            fr = RxFrame(position, rot, e, bad, hdr.ok, hdr.corrected, None, hdr.fields, length,
                         mode_run=res.counters["mode_change"])
            number = len(res.frames)

            # HEADER TRACKING
            predicted = self._predict(prev, switch)
            in_use = length if predicted is None else mode_info(predicted.mode).frame_bits
            decoded = hdr.fields
            if (hdr.ok and switch is None and prev is not None and prev.drain == 1
                    and len(drain_seen) == 1
                    and self._single_drain_switch(decoded, predicted, drain_seen[0][2], in_use)):
                switch = drain_seen[0][2]
                predicted = self._predict(prev, switch)
                res.events.append(("mode_one_drain", position, switch))
            problem = self._header_problem(decoded, predicted, in_use) if hdr.ok else "no decode"
            adjacent = False
            if problem == "mode differs from the receive mode":
                adjacent = (other is not None and other[0] == number - 1
                            and other[1].mode == decoded.mode
                            and decoded.mfi == (other[1].mfi + 1) % MFI_MOD)
                other = None if adjacent else (number, decoded)
            if problem and not adjacent:
                decoded = None
                fr.header_error = True
                res.counters["hdr_err"] += 1
                res.events.append(("hdr_err", position, problem))
                fields = predicted
            else:
                fields = decoded
                if adjacent:
                    # its own index and chain_start stand, and it never pairs with the frame before
                    fr.new_pairing = True
                    jump = None
                    res.events.append(("mode_adjacent", position, decoded.mode))
                elif predicted is not None and decoded.mfi != predicted.mfi:
                    res.counters["lom"] += 1
                    res.events.append(("lom", position, decoded.mfi, predicted.mfi))
                    if jump is not None and decoded.mfi == (jump[1] + number - jump[0]) % MFI_MOD:
                        fr.new_pairing = True
                        jump = None
                        res.events.append(("jump", position, decoded.mfi))
                    else:
                        jump = (number, decoded.mfi)
                        fields = replace(decoded, mfi=predicted.mfi)
                elif predicted is not None:
                    jump = None
                if decoded.drain:
                    if prev is None or prev.drain == 0:
                        drain_seen = []
                    drain_seen.append((number, decoded.drain, decoded.next))
                    if len(drain_seen) >= 2:
                        (i0, d0, n0), (i1, d1, n1) = drain_seen[-2:]
                        if n0 == n1 and d0 - d1 == i1 - i0:
                            switch = n1
            if rx_mode is None and decoded is not None:
                rx_mode = decoded.mode
                res.events.append(("mode", position, rx_mode))
            fr.fields = fields
            if fields is None:
                fr.status, fr.reason = "uncertain", "mode unknown"
                res.frames.append(fr)
                prev_frame = fr
                position += length
                continue
            if fields.mode != rx_mode:
                if adjacent:
                    self._discard_old_blocks(res.frames[run_start:], res.counters["mode_change"])
                res.counters["mode_change"] += 1
                res.events.append(("mode_change", position, rx_mode, fields.mode))
                rx_mode = fields.mode
                switch = None
                drain_seen = []
                other = None
                length = mode_info(rx_mode).frame_bits
            fr.mode_run = res.counters["mode_change"]
            fr.frame_bits = length
            if position + length > total:
                fr.status, fr.reason = "incomplete", "frame runs past the end of the stream"
                res.frames.append(fr)
                break

            # PAYLOAD
            fbits = d[position:position + length]
            md = mode_info(rx_mode)
            info = frame_info(fbits, rx_mode)
            fr.overhead = overhead_unpack(info[:OH_W])
            fr.count = count_majority(fr.overhead, rx_mode)
            fr.words = extract_payload(info, rx_mode, fr.count)
            fr.bip = bip8(info[OH_W:OH_W + CLIENT_W * md.slots])
            block = frame_block(fbits, rx_mode)
            if md.is_sd:
                fr.clean = bool(np.array_equal(sd_encode(info_from_block(block, rx_mode)), block))
            elif fields.chain_start:
                fr.clean = hd_block_clean(None, block, md.t)
            elif position - length >= 0:
                before = d[position - length + HDR_W:position].reshape(md.m, md.m)
                fr.clean = hd_block_clean(before, block, md.t)
            if fr.clean is None:
                fr.status, fr.reason = "uncertain", "predecessor not received"
            elif not fr.clean:
                fr.status, fr.reason = "garbage", "nonzero syndromes"
            if last_loss is not None and position < last_loss + (RX_WINDOW_MAX + 3) * length:
                if fr.status == "delivered":
                    fr.status, fr.reason = "uncertain", "window restart after loss"
            self._compare_bip(prev_frame, fr, res)
            res.frames.append(fr)
            prev = fields
            prev_frame = fr
            position += length
        return None

    def _mark_windows(self, res: RxResult, total: int) -> None:
        frames = res.frames
        for n, f in enumerate(frames):
            if f.status != "garbage" and not (f.status == "discarded" and f.clean is False):
                continue
            for g in frames[max(0, n - RX_WINDOW_MAX):n + RX_WINDOW_MAX + 1]:
                near = abs(f.position - g.position) <= (RX_WINDOW_MAX + 1) * g.frame_bits
                if g.status == "delivered" and near and g.mode_run == f.mode_run:
                    g.status, g.reason = "uncertain", "window shared with a corrupt block"
        for f in frames:
            if f.status == "delivered" and f.position + (RX_WINDOW_MAX + 2) * f.frame_bits > total:
                f.status, f.reason = "uncertain", "too close to the end of the stream"


def receive(bits: np.ndarray, tol: int = RX_TOL_DEFAULT) -> RxResult:
    return Receiver(tol).run(bits)
