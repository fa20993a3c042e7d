#!/usr/bin/env python3
"""Stimulus and expected events for the slot planner testbench.

The expected events come from a reference written from the scheduler's specification ("Phases and
slot edges", "Segment table", "The walk", "Strobes and fire", "Frame groups" and "Where requests
meet"), applied edge by edge. The testbench plays the tracker, the register file and the governor's
permit, so the scenario can put a fault, a rising edge or a swap at any edge it likes. Where a case
needs an edge that only the walk knows (a slot's edge, a ready edge), the scenario runs a copy of the
reference ahead to find it.

Files written to OUTDIR:
  stim.txt    one line per stimulus item, by edge (see write_stim)
  expect.txt  one line per edge at which anything happens or changes (see COLUMNS)
  mult.txt    phase, period, base and edge of the multiplier vectors, in hex
"""

import argparse
import copy
import random
import sys
from collections import Counter, deque
from pathlib import Path

OFF, ACQUIRE, LOCKED, FAULT = 0, 1, 2, 3
PHASE_ONE = 1 << 24
PHASE_MASK = PHASE_ONE - 1
PERIOD_MAX = (1 << 27) - 1
ENTRIES = 128
STEP_EDGES = 16
SLOT_MIN_FLOOR = 834
LOG_DEPTH = 16
END_FULL, END_NO_FIRE, END_FAULT, END_DISABLE = 0, 1, 2, 3

RESET_SETTINGS = {"offset": 0, "slot_min": 834, "frame_shots": 64, "landing": 400, "lead": 32}

# Columns of an expected line. Pulses are those of the edge, status and head as they stand after it.
COLUMNS = ("edge strobe id fire fill denied late spacing missed push overflow "
           "active pending completing level next_id "
           "head_group head_period head_phase head_fired head_denied head_filled head_end "
           "region region_other two_regions three_regions "
           "push_group push_period push_phase push_fired push_denied push_filled push_end "
           "read read_high read_low").split()


def permit(edge):
    """The governor's permit as the testbench drives it: seven edges in eight."""
    mixed = (edge * 2654435761) & 0xFFFFFFFF
    return ((mixed >> 16) & 7) != 0


def pack(start, region, fire, last, step, reserved=0):
    low = (start & PHASE_MASK) | (region << 24) | (int(fire) << 30) | (int(last) << 31)
    high = (step & PHASE_MASK) | (reserved << 24)
    return (high << 32) | low


class Entry:
    def __init__(self, word):
        self.word = word
        self.start = word & PHASE_MASK
        self.region = (word >> 24) & 63
        self.fire = bool((word >> 30) & 1)
        self.last = bool((word >> 31) & 1)
        self.step = (word >> 32) & PHASE_MASK


class Stim:
    __slots__ = ("rise", "period", "state", "cfg", "swap", "pop", "read", "write")

    def __init__(self):
        self.rise = False
        self.period = 0
        self.state = None
        self.cfg = None
        self.swap = False
        self.pop = False
        self.read = None
        self.write = None


NO_STIM = Stim()


def last_segment(bank):
    """The first entry with LAST set, or the final entry."""
    return next((index for index, word in enumerate(bank) if Entry(word).last), ENTRIES - 1)


class Walk:
    """One walk of the active bank."""

    def __init__(self, start, estimate, offset, bank):
        self.start = start
        self.estimate = estimate
        self.base = start + offset
        self.bank = bank
        self.region_last = Entry(bank[last_segment(bank)]).region
        self.waiting = False
        self.cleared_at = None
        self.held_back = False
        self.load(0)
        self.ready = start + STEP_EDGES

    def edge_of(self, phase):
        return self.base + (phase * self.estimate >> 24)

    def load(self, index):
        entry = Entry(self.bank[index])
        self.index = index
        self.last = entry.last or index == ENTRIES - 1
        following = Entry(self.bank[0 if self.last else index + 1])
        self.bound = PHASE_ONE if self.last else following.start
        self.region = entry.region
        self.region_next = following.region
        self.region_before = Entry(self.bank[index - 1]).region if index else self.region_last
        self.start_edge = self.edge_of(entry.start) if index else self.base
        self.fire = entry.fire
        self.step = entry.step
        self.phase = entry.start
        self.slot_edge = self.edge_of(self.phase)

    def advance(self, edge):
        """Move on after a step resolved at edge, False at the end of the walk."""
        self.waiting = False
        following = self.phase + self.step
        if self.fire and self.step != 0 and following < self.bound:
            self.phase = following
            self.slot_edge = self.edge_of(following)
        elif self.last:
            return False
        else:
            self.load(self.index + 1)
        self.ready = edge + STEP_EDGES
        return True

    def regions(self, landing, lead):
        """Own region, the other one when there are exactly two, two and three regions."""
        reached = {self.region}
        if self.slot_edge - lead < self.start_edge:
            reached.add(self.region_before)
        if self.slot_edge + landing >= self.edge_of(self.bound):
            reached.add(self.region_next)
        others = sorted(reached - {self.region})
        other = others[0] if len(others) == 1 else 0
        return self.region, other, int(len(reached) == 2), int(len(reached) == 3)


