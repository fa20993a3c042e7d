#!/usr/bin/env python3
"""Self-tests of the kl_sched model on hand-worked cases; runs with or without pytest."""

import os
import random
import sys
import tempfile
from collections import Counter

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kl_sched_check as sc  # noqa: E402
import kl_sched_model as sm  # noqa: E402

# A 2 kHz mirror seen rising at 1,000 and every 166,500 cycles after
PERIOD = 166500
HALF = 83250
FIRST_RISE = 1000
LOCK_EDGE = FIRST_RISE + PERIOD

SEG_LO = 0x800
SEG_HI = 0x804
FIRE = 1 << 30
LAST = 1 << 31


class Bench:
    """Scene records written by hand: input levels by the edge at which they are seen."""

    def __init__(self, reset_last=4):
        self.levels = {"sense": {0: 0}, "ok": {0: 1}, "toggle": {0: 0}}
        self.resets = [(0, 0), (reset_last + 1, 1)]
        self.accesses = []
        self.edge = 10

    def seen(self, name, edge, level):
        self.levels[name][edge - 2] = level

    def mirror(self, first=FIRST_RISE, period=PERIOD, half=HALF, periods=4):
        for k in range(periods):
            self.seen("sense", first + k * period, 1)
            self.seen("sense", first + k * period + half, 0)

    def emit(self, edge):
        """An emission seen at edge."""
        toggle = self.levels["toggle"]
        level = toggle[max(e for e in toggle if e <= edge - 2)]
        self.seen("toggle", edge, 1 - level)

    def write(self, addr, data, edge=None, strobe=0xF):
        if edge is None:
            edge = self.edge
            self.edge += 2
        self.accesses.append((edge, 1, addr, data, strobe, 0, 0))
        return edge

    def read(self, edge, addr):
        self.accesses.append((edge, 0, addr, 0, 0, 0, 0))

    def table(self, entries):
        for index, (low, high) in enumerate(entries):
            self.write(SEG_LO + 8 * index, low)
            self.write(SEG_HI + 8 * index, high)

    def scene(self, end):
        changes = sorted(set().union(*(set(v) for v in self.levels.values())))
        current = {name: 0 for name in self.levels}
        inputs = []
        for edge in changes:
            for name, values in self.levels.items():
                if edge in values:
                    current[name] = values[edge]
            inputs.append((edge, current["sense"], current["ok"], current["toggle"]))
        return sm.Scene(resets=list(self.resets), inputs=inputs,
                        accesses=sorted(self.accesses), end=end)


def locked_bench(entries, caps=(100, 10, 100, 10), offset=0xFFFC, extra=(), enable=100):
    """Table swapped in, LOCK_PERIODS 1, caps set, enabled at 100: Locked at LOCK_EDGE."""
    bench = Bench()
    bench.table(entries)
    bench.write(0x000, sm.CTRL_SWAP)
    bench.write(0x034, 0x00010040)
    bench.write(0x040, offset)
    for index, value in enumerate(caps):
        bench.write(0x058 + 4 * index, value)
    for addr, value in extra:
        bench.write(addr, value)
    bench.write(0x000, sm.CTRL_ENABLE, edge=enable)
    bench.mirror()
    return bench


def reads(result):
    return {access[0]: (value, error) for access, value, error, _ in result.accesses
            if not access[1]}


def strobes(result):
    return [(edge, shot_id, fire) for edge, shot_id, fire, *_ in result.strobes]


# Closed forms

def test_refill_ticks_closed_form():
    rng = random.Random(5)
    for _ in range(2000):
        period = rng.randint(1, 9)
        counter = rng.randint(0, 12)
        edges = rng.randint(0, 40)
        ticks = 0
        c = counter
        for _ in range(edges):
            if c >= period - 1:
                ticks += 1
                c = 0
            else:
                c += 1
        assert sm.refill_ticks(counter, period, edges) == (ticks, c), (counter, period, edges)


def test_credit_order_clip_refill_charge():
    gov = sm.Governor()
    gov.edge(1, (8, 8, 8, 8), {})
    assert gov.value(0) == 8 and gov.value(sm.FIELD) == 8
    # cap lowered to 2 at an edge with a tick and one charge: 8 -> 2 -> 2 -> 1
    gov.edge(1, (2, 1, 2, 1), {0: 1, sm.FIELD: 1})
    assert gov.value(0) == 1 and gov.value(sm.FIELD) == 1
    assert gov.value(5) == 2
    # two charges at one edge saturate at -2^25
    gov.edge(5, (2, 1, 2, 1), {0: 1 << 26})
    assert gov.value(0) == -(1 << 25)
    # lazy refills over quiet edges stop at the cap
    gov.quiet(5, 24)
    assert gov.value(0) == -(1 << 25) + 5 and gov.value(3) == 2


# The walk

def test_walk_worked_example():
    bank = [(0xC0010000, 0x00E000)] + [None] * 127
    walk = sm.Walk(10000, 166500, -4, bank)
    assert walk.ready == 10016 and walk.slot_edge == 10646
    assert walk.advance(10646) and walk.ready == 10662 and walk.slot_edge == 11215
    assert walk.advance(10662) and walk.ready == 10678 and walk.slot_edge == 11784
    assert walk.edge_of(sm.PHASE_ONE) == 10000 - 4 + 166500


