"""Register reads of a scene against the counters, interrupt bits and shadows of the specification."""

from collections import defaultdict

import numpy as np

import kl_model as km

# Cycles allowed between a port event or APB write and the register a read returns, either way.
# The specification fixes the order of events in one cycle, not the latency of each path.
SLACK = 24
# STATUS.FRAME_OPEN follows within four cycles, plus the read's own register stage
OPEN_SLACK = 5
TOKEN_BOUND = 5
STAT_MAX = 4095
NEVER = float("inf")

REG_STATUS = 0x004
REG_BUILD = 0x008
REG_IRQ_STATUS = 0x00C
REG_FRAME_COUNT = 0x014
REG_OVERRUN_COUNT = 0x018
REG_MISSING_COUNT = 0x01C
REG_DUP_COUNT = 0x020
REG_ID_ERROR_COUNT = 0x024
REG_FOG_COUNT = 0x028
REG_RAIN_COUNT = 0x02C
REG_LAST_FRAME = 0x030
REG_FRAME_CFG = 0x040
REG_DETECT_CFG = 0x074
DROP_BASE = 0x100
DROP_REASONS = 5
DROP_PARITY, DROP_WINDOW, DROP_HOT, DROP_OVERRUN, DROP_FIFO = range(5)
IRQ_FRAME_DONE, IRQ_OVERRUN, IRQ_PARITY, IRQ_HOT, IRQ_SHOT_ID, IRQ_SATURATION, IRQ_SNAPSHOT = \
    range(7)
IRQ_NAMES = ["FRAME_DONE", "OVERRUN", "PARITY", "HOT", "SHOT_ID", "SATURATION", "SNAPSHOT"]

# Read-write registers: reset value and the bits that hold what is written
RW_REGISTERS = {
    0x010: (0x00000000, 0x0000007F),
    0x040: (0x02BC0040, 0xFFFF01FF),
    0x044: (0x07FF0000, 0x07FF07FF),
    0x048: (0x00000000, 0x0000FFFF),
    0x04C: (0x00010004, 0x001F00FF),
    0x050: (0x00000008, 0x0000FFFF),
    0x054: (0x01030301, 0xFFFFFFFF),
    0x058: (0xC0304003, 0xFFFFFF0F),
    0x05C: (0x00000030, 0x000FFFFF),
    0x060: (0x00000010, 0x000FFFFF),
    0x064: (0xA0500C06, 0xFFFF3F3F),
    0x068: (0x0004014D, 0x001F07FF),
    0x06C: (0xFFF895E5, 0xFFFFFFFF),
    0x070: (0x00000000, 0x0000010F),
    0x074: (0x00000008, 0x0000003F),
}


class Increment:
    """One count that takes effect at an unknown edge in [first, last]; maybe when it may not
    happen at all (a frame whose records were cut by reset)."""

    __slots__ = ("first", "last", "maybe")

    def __init__(self, first, last, maybe=False):
        self.first = first
        self.last = last
        self.maybe = maybe


class RegReplay(km.Replay):
    """The model's replay, also logging each counted event with its edge."""

    def _start_segment(self, reset_last):
        super()._start_segment(reset_last)
        self.seg.log = {
            "drops": defaultdict(list),
            "passed": defaultdict(list),
            "hot_set": [],
            "missing": [],
            "dup": [],
            "id_error": [],
            "shot_flag": [],
        }

    def _event(self, edge, lane, time, parity):
        frame = self.frame
        log = self.seg.log
        passed = frame.passed[lane] if frame is not None else None
        hot = frame.hot[lane] if frame is not None else 0
        super()._event(edge, lane, time, parity)
        bin_index = (time >> 3) & 0xFFF
        if frame is not None and frame.passed[lane] != passed:
            log["passed"][frame.seq].append((edge, lane, bin_index))
        elif km.parity_error(time, parity):
            log["drops"][(lane, DROP_PARITY)].append(edge)
        elif frame is None or bin_index > 2047 or bin_index < frame.params.blank_end \
                or bin_index > frame.params.range_limit:
            log["drops"][(lane, DROP_WINDOW)].append(edge)
        else:
            log["drops"][(lane, DROP_HOT)].append(edge)
        if frame is not None and frame.hot[lane] and not hot:
            log["hot_set"].append(edge)

    def _strobe(self, edge, shot_id):
        frame = self.frame
        log = self.seg.log
        if frame is not None:
            prm = frame.params
            delta = (shot_id - self.prev_id) % 256
            is_skip = 2 <= delta <= prm.skip_max + 1
            span = min(frame.span + delta - 1, km.SPAN_MAX) if is_skip else frame.span
            if is_skip:
                log["missing"] += [edge] * (delta - 1)
                log["shot_flag"].append(edge)
            if span < prm.shots_per_frame:
                if delta == 0:
                    log["dup"].append(edge)
                    log["shot_flag"].append(edge)
                elif delta != 1 and not is_skip:
                    log["id_error"].append(edge)
                    log["shot_flag"].append(edge)
        super()._strobe(edge, shot_id)


