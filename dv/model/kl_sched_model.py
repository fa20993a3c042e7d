#!/usr/bin/env python3
"""Bit-exact transaction-level reference model of the eye-safety shot scheduler kl_sched."""

import argparse
import sys
from bisect import bisect_right
from collections import Counter, deque
from dataclasses import dataclass, field

# Lock states
OFF = 0
ACQUIRE = 1
LOCKED = 2
FAULT = 3
STATE_NAMES = ("Off", "Acquire", "Locked", "Fault")

# Tracker
PERIOD_MAX = (1 << 27) - 1
GOOD_MAX = 255

# Planner
PHASE_ONE = 1 << 24
PHASE_MASK = PHASE_ONE - 1
STEP_GAP = 16
SLOT_FLOOR = 834
ENTRIES = 128
LOG_DEPTH = 16
ID_MASK = 0xFF
GROUP_MASK = 0xFFFF

# Governor
REGIONS = 64
FIELD = REGIONS
CREDIT_MIN = -(1 << 25)

CNT_MAX = 0xFFFF

# Registers
REG_CTRL = 0x000
REG_STATUS = 0x004
REG_IRQ_STATUS = 0x008
REG_IRQ_ENABLE = 0x00C
REG_FAULT_CAUSE = 0x010
REG_PERIOD = 0x014
REG_HALF = 0x018
REG_PERIOD_COUNT = 0x01C
REG_TRACK_BASE = 0x020
REG_SHADOW_BASE = 0x040
REG_COUNTER_BASE = 0x080
REG_LOG_GROUP = 0x0C0
REG_LOG_PHASE = 0x0C4
REG_LOG_COUNTS = 0x0C8
REG_GLOBAL_CREDIT = 0x0E0
REG_REGION_CREDIT = 0x100
REG_SEG_BASE = 0x800

CTRL_ENABLE = 1 << 0
CTRL_FAULT_CLEAR = 1 << 1
CTRL_SWAP = 1 << 2
CTRL_STAT_CLEAR = 1 << 3
CTRL_LOG_POP = 1 << 4

IRQ_FAULT = 1 << 0
IRQ_LOCK = 1 << 1
IRQ_MISSING = 1 << 2
IRQ_UNEXPECTED = 1 << 3
IRQ_DENIED = 1 << 4
IRQ_SKIP = 1 << 5
IRQ_LOG = 1 << 6
IRQ_LOG_OVERFLOW = 1 << 7
IRQ_SATURATION = 1 << 8
IRQ_MASK = 0x1FF

CAUSE_RANGE = 1 << 0
CAUSE_JUMP = 1 << 1
CAUSE_DUTY = 1 << 2
CAUSE_STALL = 1 << 3
CAUSE_MIRROR_OK = 1 << 4
CAUSE_UNEXPECTED = 1 << 5

# Tracker settings, in register order from 0x020
T_MIN = 0
T_MAX = 1
T_JUMP = 2
DUTY_TOL = 3
EDGE_TIMEOUT = 4
TRACK = 5
TRACK_MASKS = (PERIOD_MAX,) * 5 + (0x00FFFFFF,)
TRACK_RESET = (0, PERIOD_MAX, PERIOD_MAX, PERIOD_MAX, PERIOD_MAX, 0x00040040)

# Shadowed settings, in register order from 0x040
OFFSET = 0
SLOT_MIN = 1
FRAME_SHOTS = 2
WINDOWS = 3
PULSE_ENERGY = 4
REFILL_PERIOD = 5
REGION_CAP = 6
REGION_REFILL = 7
GLOBAL_CAP = 8
GLOBAL_REFILL = 9
LANDING_LEAD = 10
SHADOW_MASKS = (0xFFFF, 0xFFFF, 0x1FF, 0x0FFF0FFF, 0xFFFF) + (0xFFFFFF,) * 5 + (0xFFF,)
SHADOW_RESET = (0, 834, 64, 0x01900200, 1, 3330, 0, 0, 0, 0, 32)

# Counters, in register order from 0x080
STROBE = 0
FIRED = 1
DENIED = 2
LATE = 3
SPACING = 4
MISSED = 5
FILL = 6
EMIT = 7
MISSING = 8
UNEXPECTED = 9
LOG_OVERFLOW = 10
COUNTER_NAMES = ("STROBE", "FIRED", "DENIED", "LATE", "SPACING", "MISSED", "FILL", "EMIT",
                 "MISSING", "UNEXPECTED", "LOG_OVERFLOW")

# Meetings of requests at one edge, and readings that only some scenes can tell apart
CORNERS = (
    "step or slot at an accepted rising edge",
    "step or slot at the edge that leaves Locked",
    "segment with FIRE clear at the edge that leaves Locked",
    "walk cut at a rising edge that leaves Locked",
    "ENABLE cleared at a slot",
    "unexpected emission at a slot",
    "walk slot at its edge while a completion runs",
    "walk slot at the edge of a completion's last strobe",
    "walk slot at its edge within SLOT_MIN of a later strobe",
    "walk slot strobing after a completion skipped one of its walk",
    "refill tick at a fired slot",
    "slot charged to two regions",
    "slot reaching the segment before",
    "slot of entry 0 reaching the last segment",
    "slot denied for three regions",
    "governor settings change at a rising edge while Locked",
    "SWAP written while not Locked",
    "SWAP written while Locked",
    "SWAP written while Locked at an accepted rising edge",
    "SWAP written while one is pending",
    "SWAP written at the edge a pending swap lands",
    "SEG_HI written at the edge its bank becomes active for a new walk",
    "emission at the edge that closes its window",
    "emission at a new fired strobe",
    "frame-log push and LOG_POP, log empty",
    "frame-log push and LOG_POP, log partly filled",
    "frame-log push and LOG_POP, log full",
    "frame-log push and a read of the head",
    "STAT_CLEAR and a counter increment",
    "STAT_CLEAR at the edge a counter would saturate",
    "W1C and a new interrupt event of the same bit",
    "mirror OK low at an accepted rising edge",
    "fault found at the edge that clears ENABLE",
    "FAULT_CLEAR at the edge that enters Fault",
    "Fault entered with FAULT_CAUSE not cleared",
    "STATUS read with good periods counted while Locked",
    "PERIOD_COUNT read after a STAT_CLEAR",
    "frame-log push lost to a full log",
    "push lost while IRQ_STATUS.LOG is clear",
    "missed walk while IRQ_STATUS.SKIP is clear",
    "EMIT_WINDOW changed while a window is open",
)