def test_worked_example_in_a_scene():
    bench = locked_bench([(FIRE | LAST | 0x010000, 0x00E000)])
    r = LOCK_EDGE
    for edge, addr in [(r + 1000, 0x090), (r + 2000, 0x080), (r + 2000 + 2, 0x004),
                       (r + 2000 + 4, 0x0A0), (r + 2000 + 6, 0x014), (r + 2000 + 8, 0x008)]:
        bench.read(edge, addr)
    res = sm.run(bench.scene(r + 2100))
    assert res.stopped == ""
    assert strobes(res) == [(r + 646, 0, 1), (r + 1784, 1, 1)]
    got = reads(res)
    assert got[r + 1000] == (1, 0)
    assert got[r + 2000] == (2, 0)
    # Locked, arm, two strobes taken, good periods 1
    assert got[r + 2002] == (sm.LOCKED | 1 << 2 | 1 << 4 | 1 << 16 | 2 << 24, 0)
    # the first window closed at r + 646 + 512 without an emission
    assert got[r + 2004] == (1, 0)
    assert got[r + 2006] == (PERIOD, 0)
    assert got[r + 2008] == (sm.IRQ_LOCK | sm.IRQ_MISSING | sm.IRQ_SKIP, 0)
    assert (r, 0, 0, 0, 1, 0) in res.outs
    assert (r + 646, 1, 0, 1, 1, 0) in res.outs and (r + 647, 0, 0, 0, 1, 0) in res.outs
    assert (r + 1784, 1, 1, 1, 1, 0) in res.outs


def test_slot_at_a_rising_edge_is_missed():
    # phase 0xFFFFFF with OFFSET 1 lies at R + 1 + 166,499, the next rising edge
    bench = locked_bench([(FIRE | LAST | 0xFFFFFF, 0x000000)], offset=1)
    bench.read(LOCK_EDGE + PERIOD + 100, 0x094)
    res = sm.run(bench.scene(LOCK_EDGE + PERIOD + 200))
    assert strobes(res) == []
    assert reads(res)[LOCK_EDGE + PERIOD + 100] == (1, 0)


# Energy

def test_refill_at_the_slot_edge_does_not_permit_it():
    # REFILL_PERIOD 1,058 after a reset ending at 4 ticks at 4 + 1,058 k, so at 168,226 and at
    # the second slot's edge 169,284. Region credit 2, pulse 2, refill 1: the first slot takes
    # it to 0, the tick at 168,226 gives 1, and the second slot is judged on that 1.
    bench = locked_bench([(FIRE | LAST | 0x010000, 0x00E000)], caps=(2, 1, 1000, 1000),
                         extra=[(0x050, 2), (0x054, 1058)])
    r = LOCK_EDGE
    assert r + 1784 == 4 + 1058 * 160
    bench.read(r + 1790, 0x100)
    bench.read(r + 1792, 0x088)
    bench.read(r + 1794, 0x0E0)
    res = sm.run(bench.scene(r + 1800))
    assert strobes(res) == [(r + 646, 0, 1), (r + 1784, 1, 0)]
    got = reads(res)
    assert got[r + 1790] == (2, 0)
    assert got[r + 1792] == (1, 0)
    assert got[r + 1794] == (1000 - 2 + 2, 0)


def test_landing_window_charges_two_regions():
    # segment 0 region 3 up to phase 0x020000 (edge R + 1,296), segment 1 region 9. A slot at
    # R + 646 lands up to R + 1,046 with the default window, R + 1,296 with a window of 650.
    entries = [(FIRE | 3 << 24 | 0x010000, 0), (LAST | 9 << 24 | 0x020000, 0)]
    for window, charged in [(400, (3,)), (650, (3, 9))]:
        bench = locked_bench(entries, extra=[(0x04C, window << 16 | 0x200)])
        bench.read(LOCK_EDGE + 700, 0x100 + 4 * 3)
        bench.read(LOCK_EDGE + 702, 0x100 + 4 * 9)
        res = sm.run(bench.scene(LOCK_EDGE + 800))
        assert res.strobes[0][5] == charged
        got = reads(res)
        assert got[LOCK_EDGE + 700] == (99, 0)
        assert got[LOCK_EDGE + 702] == (99 if 9 in charged else 100, 0)


def region_reads(bench, edge, regions):
    for k, region in enumerate(regions):
        bench.read(edge + 2 * k, 0x100 + 4 * region)
    return {region: edge + 2 * k for k, region in enumerate(regions)}


def test_landing_window_reaches_the_segment_before():
    # Segment 0 (region 3) has one slot at R + 321. Segment 1 (region 9) starts at phase 0x020000,
    # S = R - 4 + 1,300. Its first slot lies at S, so with any lead it reaches region 3 of
    # segment 0. Its second slot, at phase 0x036000, lies at R - 4 + 2,195, 895 edges after S: it
    # reaches back only with a lead of 896 or more. A lead above 325 also takes the slot of entry 0
    # back past R - 4 into the last segment, region 9. The next refill tick after R is at
    # R + 2,334, after the reads.
    entries = [(FIRE | 3 << 24 | 0x008000, 0), (FIRE | LAST | 9 << 24 | 0x020000, 0x016000)]
    r = LOCK_EDGE
    for lead, charged in [(32, [(3,), (9, 3), (9,)]), (0, [(3,), (9,), (9,)]),
                          (325, [(3,), (9, 3), (9,)]), (326, [(3, 9), (9, 3), (9,)]),
                          (895, [(3, 9), (9, 3), (9,)]), (896, [(3, 9), (9, 3), (9, 3)])]:
        bench = locked_bench(entries, extra=[(0x068, lead), (0x048, 1)])
        where = region_reads(bench, r + 2200, (3, 9))
        bench.read(r + 2210, 0x068)
        res = sm.run(bench.scene(r + 2300))
        assert strobes(res)[:3] == [(r + 321, 0, 1), (r + 1296, 1, 1), (r + 2191, 2, 1)], lead
        assert [s[5] for s in res.strobes[:3]] == charged, lead
        got = reads(res)
        assert got[where[3]] == (100 - sum(3 in c for c in charged), 0), lead
        assert got[where[9]] == (100 - sum(9 in c for c in charged), 0), lead
        assert got[r + 2210] == (lead, 0)