class Planner:
    """The planner's outcomes, one edge at a time."""

    def __init__(self):
        self.banks = [[0] * ENTRIES, [0] * ENTRIES]
        self.written = [[False] * ENTRIES, [False] * ENTRIES]
        self.active = 0
        self.pending = False
        self.state = OFF
        self.settings = dict(RESET_SETTINGS)
        self.period_count = 0
        self.walk = None
        self.last_strobe = None
        self.completion = None
        self.group = None
        self.group_number = 0
        self.next_id = 0
        self.log = deque()
        self.edge = 0
        self.shown = self.status()
        self.counts = Counter()
        self.completion_skip = False

    def slot_edge_check(self, walk, edge, slot_min):
        """Second check of a waiting slot at its edge: None when it strobes, else the skip."""
        counts = self.counts
        if self.completion is not None:
            counts["edge_skip_completing"] += 1
            if walk.cleared_at is not None and walk.cleared_at < walk.index:
                counts["edge_skip_after_clear"] += 1
            walk.held_back = True
            self.completion_skip = True
            return "spacing"
        if self.last_strobe is not None and edge - self.last_strobe < slot_min:
            counts["edge_skip_spacing"] += 1
            return "spacing"
        if walk.held_back:
            counts["slot_after_edge_skip"] += 1
        if edge == walk.ready:
            counts["slot_at_ready"] += 1
        return None

    def status(self):
        head = self.log[0] if self.log else (0, 0, 0, 0, 0, 0, 0)
        return (self.active, int(self.pending), int(self.completion is not None), len(self.log),
                self.next_id) + tuple(head)

    def step(self, stim):
        """Apply one edge; return the expected line or None."""
        self.edge += 1
        edge = self.edge
        self.completion_skip = False
        before = self.settings
        after = stim.cfg if stim.cfg is not None else before
        state = self.state
        new_state = stim.state if stim.state is not None else state
        rise = stim.rise
        slot_min = max(before["slot_min"], SLOT_MIN_FLOOR)
        if rise:
            assert state in (ACQUIRE, LOCKED), f"rise at {edge} in state {state}"

        # Table port, on the bank idle before the edge
        idle = 1 - self.active
        read_data = None
        if stim.read is not None:
            assert self.written[idle][stim.read], f"read of an unwritten entry at {edge}"
            read_data = self.banks[idle][stim.read]
        if stim.write is not None:
            address, word = stim.write
            self.banks[idle][address] = word
            self.written[idle][address] = True

        # Swap
        swap_now = (stim.swap and state != LOCKED) or (self.pending and (rise or state != LOCKED))
        self.pending = (not swap_now) and (self.pending or stim.swap)
        if swap_now:
            self.active = 1 - self.active
        if rise:
            self.period_count = (self.period_count + 1) & 0xFFFF

        # Walk
        slot = None
        skip = None
        clear = None
        missed = False
        walk = self.walk
        if walk is not None:
            if rise:
                missed = new_state == LOCKED
                self.walk = None
            else:
                resolved = False
                if walk.ready == edge and not walk.waiting:
                    resolved = True
                    if not walk.fire:
                        clear = walk.index
                    elif walk.slot_edge < edge:
                        skip = "late"
                    elif (self.last_strobe is not None
                          and walk.slot_edge - self.last_strobe < slot_min):
                        skip = "spacing"
                    else:
                        walk.waiting = True
                        resolved = False
                        if walk.slot_edge == edge:
                            self.counts["slot_edge_at_ready"] += 1
                if walk.waiting and walk.slot_edge == edge:
                    resolved = True
                    skip = self.slot_edge_check(walk, edge, slot_min)
                    if skip is None:
                        slot = walk
                slot_info = None
                if slot is not None:
                    slot_info = (walk.phase,) + walk.regions(before["landing"], before["lead"])
                if new_state != LOCKED:
                    self.walk = None
                elif resolved and not walk.advance(edge):
                    self.walk = None
        if rise and new_state == LOCKED:
            assert all(self.written[self.active]), f"walk at {edge} on a bank not fully written"
            self.walk = Walk(edge, min(stim.period, PERIOD_MAX), after["offset"],
                             self.banks[self.active])

        # Completion strobe
        fill = (self.completion is not None
                and edge - self.last_strobe >= slot_min)
        assert not (fill and slot is not None), f"two strobes at {edge}"

        fire = (slot is not None and state == LOCKED and new_state == LOCKED and permit(edge)
                and not slot_info[4])
        strobe = slot is not None or fill
        shot_id = 0
        push = None
        denied = slot is not None and not fire
        if strobe:
            shot_id = self.next_id
            self.next_id = (self.next_id + 1) & 0xFF
            self.last_strobe = edge
            if self.group is None:
                assert slot is not None
                self.group = {"number": self.group_number, "period": self.period_count,
                              "phase": slot_info[0], "size": max(before["frame_shots"], 1),
                              "fired": 0, "denied": 0, "filled": 0, "held": 0}
                self.group_number = (self.group_number + 1) & 0xFFFF
            group = self.group
            group["held"] += 1
            group["fired"] += int(fire)
            group["denied"] += int(denied)
            group["filled"] += int(fill)
            if group["held"] == group["size"]:
                if fill and self.completion_skip:
                    self.counts["edge_skip_at_last_fill"] += 1
                end = self.completion if self.completion is not None else END_FULL
                push = (group["number"], group["period"], group["phase"], group["fired"],
                        group["denied"], group["filled"], end)
                self.group = None
                self.completion = None
        if self.completion is None and self.group is not None:
            if state == LOCKED and new_state != LOCKED:
                self.completion = END_DISABLE if new_state == OFF else END_FAULT
            elif clear is not None:
                self.completion = END_NO_FIRE
                walk.cleared_at = clear

        # Frame log
        overflow = False
        if stim.pop and push is not None and len(self.log) == LOG_DEPTH:
            self.counts["full_pop_push"] += 1
        if stim.pop and self.log:
            self.log.popleft()
        if push is not None:
            if len(self.log) < LOG_DEPTH:
                self.log.append(push)
            else:
                overflow = True

        self.state = new_state
        self.settings = after

        # Tally
        counts = self.counts
        counts["strobe"] += int(strobe)
        counts["fired"] += int(fire)
        counts["denied"] += int(denied)
        counts["fill"] += int(fill)
        counts["late"] += int(skip == "late")
        counts["spacing"] += int(skip == "spacing")
        counts["missed"] += int(missed)
        counts["push"] += int(push is not None)
        counts["overflow"] += int(overflow)
        counts["clear"] += int(clear is not None)
        counts["read"] += int(read_data is not None)
        if clear is not None and new_state != LOCKED:
            counts["clear_at_leave"] += 1
        if slot is not None:
            counts["two_regions"] += slot_info[3]
            counts["three_regions"] += slot_info[4]
            if (walk.slot_edge - before["lead"] < walk.start_edge
                    and walk.region_before != walk.region):
                counts["back_reach_entry_0" if walk.index == 0 else "back_reach"] += 1
            if new_state != LOCKED:
                counts["slot_at_leave"] += 1
        if push is not None:
            counts[f"end_{push[6]}"] += 1
        if swap_now:
            counts["swap"] += 1
        if stim.pop and push is not None:
            counts["pop_at_push"] += 1

        status = self.status()
        pulses = (strobe, skip is not None, missed, push is not None, overflow,
                  read_data is not None)
        if not any(pulses) and status == self.shown:
            return None
        self.shown = status
        region = slot_info[1:] if slot is not None else (0, 0, 0, 0)
        entry = push if push is not None else (0, 0, 0, 0, 0, 0, 0)
        read_word = read_data if read_data is not None else 0
        fields = [edge, int(strobe), shot_id, int(fire), int(fill), int(denied),
                  int(skip == "late"), int(skip == "spacing"), int(missed), int(push is not None),
                  int(overflow)] + list(status) + list(region) + list(entry) + [
                      int(read_data is not None), read_word >> 32, read_word & 0xFFFFFFFF]
        assert len(fields) == len(COLUMNS)
        return " ".join(str(v) for v in fields)