# Frame-log END codes
END_FILLED = 0
END_SEGMENT = 1
END_FAULT = 2
END_DISABLE = 3


class SceneError(ValueError):
    """The scene file cannot be read or does not start the way the model needs."""


class Undefined(Exception):
    """The outcome depends on state the specification leaves undefined."""


def signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def slot_min(settings):
    return max(settings[SLOT_MIN], SLOT_FLOOR)


def emit_window(settings):
    return max(settings[WINDOWS] & 0xFFF, 1)


def landing_window(settings):
    return settings[WINDOWS] >> 16 & 0xFFF


def landing_lead(settings):
    return settings[LANDING_LEAD]


def refill_period(settings):
    return max(settings[REFILL_PERIOD], 1)


def governor_settings(settings):
    return (settings[REGION_CAP], settings[REGION_REFILL], settings[GLOBAL_CAP],
            settings[GLOBAL_REFILL])


def refill_ticks(counter, period, edges):
    """(ticks, counter after) over a run of edges with one refill period."""
    if edges <= 0:
        return 0, counter
    first = max(period - 1 - counter, 0) + 1
    if first > edges:
        return 0, counter + edges
    ticks = 1 + (edges - first) // period
    return ticks, edges - (first + (ticks - 1) * period)


def write_error(addr, strobe):
    """pslverr of a write to a word address."""
    if strobe != 0xF:
        return 1
    if addr in (REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE):
        return 0
    if REG_TRACK_BASE <= addr < REG_TRACK_BASE + 4 * len(TRACK_RESET):
        return 0
    if REG_SHADOW_BASE <= addr < REG_SHADOW_BASE + 4 * len(SHADOW_RESET):
        return 0
    return int(not REG_SEG_BASE <= addr < REG_SEG_BASE + 8 * ENTRIES)


def read_error(addr):
    if addr <= REG_TRACK_BASE + 4 * (len(TRACK_RESET) - 1):
        return 0
    if REG_SHADOW_BASE <= addr < REG_SHADOW_BASE + 4 * len(SHADOW_RESET):
        return 0
    if REG_COUNTER_BASE <= addr < REG_COUNTER_BASE + 4 * len(COUNTER_NAMES):
        return 0
    if addr in (REG_LOG_GROUP, REG_LOG_PHASE, REG_LOG_COUNTS, REG_GLOBAL_CREDIT):
        return 0
    if REG_REGION_CREDIT <= addr < REG_REGION_CREDIT + 4 * REGIONS:
        return 0
    return int(not REG_SEG_BASE <= addr < REG_SEG_BASE + 8 * ENTRIES)


# Segment entries, kept as (SEG_LO, SEG_HI)

def seg_start(entry):
    return entry[0] & PHASE_MASK


def seg_region(entry):
    return entry[0] >> 24 & 0x3F


def seg_fire(entry):
    return entry[0] >> 30 & 1


def seg_step(entry):
    return entry[1] & PHASE_MASK


# Scene file

@dataclass
class Scene:
    cfg: dict = field(default_factory=dict)
    resets: list = field(default_factory=list)
    inputs: list = field(default_factory=list)
    accesses: list = field(default_factory=list)
    outs: list = field(default_factory=list)
    end: int = -1
    path: str = ""


def parse(path):
    """Records of a scene file. Any line that is not one of the agreed records is an error."""
    scene = Scene(path=path)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            try:
                if kind == "cfg":
                    scene.cfg[parts[1]] = " ".join(parts[2:])
                elif kind == "rst":
                    _expect(parts, 3)
                    scene.resets.append((int(parts[1]), int(parts[2])))
                elif kind == "in":
                    _expect(parts, 5)
                    scene.inputs.append((int(parts[1]), int(parts[2]), int(parts[3]),
                                         int(parts[4])))
                elif kind == "apb":
                    _expect(parts, 8)
                    scene.accesses.append((int(parts[1]), int(parts[2]), int(parts[3], 16),
                                           int(parts[4], 16), int(parts[5], 16),
                                           int(parts[6], 16), int(parts[7])))
                elif kind == "out":
                    _expect(parts, 7)
                    scene.outs.append(tuple(int(x) for x in parts[1:7]))
                elif kind == "end":
                    _expect(parts, 2)
                    scene.end = int(parts[1])
                else:
                    raise ValueError(f"unknown record {kind!r}")
            except (IndexError, ValueError) as err:
                raise SceneError(f"{path}:{number}: {err}: {line.strip()!r}") from err
    if scene.end < 0:
        raise SceneError(f"{path}: no end record, so the run did not finish")
    return scene


def _expect(parts, count):
    if len(parts) != count:
        raise ValueError(f"{count - 1} fields expected, {len(parts) - 1} found")


# Pieces of state