class Counter:
    """Increments of one statistics counter as arrays."""

    def __init__(self, increments):
        self.first = np.array([i.first for i in increments], dtype=np.float64)
        self.last = np.array([i.last for i in increments], dtype=np.float64)
        self.sure = np.array([not i.maybe for i in increments], dtype=bool)

    def __len__(self):
        return len(self.first)


def count_bounds(counter, clears, read):
    """Lowest and highest value a saturating counter can show at a read edge."""
    sure_clear = max((c for c in clears if c <= read), default=-NEVER)
    possible_clear = max((c for c in clears if c <= read - SLACK), default=-NEVER)
    low = int(np.count_nonzero(counter.sure & (counter.first > sure_clear + SLACK)
                               & (counter.last <= read - SLACK)))
    high = int(np.count_nonzero((counter.last > possible_clear - SLACK)
                                & (counter.first <= read)))
    return min(low, STAT_MAX), min(high, STAT_MAX)


def saturation_sets(counter, clears):
    """Settings of IRQ_STATUS.SATURATION by a counter, one per clear, each over the edges at which
    the counter can reach 4,095. A W1C inside that span may come before or after the setting."""
    bounds = [-NEVER] + sorted(clears) + [NEVER]
    sets = []
    for k in range(len(bounds) - 1):
        clear, next_clear = bounds[k], bounds[k + 1]

        # earliest: the highest count uses this clear from clear + SLACK until the next one is sure
        candidates = counter.last > clear - SLACK
        firsts = np.sort(counter.first[candidates])
        if len(firsts) < STAT_MAX:
            continue
        earliest = max(firsts[STAT_MAX - 1], clear + SLACK)
        if earliest >= next_clear + SLACK:
            continue

        # latest: the sure increments after the clear reach 4,095 by then
        lasts = np.sort(counter.last[counter.sure & (counter.first > clear + SLACK)]) + SLACK
        if len(lasts) >= STAT_MAX and max(lasts[STAT_MAX - 1], clear) < next_clear:
            sets.append(Increment(earliest, max(lasts[STAT_MAX - 1], clear)))
        else:
            latest = min(counter.last[candidates].max(), next_clear) + SLACK
            sets.append(Increment(earliest, latest, True))
    return sets


def bit_bounds(sets, clears, read):
    """(may be set, must be set) for a sticky bit with W1C clears."""
    may = any(s.first <= read and not any(s.last + SLACK <= c <= read - SLACK for c in clears)
              for s in sets)
    must = any(not s.maybe and s.last <= read - SLACK
               and not any(s.first - SLACK <= c <= read for c in clears) for s in sets)
    return may, must