class Scenario:
    """Stimulus planned in edge order. The reference runs behind the plan, only over edges whose
    stimulus is settled, and a copy of it can be run ahead to find the edge a case needs."""

    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.stims = {}
        self.model = Planner()
        self.lines = []
        self.now = 0
        self.state = OFF
        self.last_rise = None
        self.settings = dict(RESET_SETTINGS)

    def at(self, edge):
        assert edge > self.now, f"stimulus at {edge} is behind the reference at {self.now}"
        stim = self.stims.get(edge)
        if stim is None:
            stim = Stim()
            self.stims[edge] = stim
        return stim

    def run_to(self, edge):
        """Run the reference through edge, whose stimulus is then settled."""
        while self.now < edge:
            self.now += 1
            line = self.model.step(self.stims.get(self.now, NO_STIM))
            if line is not None:
                self.lines.append(line)

    def ahead(self, settled, until, predicate):
        """First edge after settled and up to until at which predicate(model, line) holds, on a
        copy of the reference run over the stimulus planned so far."""
        self.run_to(settled)
        model = copy.deepcopy(self.model)
        for edge in range(self.now + 1, until + 1):
            line = model.step(self.stims.get(edge, NO_STIM))
            if predicate(model, line):
                return edge, model
        raise AssertionError(f"no edge up to {until} for the case")

    def truncate(self, edge):
        """Forget every stimulus planned after edge."""
        for later in [e for e in self.stims if e > edge]:
            del self.stims[later]
        states = [(e, s.state) for e, s in self.stims.items() if s.state is not None]
        self.state = max(states)[1] if states else OFF
        rises = [e for e, s in self.stims.items() if s.rise]
        self.last_rise = max(rises) if rises and self.state in (ACQUIRE, LOCKED) else None
        settings = [(e, s.cfg) for e, s in self.stims.items() if s.cfg is not None]
        self.settings = dict(max(settings, key=lambda item: item[0])[1] if settings
                             else RESET_SETTINGS)

    def state_before(self, edge):
        states = [(e, s.state) for e, s in self.stims.items()
                  if s.state is not None and e < edge]
        return max(states)[1] if states else OFF

    # Tracker
    def set_state(self, edge, state):
        self.at(edge).state = state
        if state != LOCKED:
            self.last_rise = None
        self.state = state

    def rise(self, edge, state=None):
        assert self.state in (ACQUIRE, LOCKED)
        stim = self.at(edge)
        stim.rise = True
        stim.period = (min(edge - self.last_rise, PERIOD_MAX) if self.last_rise is not None
                       else 0)
        if state is not None:
            stim.state = state
            self.state = state
        self.last_rise = edge if self.state in (ACQUIRE, LOCKED) else None

    def lock(self, edge, periods, lock_periods=3):
        """Enter Acquire at edge and lock at the rise that ends the last of lock_periods measured
        periods. Returns the lock edge."""
        self.set_state(edge, ACQUIRE)
        rise_edge = edge + self.rng.randint(100, periods[0])
        self.rise(rise_edge)
        for index in range(lock_periods):
            rise_edge += periods[min(index + 1, len(periods) - 1)]
            self.rise(rise_edge, LOCKED if index == lock_periods - 1 else None)
        return rise_edge

    def run_periods(self, periods):
        edge = self.last_rise
        for period in periods:
            edge += period
            self.rise(edge)
        return edge

    # Register file
    def configure(self, edge, **values):
        """Settings in effect after edge, where the shadow loads at edge."""
        stim = self.at(edge)
        assert self.state_before(edge) != LOCKED or stim.rise, f"settings at {edge} while Locked"
        self.settings = dict(self.settings, **values)
        stim.cfg = dict(self.settings)

    def write_entry(self, edge, index, word):
        self.at(edge).write = (index, word)

    def read_entry(self, edge, index):
        self.at(edge).read = index

    def write_bank(self, edge, words):
        for index, word in enumerate(words):
            self.write_entry(edge + 2 * index, index, word)
        return edge + 2 * len(words)

    def swap(self, edge):
        self.at(edge).swap = True

    def pop(self, edge):
        self.at(edge).pop = True

    def pops(self, first, last, every):
        edge = first
        while edge <= last:
            self.pop(edge)
            edge += every + self.rng.randint(0, every)