class Walk:
    """One walk of the active bank: the current step and the slot it stands for."""

    def __init__(self, start, estimate, offset, bank):
        self.start = start
        self.estimate = estimate
        self.base = start + offset
        self.bank = bank
        self.waiting = False
        self.overlapped = False
        self.load(0)
        self.ready = start + STEP_GAP

    def entry(self, index):
        entry = self.bank[index]
        if entry is None:
            raise Undefined(f"the walk from edge {self.start} reads entry {index} of the active "
                            f"bank, which was not written")
        return entry

    def edge_of(self, phase):
        return self.base + (phase * self.estimate >> 24)

    def load(self, index):
        entry = self.entry(index)
        self.segment = index
        self.last = bool(entry[0] >> 31) or index == ENTRIES - 1
        after = self.entry(0 if self.last else index + 1)
        self.bound = PHASE_ONE if self.last else seg_start(after)
        self.region = seg_region(entry)
        self.next_region = seg_region(after)
        self.fire = seg_fire(entry)
        self.step = seg_step(entry)
        self.phase = seg_start(entry)
        self.slot_edge = self.edge_of(self.phase)
        self.start_edge = self.base if index == 0 else self.slot_edge
        self.bound_edge = self.edge_of(self.bound)

    def advance(self, edge):
        """Move on after the step resolved at edge. False when the walk has ended."""
        self.waiting = False
        following = self.phase + self.step
        if self.fire and self.step and following < self.bound:
            self.phase = following
            self.slot_edge = self.edge_of(following)
        elif self.last:
            return False
        else:
            self.load(self.segment + 1)
        self.ready = edge + STEP_GAP
        return True

    def previous_region(self):
        """REGION of the segment before this one: the last segment for entry 0."""
        if self.segment:
            return seg_region(self.entry(self.segment - 1))
        index = 0
        while index < ENTRIES - 1 and not self.entry(index)[0] >> 31:
            index += 1
        return seg_region(self.entry(index))

    def reaches_back(self, lead):
        return self.slot_edge - lead < self.start_edge

    def regions(self, lead, landing):
        """Distinct regions of the slot's landing window, its own first."""
        regions = [self.region]
        if self.reaches_back(lead):
            before = self.previous_region()
            if before not in regions:
                regions.append(before)
        if self.slot_edge + landing >= self.bound_edge and self.next_region not in regions:
            regions.append(self.next_region)
        return tuple(regions)


class Governor:
    """Region and field credits, applied lazily between the edges at which they are used."""

    def __init__(self):
        self.counter = 0
        self.ticks = 0
        self.settings = (0, 0, 0, 0)
        self.credit = [0] * (REGIONS + 1)
        self.base = [0] * (REGIONS + 1)

    def quiet(self, period, edges):
        ticks, self.counter = refill_ticks(self.counter, period, edges)
        self.ticks += ticks

    def cap_refill(self, index):
        cap, refill, field_cap, field_refill = self.settings
        return (field_cap, field_refill) if index == FIELD else (cap, refill)

    def value(self, index):
        credit = self.credit[index]
        ticks = self.ticks - self.base[index]
        if ticks:
            cap, refill = self.cap_refill(index)
            credit = min(credit + ticks * refill, cap)
        return credit

    def edge(self, period, settings, charges):
        """Tick on the period before the edge, then clip, refill and charge on those after it."""
        tick = self.counter >= period - 1
        self.counter = 0 if tick else self.counter + 1
        if settings != self.settings:
            for index in range(REGIONS + 1):
                self.credit[index] = self.value(index)
                self.base[index] = self.ticks
            self.settings = settings
            for index in range(REGIONS + 1):
                self.credit[index] = min(self.credit[index], self.cap_refill(index)[0])
        self.ticks += tick
        for index, amount in charges.items():
            self.credit[index] = max(self.value(index) - amount, CREDIT_MIN)
            self.base[index] = self.ticks


@dataclass
class Group:
    number: int
    period: int
    phase: int
    size: int
    fired: int = 0
    denied: int = 0
    filled: int = 0

    @property
    def strobes(self):
        return self.fired + self.denied + self.filled


@dataclass
class Result:
    outs: list = field(default_factory=list)
    accesses: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    log: list = field(default_factory=list)
    transitions: list = field(default_factory=list)
    steps: list = field(default_factory=list)
    corners: Counter = field(default_factory=Counter)
    stats: dict = field(default_factory=dict)
    stopped: str = ""
    last_edge: int = -1


# The block

