#!/usr/bin/env python3
"""Bit-exact transaction-level reference model of Kecskemet-LRP."""

import argparse
import math
import sys
from dataclasses import dataclass, field, replace

import numpy as np

# Geometry
LANES = 16
BINS = 2048
WORDS = BINS // 4
BLOCKS = 32
BLOCK_BINS = 64
CNT_MAX = 4095
SPAN_MAX = 4095
FRAME_MOD = 1 << 16
C_MAX = 0xFFFFF
Y_MAX = (1 << 24) - 1
RANGE_MAX = (1 << 20) - 1
WINDOW_HALF = 32
CANDS = 8
SLOTS = 4
INIT_CYCLES = 512
BANK_READ_LATENCY = 2
RECORD_BEATS = 5
RUN_MAX = 65535

# Classes
CLASS_NONE = 0
CLASS_HARD = 1
CLASS_UNCERTAIN = 2
CLASS_SOFT = 3
CLASS_RANK = {CLASS_HARD: 2, CLASS_UNCERTAIN: 1, CLASS_SOFT: 0}

# Drop reasons
DROP_PARITY = 0
DROP_WINDOW = 1
DROP_HOT = 2

# NO_PREV is reported the same way in both builds. Set to False to report 0 when
# WEATHER_EN is 0 instead.
NO_PREV_IN_MINIMAL = True

# Record fields: name, low bit, width
STATUS_FIELDS = [
    ("FRAME", 0, 16),
    ("PIXEL", 16, 4),
    ("ECHOES", 20, 3),
    ("OVERFLOW", 23, 1),
    ("AMBIENT", 24, 12),
    ("DROPS", 36, 12),
    ("SUPPRESSED", 48, 4),
    ("OVERRUN", 52, 1),
    ("HOT", 53, 1),
    ("PILEUP", 54, 1),
    ("REPEAT", 55, 1),
    ("SKIP", 56, 1),
    ("ID_ERROR", 57, 1),
    ("LONG", 58, 1),
    ("SHORT", 59, 1),
    ("NO_PREV", 60, 1),
]
ECHO_FIELDS = [
    ("RANGE", 0, 20),
    ("INTENSITY", 20, 16),
    ("WIDTH", 36, 6),
    ("RISE", 42, 6),
    ("CLASS", 48, 2),
    ("VALID", 50, 1),
    ("PROTECTED", 51, 1),
    ("CLAMP", 52, 1),
    ("BIN", 53, 11),
]


def field_mask(fields):
    mask = 0
    for _, lsb, width in fields:
        mask |= ((1 << width) - 1) << lsb
    return mask


STATUS_MASK = field_mask(STATUS_FIELDS)
ECHO_MASK = field_mask(ECHO_FIELDS)


def pack(fields, values):
    word = 0
    for name, lsb, width in fields:
        value = int(values.get(name, 0))
        if value < 0 or value >= (1 << width):
            raise ValueError(f"{name}={value} does not fit {width} bits")
        word |= value << lsb
    return word


def unpack(fields, word):
    out = {}
    for name, lsb, width in fields:
        out[name] = (word >> lsb) & ((1 << width) - 1)
    return out


# Arithmetic tables