def test_landing_lead_is_shadowed_while_locked():
    # a lead of 0 written while Locked takes effect at the next rising edge, after the slots
    entries = [(FIRE | 3 << 24 | 0x008000, 0), (FIRE | LAST | 9 << 24 | 0x020000, 0)]
    r = LOCK_EDGE
    bench = locked_bench(entries, extra=[(0x048, 1)])
    bench.write(0x068, 0x12345000, edge=r + 100)
    bench.read(r + 102, 0x068)
    where = region_reads(bench, r + 1400, (3, 9))
    res = sm.run(bench.scene(r + 1500))
    assert [s[5] for s in res.strobes] == [(3,), (9, 3)]
    got = reads(res)
    assert got[r + 102] == (0, 0)
    assert got[where[3]] == (98, 0) and got[where[9]] == (99, 0)


def test_entry_0_reaches_back_to_the_last_segment():
    # S of entry 0 is R + OFFSET = R - 4 whatever its START. A first slot at phase 3,224 lies at
    # R - 4 + 31 = R + 27, and R + 27 - 32 < R - 4, so it reaches the last segment. At phase 3,225
    # it lies at R + 28 and reaches back to R - 4 exactly, which is not before S. Both slots are
    # after the ready edge R + 16, so neither is late.
    assert (3224 * PERIOD) >> 24 == 31 and (3225 * PERIOD) >> 24 == 32
    r = LOCK_EDGE
    for phase, landed in [(3224, r + 27), (3225, r + 28)]:
        # entry 1 is the first with LAST, so entry 127's region 11 is never used
        entries = [(FIRE | 5 << 24 | phase, 0), (FIRE | LAST | 7 << 24 | 0x080000, 0)]
        bench = locked_bench(entries, extra=[(0x048, 1)])
        bench.write(SEG_LO + 8 * 127, FIRE | 11 << 24 | 0xF00000, edge=60)
        bench.write(SEG_HI + 8 * 127, 0, edge=62)
        where = region_reads(bench, r + 1000, (5, 7, 11))
        res = sm.run(bench.scene(r + 1100))
        assert strobes(res)[0] == (landed, 0, 1)
        reached = phase == 3224
        assert res.strobes[0][5] == ((5, 7) if reached else (5,))
        got = reads(res)
        assert got[where[5]] == (99, 0)
        assert got[where[7]] == (99 if reached else 100, 0)
        assert got[where[11]] == (100, 0)


def test_entry_0_reaches_back_to_entry_127_without_last():
    # No entry has LAST, so the last segment is entry 127 (region 11). Entries 1 to 126 are
    # segments with FIRE clear of region 7.
    entries = [(FIRE | 5 << 24 | 3224, 0)]
    entries += [(7 << 24 | 0x080000 + 0x1000 * k, 0) for k in range(1, 127)]
    entries.append((11 << 24 | 0xF00000, 0))
    bench = Bench()
    bench.table(entries)
    bench.write(0x000, sm.CTRL_SWAP)
    bench.write(0x034, 0x00010040)
    bench.write(0x040, 0xFFFC)
    bench.write(0x048, 1)
    for index, value in enumerate((100, 10, 100, 10)):
        bench.write(0x058 + 4 * index, value)
    bench.write(0x000, sm.CTRL_ENABLE, edge=bench.edge)
    bench.mirror()
    r = LOCK_EDGE
    where = region_reads(bench, r + 1000, (5, 7, 11))
    res = sm.run(bench.scene(r + 1100))
    assert res.stopped == ""
    assert strobes(res)[0] == (r + 27, 0, 1)
    assert res.strobes[0][5] == (5, 11)
    got = reads(res)
    assert got[where[5]] == (99, 0) and got[where[7]] == (100, 0) and got[where[11]] == (99, 0)
    assert res.corners["slot of entry 0 reaching the last segment"] == 1


def test_forward_and_back_reach_the_same_region():
    # Segment 1 (region 4) runs from R + 1,296 to R - 4 + 1,382 = R + 1,378. Its slot at R + 1,296
    # reaches back to segment 0 and, with a window of 400, forward to segment 2, both region 2.
    entries = [(FIRE | 2 << 24 | 0x008000, 0), (FIRE | 4 << 24 | 0x020000, 0),
               (LAST | 2 << 24 | 0x022000, 0)]
    assert (0x022000 * PERIOD) >> 24 == 1382
    bench = locked_bench(entries, extra=[(0x048, 1)])
    r = LOCK_EDGE
    where = region_reads(bench, r + 1400, (2, 4))
    bench.read(r + 1404, 0x088)
    res = sm.run(bench.scene(r + 1500))
    assert strobes(res) == [(r + 321, 0, 1), (r + 1296, 1, 1)]
    assert res.strobes[1][5] == (4, 2)
    got = reads(res)
    assert got[where[2]] == (98, 0) and got[where[4]] == (99, 0)
    assert got[r + 1404] == (0, 0)