class Model:
    """kl_sched at every edge at which something can happen, with closed forms in between."""

    def __init__(self, scene, dense=False, trace=False):
        self.scene = scene
        self.dense = dense
        self.trace = trace
        self.banks = [[None] * ENTRIES, [None] * ENTRIES]
        self.bank_history = []
        self.result = Result()
        self.stats = {"edges": 0, "walks": 0, "fast_skips": 0, "emissions": 0}
        self.shown = None
        self.previous = -1
        self.clear()

        resets = sorted(scene.resets)
        self.reset_edges = [edge for edge, _ in resets]
        self.reset_values = [value for _, value in resets]
        inputs = sorted(scene.inputs)
        self.input_edges = [edge for edge, *_ in inputs]
        self.input_values = [tuple(values) for _, *values in inputs]
        self.accesses = {}
        self.refused = set()
        for access in scene.accesses:
            if access[0] in self.accesses:
                raise SceneError(f"two APB accesses end at edge {access[0]}")
            self.accesses[access[0]] = access
        edges = set(self.reset_edges) | set(self.accesses) | {e + 2 for e in self.input_edges}
        self.scene_edges = sorted(edges)
        self.scene_pointer = 0

    def clear(self):
        self.state = OFF
        self.reference = 0
        self.accepted = 0
        self.rise_edge = None
        self.fall_edge = None
        self.period_before = None
        self.good = 0
        self.period = 0
        self.half = 0
        self.period_count = 0
        self.causes = 0
        self.track = list(TRACK_RESET)
        self.shadow = list(SHADOW_RESET)
        self.effective = SHADOW_RESET
        self.irq_status = 0
        self.irq_enable = 0
        self.counters = [0] * len(COUNTER_NAMES)
        self.active = 0
        self.swap_pending = False
        self.hold = 0
        self.walk = None
        self.next_id = 0
        self.last_strobe = None
        self.group = None
        self.group_number = 0
        self.completion = None
        self.completion_start = 0
        self.log = deque()
        self.window = None
        self.last_fired_regions = ()
        self.governor = Governor()
        self.strobe_shown = False
        self.stat_cleared = False

    # Inputs

    def rst_n(self, edge):
        index = bisect_right(self.reset_edges, edge) - 1
        if index < 0:
            raise SceneError(f"no rst record at or before edge {edge}")
        return self.reset_values[index]

    def seen(self, edge):
        """(sense, ok, toggle) as the logic sees them at edge."""
        index = bisect_right(self.input_edges, edge - 2) - 1
        if index < 0:
            raise Undefined(f"the level seen at edge {edge} was sampled before the first "
                            f"input record")
        return self.input_values[index]

    # Register reads

    def idle_bank_before(self, edge):
        index = bisect_right(self.bank_history, (edge - 1, 2)) - 1
        active = self.bank_history[index][1] if index >= 0 else 0
        return 1 - active

    def read(self, addr, edge):
        """(data, pslverr) of a read that ends at edge, from the state before it."""
        if read_error(addr):
            return 0, 1
        if addr >= REG_SEG_BASE:
            index = (addr - REG_SEG_BASE) >> 3
            entry = self.banks[self.idle_bank_before(edge - 1)][index]
            if entry is None:
                return None, 0
            return (entry[1] & PHASE_MASK if addr & 4 else entry[0]), 0
        if addr == REG_CTRL:
            return int(self.state != OFF), 0
        if addr == REG_STATUS:
            if self.state == LOCKED and self.good > max(self.track[TRACK] >> 16 & 0xFF, 1):
                self.result.corners["STATUS read with good periods counted while Locked"] += 1
            return (self.state | self.active << 2 | int(self.swap_pending) << 3
                    | int(self.state == LOCKED) << 4 | int(self.completion is not None) << 5
                    | len(self.log) << 8 | self.good << 16 | self.next_id << 24), 0
        if addr == REG_IRQ_STATUS:
            return self.irq_status, 0
        if addr == REG_IRQ_ENABLE:
            return self.irq_enable, 0
        if addr == REG_FAULT_CAUSE:
            return self.causes, 0
        if addr == REG_PERIOD:
            return self.period, 0
        if addr == REG_HALF:
            return self.half, 0
        if addr == REG_PERIOD_COUNT:
            if self.stat_cleared:
                self.result.corners["PERIOD_COUNT read after a STAT_CLEAR"] += 1
            return self.period_count, 0
        if addr < REG_SHADOW_BASE:
            return self.track[(addr - REG_TRACK_BASE) >> 2], 0
        if addr < REG_COUNTER_BASE:
            return self.shadow[(addr - REG_SHADOW_BASE) >> 2], 0
        if addr < REG_LOG_GROUP:
            return self.counters[(addr - REG_COUNTER_BASE) >> 2], 0
        if addr in (REG_LOG_GROUP, REG_LOG_PHASE, REG_LOG_COUNTS):
            if not self.log:
                return 0, 0
            head = self.log[0]
            if addr == REG_LOG_GROUP:
                return head["group"] | head["period"] << 16, 0
            if addr == REG_LOG_PHASE:
                return head["phase"] | 1 << 31, 0
            return (head["fired"] | head["denied"] << 10 | head["filled"] << 20
                    | head["end"] << 30), 0
        if addr == REG_GLOBAL_CREDIT:
            return self.governor.value(FIELD) & 0xFFFFFFFF, 0
        return self.governor.value((addr - REG_REGION_CREDIT) >> 2) & 0xFFFFFFFF, 0

    # Replay

    def run(self):
        scene = self.scene
        res = self.result
        end = scene.end
        if self.rst_n(0) != 0:
            raise SceneError("rst_n is not low at edge 0, so the starting state is unknown")
        try:
            while True:
                edge, others = self.next_edge()
                if edge > end:
                    break
                walk = self.walk
                if (not self.dense and walk is not None and not walk.waiting
                        and walk.ready == edge and edge < others):
                    if self.fast_skips(min(others, end + 1)):
                        continue
                if self.rst_n(edge) == 0:
                    self.reset_run(edge)
                else:
                    self.edge(edge)
        except Undefined as err:
            res.stopped = str(err)
        res.last_edge = self.previous
        res.stats = dict(self.stats, counters=dict(zip(COUNTER_NAMES, self.counters)))
        return res

    def next_edge(self):
        """(next edge to visit, next edge needed by anything but the walk's ready step)."""
        after = self.previous
        following = after + 1
        scene_edges = self.scene_edges
        while self.scene_pointer < len(scene_edges) and scene_edges[self.scene_pointer] <= after:
            self.scene_pointer += 1
        best = scene_edges[self.scene_pointer] if self.scene_pointer < len(scene_edges) else 1 << 62
        best = min(best, self.scene.end + 1)
        if self.dense or self.strobe_shown:
            best = following
        elif self.state != LOCKED and (self.swap_pending or tuple(self.shadow) != self.effective):
            best = following
        if best > following and self.state in (ACQUIRE, LOCKED):
            sense, ok, _ = self.seen(following)
            if sense != self.reference:
                best = min(best, max(following, self.accepted + (self.track[TRACK] & 0xFFFF) + 1))
            best = min(best, max(following, self.accepted + self.track[EDGE_TIMEOUT]))
            if not ok and (self.state == LOCKED or self.good or self.rise_edge is not None):
                best = following
        if self.completion is not None:
            best = min(best, max(following, self.completion_start + 1,
                                 self.last_strobe + slot_min(self.effective)))
        if self.window is not None:
            best = min(best, self.window[1])
        walk = self.walk
        if walk is None:
            return best, best
        return min(best, walk.slot_edge if walk.waiting else walk.ready), best

    def fast_skips(self, limit):
        """Resolve walk steps that only count a skip, up to the edge before limit."""
        walk = self.walk
        done = 0
        counters = self.counters
        spacing = slot_min(self.effective)
        last = self.last_strobe
        while walk.ready < limit and walk.fire and self.irq_status & IRQ_SKIP:
            ready = walk.ready
            if walk.slot_edge < ready:
                kind = LATE
            elif last is not None and walk.slot_edge - last < spacing:
                kind = SPACING
            else:
                break
            count = counters[kind]
            if count == CNT_MAX - 1:
                break
            counters[kind] = min(count + 1, CNT_MAX)
            done += 1
            if self.trace:
                self.result.steps.append((ready, COUNTER_NAMES[kind], walk.segment, walk.phase,
                                          walk.slot_edge))
            if not walk.advance(ready):
                self.walk = None
                break
        self.stats["fast_skips"] += done
        return done

    def reset_run(self, edge):
        index = bisect_right(self.reset_edges, edge)
        while index < len(self.reset_edges) and self.reset_values[index] == 0:
            index += 1
        last = self.reset_edges[index] - 1 if index < len(self.reset_edges) else self.scene.end
        last = min(last, self.scene.end)
        for access_edge in sorted(self.accesses):
            if edge <= access_edge <= last + 1 and access_edge not in self.refused:
                self.refused.add(access_edge)
                self.result.accesses.append((self.accesses[access_edge], None, None,
                                             "completed with pready low"))
        self.clear()
        self.bank_history.append((edge, 0))
        self.show(edge, 0, 0, 0, 0, 0)
        self.previous = last

    def show(self, edge, strobe, shot_id, fire, arm, irq):
        values = (strobe, shot_id, fire, arm, irq)
        if values != self.shown:
            self.result.outs.append((edge,) + values)
            self.shown = values
        self.strobe_shown = bool(strobe)

    def edge(self, edge):
        """Every register of kl_sched after one edge outside reset."""
        res = self.result
        self.stats["edges"] += 1
        before = self.effective
        period = refill_period(before)
        gov = self.governor
        gov.quiet(period, edge - self.previous - 1)

        # Register access that ends here
        ctrl = None
        write = None
        access = self.accesses.get(edge)
        if access is not None and edge not in self.refused:
            _, is_write, addr, data, strobe, _, _ = access
            addr &= 0xFFC
            if is_write:
                error = write_error(addr, strobe)
                res.accesses.append((access, None, error, ""))
                if not error:
                    write = (addr, data)
                    if addr == REG_CTRL:
                        ctrl = data
            else:
                value, error = self.read(addr, edge)
                res.accesses.append((access, value, error, ""))

        sense, ok, toggle = self.seen(edge)
        emission = toggle != self.seen(edge - 1)[2]
        state = self.state

        # Tracker
        rise = False
        measured = False
        bad = 0
        stall = False
        ok_low = False
        if state in (ACQUIRE, LOCKED):
            track = self.track
            if edge > self.accepted + (track[TRACK] & 0xFFFF) and sense != self.reference:
                self.reference = sense
                self.accepted = edge
                if sense:
                    rise = True
                else:
                    self.fall_edge = edge
            elif edge - self.accepted >= track[EDGE_TIMEOUT]:
                stall = True
            ok_low = not ok
            if rise:
                self.period_count = (self.period_count + 1) & 0xFFFF
                if self.rise_edge is not None:
                    measured = True
                    period_length = min(edge - self.rise_edge, PERIOD_MAX)
                    half = min(self.fall_edge - self.rise_edge, PERIOD_MAX)
                    bad = self.period_checks(period_length, half)
                    self.period = period_length
                    self.half = half
                    self.period_before = period_length
                self.rise_edge = edge
            if stall:
                self.accepted = edge
            if rise and ok_low:
                res.corners["mirror OK low at an accepted rising edge"] += 1
            if measured:
                self.good = 0 if bad else min(self.good + 1, GOOD_MAX)
            if stall or ok_low:
                self.good = 0
                self.rise_edge = None

        # Emission monitor
        unexpected = False
        if emission:
            self.stats["emissions"] += 1
            window = self.window
            if window is not None and not window[2]:
                window[2] = True
            else:
                unexpected = True

        # Lock state
        new_state = state
        found = 0
        if state == ACQUIRE:
            lock_periods = max(self.track[TRACK] >> 16 & 0xFF, 1)
            if measured and not bad and not ok_low and self.good >= lock_periods:
                new_state = LOCKED
        elif state == LOCKED:
            found = (bad | (CAUSE_STALL if stall else 0) | (CAUSE_MIRROR_OK if ok_low else 0)
                     | (CAUSE_UNEXPECTED if unexpected else 0))
            if found:
                new_state = FAULT
        if ctrl is not None:
            if found and not ctrl & CTRL_ENABLE:
                res.corners["fault found at the edge that clears ENABLE"] += 1
            if found and ctrl & CTRL_FAULT_CLEAR:
                res.corners["FAULT_CLEAR at the edge that enters Fault"] += 1
            if not ctrl & CTRL_ENABLE:
                new_state = OFF
            elif state == OFF or (state == FAULT and ctrl & CTRL_FAULT_CLEAR):
                new_state = ACQUIRE
                self.reference = sense
                self.accepted = edge
                self.rise_edge = None
                self.fall_edge = None
                self.period_before = None
                self.good = 0
        if new_state != state:
            res.transitions.append((edge, STATE_NAMES[state], STATE_NAMES[new_state], found))

        # Settings in effect after the edge
        after = tuple(self.shadow) if state != LOCKED or rise else before
        self.effective = after

        # Banks
        idle = 1 - self.active
        pending = self.swap_pending
        swap = False
        if pending and (rise or state != LOCKED):
            swap = True
            self.swap_pending = False
        if ctrl is not None and ctrl & CTRL_SWAP:
            res.corners["SWAP written while " + ("Locked at an accepted rising edge" if rise
                        else "Locked" if state == LOCKED else "not Locked")] += 1
            if pending:
                res.corners["SWAP written while one is pending"] += 1
                if swap:
                    res.corners["SWAP written at the edge a pending swap lands"] += 1
            if state != LOCKED:
                swap = True
            elif not pending:
                self.swap_pending = True
        if swap:
            self.active ^= 1
            self.bank_history.append((edge, self.active))
        if write is not None and write[0] >= REG_SEG_BASE:
            addr, data = write
            if addr & 4 and swap and rise and new_state == LOCKED:
                res.corners["SEG_HI written at the edge its bank becomes active for a new "
                            "walk"] += 1
            if addr & 4:
                self.banks[idle][(addr - REG_SEG_BASE) >> 3] = (self.hold, data)
            else:
                self.hold = data

        # Walk
        spacing = slot_min(before)
        slot = None
        skip = None
        completion_skip = False
        clear_segment = False
        missed = False
        walk = self.walk
        if walk is not None:
            if rise:
                missed = new_state == LOCKED
                self.walk = None
                if not missed:
                    res.corners["walk cut at a rising edge that leaves Locked"] += 1
                if walk.ready == edge and not walk.waiting or walk.slot_edge == edge:
                    res.corners["step or slot at an accepted rising edge"] += 1
                if self.trace:
                    res.steps.append((edge, "MISSED" if missed else "STOPPED", walk.segment,
                                      walk.phase, walk.slot_edge))
            else:
                resolved = False
                if not walk.waiting and walk.ready == edge:
                    resolved = True
                    if not walk.fire:
                        clear_segment = True
                    elif walk.slot_edge < edge:
                        skip = LATE
                    elif (self.last_strobe is not None
                          and walk.slot_edge - self.last_strobe < spacing):
                        skip = SPACING
                    else:
                        walk.waiting = True
                        resolved = False

                # A waiting slot is checked again at its edge
                if walk.waiting and walk.slot_edge == edge:
                    resolved = True
                    if self.completion is not None:
                        skip = SPACING
                        completion_skip = True
                        walk.overlapped = True
                        res.corners["walk slot at its edge while a completion runs"] += 1
                    elif (self.last_strobe is not None
                          and edge - self.last_strobe < spacing):
                        skip = SPACING
                        res.corners["walk slot at its edge within SLOT_MIN of a later strobe"] += 1
                    else:
                        slot = walk
                        if walk.overlapped:
                            res.corners["walk slot strobing after a completion skipped one of "
                                        "its walk"] += 1
                if slot is not None:
                    slot_phase = walk.phase
                    slot_regions = walk.regions(landing_lead(after), landing_window(after))
                    if walk.reaches_back(landing_lead(after)):
                        res.corners["slot reaching the segment before"] += 1
                        if walk.segment == 0:
                            res.corners["slot of entry 0 reaching the last segment"] += 1
                if self.trace and (resolved or walk.waiting and walk.ready == edge):
                    outcome = ("SEGMENT" if clear_segment else COUNTER_NAMES[skip] if skip
                               is not None else "STROBE" if slot is not None else "WAIT")
                    res.steps.append((edge, outcome, walk.segment, walk.phase, walk.slot_edge))
                if new_state != LOCKED:
                    self.walk = None
                    if resolved or slot is not None:
                        res.corners["step or slot at the edge that leaves Locked"] += 1
                    if clear_segment:
                        res.corners["segment with FIRE clear at the edge that leaves Locked"] += 1
                    if self.trace:
                        res.steps.append((edge, "STOPPED", walk.segment, walk.phase,
                                          walk.slot_edge))
                elif resolved and not walk.advance(edge):
                    self.walk = None
        if rise and new_state == LOCKED:
            self.walk = Walk(edge, self.period, signed16(after[OFFSET]), self.banks[self.active])
            self.stats["walks"] += 1

        # Group completion
        fill = (self.completion is not None and edge > self.completion_start
                and edge - self.last_strobe >= spacing)
        if fill and slot is not None:
            raise AssertionError(f"a walk slot and a completion strobe at edge {edge}")

        # Permit and credits
        fire = False
        charges = {}
        energy = after[PULSE_ENERGY]
        if slot is not None and len(slot_regions) > 2:
            res.corners["slot denied for three regions"] += 1
        elif slot is not None and state == LOCKED and new_state == LOCKED:
            fire = (min(gov.value(FIELD), after[GLOBAL_CAP]) >= energy
                    and all(min(gov.value(r), after[REGION_CAP]) >= energy for r in slot_regions))
        if fire:
            for index in slot_regions + (FIELD,):
                charges[index] = charges.get(index, 0) + energy
        if unexpected:
            for index in self.last_fired_regions + (FIELD,):
                charges[index] = charges.get(index, 0) + energy
        gov.edge(period, governor_settings(after), charges)
        if fire:
            self.last_fired_regions = slot_regions
            if gov.counter == 0:
                res.corners["refill tick at a fired slot"] += 1
            if len(slot_regions) == 2:
                res.corners["slot charged to two regions"] += 1
        if slot is not None and unexpected:
            res.corners["unexpected emission at a slot"] += 1
        if slot is not None and state == LOCKED and ctrl is not None and not ctrl & CTRL_ENABLE:
            res.corners["ENABLE cleared at a slot"] += 1
        if rise and state == LOCKED and governor_settings(after) != governor_settings(before):
            res.corners["governor settings change at a rising edge while Locked"] += 1

        # Emission windows
        events = []
        window = self.window
        if window is not None and (window[1] == edge or fire):
            if emission and not unexpected:
                res.corners["emission at the edge that closes its window" if window[1] == edge
                            else "emission at a new fired strobe"] += 1
            if not window[2]:
                events.append(MISSING)
            self.window = None
        if fire:
            self.window = [edge, edge + emit_window(after), False]
        elif self.window is not None and emit_window(after) != emit_window(before):
            res.corners["EMIT_WINDOW changed while a window is open"] += 1

        # Strobe and frame group
        strobe = slot is not None or fill
        shot_id = 0
        push = None
        if strobe:
            shot_id = self.next_id
            self.next_id = (shot_id + 1) & ID_MASK
            self.last_strobe = edge
            events.append(STROBE)
            group = self.group
            if group is None:
                group = Group(self.group_number, self.period_count, slot_phase,
                              max(before[FRAME_SHOTS], 1))
                self.group = group
                self.group_number = (self.group_number + 1) & GROUP_MASK
            if fill:
                events.append(FILL)
                group.filled += 1
            elif fire:
                events.append(FIRED)
                group.fired += 1
            else:
                events.append(DENIED)
                group.denied += 1
            kind = "fill" if fill else "slot"
            res.strobes.append((edge, shot_id, int(fire), kind,
                                slot_phase if slot is not None else None,
                                slot_regions if slot is not None else ()))
            if fill and group.strobes == group.size and completion_skip:
                res.corners["walk slot at the edge of a completion's last strobe"] += 1
            if group.strobes == group.size:
                push = {"group": group.number, "period": group.period, "phase": group.phase,
                        "fired": group.fired, "denied": group.denied, "filled": group.filled,
                        "end": self.completion if self.completion is not None else END_FILLED,
                        "edge": edge}
                res.log.append(push)
                self.group = None
                self.completion = None
        if self.completion is None and self.group is not None:
            if state == LOCKED and new_state != LOCKED:
                self.completion = END_FAULT if new_state == FAULT else END_DISABLE
            elif clear_segment:
                self.completion = END_SEGMENT
            if self.completion is not None:
                self.completion_start = edge

        # Interrupt events and counters
        raised = 0
        if new_state == LOCKED and state != LOCKED:
            raised |= IRQ_LOCK
        if new_state == FAULT and state != FAULT:
            raised |= IRQ_FAULT
        if emission:
            events.append(EMIT)
        if unexpected:
            events.append(UNEXPECTED)
            raised |= IRQ_UNEXPECTED
        if slot is not None and not fire:
            raised |= IRQ_DENIED
        if skip is not None:
            events.append(skip)
            raised |= IRQ_SKIP
        if missed:
            events.append(MISSED)
            if not self.irq_status & IRQ_SKIP:
                res.corners["missed walk while IRQ_STATUS.SKIP is clear"] += 1
        if MISSING in events:
            raised |= IRQ_MISSING
        if push is not None and ctrl is not None and ctrl & CTRL_LOG_POP:
            res.corners["frame-log push and LOG_POP, log " + ("full" if len(self.log) == LOG_DEPTH
                        else "empty" if not self.log else "partly filled")] += 1
        if (push is not None and access is not None and not access[1]
                and REG_LOG_GROUP <= access[2] & 0xFFC <= REG_LOG_COUNTS):
            res.corners["frame-log push and a read of the head"] += 1
        if ctrl is not None and ctrl & CTRL_LOG_POP and self.log:
            self.log.popleft()
        if push is not None:
            raised |= IRQ_LOG
            if len(self.log) < LOG_DEPTH:
                self.log.append(push)
            else:
                events.append(LOG_OVERFLOW)
                raised |= IRQ_LOG_OVERFLOW
                res.corners["frame-log push lost to a full log"] += 1
                if not self.irq_status & IRQ_LOG:
                    res.corners["push lost while IRQ_STATUS.LOG is clear"] += 1
        if ctrl is not None and ctrl & CTRL_STAT_CLEAR:
            if events:
                res.corners["STAT_CLEAR and a counter increment"] += 1
            if any(self.counters[index] == CNT_MAX - 1 for index in events):
                res.corners["STAT_CLEAR at the edge a counter would saturate"] += 1
            self.stat_cleared = self.period_count != 0
            self.counters = [0] * len(COUNTER_NAMES)
        else:
            counters = self.counters
            for index in events:
                count = counters[index]
                if count < CNT_MAX:
                    counters[index] = count + 1
                    if count + 1 == CNT_MAX:
                        raised |= IRQ_SATURATION
        if ctrl is not None and ctrl & CTRL_FAULT_CLEAR:
            self.causes = 0
        if new_state == FAULT and state != FAULT:
            if self.causes:
                res.corners["Fault entered with FAULT_CAUSE not cleared"] += 1
            self.causes |= found

        # Register writes
        cleared = 0
        if write is not None:
            addr, data = write
            if addr == REG_IRQ_STATUS:
                cleared = data & IRQ_MASK
            elif addr == REG_IRQ_ENABLE:
                self.irq_enable = data & IRQ_MASK
            elif REG_TRACK_BASE <= addr < REG_SHADOW_BASE:
                index = (addr - REG_TRACK_BASE) >> 2
                self.track[index] = data & TRACK_MASKS[index]
            elif REG_SHADOW_BASE <= addr < REG_COUNTER_BASE:
                index = (addr - REG_SHADOW_BASE) >> 2
                self.shadow[index] = data & SHADOW_MASKS[index]
        if cleared & raised:
            res.corners["W1C and a new interrupt event of the same bit"] += 1
        self.irq_status = (self.irq_status & ~cleared) | raised
        self.state = new_state

        self.show(edge, int(strobe), shot_id, int(fire), int(new_state == LOCKED),
                  int(self.irq_status & self.irq_enable != 0))
        self.previous = edge

    def period_checks(self, period_length, half):
        track = self.track
        bad = 0
        if not track[T_MIN] <= period_length <= track[T_MAX]:
            bad |= CAUSE_RANGE
        if (self.period_before is not None
                and abs(period_length - self.period_before) > track[T_JUMP]):
            bad |= CAUSE_JUMP
        if abs(2 * half - period_length) > 2 * track[DUTY_TOL]:
            bad |= CAUSE_DUTY
        return bad


