#!/usr/bin/env python3
"""Bit-exact edge-level reference model of the coded-shot correlator kl_xcorr."""

import argparse
import heapq
import sys
from bisect import bisect_right
from dataclasses import dataclass, field

# Geometry
LANES = 16
ENTRIES = 256
TS_MASK = 0x7FFF
DELAY_MASK = 0x3FF
DELAY_SHIFT = 3
SPAN_MAX = 10
LATENCY = 3
CNT_MAX = 0xFFFF
LISTEN_NS = 2048

# Monitor: two shot sets, 16 ns raw bins
MON_BINS = 192
BIN_SHIFT = 7
BIN_MAX = 4095
TOTAL_MAX = (1 << 24) - 1
MON_LATCH = 13
MON_CFG_RESET = 0x00604040
MON_CFG_MASK = 0x0FFFFFFF
RECIP_SHIFT = 27
RECIP = [1040448] * 5 + [1032445, 1016801, 986896, 932068, 838861, 699051]

# Registers
REG_CTRL = 0x000
REG_STATUS = 0x004
REG_IRQ_STATUS = 0x008
REG_IRQ_ENABLE = 0x00C
REG_MON_CFG = 0x010
REG_SHOT_COUNT = 0x014
REG_MON_COUNT = 0x018
REG_MON_PEAK = 0x020
REG_MON_MEAN = 0x024
REG_MON_TOTAL_A = 0x028
REG_MON_TOTAL_B = 0x02C
REG_MON_SHOTS = 0x030
REG_FWD_BASE = 0x100
REG_EARLY_BASE = 0x140
REG_TABLE_BASE = 0x400

CTRL_CODE_EN = 1 << 0
CTRL_MON_EN = 1 << 1
CTRL_SEQ_CLEAR = 1 << 8
CTRL_STAT_CLEAR = 1 << 9

IRQ_INTERFERENCE = 1 << 0
IRQ_WINDOW = 1 << 1
IRQ_SATURATION = 1 << 2
IRQ_EARLY = 1 << 3
IRQ_UNDECIDED = 1 << 4
IRQ_MASK = 0x1F

# kl_top's own line kinds, copied into a derived kl_top scene
TOP_KINDS = ("build", "seed", "test", "reset", "apb", "read", "settled", "object", "end")


def span_clamp(span):
    return min(span, SPAN_MAX)


def popcount(value):
    return bin(value).count("1")


def parity_error(time, parity):
    return (popcount(time & TS_MASK) + (parity & 1)) & 1


def dehop(time, parity, delay):
    """(kind, out_time, out_parity) of one event: kind is 'fwd', 'parity' or 'early'."""
    if parity_error(time, parity):
        return "parity", time, parity
    if time < delay << DELAY_SHIFT:
        return "early", 0, 0
    out = time - (delay << DELAY_SHIFT)
    return "fwd", out, popcount(out) & 1