def test_three_regions_deny_the_slot():
    # as above with segment 2 in region 6: the slot at R + 1,296 has regions 4, 2 and 6
    entries = [(FIRE | 2 << 24 | 0x008000, 0), (FIRE | 4 << 24 | 0x020000, 0),
               (LAST | 6 << 24 | 0x022000, 0)]
    bench = locked_bench(entries, extra=[(0x048, 1)])
    r = LOCK_EDGE
    where = region_reads(bench, r + 1400, (2, 4, 6))
    bench.read(r + 1406, 0x088)
    bench.read(r + 1408, 0x084)
    bench.read(r + 1410, 0x0E0)
    bench.read(r + 1412, 0x008)
    res = sm.run(bench.scene(r + 1500))
    assert strobes(res) == [(r + 321, 0, 1), (r + 1296, 1, 0)]
    assert res.strobes[1][5] == (4, 2, 6)
    assert (r + 1296, 1, 1, 0, 1, 0) in res.outs
    got = reads(res)
    assert got[where[2]] == (99, 0) and got[where[4]] == (100, 0) and got[where[6]] == (100, 0)
    assert got[r + 1406] == (1, 0)
    assert got[r + 1408] == (1, 0)
    assert got[r + 1410] == (99, 0)
    assert got[r + 1412][0] & sm.IRQ_DENIED
    assert res.corners["slot denied for three regions"] == 1


def test_unexpected_emission_charges_the_region_before():
    # The last fired slot, at R + 1,296, has regions 9 and 3 (the segment before). Its pulse is
    # seen at R + 1,400 and a second emission at R + 1,500 is unexpected: it charges 9, 3 and the
    # field, and enters Fault.
    entries = [(FIRE | 3 << 24 | 0x008000, 0), (FIRE | LAST | 9 << 24 | 0x020000, 0)]
    bench = locked_bench(entries, extra=[(0x048, 1)])
    r = LOCK_EDGE
    bench.emit(r + 400)
    bench.emit(r + 1400)
    bench.emit(r + 1500)
    where = region_reads(bench, r + 1600, (3, 9))
    bench.read(r + 1604, 0x0E0)
    bench.read(r + 1606, 0x010)
    bench.read(r + 1608, 0x0A4)
    res = sm.run(bench.scene(r + 1700))
    assert strobes(res) == [(r + 321, 0, 1), (r + 1296, 1, 1)]
    assert res.strobes[1][5] == (9, 3)
    assert (r + 1500, 0, 0, 0, 0, 0) in res.outs
    got = reads(res)
    assert got[where[3]] == (97, 0) and got[where[9]] == (98, 0)
    assert got[r + 1604] == (97, 0)
    assert got[r + 1606] == (sm.CAUSE_UNEXPECTED, 0)
    assert got[r + 1608] == (1, 0)


def test_unexpected_emission_charges_and_faults():
    bench = locked_bench([(FIRE | LAST | 0x010000, 0x00E000)])
    r = LOCK_EDGE
    bench.emit(r + 1000)
    bench.emit(r + 1100)
    bench.read(r + 1200, 0x010)
    bench.read(r + 1202, 0x0E0)
    bench.read(r + 1204, 0x0A4)
    bench.read(r + 1206, 0x004)
    res = sm.run(bench.scene(r + 1300))
    got = reads(res)
    assert got[r + 1200] == (sm.CAUSE_UNEXPECTED, 0)
    # 100 less the fired pulse and the unexpected one
    assert got[r + 1202] == (98, 0)
    assert got[r + 1204] == (1, 0)
    assert got[r + 1206][0] & 0x3 == sm.FAULT
    assert (r + 1100, 0, 0, 0, 0, 0) in res.outs


# Frame groups

def test_group_completion_after_a_segment_with_fire_clear():
    # two fired slots at R + 646 and R + 1,947, then the segment with FIRE clear resolves at
    # R + 1,963 and two completion strobes follow at SLOT_MIN spacing from the last strobe
    entries = [(FIRE | 0x010000, 0x020000), (LAST | 0x050000, 0)]
    bench = locked_bench(entries, extra=[(0x048, 4)])
    r = LOCK_EDGE
    bench.read(r + 1970, 0x004)
    for k, addr in enumerate((0x0C0, 0x0C4, 0x0C8, 0x098, 0x004)):
        bench.read(r + 3700 + 2 * k, addr)
    bench.write(0x000, sm.CTRL_ENABLE | sm.CTRL_LOG_POP, edge=r + 3800)
    bench.read(r + 3802, 0x0C4)
    res = sm.run(bench.scene(r + 3900))
    assert strobes(res) == [(r + 646, 0, 1), (r + 1947, 1, 1), (r + 2781, 2, 0),
                            (r + 3615, 3, 0)]
    got = reads(res)
    assert got[r + 1970][0] >> 5 & 1 == 1
    assert got[r + 3700] == (0 | 2 << 16, 0)
    assert got[r + 3702] == (0x010000 | 1 << 31, 0)
    assert got[r + 3704] == (2 | 0 << 10 | 2 << 20 | sm.END_SEGMENT << 30, 0)
    assert got[r + 3706] == (2, 0)
    assert got[r + 3708][0] >> 5 & 1 == 0 and got[r + 3708][0] >> 8 & 0x1F == 1
    assert got[r + 3802] == (0, 0)