class SegmentRegs:
    """Everything a read in one reset segment can be judged by."""

    def __init__(self, scene, segment, info, writes, snap_rows):
        dropped, checked = info
        log = segment.log
        self.segment = segment
        self.writes = writes
        closed = [f for f in segment.frames if f.close_edge >= 0]
        done_edge = {seq: recs[-1][0] for seq, recs in checked.items() if len(recs) == km.LANES}

        def frame_dropped(frame):
            if frame.seq in checked:
                return frame.seq in dropped, False
            return True, True

        stat_clears = [e for e, a, d in writes if a & 0xFFC == 0 and d & 2]
        counters = {}
        counters[REG_FRAME_COUNT] = [Increment(f.open_edge, f.open_edge) for f in segment.frames]
        overrun = []
        overrun_drops = defaultdict(list)
        for frame in segment.frames:
            is_dropped, maybe = frame_dropped(frame)
            if not is_dropped:
                continue
            overrun.append(Increment(frame.open_edge, frame.open_edge, maybe))
            for edge, lane, _ in log["passed"].get(frame.seq, []):
                overrun_drops[lane].append(Increment(edge, edge, maybe))
        counters[REG_OVERRUN_COUNT] = overrun
        counters[REG_MISSING_COUNT] = [Increment(e, e) for e in log["missing"]]
        counters[REG_DUP_COUNT] = [Increment(e, e) for e in log["dup"]]
        counters[REG_ID_ERROR_COUNT] = [Increment(e, e) for e in log["id_error"]]
        fog = []
        rain = []
        for result in km.process_segment(segment, scene, dropped):
            if result.dropped or result.pixel_records is None:
                continue
            frame = result.frame
            last = done_edge.get(frame.seq, NEVER)
            maybe = frame.seq not in done_edge
            for record in result.pixel_records:
                fog += [Increment(frame.close_edge, last, maybe)] * record.fog
                rain += [Increment(frame.close_edge, last, maybe)] * record.rain
        counters[REG_FOG_COUNT] = fog
        counters[REG_RAIN_COUNT] = rain
        for lane in range(km.LANES):
            base = DROP_BASE + 32 * lane
            for reason in (DROP_PARITY, DROP_WINDOW, DROP_HOT):
                counters[base + 4 * reason] = [Increment(e, e)
                                               for e in log["drops"][(lane, reason)]]
            counters[base + 4 * DROP_OVERRUN] = overrun_drops[lane]
            counters[base + 4 * DROP_FIFO] = []

        # interrupt sources
        sets = {bit: [] for bit in range(7)}
        sets[IRQ_FRAME_DONE] = [Increment(e, e) for e in done_edge.values()]
        sets[IRQ_OVERRUN] = overrun
        sets[IRQ_PARITY] = [Increment(e, e) for lane in range(km.LANES)
                            for e in log["drops"][(lane, DROP_PARITY)]]
        sets[IRQ_HOT] = [Increment(e, e) for e in log["hot_set"]]
        sets[IRQ_SHOT_ID] = [Increment(e, e) for e in log["shot_flag"]]
        sets[IRQ_SNAPSHOT] = [Increment(e, e) for e, _, last in snap_rows if last]
        counters = {address: Counter(increments) for address, increments in counters.items()}
        saturation = []
        for counter in counters.values():
            if len(counter) >= STAT_MAX:
                saturation += saturation_sets(counter, stat_clears)
        for frame in closed:
            if frame.seq in dropped or frame.seq not in checked:
                continue
            if int(frame.hist().max()) < km.CNT_MAX:
                continue
            counts = defaultdict(int)
            for edge, lane, bin_index in log["passed"].get(frame.seq, []):
                counts[(lane, bin_index)] += 1
                if counts[(lane, bin_index)] == km.CNT_MAX:
                    saturation.append(Increment(edge, edge))
        sets[IRQ_SATURATION] = saturation
        self.counters = counters
        self.stat_clears = stat_clears
        self.irq_sets = sets
        self.irq_clears = {bit: [e for e, a, d in writes if a & 0xFFC == REG_IRQ_STATUS
                                 and d >> bit & 1] for bit in range(7)}
        self.last_frames = sorted((edge, checked[seq][0][1][0] & 0xFFFF)
                                  for seq, edge in done_edge.items())

    def shadow(self, address, read):
        reset, mask = RW_REGISTERS[address]
        value = reset
        params = km.Params()
        for edge, addr, data in self.writes:
            if edge >= read:
                break
            if addr & 0xFFC != address:
                continue
            if address == 0x010:
                value = data & mask
                continue
            _, _, ok = km.apply_write(params, 0, addr, data)
            if ok:
                value = data & mask
        return value

    def enable(self, read):
        value = 0
        for edge, addr, data in self.writes:
            if edge < read and addr & 0xFFC == 0:
                value = data & 1
        return value

    def frame_open(self, edge):
        for frame in self.segment.frames:
            close = frame.close_edge if frame.close_edge >= 0 else NEVER
            if frame.open_edge <= edge < close:
                return 1
        return 0


def mapped(address):
    address &= 0xFFC
    if address >= DROP_BASE:
        lane, offset = divmod(address - DROP_BASE, 32)
        return lane < km.LANES and offset < 4 * DROP_REASONS
    return address <= REG_LAST_FRAME or REG_FRAME_CFG <= address <= REG_DETECT_CFG


def write_refused(scene, address, data, strobe):
    """pslverr_o of a write: a strobe low, an unmapped or read-only address, an illegal value."""
    if strobe != 0xF:
        return 1
    _, _, ok = km.apply_write(km.Params(), 0, address, data, bool(scene.snapshot_en))
    return int(not ok)