def mon_bins(span):
    """NBINS: the raw bins that can hold our events, 2,048 ns plus the span in 16 ns bins."""
    return 128 + -(-(1 << span_clamp(span)) // 16)


def shot_set(delay, span):
    """0 for set A, 1 for set B: the top bit of the delay within the span."""
    span = span_clamp(span)
    return (delay >> (span - 1)) & 1 if span else 0


def mean_of(total, span):
    return (total * RECIP[span_clamp(span)]) >> RECIP_SHIFT


def decide(peak, mean, shots_a, shots_b, length, k, minimum):
    """(excess, undecided, flag) of a window from its peak and mean of the per-bin minima."""
    excess = peak - mean if peak > mean else 0
    undecided = int(4 * min(shots_a, shots_b) < length)
    flag = int(not undecided and excess > minimum and 256 * excess * excess > k * k * mean)
    return excess, undecided, flag


def window_result(hist_a, hist_b, shots_a, shots_b, length, span, k, minimum):
    """Latched values of a window: peak, bin, mean, excess, undecided and flag."""
    minima = [min(a, b) for a, b in zip(hist_a[:mon_bins(span)], hist_b[:mon_bins(span)])]
    peak = max(minima)
    mean = mean_of(sum(minima), span)
    excess, undecided, flag = decide(peak, mean, shots_a, shots_b, length, k, minimum)
    return {"peak": peak, "bin": minima.index(peak), "mean": mean, "excess": excess,
            "undecided": undecided, "flag": flag}


# Scene file

@dataclass
class XScene:
    seed: int = 0
    test: str = ""
    resets: list = field(default_factory=list)
    strobes: list = field(default_factory=list)
    events: list = field(default_factory=list)
    writes: list = field(default_factory=list)
    reads: list = field(default_factory=list)
    outs: list = field(default_factory=list)
    strobes_out: list = field(default_factory=list)
    codes: list = field(default_factory=list)
    delays: list = field(default_factory=list)
    irqs: list = field(default_factory=list)
    top_lines: list = field(default_factory=list)
    other_kinds: dict = field(default_factory=dict)
    end: int = -1


def parse(path):
    """kl_xcorr's lines of a scene file. kl_top's lines are kept as text, unknown kinds counted."""
    scene = XScene()
    last_edge = -1
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            try:
                if kind in TOP_KINDS:
                    scene.top_lines.append(line.rstrip("\n"))
                    if kind == "seed":
                        scene.seed = int(parts[1])
                    elif kind == "test":
                        scene.test = " ".join(parts[1:])
                    elif kind == "end":
                        scene.end = int(parts[1])
                elif kind == "strobe":
                    edge = int(parts[1])
                    scene.strobes.append((edge, int(parts[2])))
                    last_edge = max(last_edge, edge)
                elif kind == "event":
                    edge = int(parts[1])
                    scene.events.append((edge, int(parts[2]), int(parts[3]), int(parts[4])))
                    last_edge = max(last_edge, edge)
                elif kind == "xapb":
                    edge = int(parts[1])
                    strobe = int(parts[4], 16) if len(parts) > 4 else 0xF
                    err = int(parts[5]) if len(parts) > 5 else None
                    scene.writes.append((edge, int(parts[2], 16), int(parts[3], 16), strobe,
                                         err))
                    last_edge = max(last_edge, edge)
                elif kind == "xread":
                    edge = int(parts[1])
                    scene.reads.append((edge, int(parts[2], 16), int(parts[3], 16),
                                        int(parts[4])))
                    last_edge = max(last_edge, edge)
                elif kind == "xreset":
                    scene.resets.append((int(parts[1]), int(parts[2])))
                    last_edge = max(last_edge, int(parts[2]))
                elif kind == "xout":
                    scene.outs.append((int(parts[1]), int(parts[2]), int(parts[3]),
                                       int(parts[4])))
                elif kind == "xstrobe":
                    scene.strobes_out.append((int(parts[1]), int(parts[2])))
                elif kind == "xcode":
                    scene.codes.append((int(parts[1]), int(parts[2])))
                elif kind == "xdelay":
                    scene.delays.append((int(parts[1]), int(parts[2])))
                elif kind == "xirq":
                    scene.irqs.append((int(parts[1]), int(parts[2])))
                else:
                    scene.other_kinds[kind] = scene.other_kinds.get(kind, 0) + 1
            except (IndexError, ValueError) as err:
                raise ValueError(f"{path}:{number}: {err}") from err
    if scene.end < 0:
        scene.end = last_edge + LATENCY
    return scene


# State

@dataclass
class Window:
    """Counts of the open monitor window, per shot set (0 is A, 1 is B)."""
    length: int = 1
    shots: int = 0
    hist: list = field(default_factory=lambda: [[0] * MON_BINS, [0] * MON_BINS])
    total: list = field(default_factory=lambda: [0, 0])
    set_shots: list = field(default_factory=lambda: [0, 0])
    open_edge: int = 0
    events: int = 0


LATCH_KEYS = ("peak", "bin", "mean", "excess", "total_a", "total_b", "shots_a", "shots_b",
              "flag", "undecided")


class XState:
    """Every register, the table, the sequencer and the monitor after one edge."""

    def __init__(self):
        self.code_en = 0
        self.mon_en = 0
        self.span = 0
        self.index = 0
        self.table = [0] * ENTRIES
        self.shot_delay = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.mon_cfg = MON_CFG_RESET
        self.shot_count = 0
        self.mon_ended = 0
        self.mon_flagged = 0
        self.fwd = [0] * LANES
        self.early = [0] * LANES
        self.latch = dict.fromkeys(LATCH_KEYS, 0)
        self.window = None
        self.shot_set = 0

    @property
    def next_delay(self):
        if not self.code_en:
            return 0
        return self.table[self.index] & ((1 << span_clamp(self.span)) - 1)

    @property
    def irq(self):
        return int((self.irq_status & self.irq_enable) != 0)

    def read(self, addr):
        """(data, pslverr) of a read from this state."""
        a = addr & 0xFFC
        lat = self.latch
        if a == REG_CTRL:
            return self.code_en | self.mon_en << 1 | self.span << 4, 0
        if a == REG_STATUS:
            return (self.index | self.next_delay << 8 | int(self.window is not None) << 20
                    | lat["flag"] << 21 | lat["undecided"] << 22), 0
        if a == REG_IRQ_STATUS:
            return self.irq_status, 0
        if a == REG_IRQ_ENABLE:
            return self.irq_enable, 0
        if a == REG_MON_CFG:
            return self.mon_cfg, 0
        if a == REG_SHOT_COUNT:
            return self.shot_count, 0
        if a == REG_MON_COUNT:
            return self.mon_ended | self.mon_flagged << 16, 0
        if a == REG_MON_PEAK:
            return lat["peak"] | lat["bin"] << 16, 0
        if a == REG_MON_MEAN:
            return lat["mean"] | lat["excess"] << 16, 0
        if a == REG_MON_TOTAL_A:
            return lat["total_a"], 0
        if a == REG_MON_TOTAL_B:
            return lat["total_b"], 0
        if a == REG_MON_SHOTS:
            return lat["shots_a"] | lat["shots_b"] << 16, 0
        if REG_FWD_BASE <= a < REG_FWD_BASE + 4 * LANES:
            return self.fwd[(a - REG_FWD_BASE) >> 2], 0
        if REG_EARLY_BASE <= a < REG_EARLY_BASE + 4 * LANES:
            return self.early[(a - REG_EARLY_BASE) >> 2], 0
        if REG_TABLE_BASE <= a < REG_TABLE_BASE + 4 * ENTRIES:
            return self.table[(a - REG_TABLE_BASE) >> 2], 0
        return 0, 1


def write_error(addr, strobe):
    a = addr & 0xFFC
    if strobe != 0xF:
        return 1
    if a in (REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_MON_CFG):
        return 0
    return int(not REG_TABLE_BASE <= a < REG_TABLE_BASE + 4 * ENTRIES)


# Replay

@dataclass
class Pending:
    """What inputs sampled two edges earlier do at one edge."""
    fwd: list = field(default_factory=list)
    early: list = field(default_factory=list)
    shot: int = 0
    strobe_id: int = -1
    outs: list = field(default_factory=list)
    mon_times: list = field(default_factory=list)
    mon_set: int = 0
    latches: list = field(default_factory=list)


@dataclass
class XResult:
    outs: dict = field(default_factory=dict)
    strobes_out: list = field(default_factory=list)
    codes: dict = field(default_factory=dict)
    shot_delays: dict = field(default_factory=dict)
    reads: list = field(default_factory=list)
    write_errors: list = field(default_factory=list)
    delay_steps: list = field(default_factory=list)
    irq_steps: list = field(default_factory=list)
    windows: list = field(default_factory=list)
    counts: dict = field(default_factory=dict)
    state: object = None
    first_reset: int = -1

    def step_value(self, steps, edge):
        """Value of a stepped output as sampled at an edge (None before the first step)."""
        index = bisect_right(steps, (edge, 1 << 30)) - 1
        return steps[index][1] if index >= 0 else None

    def code_delay_at(self, edge):
        return self.step_value(self.delay_steps, edge)

    def irq_at(self, edge):
        return self.step_value(self.irq_steps, edge)


class XReplay:
    """Edge-by-edge replay of kl_xcorr, visiting only edges at which something happens."""

    def __init__(self, scene):
        self.scene = scene
        self.state = XState()
        self.pending = {}
        self.heap = []
        self.queued = set()
        self.result = XResult()
        self.counts = {"events": 0, "forwarded": 0, "parity": 0, "early": 0, "lost": 0,
                       "strobes": 0, "strobes_lost": 0, "counted": 0, "ignored": 0}

    def visit(self, edge):
        if edge not in self.queued:
            self.queued.add(edge)
            heapq.heappush(self.heap, edge)

    def later(self, edge):
        self.visit(edge)
        if edge not in self.pending:
            self.pending[edge] = Pending()
        return self.pending[edge]

    def run(self):
        scene = self.scene
        strobes = {}
        events = {}
        writes = {}
        reads = {}
        for edge, shot_id in scene.strobes:
            strobes[edge] = shot_id
            self.visit(edge)
        for edge, lane, time, parity in scene.events:
            events.setdefault(edge, []).append((lane, time, parity))
            self.visit(edge)
        for edge, addr, data, strobe, err in scene.writes:
            writes.setdefault(edge, []).append((addr, data, strobe))
            if err is not None and err != write_error(addr, strobe):
                self.result.write_errors.append((edge, addr, write_error(addr, strobe), err))
            self.visit(edge)
            self.visit(edge + 1)
        for edge, addr, data, err in scene.reads:
            reads.setdefault(edge, []).append((addr, data, err))
            self.visit(edge)
        resets = sorted(scene.resets)
        starts = [first for first, _ in resets]
        for first, _ in resets:
            self.visit(first)
        self.result.first_reset = starts[0] if starts else -1

        last_delay = None
        last_irq = None
        while self.heap:
            edge = heapq.heappop(self.heap)
            index = bisect_right(starts, edge) - 1
            if index >= 0 and edge <= resets[index][1]:
                self.reset(edge, strobes.get(edge), events.get(edge, ()), reads.get(edge, ()))
            else:
                self.edge(edge, strobes.get(edge), events.get(edge, ()), writes.get(edge, ()),
                          reads.get(edge, ()))
            delay = self.state.next_delay
            if delay != last_delay:
                self.result.delay_steps.append((edge + 1, delay))
                last_delay = delay
            irq = self.state.irq
            if irq != last_irq:
                self.result.irq_steps.append((edge + 1, irq))
                last_irq = irq
        self.result.state = self.state
        self.result.counts = self.counts
        self.result.strobes_out.sort()
        return self.result

    def reset(self, edge, strobe_id, lane_events, reads):
        # Inputs in reset are ignored, and everything in the pipeline is lost
        for pend in self.pending.values():
            self.counts["lost"] += len(pend.fwd) + len(pend.early)
            self.counts["strobes_lost"] += pend.shot
        if strobe_id is not None:
            self.result.codes[edge] = self.state.next_delay
        self.pending = {}
        self.state = XState()
        self.counts["ignored"] += len(lane_events) + (strobe_id is not None)
        for addr, data, err in reads:
            self.result.reads.append((edge, addr, None, None, data, err))

    def edge(self, edge, strobe_id, lane_events, writes, reads):
        st = self.state
        res = self.result

        # Reads return the state before the edge
        for addr, data, err in reads:
            expected, expected_err = st.read(addr)
            res.reads.append((edge, addr, expected, expected_err, data, err))
        ctrl_before = (st.code_en, st.mon_en, st.span, st.mon_cfg)
        port_before = st.next_delay
        irq_set = 0
        counted = {"fwd": [0] * LANES, "early": [0] * LANES, "shot": 0, "ended": 0,
                   "flagged": 0}

        # Work of inputs sampled two edges ago
        pend = self.pending.pop(edge, None)
        if pend is not None:
            for lane in pend.fwd:
                counted["fwd"][lane] += 1
            for lane in pend.early:
                counted["early"][lane] += 1
            if pend.early:
                irq_set |= IRQ_EARLY
            counted["shot"] = pend.shot
            if pend.outs:
                res.outs.setdefault(edge + 1, []).extend(pend.outs)
            if pend.strobe_id >= 0:
                res.strobes_out.append((edge + 1, pend.strobe_id))
        self.monitor(edge, pend, ctrl_before)
        for values in (pend.latches if pend is not None else ()):
            st.latch = {key: values[key] for key in LATCH_KEYS}
            counted["ended"] += 1
            counted["flagged"] += values["flag"]
            irq_set |= IRQ_WINDOW
            if values["flag"]:
                irq_set |= IRQ_INTERFERENCE
            if values["undecided"]:
                irq_set |= IRQ_UNDECIDED

        # Strobe: the shot takes the port value, the index steps
        if strobe_id is not None:
            self.counts["strobes"] += 1
            res.codes[edge] = port_before
            res.shot_delays[edge] = port_before
            st.shot_delay = port_before
            st.shot_set = shot_set(port_before, st.span)
            if st.code_en:
                st.index = (st.index + 1) % ENTRIES
            later = self.later(edge + 2)
            later.shot = 1
            later.strobe_id = strobe_id
            later.mon_set = st.shot_set

        # Events de-hopped with the delay of the latest strobe
        if lane_events:
            later = self.later(edge + 2)
            later.mon_set = st.shot_set
            for lane, time, parity in lane_events:
                self.counts["events"] += 1
                later.mon_times.append(time)
                kind, out_time, out_parity = dehop(time, parity, st.shot_delay)
                self.counts[kind if kind != "fwd" else "forwarded"] += 1
                if kind == "early":
                    later.early.append(lane)
                    continue
                later.fwd.append(lane)
                later.outs.append((lane, out_time, out_parity))

        # Writes
        stat_clear = 0
        for addr, data, strobe in writes:
            if write_error(addr, strobe):
                continue
            a = addr & 0xFFC
            if a == REG_CTRL:
                st.code_en = data & 1
                st.mon_en = data >> 1 & 1
                st.span = data >> 4 & 0xF
                if data & CTRL_SEQ_CLEAR:
                    st.index = 0
                if data & CTRL_STAT_CLEAR:
                    stat_clear = 1
            elif a == REG_IRQ_STATUS:
                st.irq_status &= ~(data & IRQ_MASK)
            elif a == REG_IRQ_ENABLE:
                st.irq_enable = data & IRQ_MASK
            elif a == REG_MON_CFG:
                st.mon_cfg = data & MON_CFG_MASK
            else:
                st.table[(a - REG_TABLE_BASE) >> 2] = data & DELAY_MASK

        # Counters: a clear wins over an increment, and only a count that reaches the
        # maximum sets SATURATION
        if stat_clear:
            st.fwd = [0] * LANES
            st.early = [0] * LANES
            st.shot_count = 0
            st.mon_ended = 0
            st.mon_flagged = 0
        else:
            for lane in range(LANES):
                for name in ("fwd", "early"):
                    step = counted[name][lane]
                    if step:
                        values = getattr(st, name)
                        before = values[lane]
                        values[lane] = min(before + step, CNT_MAX)
                        if before < CNT_MAX <= before + step:
                            irq_set |= IRQ_SATURATION
            for name, key in (("shot_count", "shot"), ("mon_ended", "ended"),
                              ("mon_flagged", "flagged")):
                step = counted[key]
                if step:
                    before = getattr(st, name)
                    setattr(st, name, min(before + step, CNT_MAX))
                    if before < CNT_MAX <= before + step:
                        irq_set |= IRQ_SATURATION
        st.irq_status |= irq_set

    def monitor(self, edge, pend, ctrl_before):
        """Work of the monitor edge, which takes the strobe and events sampled two edges ago."""
        st = self.state
        _, mon_en, span, mon_cfg = ctrl_before
        if not mon_en:
            st.window = None
            return
        if pend is None:
            return
        if pend.strobe_id >= 0:
            win = st.window
            if win is not None and win.shots >= win.length:
                self.end_window(edge, win, span, mon_cfg)
                win = None
            if win is None:
                win = st.window = Window(length=max(mon_cfg & 0xFF, 1), open_edge=edge)
            win.shots += 1
            win.set_shots[pend.mon_set] += 1
        win = st.window
        if win is None or not pend.mon_times:
            return

        # Every lane counts, and the events of one edge add to a bin at once
        limit = mon_bins(span)
        adds = {}
        for time in pend.mon_times:
            index = time >> BIN_SHIFT
            if index < limit:
                adds[index] = adds.get(index, 0) + 1
        hist = win.hist[pend.mon_set]
        for index, count in adds.items():
            hist[index] = min(hist[index] + count, BIN_MAX)
            win.total[pend.mon_set] = min(win.total[pend.mon_set] + count, TOTAL_MAX)
            win.events += count
            self.counts["counted"] += count

    def end_window(self, edge, win, span, mon_cfg):
        k = mon_cfg >> 8 & 0xFF
        minimum = mon_cfg >> 16 & 0xFFF
        values = window_result(win.hist[0], win.hist[1], win.set_shots[0], win.set_shots[1],
                               win.length, span, k, minimum)
        values.update(total_a=win.total[0], total_b=win.total[1], shots_a=win.set_shots[0],
                      shots_b=win.set_shots[1])
        latch_edge = edge + MON_LATCH - 2
        self.later(latch_edge).latches.append(values)
        self.result.windows.append({**values, "open_edge": win.open_edge, "end_edge": edge,
                                    "latch_edge": latch_edge, "length": win.length,
                                    "shots": win.shots, "events": win.events,
                                    "span": span_clamp(span), "k": k, "min": minimum,
                                    "hist_a": list(win.hist[0]), "hist_b": list(win.hist[1])})


def run(scene):
    """Expected outputs, code values, counters, monitor windows and register reads."""
    return XReplay(scene).run()


# Checking

MAX_LINES = 200


def check(scene, result=None):
    """Texts for every way the logged outputs depart from the model (empty when they agree)."""
    result = result or run(scene)
    bad = []
    end = scene.end
    start = result.first_reset

    # Events and strobes at kl_top's inputs
    expected = {}
    for edge, items in result.outs.items():
        if edge <= end:
            for lane, time, parity in items:
                expected[(edge, lane)] = (time, parity)
    seen = {}
    for edge, lane, time, parity in scene.outs:
        if (edge, lane) in seen:
            bad.append(f"xout edge {edge} lane {lane}: logged twice")
        seen[(edge, lane)] = (time, parity)
    for key in sorted(set(expected) | set(seen)):
        want = expected.get(key)
        got = seen.get(key)
        if want != got:
            what = lambda v: "none" if v is None else f"time {v[0]} parity {v[1]}"
            bad.append(f"xout edge {key[0]} lane {key[1]}: expected {what(want)} seen {what(got)}")
    want_strobes = [item for item in result.strobes_out if item[0] <= end]
    got_strobes = sorted(scene.strobes_out)
    if want_strobes != got_strobes:
        want_set = set(want_strobes)
        got_set = set(got_strobes)
        for edge, shot_id in sorted(want_set - got_set):
            bad.append(f"xstrobe edge {edge}: expected ID {shot_id}, not seen")
        for edge, shot_id in sorted(got_set - want_set):
            bad.append(f"xstrobe edge {edge}: ID {shot_id} seen, not expected")

    # Code delay at every strobe, and at every change where the bench logs changes
    if scene.strobes and not scene.codes:
        bad.append("no xcode line for the strobes of the scene")
    logged_codes = {edge for edge, _ in scene.codes}
    for edge, _ in scene.strobes:
        if scene.codes and edge not in logged_codes:
            bad.append(f"xcode edge {edge}: strobe without a logged code delay")
    for edge, delay in scene.codes:
        want = result.codes.get(edge)
        if want is None:
            bad.append(f"xcode edge {edge}: no strobe at this edge")
        elif want != delay:
            bad.append(f"xcode edge {edge}: expected {want} seen {delay}")
    for name, logged, steps in (("xdelay", scene.delays, result.delay_steps),
                                ("xirq", scene.irqs, result.irq_steps)):
        bad.extend(check_steps(name, logged, steps, start, end))

    # Register accesses, every read exactly, and the error response of logged writes
    for edge, addr, want_err, err in result.write_errors:
        bad.append(f"xapb edge {edge} {addr:03x}: pslverr expected {want_err} seen {err}")
    for edge, addr, want, want_err, data, err in result.reads:
        if want is None:
            bad.append(f"xread edge {edge} {addr:03x}: completed during reset")
        elif err != want_err:
            bad.append(f"xread edge {edge} {addr:03x}: pslverr expected {want_err} seen {err}")
        elif data != (0 if want_err else want):
            bad.append(f"xread edge {edge} {addr:03x}: expected {0 if want_err else want:08x} "
                       f"seen {data:08x}")
    return bad


def check_steps(name, logged, steps, start, end):
    """A logged output that the bench writes at its first sample and at every change."""
    if not logged:
        return []
    bad = []
    logged = sorted(item for item in logged if item[0] > start)
    if not logged:
        return [f"{name}: nothing logged after the first reset"]
    first = logged[0][0]
    want = [(edge, value) for edge, value in steps if first < edge <= end]
    value = XResult().step_value(steps, first)
    if value != logged[0][1]:
        bad.append(f"{name} edge {first}: expected {value} seen {logged[0][1]}")
    if want != logged[1:]:
        want_set = set(want)
        got_set = set(logged[1:])
        for edge, value in sorted(want_set - got_set):
            bad.append(f"{name} edge {edge}: expected a change to {value}, not seen")
        for edge, value in sorted(got_set - want_set):
            bad.append(f"{name} edge {edge}: change to {value} seen, not expected")
    return bad


# kl_top's view of a chained run

def derive_top_scene(in_path, out_path, scene=None, result=None):
    """Write the scene that kl_top sees: its own lines, and kl_xcorr's outputs as its inputs."""
    scene = scene or parse(in_path)
    result = result or run(scene)
    end = scene.end
    lines = [line for line in scene.top_lines if not line.startswith("end")]
    for edge, shot_id in result.strobes_out:
        if edge <= end:
            lines.append(f"strobe {edge} {shot_id}")
    for edge in sorted(result.outs):
        if edge > end:
            continue
        for lane, time, parity in sorted(result.outs[edge]):
            lines.append(f"event {edge} {lane} {time} {parity}")
    lines.append(f"end {end}")
    with open(out_path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return result


def summary(scene, result):
    c = result.counts
    flagged = sum(w["flag"] for w in result.windows)
    undecided = sum(w["undecided"] for w in result.windows)
    return (f"{c['events']} events ({c['forwarded']} forwarded, {c['parity']} parity, "
            f"{c['early']} early, {c['lost']} lost in reset), {c['strobes']} strobes, "
            f"{len(result.reads)} reads, {len(result.windows)} windows ({flagged} flagged, "
            f"{undecided} undecided), {c['counted']} events in the monitor")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("scene")
    parser.add_argument("--top-scene", help="write the scene that kl_top sees")
    args = parser.parse_args(argv)
    scene = parse(args.scene)
    result = run(scene)
    print(summary(scene, result))
    if args.top_scene:
        derive_top_scene(args.scene, args.top_scene, scene, result)
    for window in result.windows:
        print(f"window {window['open_edge']}-{window['end_edge']}: peak {window['peak']} at bin "
              f"{window['bin']}, mean {window['mean']}, excess {window['excess']}, totals "
              f"{window['total_a']} {window['total_b']}, shots {window['shots_a']} "
              f"{window['shots_b']}, flag {window['flag']}, undecided {window['undecided']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