def test_fault_mid_group_completes_with_fire_low():
    # mirror OK seen low at R + 1,000: Fault there, then the group of 4 completes
    entries = [(FIRE | LAST | 0x010000, 0x020000)]
    bench = locked_bench(entries, extra=[(0x048, 4)])
    r = LOCK_EDGE
    bench.seen("ok", r + 1000, 0)
    bench.read(r + 4000, 0x0C8)
    bench.read(r + 4002, 0x010)
    res = sm.run(bench.scene(r + 4100))
    assert strobes(res) == [(r + 646, 0, 1), (r + 1480, 1, 0), (r + 2314, 2, 0),
                            (r + 3148, 3, 0)]
    assert (r + 1000, 0, 0, 0, 0, 0) in res.outs
    got = reads(res)
    assert got[r + 4000] == (1 | 3 << 20 | sm.END_FAULT << 30, 0)
    assert got[r + 4002] == (sm.CAUSE_MIRROR_OK, 0)


def test_completion_skips_only_the_slots_it_overlaps():
    # A fired slot at R + 646 leaves a group of 4 with one strobe, and the segment with FIRE clear
    # after it starts a completion at R + 662 that strobes at R + 1,480, 2,314 and 3,148. The
    # next segment's slots at R + 2,000 and 3,100 wait at their ready edges and are spacing skips
    # at their own edges, and the slots from R + 4,199 on strobe.
    entries = [(FIRE | 0x010000, 0), (0x020000, 0), (FIRE | LAST | 0x0314CC, 0x01B0F8)]
    bench = locked_bench(entries, extra=[(0x048, 4)])
    r = LOCK_EDGE
    bench.read(r + 3100, 0x004)
    bench.read(r + 3150, 0x004)
    for k, addr in enumerate((0x08C, 0x090, 0x098, 0x008, 0x0C8)):
        bench.read(r + 5400 + 2 * k, addr)
    res = sm.run(bench.scene(r + 5500), trace=True)
    assert strobes(res) == [(r + 646, 0, 1), (r + 1480, 1, 0), (r + 2314, 2, 0),
                            (r + 3148, 3, 0), (r + 4199, 4, 1), (r + 5299, 5, 1)]
    steps = [(edge, outcome) for edge, outcome, *_ in res.steps if edge > r]
    assert steps[:8] == [(r + 16, "WAIT"), (r + 646, "STROBE"), (r + 662, "SEGMENT"),
                         (r + 678, "WAIT"), (r + 2000, "SPACING"), (r + 2016, "WAIT"),
                         (r + 3100, "SPACING"), (r + 3116, "WAIT")]
    got = reads(res)
    assert got[r + 3100][0] >> 5 & 1 == 1
    assert got[r + 3150][0] >> 5 & 1 == 0
    assert got[r + 5400] == (0, 0)
    assert got[r + 5402] == (2, 0)
    assert got[r + 5404] == (3, 0)
    assert got[r + 5406][0] & sm.IRQ_SKIP
    assert got[r + 5408] == (1 | 3 << 20 | sm.END_SEGMENT << 30, 0)
    assert res.corners["walk slot at its edge while a completion runs"] == 2
    assert res.corners["walk slot strobing after a completion skipped one of its walk"] >= 2


def test_slot_within_slot_min_of_a_completion_strobe_after_its_ready_edge():
    # As above with slots at R + 2,000, 3,300 and 4,600. At its ready edge R + 2,016 the slot
    # at R + 3,300 is 1,820 edges after the last strobe, but the completion's last strobe comes
    # at R + 3,148, 152 edges before it, so it is a spacing skip at R + 3,300.
    entries = [(FIRE | 0x010000, 0), (0x020000, 0), (FIRE | LAST | 0x0314CC, 0x01FFB1)]
    bench = locked_bench(entries, extra=[(0x048, 4)])
    r = LOCK_EDGE
    bench.read(r + 4700, 0x090)
    res = sm.run(bench.scene(r + 4800), trace=True)
    assert strobes(res) == [(r + 646, 0, 1), (r + 1480, 1, 0), (r + 2314, 2, 0),
                            (r + 3148, 3, 0), (r + 4600, 4, 1)]
    assert (r + 3300, "SPACING") in [(edge, outcome) for edge, outcome, *_ in res.steps]
    assert reads(res)[r + 4700] == (2, 0)
    assert res.corners["walk slot at its edge within SLOT_MIN of a later strobe"] == 1


def test_slot_at_a_completion_last_strobe_is_skipped():
    # Groups of 3: the completion strobes at R + 1,480 and R + 2,314. The slot at R + 2,314
    # comes while the completion runs, which includes the edge of its last strobe, and the
    # slot at R + 3,148 is exactly SLOT_MIN after that strobe, so it strobes.
    entries = [(FIRE | 0x010000, 0), (0x020000, 0), (FIRE | LAST | 0x039064, 0x014845)]
    bench = locked_bench(entries, extra=[(0x048, 3)])
    r = LOCK_EDGE
    bench.read(r + 4000, 0x090)
    res = sm.run(bench.scene(r + 4100))
    assert strobes(res) == [(r + 646, 0, 1), (r + 1480, 1, 0), (r + 2314, 2, 0),
                            (r + 3148, 3, 1), (r + 3982, 4, 1)]
    assert reads(res)[r + 4000] == (1, 0)
    assert res.corners["walk slot at the edge of a completion's last strobe"] == 1