def seed_entry(s):
    return ((1 << 24) // (129 + 2 * s) + 1) >> 1


SEED = [seed_entry(s) for s in range(64)]


def round_half_up(x):
    return int(math.floor(x + 0.5))


LM = [round_half_up(-math.log((64 + k) / 128.0) * 16777216.0) for k in range(65)]

RATIO_MAX = (1 << 24) - 1
RATIO_HALF = 1 << 23
V_ONE = 1 << 24
V_BITS = 24
LM_FRAC_BITS = 17
LM_FRAC_MASK = (1 << LM_FRAC_BITS) - 1
C_SHIFT = 20
GAIN_MAX = 255
GAIN_UNITY = 4
PARTIAL_MIN = 1
RECIP = [0] + [(1 << 16) // j for j in range(1, 64)]
SQRT_GAIN = [round_half_up(8.0 * math.sqrt(g)) for g in range(256)]
SEED_NP = np.array(SEED, dtype=np.int64)
LM_NP = np.array(LM, dtype=np.int64)


def isqrt(x):
    return math.isqrt(int(x))


def floor_log2(value):
    return int(value).bit_length() - 1


def reciprocal_scalar(d):
    """(p, X1) for 1 <= D < 2^16."""
    p = floor_log2(d)
    m = (d << 16) >> p
    s = (m >> 10) & 63
    x0 = SEED[s]
    e = (1 << 17) - ((m * x0) >> 16)
    return p, (x0 * e) >> 16


def log_scalar(h, d):
    """L = -ln(1 - h/D) in UQ5.24 for 1 <= h < D."""
    p, x1 = reciprocal_scalar(d)
    r = min(((h * x1) << 8) >> p, RATIO_MAX)
    if r < RATIO_HALF:
        v = V_ONE - r
    else:
        v = min((((d - h) * x1) << 8) >> p, RATIO_MAX)
    assert 1 <= v < V_ONE, (h, d, v)
    e = V_BITS - v.bit_length()
    mant = v << e
    k = (mant >> LM_FRAC_BITS) & 63
    f = mant & LM_FRAC_MASK
    return e * LM[0] + LM[k] - (((LM[k] - LM[k + 1]) * f) >> LM_FRAC_BITS)


def coates_scalar(h, d, n):
    """Corrected count c of one bin for 1 <= h < d (UQ16.4)."""
    return min((n * log_scalar(h, d)) >> C_SHIFT, C_MAX)


def reciprocal_array(d):
    """(p, X1) for arrays of 1 <= D < 2^16."""
    p = np.frexp(d.astype(np.float64))[1].astype(np.int64) - 1
    m = (d << 16) >> p
    x0 = SEED_NP[(m >> 10) & 63]
    e = (1 << 17) - ((m * x0) >> 16)
    return p, (x0 * e) >> 16


def log_array(h, d, p, x1):
    """L in UQ5.24 for arrays of 1 <= h < D, with (p, X1) of D."""
    r = np.minimum(((h * x1) << 8) >> p, RATIO_MAX)
    v = np.where(r < RATIO_HALF, V_ONE - r,
                 np.minimum((((d - h) * x1) << 8) >> p, RATIO_MAX))
    assert v.size == 0 or (v.min() >= 1 and v.max() < V_ONE)
    e = V_BITS - np.frexp(v.astype(np.float64))[1].astype(np.int64)
    mant = v << e
    k = (mant >> LM_FRAC_BITS) & 63
    f = mant & LM_FRAC_MASK
    return e * LM_NP[0] + LM_NP[k] - (((LM_NP[k] - LM_NP[k + 1]) * f) >> LM_FRAC_BITS)


def coates_array(h, d, n):
    """Corrected counts c for arrays of 1 <= h < D and N (UQ16.4)."""
    h = np.asarray(h, dtype=np.int64)
    d = np.asarray(d, dtype=np.int64)
    p, x1 = reciprocal_array(d)
    return np.minimum((np.asarray(n, dtype=np.int64) * log_array(h, d, p, x1)) >> C_SHIFT,
                      C_MAX)


# Registers

@dataclass(frozen=True)
class Params:
    shots_per_frame: int = 64
    listen_timeout: int = 700
    blank_end: int = 0
    range_limit: int = 2047
    hot_limit: int = 0
    skip_max: int = 4
    spad_count: int = 1
    pileup_dmin: int = 8
    taps: tuple = (1, 3, 3, 1)
    shift: int = 3
    thr_k: int = 0x40
    prom_k: int = 0x30
    keep_k: int = 0xC0
    min_height: int = 0x30
    noise_min: int = 0x10
    hard_width: int = 6
    soft_width: int = 12
    hard_ratio: int = 0x50
    soft_ratio: int = 0xA0
    near_bin: int = 333
    fog_k: int = 4
    range_scale: int = 38373
    range_offset: int = -8
    snap_pixel: int = 0
    snap_enable: int = 0
    base_half: int = 8


REG_CTRL = 0x000
REG_IRQ_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_FRAME_CFG = 0x040
REG_WINDOW = 0x044
REG_HOT_CFG = 0x048
REG_SHOT_CFG = 0x04C
REG_PILEUP_CFG = 0x050
REG_TAPS = 0x054
REG_FILTER = 0x058
REG_MIN_HEIGHT = 0x05C
REG_NOISE_MIN = 0x060
REG_CLASS_CFG = 0x064
REG_WEATHER_CFG = 0x068
REG_RANGE_CFG = 0x06C
REG_SNAP_CFG = 0x070
REG_DETECT_CFG = 0x074
READ_ONLY = {0x004, 0x008, 0x014, 0x018, 0x01C, 0x020, 0x024, 0x028, 0x02C, 0x030}


def is_drop_register(addr):
    if addr < 0x100:
        return False
    lane, offset = divmod(addr - 0x100, 32)
    return lane < LANES and offset < 4 * 5


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def apply_write(params, enable, addr, data, snapshot_en=True):
    """Return (params, enable, ok) after one completed APB write."""
    addr &= 0xFFC
    data &= 0xFFFFFFFF
    p = params
    if addr == REG_CTRL:
        return p, data & 1, True
    if addr in (REG_IRQ_STATUS, REG_IRQ_ENABLE):
        return p, enable, True
    if addr in READ_ONLY or is_drop_register(addr):
        return p, enable, False
    if addr == REG_FRAME_CFG:
        spf = data & 0x1FF
        if not 1 <= spf <= 400:
            return p, enable, False
        return replace(p, shots_per_frame=spf, listen_timeout=(data >> 16) & 0xFFFF), enable, True
    if addr == REG_WINDOW:
        return replace(p, blank_end=data & 0x7FF, range_limit=(data >> 16) & 0x7FF), enable, True
    if addr == REG_HOT_CFG:
        return replace(p, hot_limit=data & 0xFFFF), enable, True
    if addr == REG_SHOT_CFG:
        spad = (data >> 16) & 0x1F
        if not 1 <= spad <= 16:
            return p, enable, False
        return replace(p, skip_max=data & 0xFF, spad_count=spad), enable, True
    if addr == REG_PILEUP_CFG:
        return replace(p, pileup_dmin=data & 0xFFFF), enable, True
    if addr == REG_TAPS:
        taps = tuple((data >> (8 * k)) & 0xFF for k in range(4))
        return replace(p, taps=taps), enable, True
    if addr == REG_FILTER:
        return replace(p, shift=data & 0xF, thr_k=(data >> 8) & 0xFF,
                       prom_k=(data >> 16) & 0xFF, keep_k=(data >> 24) & 0xFF), enable, True
    if addr == REG_MIN_HEIGHT:
        return replace(p, min_height=data & 0xFFFFF), enable, True
    if addr == REG_NOISE_MIN:
        return replace(p, noise_min=data & 0xFFFFF), enable, True
    if addr == REG_CLASS_CFG:
        return replace(p, hard_width=data & 0x3F, soft_width=(data >> 8) & 0x3F,
                       hard_ratio=(data >> 16) & 0xFF, soft_ratio=(data >> 24) & 0xFF), enable, True
    if addr == REG_WEATHER_CFG:
        fog_k = (data >> 16) & 0x1F
        if not 1 <= fog_k <= 16:
            return p, enable, False
        return replace(p, near_bin=data & 0x7FF, fog_k=fog_k), enable, True
    if addr == REG_RANGE_CFG:
        return replace(p, range_scale=data & 0xFFFF,
                       range_offset=signed16(data >> 16)), enable, True
    if addr == REG_SNAP_CFG:
        if not snapshot_en:
            return p, enable, True
        return replace(p, snap_pixel=data & 0xF, snap_enable=(data >> 8) & 1), enable, True
    if addr == REG_DETECT_CFG:
        base_half = data & 0x3F
        if not 1 <= base_half <= 32:
            return p, enable, False
        return replace(p, base_half=base_half), enable, True
    return p, enable, False


# Scene file

@dataclass
class Scene:
    pileup_en: int = 1
    weather_en: int = 1
    snapshot_en: int = 1
    seed: int = 0
    test: str = ""
    resets: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    write_responses: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    settled: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    events: list = field(default_factory=list)
    objects: list = field(default_factory=list)
    held: list = field(default_factory=list)
    end: int = -1


def parse_scene(path):
    scene = Scene()
    last_edge = -1
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            try:
                if kind == "build":
                    scene.pileup_en, scene.weather_en, scene.snapshot_en = (
                        int(parts[1]), int(parts[2]), int(parts[3]))
                elif kind == "seed":
                    scene.seed = int(parts[1])
                elif kind == "test":
                    scene.test = " ".join(parts[1:])
                elif kind == "reset":
                    scene.resets.append((int(parts[1]), int(parts[2])))
                    last_edge = max(last_edge, int(parts[2]))
                elif kind == "apb":
                    edge = int(parts[1])
                    addr, data = int(parts[2], 16), int(parts[3], 16)
                    strobe = int(parts[4], 16) if len(parts) > 4 else 0xF
                    # a write with a strobe low changes nothing
                    if strobe == 0xF:
                        scene.apb.append((edge, addr, data))
                    if len(parts) > 5:
                        scene.write_responses.append((edge, addr, data, strobe, int(parts[5])))
                    last_edge = max(last_edge, edge)
                elif kind == "read":
                    edge = int(parts[1])
                    scene.reads.append((edge, int(parts[2], 16), int(parts[3], 16),
                                        int(parts[4])))
                    last_edge = max(last_edge, edge)
                elif kind == "settled":
                    scene.settled.append(int(parts[1]))
                elif kind == "strobe":
                    edge = int(parts[1])
                    scene.strobes.append((edge, int(parts[2])))
                    last_edge = max(last_edge, edge)
                elif kind == "event":
                    edge = int(parts[1])
                    scene.events.append((edge, int(parts[2]), int(parts[3]), int(parts[4])))
                    last_edge = max(last_edge, edge)
                elif kind == "object":
                    scene.objects.append((int(parts[1]), int(parts[2]), parts[3],
                                          float(parts[4]), float(parts[5])))
                elif kind == "held":
                    scene.held.append((int(parts[1]), int(parts[2])))
                elif kind == "end":
                    scene.end = int(parts[1])
                else:
                    raise ValueError(f"unknown line kind {kind!r}")
            except (IndexError, ValueError) as err:
                raise ValueError(f"{path}:{number}: {err}") from err
    if scene.end < 0:
        scene.end = last_edge
    return scene


# Event path and frame sequencing

def parity_error(time, parity):
    ones = bin(time & 0x7FFF).count("1") + (parity & 1)
    return ones & 1


@dataclass
class Frame:
    seq: int
    number: int
    open_edge: int
    params: Params
    epoch: int
    span: int = 1
    repeat: int = 0
    skip: int = 0
    id_error: int = 0
    long: int = 0
    short: int = 0
    last_strobe: int = 0
    close_edge: int = -1
    pending_drops: list = field(default_factory=lambda: [0] * LANES)
    fail_drops: list = field(default_factory=lambda: [0] * LANES)
    passed: list = field(default_factory=lambda: [0] * LANES)
    hot: list = field(default_factory=lambda: [0] * LANES)
    hot_count: list = field(default_factory=lambda: [0] * LANES)
    accepted: list = field(default_factory=list)
    hist_cache: object = None

    def drops(self, lane, dropped):
        total = self.pending_drops[lane] + self.fail_drops[lane]
        if dropped:
            total += self.passed[lane]
        return min(total, CNT_MAX)

    def hist(self):
        """Raw per-lane histogram of the frame as a bank frame, (16, 2048)."""
        if self.hist_cache is None:
            keys = np.array(self.accepted, dtype=np.int64)
            counts = np.bincount(keys, minlength=LANES * BINS).astype(np.int64)
            self.hist_cache = np.minimum(counts.reshape(LANES, BINS), CNT_MAX)
        return self.hist_cache


@dataclass
class Segment:
    reset_last: int
    init_edge: int
    frames: list = field(default_factory=list)
    end_edge: int = -1
    cut_by_reset: bool = False
    open_frame: object = None
    warnings: list = field(default_factory=list)
    held: list = field(default_factory=list)


class Replay:
    """Edge-by-edge replay of strobes, events and APB writes.

    A strobe behind a full run opens no frame while no bank is FREE. The replay cannot see the
    banks, so it needs dropped, a set of dropped frame sequence numbers per segment, and
    bank_free(segment, edge, seq), which says whether frame seq opening at edge finds a FREE
    bank. Without them every strobe opens its frame.
    """

    def __init__(self, scene, dropped=None, bank_free=None, run_max=None):
        self.scene = scene
        self.segments = []
        self.dropped = dropped
        self.bank_free = bank_free
        self.run_max = RUN_MAX if run_max is None else run_max

    def run(self):
        scene = self.scene
        items = []
        for edge, addr, data in scene.apb:
            items.append((edge, 2, (addr, data)))
        for edge, shot_id in scene.strobes:
            items.append((edge, 0, shot_id))
        for edge, lane, time, parity in scene.events:
            items.append((edge, 1, (lane, time, parity)))
        items.sort(key=lambda item: (item[0], item[1]))
        resets = sorted(scene.resets)
        if not resets or resets[0][0] > 0:
            self._start_segment(-1)
        reset_index = 0
        for edge, kind, payload in items:
            while reset_index < len(resets) and edge >= resets[reset_index][0]:
                first, last = resets[reset_index]
                if self.segments:
                    self._advance(first)
                    self._end_segment(first - 1, cut=True)
                self._start_segment(last)
                reset_index += 1
            if reset_index > 0 and resets[reset_index - 1][0] <= edge <= resets[reset_index - 1][1]:
                continue
            self._advance(edge)
            if kind == 0:
                self._strobe(edge, payload)
            elif kind == 1:
                self._event(edge, *payload)
            else:
                self._write(edge, *payload)
        while reset_index < len(resets) and resets[reset_index][0] <= scene.end:
            first, last = resets[reset_index]
            if self.segments:
                self._advance(first)
                self._end_segment(first - 1, cut=True)
            self._start_segment(last)
            reset_index += 1
        self._advance(scene.end)
        self._end_segment(scene.end, cut=False)
        return self.segments

    # segment state
    def _start_segment(self, reset_last):
        seg = Segment(reset_last=reset_last, init_edge=reset_last + 1 + INIT_CYCLES)
        self.segments.append(seg)
        self.seg = seg
        self.params = Params()
        self.enable = 0
        self.epoch = 0
        self.frame = None
        self.next_number = 0
        self.prev_id = None
        self.pending = [0] * LANES
        self.tail_run = 0

    def _end_segment(self, last_edge, cut):
        seg = self.seg
        seg.end_edge = last_edge
        seg.cut_by_reset = cut
        seg.open_frame = self.frame
        self.frame = None

    def _close(self, close_edge, short=0):
        frame = self.frame
        frame.close_edge = close_edge
        frame.short = short
        frame.long = int(frame.span > frame.params.shots_per_frame)
        self.frame = None

    def _advance(self, edge):
        frame = self.frame
        if frame is None:
            return
        prm = frame.params
        timeout = frame.last_strobe + max(prm.listen_timeout, 1)
        if frame.span >= prm.shots_per_frame and timeout <= edge:
            self._close(timeout)

    def _held(self, edge):
        if self.dropped is None or self.tail_run < self.run_max:
            return False
        index = len(self.segments) - 1
        return not self.bank_free(index, edge, len(self.seg.frames))

    def _open(self, edge, shot_id):
        if self._held(edge):
            self.seg.held.append(edge)
            self.prev_id = shot_id
            return
        frame = Frame(seq=len(self.seg.frames), number=self.next_number % FRAME_MOD,
                      open_edge=edge, params=self.params, epoch=self.epoch)
        if self.dropped is not None:
            dropped = self.dropped[len(self.segments) - 1]
            self.tail_run = self.tail_run + 1 if frame.seq in dropped else 0
        frame.last_strobe = edge
        frame.pending_drops = self.pending
        self.pending = [0] * LANES
        self.next_number += 1
        self.seg.frames.append(frame)
        self.frame = frame
        self.prev_id = shot_id
        if abs(edge - self.seg.init_edge) <= 16:
            self.seg.warnings.append(
                f"frame {frame.number} opens at edge {edge}, within 16 edges of the "
                f"assumed INIT_DONE edge {self.seg.init_edge}")

    def _strobe(self, edge, shot_id):
        frame = self.frame
        if frame is not None:
            prm = frame.params
            delta = (shot_id - self.prev_id) % 256
            self.prev_id = shot_id
            frame.last_strobe = edge
            is_skip = 2 <= delta <= prm.skip_max + 1
            if is_skip:
                frame.span = min(frame.span + delta - 1, SPAN_MAX)
                frame.skip = 1
            if frame.span >= prm.shots_per_frame:
                self._close(edge)
            else:
                frame.span = min(frame.span + 1, SPAN_MAX)
                if delta == 0:
                    frame.repeat = 1
                elif delta != 1 and not is_skip:
                    frame.id_error = 1
                return
        if self.enable and edge >= self.seg.init_edge:
            self._open(edge, shot_id)
        else:
            self.prev_id = shot_id
            if self.enable and edge >= self.seg.init_edge - 16:
                self.seg.warnings.append(
                    f"strobe at edge {edge} opens no frame, within 16 edges of the "
                    f"assumed INIT_DONE edge {self.seg.init_edge}")

    def _event(self, edge, lane, time, parity):
        frame = self.frame
        bin_index = (time >> 3) & 0xFFF
        if parity_error(time, parity):
            reason = DROP_PARITY
        elif frame is None or bin_index > 2047 or bin_index < frame.params.blank_end \
                or bin_index > frame.params.range_limit:
            reason = DROP_WINDOW
        else:
            reason = None
            prm = frame.params
            if frame.hot[lane]:
                reason = DROP_HOT
            else:
                frame.hot_count[lane] += 1
                if prm.hot_limit and frame.hot_count[lane] == prm.hot_limit + 1:
                    frame.hot[lane] = 1
                    reason = DROP_HOT
        if reason is None:
            frame.passed[lane] += 1
            frame.accepted.append(lane * BINS + bin_index)
        elif frame is None:
            self.pending[lane] += 1
        else:
            frame.fail_drops[lane] += 1

    def _write(self, edge, addr, data):
        old_enable = self.enable
        self.params, self.enable, _ = apply_write(self.params, self.enable, addr, data,
                                                  bool(self.scene.snapshot_en))
        if old_enable and not self.enable:
            self.epoch += 1
            if self.frame is not None:
                # A timeout due at the same edge wins, so the frame is not short
                self._advance(edge + 1)
            if self.frame is not None:
                self._close(edge + 1, short=1)


# Pixel processing

@dataclass
class Candidate:
    bin: int
    peak: int
    prominence: int
    baseline: int
    width: int
    rise: int
    area: int
    cls: int
    protected: int
    frac: int
    range: int
    clamp: int

    @property
    def intensity(self):
        return min(self.prominence, 65535)

    def key(self):
        return (-self.protected, -CLASS_RANK[self.cls], -self.peak, self.bin)


@dataclass
class PixelResult:
    c: np.ndarray
    y: np.ndarray
    floor: int
    noise: int
    threshold: int
    pileup: int
    cut_bin: int
    candidates: list

    @property
    def ambient(self):
        return min(self.floor, CNT_MAX)


def pass1_correct(h, n, prm, pileup_en):
    """Return (c, gain codes, pileup flag, first cut-off bin or BINS)."""
    h = np.asarray(h, dtype=np.int64)
    if not pileup_en:
        return h * 16, np.full(BINS, GAIN_UNITY, dtype=np.int64), 0, BINS
    s = np.concatenate(([0], np.cumsum(h)[:-1]))
    d = n - s
    cut = (d < prm.pileup_dmin) | ((h > 0) & (d <= h))
    cut_bin = int(np.argmax(cut)) if cut.any() else BINS
    live = np.arange(BINS) < cut_bin
    c = np.zeros(BINS, dtype=np.int64)
    gain = np.full(BINS, GAIN_MAX, dtype=np.int64)
    if live.any():
        dl = d[live]
        hl = h[live]
        p, x1 = reciprocal_array(dl)
        gain[live] = np.minimum((n * x1 + (1 << (p + 13))) >> (p + 14), GAIN_MAX)
        calc = hl > 0
        ln_value = log_array(hl[calc], dl[calc], p[calc], x1[calc])
        cl = np.zeros(hl.size, dtype=np.int64)
        cl[calc] = np.minimum((n * ln_value) >> C_SHIFT, C_MAX)
        c[live] = cl
    pileup = int(cut_bin < BINS)
    return c, gain, pileup, cut_bin


def noise_floor(c, prm, cut_bin):
    sums = c.reshape(BLOCKS, BLOCK_BINS).sum(axis=1)
    means = sums >> 6
    cut_block = cut_bin // BLOCK_BINS
    partial = cut_bin - BLOCK_BINS * cut_block
    selected = []
    for k in range(BLOCKS):
        first = BLOCK_BINS * k
        if not (first + BLOCK_BINS - 1 >= prm.blank_end and first <= prm.range_limit):
            continue
        if k < cut_block:
            selected.append(int(means[k]))
        elif k == cut_block and partial >= PARTIAL_MIN:
            selected.append((int(sums[k]) * RECIP[partial]) >> 16)
    if not selected:
        return 0
    selected.sort()
    return selected[len(selected) // 4]


def filter_y(c, prm):
    padded = np.concatenate(([0], np.asarray(c, dtype=np.int64), [0, 0]))
    w0, w1, w2, w3 = prm.taps
    total = w0 * padded[0:BINS] + w1 * padded[1:BINS + 1] + w2 * padded[2:BINS + 2] \
        + w3 * padded[3:BINS + 3]
    return np.minimum(total >> prm.shift, Y_MAX)


def measure(y, i, floor, noise, prm, gain_code=GAIN_UNITY):
    """Candidate at local maximum i, or None when the prominence test fails."""
    def yv(j):
        return int(y[j]) if 0 <= j < BINS else 0

    peak = yv(i)
    outside = WINDOW_HALF + 1
    a = i - outside
    for j in range(i - 1, i - outside, -1):
        if yv(j) > peak:
            a = j
            break
    z = i + outside
    for j in range(i + 1, i + outside):
        if yv(j) > peak:
            z = j
            break
    left_min = min(yv(j) for j in range(max(a, i - prm.base_half - 1) + 1, i))
    right_min = min(yv(j) for j in range(i + 1, min(z, i + prm.base_half + 1)))
    base = max(left_min, right_min)
    prom = peak - base
    noise = (noise * SQRT_GAIN[gain_code]) >> 4
    if 16 * prom < prm.prom_k * noise:
        return None

    half = (peak + base) >> 1
    lw = outside
    for j in range(i - 1, i - outside, -1):
        if yv(j) <= half:
            lw = i - j
            break
    rw = outside
    for j in range(i + 1, i + outside):
        if yv(j) <= half:
            rw = j - i
            break
    span = lw + rw - 1
    width = min(span, 63)
    area = (sum(yv(j) for j in range(i - lw + 1, i + rw)) - span * base) & 0xFFFFFFFF
    if width <= prm.hard_width and 16 * area <= prom * prm.hard_ratio and i > prm.near_bin:
        cls = CLASS_HARD
    elif width >= prm.soft_width or 16 * area >= prom * prm.soft_ratio or i <= prm.near_bin:
        cls = CLASS_SOFT
    else:
        cls = CLASS_UNCERTAIN
    protected = int(width <= prm.hard_width and peak > floor
                    and 16 * (peak - floor) > prm.keep_k * noise)
    frac = sub_bin(yv(i - 1), peak, yv(i + 1))
    rng, clamp = range_of(i, frac, prm)
    return Candidate(bin=i, peak=peak, prominence=prom, baseline=base, width=width, rise=lw,
                     area=area, cls=cls, protected=protected, frac=frac, range=rng,
                     clamp=clamp)


def sub_bin(left, peak, right):
    num = right - left
    den = 2 * (2 * peak - left - right)
    mag = (abs(num) * 256) // den
    d = -mag if num < 0 else mag
    return max(-128, min(128, d))


def range_of(i, frac, prm):
    pos = i * 256 + frac - 16 * prm.range_offset
    r = (pos * prm.range_scale) >> 15
    if r < 0:
        return 0, 1
    if r > RANGE_MAX:
        return RANGE_MAX, 1
    return r, 0


def process_pixel(h, span, prm, pileup_en):
    n = (min(span, SPAN_MAX) * prm.spad_count) & 0xFFFF
    c, gain, pileup, cut_bin = pass1_correct(h, n, prm, pileup_en)
    floor = noise_floor(c, prm, cut_bin)
    noise = isqrt(16 * max(floor, prm.noise_min))
    threshold = floor + max((prm.thr_k * noise) >> 4, prm.min_height)
    y = filter_y(c, prm)
    left = np.concatenate(([0], y[:-1]))
    right = np.concatenate((y[1:], [0]))
    maxima = np.nonzero((left < y) & (y >= right) & (y >= threshold))[0]
    cands = []
    for i in maxima:
        cand = measure(y, int(i), floor, noise, prm, int(gain[i]))
        if cand is not None:
            cands.append(cand)
    cands.sort(key=Candidate.key)
    return PixelResult(c=c, y=y, floor=floor, noise=noise, threshold=threshold, pileup=pileup,
                       cut_bin=cut_bin, candidates=cands[:CANDS])


# Frame processing and records

@dataclass
class Echo:
    cand: Candidate
    cls: int


@dataclass
class PixelRecord:
    echoes: list
    overflow: int
    suppressed: int
    fog: int = 0
    rain: int = 0


def weather(pixels, prev, has_prev, prm, weather_en):
    """Apply the fog and rain tests to one frame's candidate lists."""
    soft_bins = [[c.bin for c in cl if c.cls == CLASS_SOFT] for cl in pixels]
    out = []
    for pixel, cands in enumerate(pixels):
        survivors = []
        suppressed = fog_count = rain_count = 0
        for cand in cands:
            cls = cand.cls
            drop = False
            if cls == CLASS_SOFT:
                if weather_en:
                    holders = sum(1 for bins in soft_bins
                                  if any(abs(b - cand.bin) <= 2 for b in bins))
                    fog = holders >= prm.fog_k
                    rain = (not fog and has_prev
                            and not any(abs(b - cand.bin) <= 2 for b in prev[pixel]))
                    if (fog or rain) and not cand.protected:
                        drop = True
                        fog_count += int(fog)
                        rain_count += int(rain)
                    elif not fog and not rain and not has_prev:
                        cls = CLASS_UNCERTAIN
                elif not cand.protected:
                    drop = True
            if drop:
                suppressed += 1
            else:
                survivors.append(Echo(cand, cls))
        overflow = int(len(survivors) > SLOTS)
        slots = survivors[:SLOTS]
        slots = sorted(slots, key=lambda echo: echo.cand.range)
        out.append(PixelRecord(echoes=slots, overflow=overflow, suppressed=suppressed,
                               fog=fog_count, rain=rain_count))
    return out


def status_beat(frame, pixel, values):
    base = {"FRAME": frame.number, "PIXEL": pixel}
    base.update(values)
    return pack(STATUS_FIELDS, base)


def echo_beat(echo):
    cand = echo.cand
    return pack(ECHO_FIELDS, {
        "RANGE": cand.range, "INTENSITY": cand.intensity, "WIDTH": cand.width,
        "RISE": cand.rise, "CLASS": echo.cls, "VALID": 1, "PROTECTED": cand.protected,
        "CLAMP": cand.clamp, "BIN": cand.bin})


@dataclass
class FrameResult:
    frame: Frame
    dropped: bool
    records: list
    pixels: list = None
    pixel_records: list = None
    has_prev: bool = False


STATUS_LSB = {name: lsb for name, lsb, _ in STATUS_FIELDS}


def dropped_records(frame):
    # packed by hand, because a full run has a million of these records
    base = status_beat(frame, 0, {"OVERRUN": 1})
    return [[base | pixel << STATUS_LSB["PIXEL"] | frame.drops(pixel, True) << STATUS_LSB["DROPS"]
             | frame.hot[pixel] << STATUS_LSB["HOT"]] + [0] * SLOTS for pixel in range(LANES)]


def process_segment(segment, scene, dropped=frozenset()):
    """Records of every closed frame of a segment in frame order.

    dropped holds the sequence numbers (index within the segment) of frames that
    were dropped by overrun.
    """
    results = []
    prev_bins = None
    prev_seq = None
    prev_epoch = None
    for frame in segment.frames:
        if frame.close_edge < 0:
            continue
        if frame.seq in dropped:
            results.append(FrameResult(frame=frame, dropped=True,
                                       records=dropped_records(frame)))
            continue
        prm = frame.params
        hist = frame.hist()
        pixels = [process_pixel(hist[lane], frame.span, prm, scene.pileup_en)
                  for lane in range(LANES)]
        lists = [px.candidates for px in pixels]
        has_prev = (prev_seq is not None and prev_seq == frame.seq - 1
                    and prev_epoch == frame.epoch)
        prev = prev_bins if has_prev else [[] for _ in range(LANES)]
        recs = weather(lists, prev, has_prev, prm, scene.weather_en)
        no_prev = int(not has_prev)
        if not scene.weather_en and not NO_PREV_IN_MINIMAL:
            no_prev = 0
        records = []
        for pixel in range(LANES):
            rec = recs[pixel]
            beats = [status_beat(frame, pixel, {
                "ECHOES": len(rec.echoes), "OVERFLOW": rec.overflow,
                "AMBIENT": pixels[pixel].ambient, "DROPS": frame.drops(pixel, False),
                "SUPPRESSED": rec.suppressed, "HOT": frame.hot[pixel],
                "PILEUP": pixels[pixel].pileup, "REPEAT": frame.repeat, "SKIP": frame.skip,
                "ID_ERROR": frame.id_error, "LONG": frame.long, "SHORT": frame.short,
                "NO_PREV": no_prev})]
            beats += [echo_beat(echo) for echo in rec.echoes]
            beats += [0] * (SLOTS - len(rec.echoes))
            records.append(beats)
        results.append(FrameResult(frame=frame, dropped=False, records=records, pixels=pixels,
                                   pixel_records=recs, has_prev=has_prev))
        prev_bins = [[c.bin for c in cl if c.cls == CLASS_SOFT] for cl in lists]
        prev_seq = frame.seq
        prev_epoch = frame.epoch
    return results


def run_scene(scene):
    return Replay(scene).run()


def hist_words(hist_lane):
    """48-bit bank words of one lane, word w holding bins 4w to 4w+3."""
    h = np.asarray(hist_lane, dtype=np.int64).reshape(WORDS, 4)
    return (h[:, 0] | (h[:, 1] << 12) | (h[:, 2] << 24) | (h[:, 3] << 36)).tolist()


def main(argv=None):
    parser = argparse.ArgumentParser(description="Expected record beats of a scene")
    parser.add_argument("--scene", required=True)
    parser.add_argument("--dropped", default="",
                        help="comma-separated numbers of frames dropped by overrun, "
                             "applied in every reset segment")
    parser.add_argument("--out", help="write the beats here instead of to stdout")
    args = parser.parse_args(argv)
    scene = parse_scene(args.scene)
    wanted = {int(x) for x in args.dropped.split(",") if x}
    out = open(args.out, "w") if args.out else sys.stdout
    for index, segment in enumerate(run_scene(scene)):
        out.write(f"segment {index}\n")
        dropped = {f.seq for f in segment.frames if f.number in wanted}
        for result in process_segment(segment, scene, dropped):
            for pixel, beats in enumerate(result.records):
                for k, beat in enumerate(beats):
                    out.write(f"exp {result.frame.number} {pixel} {k} {beat:016x}\n")
    if args.out:
        out.close()
    return 0


if __name__ == "__main__":
    sys.exit(main())