def check_read(regs, scene, read, address, data, seen_slverr):
    """Returns a text for every way the read departs from the specification."""
    address &= 0xFFC
    bad = []
    expected_slverr = int(not mapped(address))
    if seen_slverr != expected_slverr:
        bad.append(f"read of {reg_name(address)} ends with pslverr {seen_slverr}, expected "
                   f"{expected_slverr}")
    if seen_slverr or expected_slverr:
        return bad

    if address in regs.counters:
        low, high = count_bounds(regs.counters[address], regs.stat_clears, read)
        value = data & 0xFFF
        if not low <= value <= high or data >> 12:
            bad.append(f"{reg_name(address)} reads {data:#x}, expected {low} to {high}")
    elif address == REG_IRQ_STATUS:
        for bit in range(7):
            may, must = bit_bounds(regs.irq_sets[bit], regs.irq_clears[bit], read)
            value = data >> bit & 1
            if (value and not may) or (not value and must):
                bad.append(f"IRQ_STATUS.{IRQ_NAMES[bit]} reads {value}, expected "
                           f"{'1' if must else '0'}")
        if data >> 7:
            bad.append(f"IRQ_STATUS reserved bits {data:#x}")
    elif address in RW_REGISTERS:
        expected = regs.shadow(address, read)
        if address == 0x070 and not scene.snapshot_en:
            expected = 0
        if data != expected:
            bad.append(f"{reg_name(address)} reads {data:08x}, expected {expected:08x}")
    elif address == 0x000:
        if data != regs.enable(read):
            bad.append(f"CTRL reads {data:08x}, expected {regs.enable(read):08x}")
    elif address == REG_BUILD:
        expected = (scene.pileup_en | scene.weather_en << 1 | scene.snapshot_en << 2
                    | km.LANES << 8 | km.BINS << 16)
        if data != expected:
            bad.append(f"BUILD reads {data:08x}, expected {expected:08x}")
    elif address == REG_STATUS:
        init = regs.segment.init_edge
        init_seen = data & 1
        if (init_seen and read < init - SLACK) or (not init_seen and read >= init + SLACK):
            bad.append(f"STATUS.INIT_DONE reads {init_seen} {read - init:+d} edges from 512")
        states = {regs.frame_open(edge) for edge in range(read - OPEN_SLACK, read + 1)}
        if len(states) == 1 and (data >> 1 & 1) not in states:
            bad.append(f"STATUS.FRAME_OPEN reads {data >> 1 & 1}, expected {states.pop()}")
        if (data >> 4 & 0xF) > TOKEN_BOUND or data & ~0xF7:
            bad.append(f"STATUS reads {data:08x}")
    elif address == REG_LAST_FRAME:
        allowed = set()
        sure = 0
        for edge, number in regs.last_frames:
            if edge <= read - SLACK:
                sure = number
            elif edge <= read:
                allowed.add(number)
        allowed.add(sure)
        if data not in allowed:
            bad.append(f"LAST_FRAME reads {data}, expected one of {sorted(allowed)}")
    return bad


def reg_name(address):
    names = {0x000: "CTRL", 0x004: "STATUS", 0x008: "BUILD", 0x00C: "IRQ_STATUS",
             0x014: "FRAME_COUNT", 0x018: "OVERRUN_COUNT", 0x01C: "MISSING_COUNT",
             0x020: "DUP_COUNT", 0x024: "ID_ERROR_COUNT", 0x028: "FOG_COUNT",
             0x02C: "RAIN_COUNT", 0x010: "IRQ_ENABLE", 0x040: "FRAME_CFG", 0x044: "WINDOW",
             0x048: "HOT_CFG", 0x04C: "SHOT_CFG", 0x050: "PILEUP_CFG", 0x054: "TAPS",
             0x058: "FILTER", 0x05C: "MIN_HEIGHT", 0x060: "NOISE_MIN", 0x064: "CLASS_CFG",
             0x068: "WEATHER_CFG", 0x06C: "RANGE_CFG", 0x070: "SNAP_CFG", 0x074: "DETECT_CFG"}
    if not mapped(address):
        return f"{address:03x}"
    if address >= DROP_BASE:
        lane, offset = divmod(address - DROP_BASE, 32)
        reason = ["parity", "window", "hot", "overrun", "fifo"][offset // 4]
        return f"DROP[{lane}][{reason}]"
    return names.get(address, f"{address:03x}")


def check_registers(chk, scene, segments, infos, snap_parts, segment_of):
    """Judges every logged register read; returns the number of reads judged."""
    reads = defaultdict(list)
    for row in scene.reads:
        reads[segment_of(segments, row[0])].append(row)
    writes = defaultdict(list)
    for edge, addr, data in scene.apb:
        writes[segment_of(segments, edge)].append((edge, addr, data))
    judged = 0
    for index, segment in enumerate(segments):
        if not reads[index]:
            continue
        regs = SegmentRegs(scene, segment, infos[index], sorted(writes[index]),
                           snap_parts[index] if snap_parts else [])
        for read, address, data, slverr in reads[index]:
            judged += 1
            for text in check_read(regs, scene, read, address, data, slverr):
                chk.failed.add(("read", index, read))
                chk.say(f"MISMATCH segment {index} read at edge {read}: {text}")
    return judged


def check_write_responses(chk, scene):
    """Judges the pslverr_o of every write logged with its strobes and response; returns the
    number judged."""
    for edge, address, data, strobe, seen in scene.write_responses:
        expected = write_refused(scene, address, data, strobe)
        if seen != expected:
            chk.failed.add(("write", edge))
            chk.say(f"MISMATCH write at edge {edge}: {reg_name(address & 0xFFC)} = {data:08x} "
                    f"with pstrb {strobe:x} ends with pslverr {seen}, expected {expected}")
    return len(scene.write_responses)