# Emission windows

def test_window_closes_at_a_new_fired_strobe():
    # windows of 2,000 cycles and slots at R + 646, R + 1,947 and R + 3,247: an emission at
    # R + 1,947 belongs to the first window, and the second closes at R + 3,247 without one
    entries = [(FIRE | LAST | 0x010000, 0x020000)]
    bench = locked_bench(entries, extra=[(0x04C, 0x019007D0)])
    r = LOCK_EDGE
    bench.emit(r + 1947)
    for k, addr in enumerate((0x0A0, 0x0A4, 0x09C, 0x004)):
        bench.read(r + 3300 + 2 * k, addr)
    res = sm.run(bench.scene(r + 3400))
    assert strobes(res)[:3] == [(r + 646, 0, 1), (r + 1947, 1, 1), (r + 3247, 2, 1)]
    got = reads(res)
    assert got[r + 3300] == (1, 0)
    assert got[r + 3302] == (0, 0)
    assert got[r + 3304] == (1, 0)
    assert got[r + 3306][0] & 3 == sm.LOCKED


def test_second_emission_in_a_window_denies_the_slot_at_its_edge():
    entries = [(FIRE | LAST | 0x010000, 0x020000)]
    bench = locked_bench(entries, extra=[(0x04C, 0x019007D0)])
    r = LOCK_EDGE
    bench.emit(r + 1000)
    bench.emit(r + 1947)
    bench.read(r + 2000, 0x088)
    res = sm.run(bench.scene(r + 2100))
    assert strobes(res)[:2] == [(r + 646, 0, 1), (r + 1947, 1, 0)]
    assert (r + 1947, 1, 1, 0, 0, 0) in res.outs
    assert reads(res)[r + 2000] == (1, 0)


# Tracker

def test_blank_hides_chatter_and_stall_faults():
    bench = Bench()
    bench.table([(FIRE | LAST | 0x010000, 0x00E000)])
    bench.write(0x000, sm.CTRL_SWAP)
    bench.write(0x034, 0x00010040)
    bench.write(0x030, 100000)
    bench.write(0x000, sm.CTRL_ENABLE, edge=100)
    bench.mirror(periods=2)
    # chatter 30 edges after each accepted edge is ignored
    for edge, level in ((FIRST_RISE + 30, 0), (FIRST_RISE + HALF + 30, 1), (LOCK_EDGE + 30, 0)):
        bench.seen("sense", edge, level)
        bench.seen("sense", edge + 3, 1 - level)
    bench.read(LOCK_EDGE + 10, 0x01C)
    bench.read(LOCK_EDGE + 12, 0x018)
    # the last accepted edge is the falling one at LOCK_EDGE + HALF, so the stall is 100,000 later
    stall = LOCK_EDGE + HALF + 100000
    bench.read(stall + 10, 0x010)
    res = sm.run(bench.scene(stall + 20))
    got = reads(res)
    assert got[LOCK_EDGE + 10] == (2, 0)
    assert got[LOCK_EDGE + 12] == (HALF, 0)
    assert got[stall + 10] == (sm.CAUSE_STALL, 0)
    assert (stall, 0, 0, 0, 0, 0) in res.outs
    assert res.transitions[-1][:3] == (stall, "Locked", "Fault")


def test_period_checks_in_acquire_restart_the_count():
    bench = Bench()
    bench.write(0x024, PERIOD - 1)
    bench.write(0x000, sm.CTRL_ENABLE, edge=100)
    bench.mirror(periods=3)
    bench.read(LOCK_EDGE + 10, 0x004)
    bench.read(LOCK_EDGE + 12, 0x014)
    res = sm.run(bench.scene(LOCK_EDGE + 20))
    got = reads(res)
    assert got[LOCK_EDGE + 10] == (sm.ACQUIRE, 0)
    assert got[LOCK_EDGE + 12] == (PERIOD, 0)


# Banks and registers

def test_swap_waits_for_a_rising_edge_while_locked():
    entries = [(FIRE | LAST | 0x010000, 0x00E000)]
    bench = locked_bench(entries)
    bench.table(entries)
    r = LOCK_EDGE
    bench.write(0x000, sm.CTRL_ENABLE | sm.CTRL_SWAP, edge=r + 5000)
    bench.read(r + 5002, 0x004)
    bench.read(r + PERIOD + 2, 0x004)
    res = sm.run(bench.scene(r + PERIOD + 10))
    got = reads(res)
    assert got[r + 5002][0] & 0xC == 1 << 2 | 1 << 3
    assert got[r + PERIOD + 2][0] & 0xC == 0