def run(scene, dense=False, trace=False):
    """Expected output changes, register responses, strobes and frame-log entries of a scene."""
    return Model(scene, dense, trace).run()


# Checking

def check(scene, result):
    """(departures, counts) of the scene's logged outputs and accesses against the model."""
    bad = []
    end = min(scene.end, result.last_edge) if result.stopped else scene.end
    want = [item for item in result.outs if item[0] <= end]
    seen = sorted(item for item in scene.outs if item[0] <= end)
    bad.extend(compare_outs(want, seen))

    reads = 0
    unchecked = 0
    for access, value, error, note in result.accesses:
        edge, is_write, addr, _, _, data, slverr = access
        if edge > end:
            continue
        kind = "write" if is_write else "read"
        where = f"apb {kind} edge {edge} addr {addr:03x}"
        if note:
            bad.append(f"{where}: {note}")
            continue
        if slverr != error:
            bad.append(f"{where}: pslverr expected {error} seen {slverr}")
        if is_write:
            continue
        if value is None:
            unchecked += 1
            continue
        reads += 1
        expected = 0 if error else value
        if data != expected:
            bad.append(f"{where}: expected {expected:08x} seen {data:08x}")
    counts = {"strobes": sum(1 for s in result.strobes if s[0] <= end), "outputs": len(seen),
              "reads": reads, "unchecked": unchecked,
              "accesses": sum(1 for a in result.accesses if a[0][0] <= end)}
    return bad, counts