# Tables

def cycles_to_phase(cycles, period):
    return (cycles * PHASE_ONE) // period


def fill_table(segments, rng):
    """Pad a list of entry words to 128 entries with words that the walk never reaches."""
    words = list(segments)
    while len(words) < ENTRIES:
        words.append(rng.getrandbits(64))
    return words


def random_table(rng, period, slot_min):
    """Segments of every kind in rising phase order, the last one marked."""
    words = []
    phase = rng.choice([0, rng.randint(0, cycles_to_phase(3000, period))])
    region = rng.randint(0, 63)
    count = rng.randint(4, 12)
    for index in range(count):
        kind = rng.choices(["spaced", "dense", "tiny", "single", "clear", "near"],
                           [5, 2, 1, 1, 2, 2])[0]
        if rng.random() < 0.6:
            region = rng.randint(0, 63)
        last = index == count - 1
        if kind == "spaced":
            step = cycles_to_phase(rng.randint(slot_min, slot_min * 3), period)
        elif kind == "near":
            step = cycles_to_phase(slot_min + rng.randint(0, 40), period)
        elif kind == "dense":
            step = cycles_to_phase(rng.randint(17, slot_min - 1), period)
        elif kind == "tiny":
            step = cycles_to_phase(rng.randint(1, 15), period)
        else:
            step = 0 if kind == "single" else rng.getrandbits(24)
        fire = kind != "clear"
        words.append(pack(phase, region, fire, last, step, rng.getrandbits(8)))
        span = cycles_to_phase(rng.randint(2000, 12000), period)
        if kind == "tiny":
            span = cycles_to_phase(rng.randint(50, 400), period)
        phase += span
        if phase >= PHASE_ONE:
            words[-1] = pack(Entry(words[-1]).start, region, fire, True, Entry(words[-1]).step)
            break
    return fill_table(words, rng)