def test_table_read_and_access_errors():
    bench = Bench()
    bench.write(SEG_LO + 8 * 5, 0x12345678)
    bench.write(SEG_HI + 8 * 5, 0xFFABCDEF)
    bench.read(30, SEG_LO + 8 * 5)
    bench.read(32, SEG_HI + 8 * 5)
    bench.read(34, SEG_LO + 8 * 6)
    bench.read(36, 0x038)
    bench.write(0x004, 1, edge=38)
    bench.write(0x000, 1, edge=40, strobe=0x3)
    bench.read(42, 0x000)
    bench.read(44, 0x044)
    bench.read(46, 0x026)
    bench.read(48, 0x068)
    bench.write(0x068, 0xFFFFFFFF, edge=50)
    bench.read(52, 0x068)
    bench.write(0x06C, 1, edge=54)
    bench.read(56, 0x06C)
    bench.read(5, 0x004)
    res = sm.run(bench.scene(60))
    notes = {access[0]: note for access, _, _, note in res.accesses}
    assert notes[5] == "completed with pready low" and notes[30] == ""
    got = reads(res)
    assert got[30] == (0x12345678, 0) and got[32] == (0xABCDEF, 0)
    assert got[34] == (None, 0)
    assert got[36] == (0, 1)
    errors = {access[0]: error for access, _, error, _ in res.accesses}
    assert errors[38] == 1 and errors[40] == 1
    assert got[42] == (0, 0)
    assert got[44] == (834, 0)
    assert got[46] == (sm.PERIOD_MAX, 0)
    assert got[48] == (32, 0) and got[52] == (0xFFF, 0) and got[56] == (0, 1)
    assert errors[50] == 0 and errors[54] == 1


# Replay against a visit of every edge

def random_scene(seed, periods=12, overlap=False):
    """A short scene with chatter, faults, settings changes, emissions and maybe a reset.

    With overlap, longer periods hold runs of slots about SLOT_MIN apart between segments with
    FIRE clear, so that group completions meet the slots of the segment after them.
    """
    rng = random.Random(seed)
    bench = Bench(reset_last=rng.randint(2, 6))
    period = rng.randint(30000, 60000) if overlap else rng.randint(9000, 14000)
    entries = []
    phase = 0
    if overlap:
        while phase < sm.PHASE_ONE * 7 // 8 and len(entries) < 12:
            step = ((rng.randint(834, 1300) << 24) + period - 1) // period
            entries.append((phase | rng.randint(0, 3) << 24 | FIRE, step))
            phase += step * rng.randint(1, 5) + rng.randint(0, step)
            entries.append((min(phase, sm.PHASE_MASK) | rng.randint(0, 3) << 24, 0))
            phase += rng.randint(1, 1 << 20)
    else:
        for index in range(rng.randint(1, 5)):
            phase = min(phase + rng.randint(0, 1 << 22), sm.PHASE_MASK)
            low = phase | rng.randint(0, 3) << 24 | rng.choice((FIRE, FIRE, 0))
            entries.append((low, rng.choice((0, 1 << 18, 1 << 19, 3 << 18, 1 << 20))))
    entries[-1] = (entries[-1][0] | LAST, entries[-1][1])
    bench.table(entries)
    bench.write(0x000, sm.CTRL_SWAP)
    bench.table(entries[::-1] if rng.random() < 0.3 else entries)
    bench.write(0x034, rng.choice((0x00010040, 0x00020010, 0x00000100)))
    bench.write(0x028, rng.choice((sm.PERIOD_MAX, 300) if overlap else (sm.PERIOD_MAX, 300, 50)))
    bench.write(0x02C, rng.choice((sm.PERIOD_MAX, 400)))
    bench.write(0x030, rng.choice((sm.PERIOD_MAX, 2 * period)))
    bench.write(0x00C, rng.randint(0, sm.IRQ_MASK))
    bench.write(0x040, rng.randint(0, 0xFFFF))
    bench.write(0x048, rng.randint(2, 8) if overlap else rng.randint(0, 6))
    bench.write(0x04C, rng.randint(0, 700) << 16 | rng.randint(0, 700))
    bench.write(0x050, rng.randint(0, 3))
    bench.write(0x054, rng.randint(0, 2000))
    for index in range(4):
        bench.write(0x058 + 4 * index, rng.randint(0, 12))
    bench.write(0x000, sm.CTRL_ENABLE, edge=200)
    end = periods * period
    edge = 300
    level = 0
    stop = rng.randint(end // 2, 2 * end)
    wobble = 20 if overlap else 200
    while edge < min(end, stop):
        half = period // 2 + rng.randint(-wobble, wobble)
        for _ in range(rng.choice((1, 1, 3))):
            bench.seen("sense", edge, 1 - level)
            level = 1 - level
            edge += rng.randint(1, 5)
        edge += half
    if rng.random() < 0.5:
        low = rng.randint(400, end)
        bench.seen("ok", low, 0)
        bench.seen("ok", low + rng.randint(1, 3000), 1)
    free = [e for e in range(300, end, 97) if all(abs(e - a[0]) > 2 for a in bench.accesses)]
    for access_edge in rng.sample(free, 30 if overlap else 80):
        choice = rng.random()
        if choice < 0.5:
            bench.read(access_edge, rng.choice(
                (0x004, 0x008, 0x010, 0x014, 0x018, 0x01C, 0x080, 0x084, 0x088, 0x08C, 0x090,
                 0x094, 0x098, 0x09C, 0x0A0, 0x0A4, 0x0A8, 0x0C0, 0x0C4, 0x0C8, 0x0E0, 0x100,
                 0x104, 0x108, 0x10C, SEG_LO, SEG_HI)))
        elif choice < 0.6:
            bench.write(0x000, rng.choice((1, 1 | sm.CTRL_FAULT_CLEAR, 1 | sm.CTRL_LOG_POP,
                                           1 | sm.CTRL_SWAP, 0, 1 | sm.CTRL_STAT_CLEAR,
                                           1 | sm.CTRL_FAULT_CLEAR | sm.CTRL_LOG_POP)),
                        edge=access_edge)
        elif choice < 0.8:
            bench.write(0x040 + 4 * rng.randint(0, 10), rng.randint(0, 3000), edge=access_edge)
        else:
            bench.write(0x008, rng.randint(0, sm.IRQ_MASK), edge=access_edge)
    if rng.random() < 0.3:
        start = rng.randint(1000, end)
        bench.resets += [(start, 0), (start + rng.randint(1, 5), 1)]

    # the laser driver answers fired strobes, with a missing or an extra pulse now and then
    for edge, _, fire, *_ in sm.run(bench.scene(end)).strobes:
        if fire and rng.random() < 0.95:
            bench.emit(edge + rng.randint(3, 400))
        if rng.random() < 0.03:
            bench.emit(edge + rng.randint(3, 900))
    return bench.scene(end)


def replay_both(scene, seed):
    fast = sm.run(scene)
    dense = sm.run(scene, dense=True)
    assert fast.stopped == dense.stopped, seed
    assert fast.outs == dense.outs, seed
    assert fast.accesses == dense.accesses, seed
    assert fast.log == dense.log, seed
    assert fast.stats["counters"] == dense.stats["counters"], seed
    return fast


def test_event_replay_matches_every_edge():
    for seed in range(12):
        replay_both(random_scene(seed), seed)


def test_event_replay_matches_every_edge_with_completions_over_slots():
    met = Counter()
    for seed in range(100, 108):
        met.update(replay_both(random_scene(seed, periods=8, overlap=True), seed).corners)
    # the scenes must meet the slots that a completion skips and those that strobe after it
    for name in ("walk slot at its edge while a completion runs",
                 "walk slot at its edge within SLOT_MIN of a later strobe",
                 "walk slot strobing after a completion skipped one of its walk"):
        assert met[name] > 0, name


# Scene files and checking

def write_scene(text):
    handle = tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False)
    handle.write(text)
    handle.close()
    return handle.name