def out_text(values):
    if values is None:
        return "nothing"
    strobe, shot_id, fire, arm, irq = values
    return f"strobe {strobe} id {shot_id} fire {fire} arm {arm} irq {irq}"


def compare_outs(want, seen):
    """Differences of two output change lists, as the values after each edge of either list."""
    bad = []
    want_at = {item[0]: item[1:] for item in want}
    seen_at = {}
    for item in seen:
        if item[0] in seen_at:
            bad.append(f"out edge {item[0]}: logged twice")
        seen_at[item[0]] = item[1:]
    want_value = None
    seen_value = None
    for edge in sorted(set(want_at) | set(seen_at)):
        want_value = want_at.get(edge, want_value)
        seen_value = seen_at.get(edge, seen_value)
        if want_value != seen_value:
            bad.append(f"out edge {edge}: expected {out_text(want_value)}, "
                       f"seen {out_text(seen_value)}")
    return bad


def summary(result):
    stats = result.stats
    counters = stats.get("counters", {})
    fired = sum(1 for s in result.strobes if s[2])
    fills = sum(1 for s in result.strobes if s[3] == "fill")
    return (f"{len(result.strobes)} strobes ({fired} fired, {fills} fills), "
            f"{stats.get('walks', 0)} walks, {len(result.log)} groups, "
            f"{stats.get('emissions', 0)} emissions, {stats.get('edges', 0)} edges visited, "
            f"{stats.get('fast_skips', 0)} skips in closed form, counters "
            + " ".join(f"{k}={v}" for k, v in counters.items() if v))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scene")
    parser.add_argument("--dense", action="store_true", help="visit every edge")
    parser.add_argument("--strobes", action="store_true", help="list every strobe")
    parser.add_argument("--steps", action="store_true",
                        help="list every step of the walks and the lock state changes")
    args = parser.parse_args(argv)
    scene = parse(args.scene)
    result = run(scene, args.dense, args.steps)
    print(summary(result))
    if result.stopped:
        print(f"stopped: {result.stopped}")
    if args.strobes:
        for edge, shot_id, fire, kind, phase, regions in result.strobes:
            where = "" if phase is None else f" phase {phase:06x} regions {list(regions)}"
            print(f"strobe {edge} id {shot_id} fire {fire} {kind}{where}")
    if args.steps:
        for edge, outcome, segment, phase, slot_edge in result.steps:
            print(f"step {edge} {outcome} segment {segment} phase {phase:06x} slot {slot_edge}")
        for edge, old, new, causes in result.transitions:
            print(f"state {edge} {old} -> {new} causes {causes:02x}")
    for entry in result.log:
        print("group " + " ".join(f"{k} {v}" for k, v in entry.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