def full_table(rng, period):
    """All 128 entries in use, none marked last: entry 127 ends the period."""
    words = []
    span = PHASE_ONE // ENTRIES
    for index in range(ENTRIES):
        fire = rng.random() < 0.85
        step = cycles_to_phase(rng.choice([900, 1300, 2100]), period)
        words.append(pack(index * span + rng.randint(0, span // 4), rng.randint(0, 3), fire, False,
                          step, rng.getrandbits(8)))
    return words


def odd_table(rng, period):
    """A segment that starts past its bound, a step landing on the bound, the same region across
    a bound, and a last segment whose slots run to the period's end into entry 0's region."""
    step = cycles_to_phase(1000, period)
    words = [
        pack(0x000000, 7, True, False, step),
        pack(0x300000, 8, True, False, step),
        pack(0x200000, 9, True, False, step),
        pack(0x380000, 9, True, False, 0x020000),
        pack(0x3C0000, 10, True, False, step),
        pack(0xF00000, 11, True, True, step),
    ]
    # Phase 0x380000 + 2 x 0x020000 reaches 0x3C0000 exactly, which is not below the bound
    return fill_table(words, rng)


def far_table(rng, period):
    """A slot 100 edges after the rise and the next one 2^17 + 100 edges after its ready edge."""
    near = -(-100 * PHASE_ONE // period)
    far = -(-(100 + STEP_EDGES + (1 << 17) + 100) * PHASE_ONE // period)
    assert (near * period >> 24) == 100
    return fill_table([pack(near, 1, True, False, 0), pack(far, 2, True, True, 0)], rng)


def handover_table(rng, period, step):
    """Slots at 2,000, 3,100 and 4,200 edges after the rise, a segment with FIRE clear and then
    slots from 5,300 on, step edges apart, to the period's end. With SLOT_MIN 1,000 and groups of
    8, the completion after the third slot strobes at 5,200 to 9,200 and the slots that come
    while it runs wait and are skipped at their edges. A step of 1,500 puts a slot at 9,800, which
    is skipped as too close to the last completion strobe, and a step of 1,300 one at 9,200, the
    edge of that strobe. The slots after them strobe."""
    def phase(cycles):
        # The smallest phase whose edge is the given one, so that the edges are exact
        return -(-cycles * PHASE_ONE // period)
    words = [
        pack(phase(2000), 30, True, False, phase(1100)),
        pack(phase(4500), 31, False, False, 0),
        pack(phase(5300), 32, True, True, phase(step)),
    ]
    return fill_table(words, rng)


def exact_phase(cycles, period):
    """The smallest phase whose edge is the given number of cycles after the walk's base."""
    return -(-cycles * PHASE_ONE // period)


REACH_PERIOD = 40000
REACH_LEAD = 1000
REACH_LANDING = 1200
LATE_LAST = (exact_phase(9100, REACH_PERIOD), 20)


def reach_table(rng):
    """Segments for both ends of the landing window at a 40,000-cycle period. Entry 2 is shorter
    than the window and lies between three regions. Entry 6 is the last, so the entries after it
    are never walked, and their regions must not be taken for the one before entry 0."""
    def phase(cycles):
        return exact_phase(cycles, REACH_PERIOD)
    words = [
        pack(0, 10, True, False, phase(999)),
        pack(phase(5900), 11, True, False, phase(1000)),
        pack(phase(8800), 12, True, False, 0),
        pack(phase(9100), 13, True, False, 0),
        pack(phase(12000), 14, True, False, 0),
        pack(phase(12300), 13, True, False, 0),
        pack(phase(20000), 15, True, True, phase(4700)),
    ]
    tail = fill_table(words, rng)[len(words):]
    # Keep the unwalked entries out of regions 10 to 20, so that a wrong pick shows
    tail = [(word & ~(63 << 24)) | (rng.choice([1, 2, 3, 40, 63]) << 24) for word in tail]
    return words + tail


def example_table(rng):
    """The period worked through in the design document."""
    words = [
        pack(0x000000, 4, False, False, 0),
        pack(0x080000, 5, True, False, 0x01C000),
        pack(0x0C0000, 6, False, True, 0),
    ]
    return fill_table(words, rng)


# Checks of the reference against the specification's own figures

def walk_check():
    """The walk of the specification's example under "The walk"."""
    rng = random.Random(1)
    words = fill_table([pack(0x010000, 1, True, True, 0x00E000)], rng)
    walk = Walk(10000, 166500, -4, words)
    assert walk.ready == 10016 and walk.slot_edge == 10646, walk.slot_edge
    assert walk.advance(10646) and walk.ready == 10662 and walk.slot_edge == 11215
    assert walk.advance(10662) and walk.ready == 10678 and walk.slot_edge == 11784


def example_check():
    rng = random.Random(2)
    model = Planner()
    words = example_table(rng)
    for bank in (0, 1):
        model.banks[bank] = list(words)
        model.written[bank] = [True] * ENTRIES
    model.settings = dict(RESET_SETTINGS, offset=-5, frame_shots=4, landing=400)
    model.state = LOCKED
    model.edge = 49999
    stim = Stim()
    stim.rise = True
    stim.period = 166500
    model.step(stim)
    strobes = []
    log = []
    for _ in range(10000):
        line = model.step(NO_STIM)
        if line is not None:
            row = dict(zip(COLUMNS, (int(v) for v in line.split())))
            if row["strobe"]:
                strobes.append(row)
            if row["push"]:
                log.append(row)
    assert [row["edge"] for row in strobes] == [55198, 56336, 57474, 58308], strobes
    assert [row["fill"] for row in strobes] == [0, 0, 0, 1]
    # The first slot of segment 1 lies on the segment's start edge, so with the lead of 32 its window
    # reaches back into segment 0 (region 4). The third one reaches on into segment 2 (region 6).
    assert [row["two_regions"] for row in strobes] == [1, 0, 1, 0]
    assert (strobes[0]["region"], strobes[0]["region_other"]) == (5, 4)
    assert (strobes[2]["region"], strobes[2]["region_other"]) == (5, 6)
    fired = sum(row["fire"] for row in strobes)
    assert len(log) == 1 and log[0]["edge"] == 58308
    assert [log[0][name] for name in ("push_phase", "push_fired", "push_denied", "push_filled",
                                      "push_end")] == [0x080000, fired, 3 - fired, 1, END_NO_FIRE]


def landing_check():
    """The slots of reach_table with OFFSET 16, LANDING_LEAD 1,000 and LANDING_WINDOW 1,200, worked
    out from "Energy governor" by hand. Edges are cycles after the walk's base R + 16 and list the
    strobe, its other region when it has two, and whether it has three and so strobes with fire
    low.
    Entry 0 at 0 and 999 reaches back past R + 16 into the last segment (entry 6, region 15), at
    1,998 it no longer does. At 4,995 the window reaches 6,195, past entry 1 at 5,900. Entry 1 at
    5,900 reaches back into region 10 and at 6,900 just not (6,900 - 1,000 is its start), and at
    7,900 its window reaches entry 2 at 8,800. Entry 2 at 8,800 reaches region 11 behind and region
    13 ahead, three in all. Entry 3 at 9,100 and entry 5 at 12,300 are 300 after a strobe and are
    spacing skips. Entry 4 at 12,000 reaches region 13 on both sides, two in all. Entry 6 at 20,000
    reaches back into region 13, and at 38,800 its window ends exactly on the period's end at
    40,000 and reaches entry 0 (region 10)."""
    expected = [(0, [15], 0), (999, [15], 0), (1998, [], 0), (2997, [], 0), (3996, [], 0),
                (4995, [11], 0), (5900, [10], 0), (6900, [], 0), (7900, [12], 0),
                (8800, [], 1), (12000, [13], 0), (20000, [13], 0), (24700, [], 0),
                (29400, [], 0), (34100, [], 0), (38800, [10], 0)]
    rng = random.Random(3)
    words = reach_table(rng)
    assert last_segment(words) == 6
    assert len({Entry(word).region for word in words[7:]} & set(range(10, 21))) == 0
    model = Planner()
    for bank in (0, 1):
        model.banks[bank] = list(words)
        model.written[bank] = [True] * ENTRIES
    model.settings = dict(RESET_SETTINGS, offset=16, landing=REACH_LANDING, lead=REACH_LEAD)
    model.state = LOCKED
    model.edge = 99999
    stim = Stim()
    stim.rise = True
    stim.period = REACH_PERIOD
    model.step(stim)
    base = 100016
    seen = []
    for _ in range(REACH_PERIOD - 100):
        line = model.step(NO_STIM)
        if line is not None:
            row = dict(zip(COLUMNS, (int(v) for v in line.split())))
            if row["strobe"]:
                three = row["three_regions"]
                others = [row["region_other"]] if row["two_regions"] else []
                if three:
                    assert not row["fire"] and row["denied"] and not others
                seen.append((row["edge"] - base, others, three))
    assert seen == expected, seen


# Scenario

def build(seed):
    scene = Scenario(seed)
    rng = scene.rng
    period = 40000

    # Table a on bank 1 and the odd table on bank 0 while Off, with a read-back of bank 0
    edge = scene.write_bank(4, random_table(rng, period, 900))
    scene.swap(edge + 2)
    edge = scene.write_bank(edge + 4, odd_table(rng, period))
    for index in (0, 1, 5, 127):
        scene.read_entry(edge + 2 + 2 * index, index)
    scene.configure(edge + 300, frame_shots=5, slot_min=900, offset=-3)

    # Lock on table a. A swap request waits for the next rise and a second one changes nothing.
    # A new table written into the idle bank while Locked is swapped in at a later rise.
    lock = scene.lock(edge + 1000, [period, period + 3, period - 2, period + 1])
    scene.swap(lock + period // 3)
    scene.swap(lock + period // 3 + 40)
    edge = scene.write_bank(lock + period + 5000, random_table(rng, period, 900))
    scene.read_entry(edge + 2, 3)
    scene.swap(lock + 2 * period + period // 2)
    end = scene.run_periods([period + rng.randint(-40, 40) for _ in range(6)])
    scene.pops(lock + 5000, end, 30000)

    # A fault at the edge of a walk slot, after which the group is completed while SLOT_MIN and
    # FRAME_SHOTS change
    found, _ = scene.ahead(end - 2 * period, end, lambda model, line: line is not None
                           and line.split()[1] == "1" and line.split()[4] == "0")
    scene.truncate(found - 1)
    scene.set_state(found, FAULT)
    scene.configure(found + 500, slot_min=1500)
    scene.configure(found + 4000, slot_min=500, frame_shots=0)
    scene.pops(found + 100, found + 50000, 5000)

    # Groups of one and no pops for a while, so the log fills and overflows, then the walk is cut
    # by a rising edge at a waiting slot's edge
    scene.set_state(found + 60000, ACQUIRE)
    lock = scene.lock(found + 60001, [period] * 4)
    end = scene.run_periods([period - 5 * k for k in range(4)])
    found, _ = scene.ahead(lock, end, lambda model, line: line is not None
                           and line.split()[COLUMNS.index("overflow")] == "1")
    scene.pop(found)
    found, model = scene.ahead(end - period, end, lambda model, line: model.walk is not None
                               and model.walk.waiting)
    scene.truncate(model.walk.slot_edge - 1)
    scene.rise(model.walk.slot_edge)
    end = scene.run_periods([period + 7, period + 9])
    scene.pops(found + 10, end, 3000)

    # FRAME_SHOTS 7 and OFFSET 16 loaded at a rise while Locked
    edge = end + period
    scene.rise(edge)
    scene.configure(edge, frame_shots=7, offset=16)
    end = scene.run_periods([period + rng.randint(-100, 100) for _ in range(5)])
    scene.pops(edge + 10, end, 20000)

    # A rising edge into Fault at the ready edge of a step that would be skipped: it is cut short
    found, _ = scene.ahead(end - 4 * period, end, lambda model, line: line is not None
                           and "1" in (line.split()[COLUMNS.index("spacing")],
                                       line.split()[COLUMNS.index("late")]))
    scene.truncate(found - 1)
    scene.rise(found, FAULT)
    scene.set_state(found + 5000, ACQUIRE)
    lock = scene.lock(found + 5001, [period] * 4)
    end = scene.run_periods([period] * 3)

    # A step ready at the edge of a fault: it resolves, then the walk stops
    found, _ = scene.ahead(end - 2 * period, end, lambda model, line: model.walk is not None
                           and not model.walk.waiting and model.walk.ready == model.edge + 1)
    scene.truncate(found)
    scene.set_state(found + 1, FAULT)

    # Disable while a group is partly filled
    scene.set_state(found + 20000, ACQUIRE)
    scene.configure(found + 20000, frame_shots=9, offset=15)
    lock = scene.lock(found + 20001, [period] * 4)
    end = scene.run_periods([period, period])
    found, _ = scene.ahead(lock, end, lambda model, line: model.group is not None
                           and model.group["held"] in (2, 3) and model.completion is None
                           and model.walk is not None and model.walk.waiting)
    scene.truncate(found + 29)
    scene.set_state(found + 30, OFF)
    scene.pops(found + 100, found + 20000, 1000)

    # A rising edge into Fault at a waiting slot's edge: no strobe and no missed walk
    scene.set_state(found + 20000, ACQUIRE)
    scene.configure(found + 20000, frame_shots=64, offset=-20)
    lock = scene.lock(found + 20001, [period] * 4)
    end = scene.run_periods([period] * 4)
    found, model = scene.ahead(lock + period, end, lambda model, line: model.walk is not None
                               and model.walk.waiting and model.group is not None
                               and model.group["held"] < 40)
    waiting_edge = model.walk.slot_edge
    scene.truncate(waiting_edge - 1)
    scene.rise(waiting_edge, FAULT)
    scene.configure(waiting_edge + 100, slot_min=1500)

    # The completion of the large group runs on through the next lock, whose slots are spacing
    # skips while it runs
    short = 9000
    scene.set_state(waiting_edge + 2000, ACQUIRE)
    lock = scene.lock(waiting_edge + 2001, [short] * 4, lock_periods=2)
    end = scene.run_periods([short] * 10)

    # A table written while Locked and a pending swap taken at a rise, with entry 0 written at that
    # same edge into the bank that becomes active, and OFFSET 16 so that its slot lies on the ready
    # edge. Then a swap written at a rising edge, which waits for the next one.
    edge = scene.write_bank(end + 100, full_table(rng, short))
    scene.swap(edge + 4)
    scene.swap(edge + 10)
    first = scene.run_periods([short])
    scene.write_entry(first, 0, pack(0x000000, 12, True, False, cycles_to_phase(1000, short)))
    scene.configure(first, offset=16, slot_min=834)
    second = scene.run_periods([short])
    scene.swap(second)
    scene.write_entry(second + 2, 0, pack(0x000000, 13, True, False, cycles_to_phase(900, short)))
    end = scene.run_periods([short + 3, short - 3, short, short])
    scene.pops(first, end, 3000)

    # A long idle stretch, past the range of the count of edges since the last strobe. The lock
    # after it is onto one segment from phase 0 with OFFSET 16, so its first slot lies on the ready
    # edge, 2^17 + 400 edges after the last strobe.
    scene.set_state(end + 10, OFF)
    scene.configure(end + 30, frame_shots=3, slot_min=834, landing=4095)
    scene.pops(end + 100, end + 2000, 50)
    scene.write_bank(end + 3000, [pack(0, 20, True, True, cycles_to_phase(1000, 20000))])
    scene.swap(end + 4000)
    scene.configure(end + 4100, offset=16)
    scene.run_to(end + 60000)
    assert scene.model.completion is None
    lock = scene.model.last_strobe + (1 << 17) + 400 - STEP_EDGES
    scene.set_state(lock - 40500, ACQUIRE)
    scene.rise(lock - 20000)
    scene.rise(lock, LOCKED)
    end = scene.run_periods([20000])
    scene.set_state(end + 3000, OFF)
    edge = end + 10000

    # The period of the design document at 2 kHz, then a lock with the most negative offset
    scene.configure(edge - 10, offset=-5, frame_shots=4, landing=400)
    scene.write_bank(edge - 1000, example_table(rng)[:3])
    scene.swap(edge - 100)
    big = 166500
    lock = scene.lock(edge, [big] * 4, lock_periods=1)
    end = scene.run_periods([big, big - 1])
    scene.pops(lock, end, 40000)
    scene.set_state(end + 5000, FAULT)

    # A slot more than 2^17 edges after its ready edge, which comes 16 edges after a strobe
    edge = scene.write_bank(end + 5010, far_table(rng, big))
    scene.swap(edge + 2)
    scene.configure(edge + 4, offset=0, frame_shots=2)
    scene.set_state(edge + 10, ACQUIRE)
    lock = scene.lock(edge + 11, [big] * 2, lock_periods=1)
    end = scene.run_periods([big])
    scene.set_state(end + 5000, FAULT)
    scene.configure(end + 5001, offset=-32768, frame_shots=2, landing=0)
    scene.set_state(end + 6000, ACQUIRE)
    lock = scene.lock(end + 6001, [period] * 3, lock_periods=2)
    end = scene.run_periods([period] * 2)
    scene.pops(lock, end + 1000, 2000)

    # A segment with FIRE clear resolving at the edge of a disable, with a group partly filled: the
    # completion it starts ends with END 3
    period = 40000
    scene.set_state(end + 7, OFF)
    edge = scene.write_bank(end + 10000, handover_table(rng, period, 1500))
    scene.swap(edge + 2)
    scene.configure(edge + 3, slot_min=1000, frame_shots=8, offset=0, landing=400)
    lock = scene.lock(edge + 10, [period] * 4)
    end = scene.run_periods([period])
    found, model = scene.ahead(lock, end, lambda model, line: model.walk is not None
                               and not model.walk.waiting and not model.walk.fire
                               and model.walk.ready == model.edge + 1)
    assert model.group is not None and model.completion is None
    scene.truncate(found)
    scene.set_state(found + 1, OFF)
    before = Counter(scene.model.counts)
    scene.run_to(found + 20000)
    gained = scene.model.counts - before
    assert gained["clear_at_leave"] == 1 and gained["end_3"] == 1, gained
    end = found + 20000

    # A completion after a segment with FIRE clear overlaps the waiting slots of the next segment.
    # They are skipped at their edges while it runs and the later slots of the same walk strobe.
    for step, cases in ((1500, ("edge_skip_spacing",)), (1300, ("edge_skip_at_last_fill",))):
        scene.set_state(end + 7, OFF)
        edge = scene.write_bank(end + 10000, handover_table(rng, period, step))
        scene.swap(edge + 2)
        scene.configure(edge + 3, slot_min=1000, frame_shots=8, offset=0, landing=400)
        scene.run_to(edge + 3)
        assert scene.model.group is None and scene.model.completion is None
        before = Counter(scene.model.counts)
        lock = scene.lock(edge + 10, [period] * 4)
        end = scene.run_periods([period] * 3)
        scene.pops(lock, end, 10000)
        scene.run_to(lock + 12000)
        gained = scene.model.counts - before
        for name in ("edge_skip_after_clear", "slot_after_edge_skip") + cases:
            assert gained[name] > 0, f"handover case with step {step} misses {name}"

    # Both ends of the landing window on reach_table. Then a pending swap taken at a rise, with
    # entry 3 written at that edge as the new last segment (region 20) of the bank that becomes
    # active: the walk that starts there must take region 20 as the one before entry 0.
    period = REACH_PERIOD
    scene.set_state(end + 7, OFF)
    edge = scene.write_bank(end + 20, reach_table(rng))
    scene.swap(edge + 2)
    scene.configure(edge + 3, slot_min=834, frame_shots=16, offset=16, landing=REACH_LANDING,
                    lead=REACH_LEAD)
    lock = scene.lock(edge + 10, [period] * 4)
    end = scene.run_periods([period] * 2)
    edge = scene.write_bank(end + 100, reach_table(rng))
    scene.swap(edge + 2)
    swap_edge = scene.run_periods([period])
    scene.write_entry(swap_edge, 3, pack(LATE_LAST[0], LATE_LAST[1], True, True, 0))
    end = scene.run_periods([period] * 2)
    scene.pops(lock, end, 5000)
    scene.run_to(end)
    first = {}
    for line in scene.lines:
        row = dict(zip(COLUMNS, (int(v) for v in line.split())))
        if row["strobe"] and not row["fill"]:
            first[row["edge"]] = (row["region"], row["region_other"], row["two_regions"])
    for walk_start, before in ((swap_edge - period, 15), (swap_edge, 20), (end - period, 20)):
        assert first.get(walk_start + 16) == (10, before, 1), (walk_start, first.get(walk_start + 16))

    # The rest: random tables, periods and settings, with faults, disables and swaps
    for _ in range(6):
        scene.set_state(end + 7, FAULT if rng.random() < 0.5 else OFF)
        period = rng.choice([12000, 25000, 40000, 60000])
        slot_min = rng.choice([834, 834, 1000, 2000, 100])
        table = random_table(rng, period, max(slot_min, SLOT_MIN_FLOOR))
        edge = scene.write_bank(end + 20, table)
        scene.swap(edge + 2)
        scene.configure(edge + 3, slot_min=slot_min, frame_shots=rng.choice([1, 4, 16, 100]),
                        offset=rng.randint(-200, 200), landing=rng.randint(0, 3000),
                        lead=rng.choice([0, 32, rng.randint(0, 4095)]))
        lock = scene.lock(edge + 10, [period] * 4, lock_periods=rng.randint(1, 4))
        runs = [period + rng.randint(-period // 50, period // 50) for _ in range(rng.randint(3, 6))]
        if rng.random() < 0.5:
            middle = lock + period // 2
            scene.write_bank(middle, random_table(rng, period, SLOT_MIN_FLOOR))
            scene.swap(middle + 2 * ENTRIES + 50)
        end = scene.run_periods(runs)
        scene.pops(lock, end, rng.choice([3000, 20000, 80000]))
    scene.set_state(end + 50, OFF)
    finish = end + 400000
    scene.pops(end + 100, finish - 100, 5000)
    scene.run_to(finish)
    return scene, finish


# Multiplier vectors

def mult_vectors(rng, count):
    vectors = []
    corners = [(0, 0), (PHASE_MASK, PERIOD_MAX), (PHASE_ONE, PERIOD_MAX), (PHASE_ONE, 1),
               (1, PERIOD_MAX), (PHASE_MASK, 1), (0x800000, PERIOD_MAX), (0xFFF000, 0x1FFF)]
    for phase, period in corners:
        vectors.append((phase, period, rng.getrandbits(32)))
    for _ in range(count - len(corners)):
        vectors.append((rng.choice([rng.getrandbits(24), PHASE_ONE, rng.getrandbits(12) << 12]),
                        rng.choice([rng.getrandbits(27), rng.randint(1000, 200000)]),
                        rng.getrandbits(32)))
    lines = []
    for phase, period, base in vectors:
        edge = (base + (phase * period >> 24)) & 0xFFFFFFFF
        lines.append(f"{phase:07x} {period:07x} {base:08x} {edge:08x}")
    return lines


def write_stim(scene, finish, path):
    """Lines: EDGE rise PERIOD STATE | EDGE state STATE | EDGE cfg OFFSET SLOT_MIN FRAME_SHOTS
    LANDING LEAD | EDGE swap | EDGE pop | EDGE read INDEX | EDGE write INDEX HIGH LOW | EDGE end.
    Rise, state, swap, pop, read and write act at EDGE; cfg holds after EDGE."""
    out = []
    for edge in sorted(scene.stims):
        stim = scene.stims[edge]
        state = stim.state if stim.state is not None else -1
        if stim.rise:
            out.append(f"{edge} rise {stim.period} {state}")
        elif stim.state is not None:
            out.append(f"{edge} state {state}")
        if stim.cfg is not None:
            c = stim.cfg
            out.append(f"{edge} cfg {c['offset']} {c['slot_min']} {c['frame_shots']} "
                       f"{c['landing']} {c['lead']}")
        if stim.swap:
            out.append(f"{edge} swap")
        if stim.pop:
            out.append(f"{edge} pop")
        if stim.read is not None:
            out.append(f"{edge} read {stim.read}")
        if stim.write is not None:
            index, word = stim.write
            out.append(f"{edge} write {index} {word >> 32} {word & 0xFFFFFFFF}")
    out.append(f"{finish} end")
    path.write_text("\n".join(out) + "\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    out = Path(args.outdir)
    out.mkdir(parents=True, exist_ok=True)

    example_check()
    walk_check()
    landing_check()
    scene, finish = build(args.seed)
    write_stim(scene, finish, out / "stim.txt")
    (out / "expect.txt").write_text("\n".join(scene.lines) + "\n")
    (out / "mult.txt").write_text("\n".join(mult_vectors(random.Random(args.seed), 400)) + "\n")

    counts = scene.model.counts
    needed = ["strobe", "fired", "denied", "fill", "late", "spacing", "missed", "push",
              "overflow", "clear", "read", "two_regions", "three_regions", "back_reach",
              "back_reach_entry_0", "slot_at_ready", "slot_at_leave",
              "end_0", "end_1", "end_2", "end_3", "swap", "pop_at_push", "edge_skip_completing",
              "edge_skip_after_clear", "edge_skip_spacing", "slot_after_edge_skip",
              "edge_skip_at_last_fill", "clear_at_leave",
              "full_pop_push"]
    missing = [name for name in needed if counts[name] == 0]
    summary = ", ".join(f"{name} {counts[name]}" for name in sorted(counts))
    print(f"gen: {finish} edges, {len(scene.lines)} expected lines: {summary}")
    if missing:
        print(f"gen: scenario misses {', '.join(missing)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