def scene_text(scene, result):
    lines = ["cfg test worked", "cfg seed 1"]
    lines += [f"rst {e} {v}" for e, v in scene.resets]
    lines += [f"in {e} {s} {o} {t}" for e, s, o, t in scene.inputs]
    for access, value, error, _ in result.accesses:
        edge, is_write, addr, data, strobe, _, _ = access
        rdata = 0 if is_write or error or value is None else value
        lines.append(f"apb {edge} {is_write} {addr:03x} {data:08x} {strobe:x} {rdata:08x} {error}")
    lines += ["out " + " ".join(str(x) for x in item) for item in result.outs]
    lines.append(f"end {scene.end}")
    return "\n".join(lines) + "\n"


def test_parse_and_check_find_departures():
    bench = locked_bench([(FIRE | LAST | 0x010000, 0x00E000)])
    bench.read(LOCK_EDGE + 1000, 0x090)
    scene = bench.scene(LOCK_EDGE + 2000)
    text = scene_text(scene, sm.run(scene))
    parsed = sm.parse(write_scene(text))
    bad, counts = sm.check(parsed, sm.run(parsed))
    assert bad == [] and counts["strobes"] == 2 and counts["reads"] == 1
    r = LOCK_EDGE
    moved = text.replace(f"out {r + 1784} 1 1 1 1 0", f"out {r + 1785} 1 1 1 1 0")
    assert moved != text
    bad, _ = sm.check(sm.parse(write_scene(moved)), sm.run(sm.parse(write_scene(moved))))
    assert any(text.startswith(f"out edge {r + 1784}: expected strobe 1") for text in bad), bad
    wrong = text.replace(f"apb {r + 1000} 0 090 00000000 0 00000001 0",
                         f"apb {r + 1000} 0 090 00000000 0 00000002 1")
    assert wrong != text
    bad, _ = sm.check(sm.parse(write_scene(wrong)), sm.run(sm.parse(write_scene(wrong))))
    assert len(bad) == 2 and "pslverr expected 0 seen 1" in bad[0] and "seen 00000002" in bad[1]
    try:
        sm.parse(write_scene(text + "bogus 1 2\n"))
    except sm.SceneError:
        pass
    else:
        raise AssertionError("an unknown record was accepted")


def test_check_script_summary_and_exit():
    bench = locked_bench([(FIRE | LAST | 0x010000, 0x00E000)])
    bench.read(LOCK_EDGE + 1000, 0x090)
    scene = bench.scene(LOCK_EDGE + 2000)
    text = scene_text(scene, sm.run(scene))
    lines, summary, failed = sc.check_file(write_scene(text))
    assert not failed and summary == "kl_sched: 2 strobes, 6 outputs, 1 reads checked", summary
    lines, summary, failed = sc.check_file(write_scene(text.replace("out 0 0", "out 1 0")))
    assert failed and summary.startswith("kl_sched: FAIL"), summary
    lines, summary, failed = sc.check_file(write_scene(text + "out 5\n"))
    assert failed and "fields expected" in summary
    lines, summary, failed = sc.check_file(write_scene(text.replace(f"end {scene.end}\n", "")))
    assert failed and "no end record" in summary
    late = text.replace("rst 5 1", "rst 1 1")
    lines, summary, failed = sc.check_file(write_scene(late))
    assert failed and "sampled before the first input record" in "\n".join(lines)


def main():
    tests = [(name, obj) for name, obj in sorted(globals().items())
             if name.startswith("test_") and callable(obj)]
    failed = 0
    for name, test in tests:
        try:
            test()
            print(f"PASS {name}")
        except Exception as err:  # noqa: BLE001
            failed += 1
            print(f"FAIL {name}: {type(err).__name__}: {err}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
