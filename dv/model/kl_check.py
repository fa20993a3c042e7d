#!/usr/bin/env python3
"""Compare the design's record, histogram and snapshot files with the reference model."""

import argparse
import bisect
import math
import os
import sys
from collections import defaultdict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import kl_check_regs  # noqa: E402
import kl_float  # noqa: E402
import kl_model as km  # noqa: E402

# Requirement targets, reported and enforced only on request
LATENCY_TARGET = 34000
MAX_CASES = 400
RECORD_BEATS = 1 + km.SLOTS
# Beats the formatter can have written ahead of the record port: the output FIFO holds 131 (design
# description), and we allow 8 more in flight. A larger value only weakens the bound.
OUT_BEATS_MAX = 131 + 8
DROPPED_IGNORE = (0xFFF << 36) | (1 << 53)


class InputError(Exception):
    pass


def read_lines(path, tag, fields, allow_empty=False):
    """Lines of one monitor file as tuples of ints, hex where the format says so."""
    if not path or not os.path.isfile(path):
        raise InputError(f"{tag} file {path!r} is missing")
    rows = []
    converters = [(lambda p: int(p, 16)) if kind == "x" else int for kind in fields]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            if parts[0] != tag or len(parts) != len(fields) + 1:
                raise InputError(f"{path}:{number}: not a {tag} line")
            try:
                rows.append(tuple([convert(p) for convert, p in zip(converters, parts[1:])]))
            except ValueError as err:
                raise InputError(f"{path}:{number}: {err}") from err
    if not rows and not allow_empty:
        raise InputError(f"{tag} file {path!r} is empty")
    return rows


class Checker:
    def __init__(self, scene, out):
        self.scene = scene
        self.out = out
        self.cases = 0
        self.suppressed_cases = 0
        self.failed = set()
        self.passed = set()
        self.other_failures = []
        self.infos = {}

    def say(self, text):
        self.out.append(text)

    def case(self, key, frame, pixel, name, expected, seen):
        self.failed.add(key)
        if self.cases < MAX_CASES:
            where = f"frame {frame}" + (f" pixel {pixel}" if pixel is not None else "")
            self.say(f"MISMATCH {where} {name}: expected {expected} seen {seen}")
        else:
            self.suppressed_cases += 1
        self.cases += 1

    def fail_other(self, text):
        self.other_failures.append(text)
        self.say(f"FAIL {text}")


def segment_of(segments, edge):
    for index in range(len(segments) - 1, -1, -1):
        if edge > segments[index].reset_last:
            return index
    return 0


def split_by_segment(segments, rows):
    if len(segments) == 1:
        return [list(rows)]
    parts = [[] for _ in segments]
    for row in rows:
        parts[segment_of(segments, row[0])].append(row)
    return parts


def held_between(held, first, last):
    """Edges strictly between first and last in which the record stream was held."""
    return sum(max(0, min(hold_last, last - 1) - max(hold_first, first + 1) + 1)
               for hold_first, hold_last in held)


def group_records(chk, seg_index, beats):
    """Five-beat records, each (last edge, [beats]); a broken tlast is reported."""
    records = []
    for start in range(0, len(beats), RECORD_BEATS):
        chunk = beats[start:start + RECORD_BEATS]
        if len(chunk) < RECORD_BEATS:
            text = f"segment {seg_index}: {len(chunk)} trailing beats at edge {chunk[0][0]}"
            if chk.segments[seg_index].cut_by_reset:
                chk.say(f"NOTE {text}, cut by reset")
            else:
                chk.fail_other(text)
            break
        lasts = [row[2] for row in chunk]
        if lasts != [0] * (RECORD_BEATS - 1) + [1]:
            status = km.unpack(km.STATUS_FIELDS, chunk[0][1])
            chk.case(("tlast", seg_index, start), status["FRAME"], status["PIXEL"], "TLAST",
                     "0 0 0 0 1", " ".join(map(str, lasts)))
        records.append((chunk[-1][0], [row[1] for row in chunk]))
    return records


def group_frames(records):
    groups = []
    for edge, beats in records:
        number = beats[0] & 0xFFFF
        if groups and groups[-1][0] == number and len(groups[-1][1]) < km.LANES:
            groups[-1][1].append((edge, beats))
        else:
            groups.append((number, [(edge, beats)]))
    return groups


def match_groups(closed, groups):
    """Frame of each record group, or None. Frame numbers wrap, so each group takes the first
    frame of its number at or after the one that follows the previous group."""
    frames_of = defaultdict(list)
    for frame in closed:
        frames_of[frame.number].append(frame)
    matched = []
    following = 0
    for number, _ in groups:
        frames = frames_of.get(number)
        if not frames:
            matched.append(None)
            continue
        seqs = [f.seq for f in frames]
        index = bisect.bisect_left(seqs, following)
        frame = frames[index] if index < len(frames) else frames[-1]
        matched.append(frame)
        following = max(following, frame.seq + 1)
    return matched


def compare_fields(chk, key, frame_number, pixel, prefix, fields, mask, expected, seen,
                   skip=()):
    exp_fields = km.unpack(fields, expected)
    seen_fields = km.unpack(fields, seen)
    for name, _, _ in fields:
        if name in skip:
            continue
        if exp_fields[name] != seen_fields[name]:
            chk.case(key, frame_number, pixel, prefix + name, exp_fields[name], seen_fields[name])
    if seen & ~mask & 0xFFFFFFFFFFFFFFFF:
        chk.case(key, frame_number, pixel, prefix + "reserved", 0, hex(seen & ~mask))


def compare_record(chk, key, result, pixel, seen_beats):
    frame = result.frame
    expected = result.records[pixel]
    ignore = DROPPED_IGNORE if result.dropped else 0
    if not (expected[0] ^ seen_beats[0]) & ~ignore and list(expected[1:]) == list(seen_beats[1:]):
        return
    skip = ("DROPS", "HOT") if result.dropped else ()
    compare_fields(chk, key, frame.number, pixel, "", km.STATUS_FIELDS, km.STATUS_MASK,
                   expected[0], seen_beats[0], skip)
    for slot in range(1, 5):
        compare_fields(chk, key, frame.number, pixel, f"echo{slot - 1}.", km.ECHO_FIELDS,
                       km.ECHO_MASK, expected[slot], seen_beats[slot])


def check_segment(chk, seg_index, segment, beats, hist_rows, snap_rows, stats):
    scene = chk.scene
    closed = [f for f in segment.frames if f.close_edge >= 0]
    records = group_records(chk, seg_index, beats)
    groups = group_frames(records)

    # dropped frames as the records report them
    dropped = set()
    seen_groups = []
    for (number, recs), frame in zip(groups, match_groups(closed, groups)):
        if frame is None:
            chk.fail_other(f"segment {seg_index}: records of frame {number}, which the model "
                           f"never closed")
            continue
        overrun = sum((beats_[0] >> 52) & 1 for _, beats_ in recs)
        if overrun * 2 > len(recs):
            dropped.add(frame.seq)
        seen_groups.append((frame, recs))

    results = km.process_segment(segment, scene, dropped)
    result_of = {r.frame.seq: r for r in results}
    settled = max((e for e in scene.settled
                   if segment.reset_last < e <= (segment.end_edge if segment.end_edge >= 0
                                                 else scene.end)), default=-1)

    # frame order and record count
    expected_next = 0
    checked = {}
    for frame, recs in seen_groups:
        key = ("frame", seg_index, frame.seq)
        if frame.seq in checked:
            chk.case(key, frame.number, None, "frame order", "each frame once", "repeated")
            continue
        if frame.seq < expected_next:
            chk.case(key, frame.number, None, "frame order",
                     f"frame after {closed[expected_next - 1].number}", frame.number)
        for missing in closed[expected_next:frame.seq]:
            chk.case(("frame", seg_index, missing.seq), missing.number, None, "records",
                     "16 records", "none (skipped in the stream)")
        expected_next = max(expected_next, frame.seq + 1)
        checked[frame.seq] = recs
        cut = segment.cut_by_reset and frame is seen_groups[-1][0]
        if len(recs) != km.LANES and not cut:
            chk.case(key, frame.number, None, "record count", km.LANES, len(recs))
        result = result_of[frame.seq]
        for index, (edge, seen_beats) in enumerate(recs):
            pixel = seen_beats[0] >> 16 & 0xF
            if pixel != index:
                chk.case(key, frame.number, index, "pixel order", index, pixel)
            compare_record(chk, key, result, index, seen_beats)
        chk.passed.add(key)
        if len(recs) == km.LANES:
            timing = (frame.number, recs[-1][0] - frame.last_strobe,
                      held_between(scene.held, frame.last_strobe, recs[-1][0]))
            kind = "latency_dropped" if result.dropped else \
                "latency_overrun" if dropped else "latency"
            stats[kind].append(timing)

    # frames not seen
    for frame in closed[expected_next:]:
        if frame.close_edge < settled:
            chk.case(("frame", seg_index, frame.seq), frame.number, None, "records",
                     f"16 records before edge {settled}", "none")
        elif segment.cut_by_reset:
            chk.say(f"NOTE segment {seg_index}: frame {frame.number} not reported before reset")
        elif frame.last_strobe + LATENCY_TARGET > scene.end or frame.close_edge > scene.end:
            chk.say(f"NOTE frame {frame.number} still pending at the end edge {scene.end}")
        else:
            chk.case(("frame", seg_index, frame.seq), frame.number, None, "records",
                     "16 records", "none")

    # dropped runs: drop counts summed and hot flags ORed per lane, at most RUN_MAX frames
    run = []
    for frame in closed + [None]:
        if frame is not None and frame.seq in dropped:
            run.append(frame)
            continue
        if run:
            check_run(chk, seg_index, run, checked)
            if len(run) > km.RUN_MAX:
                chk.case(("frame", seg_index, run[-1].seq), f"{run[0].number}..{run[-1].number}",
                         None, "run length", f"at most {km.RUN_MAX}", len(run))
        run = []

    chk.infos[seg_index] = (dropped, checked)
    last_read = {}
    if hist_rows is not None:
        last_read = check_hist(chk, seg_index, closed, dropped, checked, hist_rows)
    check_overrun(chk, seg_index, closed, dropped, checked, last_read)
    if snap_rows is not None:
        check_snap(chk, seg_index, closed, dropped, checked, snap_rows, segment.cut_by_reset)
    check_float(chk, seg_index, closed, dropped, checked, stats)


def longest_run(dropped):
    longest = length = 0
    previous = None
    for seq in sorted(dropped):
        length = length + 1 if previous is not None and seq == previous + 1 else 1
        longest = max(longest, length)
        previous = seq
    return longest


class BankBounds:
    """Edges between which the bank of each bank frame became FREE, from the records and the
    bank reads, for the strobes behind a full run.

    A frame opening at edge t takes a bank that is FREE from edge t + 1 on. So it finds the bank
    of bank frame F FREE when t >= last + 1, with last the edge of F's last record beat, because
    the formatter popped F's token before that beat left. It cannot find it FREE when
    t < max(read, fifo) + 1, with read F's last pass 1 read and fifo the edge at which the beat
    OUT_BEATS_MAX ahead of F's pixel 15 record left the port, because the formatter cannot have
    taken pixel 15 before then.
    """

    def __init__(self, chk, seg_index, segment, rows, hist_rows):
        quiet = Checker(chk.scene, [])
        quiet.segments = chk.segments
        closed = [f for f in segment.frames if f.close_edge >= 0]
        groups = group_frames(group_records(quiet, seg_index, rows))
        self.chk = chk
        self.seg_index = seg_index
        self.dropped = set()
        self.last = {}
        self.fifo = {}
        record_index = 0
        for (number, recs), frame in zip(groups, match_groups(closed, groups)):
            if frame is not None:
                overrun = sum((beats[0] >> 52) & 1 for _, beats in recs)
                if overrun * 2 > len(recs):
                    self.dropped.add(frame.seq)
                else:
                    if len(recs) == km.LANES:
                        self.last[frame.seq] = recs[-1][0]
                    ahead = (record_index + km.LANES - 1) * RECORD_BEATS - 1 - OUT_BEATS_MAX
                    if 0 <= ahead < len(rows):
                        self.fifo[frame.seq] = rows[ahead][0]
            record_index += len(recs)

        # bank and last read of each bank frame, in the order of check_hist
        self.bank = {}
        self.read = {}
        reads = defaultdict(list)
        for edge, _, lane, bank, word, _ in hist_rows or []:
            reads[(lane, word)].append((edge, bank))
        bank_frames = [f for f in closed if f.seq not in self.dropped]
        for order, frame in enumerate(bank_frames):
            entries = [reads[key][order] for key in reads if order < len(reads[key])]
            if len(entries) == km.LANES * km.WORDS:
                self.bank[frame.seq] = entries[0][1]
                self.read[frame.seq] = max(e for e, _ in entries) - km.BANK_READ_LATENCY
        self.bank_frames = [f.seq for f in bank_frames]

    def free(self, edge, seq):
        # the latest bank frame of each bank holds it; a bank never taken since reset is FREE
        holders = {}
        for earlier in reversed(self.bank_frames[:bisect.bisect_left(self.bank_frames, seq)]):
            if earlier not in self.bank:
                self.chk.fail_other(f"segment {self.seg_index}: strobe at edge {edge} behind a "
                                    f"full run, the bank of frame sequence {earlier} is unknown")
                return False
            holders.setdefault(self.bank[earlier], earlier)
            if len(holders) == 2:
                break
        if len(holders) < 2:
            return True
        never = float("inf")
        if any(edge >= self.last.get(s, never) + 1 for s in holders.values()):
            return True
        if all(edge < max(self.read[s], self.fifo.get(s, -1)) + 1 for s in holders.values()):
            return False
        self.chk.fail_other(f"segment {self.seg_index}: strobe at edge {edge} behind a full run, "
                            f"the records cannot tell whether a bank was FREE")
        return False


def replay_with_holds(chk, scene, segments, rec_parts, hist_parts):
    """Replays the scene again with held strobes when the records show a run of RUN_MAX frames.

    The first replay opens a frame at every strobe. Held strobes only shift the opening edges of
    the frames after them, not their numbers, so the dropped frames and bank bounds that the
    first replay finds hold for the second.
    """
    bounds = []
    for index, segment in enumerate(segments):
        rows = rec_parts[index]
        if len(rows) < km.RUN_MAX * km.LANES * RECORD_BEATS:
            bounds.append(None)
            continue
        found = BankBounds(chk, index, segment, rows, hist_parts[index] if hist_parts else None)
        bounds.append(found if longest_run(found.dropped) >= km.RUN_MAX else None)
    if not any(bounds):
        return segments
    dropped = [b.dropped if b else set() for b in bounds]

    def bank_free(index, edge, seq):
        return bounds[index].free(edge, seq) if bounds[index] else True

    return kl_check_regs.RegReplay(scene, dropped, bank_free).run()


def check_overrun(chk, seg_index, closed, dropped, checked, last_read):
    """Bounds on the bank state when each frame opened.

    A bank is FREE from its frame's last record beat at the latest and only after
    its last pass 1 read, and a frame opening at edge t needs a bank that is FREE
    from edge t + 1. So a dropped frame needs two earlier bank frames whose last
    beat is at t or later, and a bank frame cannot open while two earlier bank
    frames still had reads to issue at t.
    """
    never = float("inf")
    bank_frames = []
    for frame in closed:
        key = ("frame", seg_index, frame.seq)
        if frame.seq not in checked:
            continue
        if frame.seq in dropped:
            busy = 0
            for earlier in bank_frames:
                recs = checked.get(earlier.seq)
                last_beat = recs[-1][0] if recs and len(recs) == km.LANES else never
                busy += last_beat >= frame.open_edge
            if busy < 2:
                chk.case(key, frame.number, None, "OVERRUN",
                         f"bank frame ({busy} bank(s) busy at edge {frame.open_edge})",
                         "dropped")
        else:
            busy = sum(1 for earlier in bank_frames
                       if last_read.get(earlier.seq, -1) >= frame.open_edge)
            if busy >= 2:
                chk.case(key, frame.number, None, "OVERRUN",
                         f"dropped (both banks still read after edge {frame.open_edge})",
                         "bank frame")
            bank_frames.append(frame)


def check_run(chk, seg_index, run, checked):
    complete = all(f.seq in checked and len(checked[f.seq]) == km.LANES for f in run)
    numbers = f"{run[0].number}..{run[-1].number}"
    expected = [0] * km.LANES
    expected_hot = [0] * km.LANES
    for frame in run:
        for lane in range(km.LANES):
            expected[lane] += frame.drops(lane, True)
            expected_hot[lane] |= frame.hot[lane]
    seen = [0] * km.LANES
    seen_hot = [0] * km.LANES
    saturated = [0] * km.LANES
    for frame in run:
        for _, beats in checked.get(frame.seq, []):
            lane = beats[0] >> 16 & 0xF
            drops = beats[0] >> 36 & 0xFFF
            seen[lane] += drops
            seen_hot[lane] |= beats[0] >> 53 & 1
            saturated[lane] += drops == km.CNT_MAX
    for lane in range(km.LANES):
        # a batch that saturates at 4,095 loses the rest of its count
        if complete and not saturated[lane]:
            bad = seen[lane] != expected[lane]
        else:
            bad = seen[lane] > expected[lane]
        bad_hot = complete and seen_hot[lane] != expected_hot[lane]
        if bad or bad_hot:
            for frame in run:
                chk.failed.add(("frame", seg_index, frame.seq))
        if bad:
            chk.case(("frame", seg_index, run[-1].seq), numbers, lane, "run DROPS sum",
                     expected[lane], seen[lane])
        if bad_hot:
            chk.case(("frame", seg_index, run[-1].seq), numbers, lane, "run HOT",
                     expected_hot[lane], seen_hot[lane])


def check_hist(chk, seg_index, closed, dropped, checked, rows):
    reads = defaultdict(list)
    for edge, engine, lane, bank, word, data in rows:
        reads[(lane, word)].append((edge, engine, bank, data))
    bank_frames = [f for f in closed if f.seq not in dropped]
    last_read = {}
    for order, frame in enumerate(bank_frames):
        key = ("frame", seg_index, frame.seq)
        hist = frame.hist()
        required = frame.seq in checked
        missing = 0
        last_edges = []
        for lane in range(km.LANES):
            words = km.hist_words(hist[lane])
            banks = set()
            for word in range(km.WORDS):
                entries = reads.get((lane, word), [])
                if order >= len(entries):
                    missing += 1
                    continue
                edge, engine, bank, data = entries[order]
                last_edges.append(edge)
                if not required:
                    # a tail frame cut by reset may have been dropped, so its reads may be
                    # the next frame's
                    continue
                banks.add(bank)
                if engine != lane & 1:
                    chk.case(key, frame.number, lane, f"hist word {word} ENGINE", lane & 1, engine)
                if data != words[word]:
                    chk.case(key, frame.number, lane, f"hist word {word}", f"{words[word]:012x}",
                             f"{data:012x}")
            if len(banks) > 1:
                chk.case(key, frame.number, lane, "hist BANK", "one bank", sorted(banks))
        if missing and required:
            chk.case(key, frame.number, None, "hist reads", km.LANES * km.WORDS,
                     km.LANES * km.WORDS - missing)
        if missing == km.LANES * km.WORDS and required:
            chk.say(f"NOTE frame {frame.number}: no histogram reads")
        if last_edges:
            last_read[frame.seq] = max(last_edges) - km.BANK_READ_LATENCY
    extra = sum(max(0, len(v) - len(bank_frames)) for v in reads.values())
    if extra:
        chk.fail_other(f"segment {seg_index}: {extra} histogram reads beyond the "
                       f"{len(bank_frames)} bank frames")
    return last_read


def check_snap(chk, seg_index, closed, dropped, checked, rows, cut=False):
    snaps = []
    current = []
    for edge, data, last in rows:
        current.append(data)
        if last:
            snaps.append(current)
            current = []
    if current:
        chk.say(f"NOTE segment {seg_index}: {len(current)} snapshot beats without tlast")
    wanted = [f for f in closed if f.seq not in dropped and f.params.snap_enable]
    if not chk.scene.snapshot_en and snaps:
        chk.fail_other(f"segment {seg_index}: snapshot beats in a build without snapshots")
        return
    if wanted and not snaps:
        if cut:
            chk.say(f"NOTE segment {seg_index}: no complete snapshot before reset")
        else:
            chk.fail_other(f"segment {seg_index}: {len(wanted)} snapshots expected, none sent")
        return
    position = 0
    for beats in snaps:
        header = beats[0]
        number = header & 0xFFFF
        pixel = header >> 16 & 0xF
        flag = header >> 63 & 1
        index = next((k for k in range(position, len(wanted)) if wanted[k].number == number),
                     None)
        if index is None:
            chk.fail_other(f"segment {seg_index}: snapshot of frame {number} not expected")
            continue
        frame = wanted[index]
        key = ("frame", seg_index, frame.seq)
        # a frame without records may have been dropped and then wanted no snapshot
        passed = wanted[position:index]
        position = index + 1
        if any(f.seq in checked for f in passed):
            allowed = {1}
        elif passed:
            allowed = {0, 1}
            chk.say(f"NOTE frame {frame.number}: snapshot skip flag {flag}, frames "
                    f"{', '.join(str(f.number) for f in passed)} before it have no records")
        else:
            allowed = {0}
        if flag not in allowed:
            chk.case(key, frame.number, None, "snapshot skip flag", " or ".join(map(str, allowed)),
                     flag)
        if pixel != frame.params.snap_pixel:
            chk.case(key, frame.number, None, "snapshot PIXEL", frame.params.snap_pixel, pixel)
        if header & ~((1 << 63) | 0xFFFFF) & 0xFFFFFFFFFFFFFFFF:
            chk.case(key, frame.number, None, "snapshot header reserved", 0, hex(header))
        if len(beats) != km.WORDS + 1:
            chk.case(key, frame.number, None, "snapshot beats", km.WORDS + 1, len(beats))
        hist = frame.hist()[frame.params.snap_pixel]
        for word, data in enumerate(beats[1:km.WORDS + 1]):
            expected = 0
            for k in range(4):
                expected |= int(hist[4 * word + k]) << (16 * k)
            if data != expected:
                chk.case(key, frame.number, pixel, f"snapshot word {word}", f"{expected:016x}",
                         f"{data:016x}")


def check_float(chk, seg_index, closed, dropped, checked, stats):
    for frame in closed:
        if frame.seq in dropped or frame.seq not in checked:
            continue
        hist = frame.hist()
        for lane, (_, beats) in enumerate(checked[frame.seq]):
            ranging = None
            for beat in beats[1:]:
                echo = km.unpack(km.ECHO_FIELDS, beat)
                if not echo["VALID"] or echo["CLAMP"]:
                    continue
                if echo["CLASS"] != km.CLASS_HARD and not echo["PROTECTED"]:
                    continue
                if ranging is None:
                    ranging = kl_float.FloatRanging(hist[lane], frame.span, frame.params,
                                                    chk.scene.pileup_en)
                error, is_peak = ranging.error_bins(echo["BIN"], echo["RANGE"])
                if math.isnan(error):
                    continue
                stats["range_error"].append(error)
                if not is_peak:
                    stats["not_peak"] += 1


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scene", required=True)
    parser.add_argument("--records", required=True)
    parser.add_argument("--hist")
    parser.add_argument("--snap")
    parser.add_argument("--report")
    parser.add_argument("--rms-limit", type=float,
                        help="fail when the hard-echo RMS range error in bins exceeds this")
    parser.add_argument("--latency-limit", type=int,
                        help="fail when a frame's last shot to last record exceeds this")
    args = parser.parse_args(argv)

    out = []
    chk = Checker(None, out)
    try:
        scene = km.parse_scene(args.scene) if os.path.isfile(args.scene) else None
        if scene is None:
            raise InputError(f"scene file {args.scene!r} is missing")
        if scene.end < 0:
            raise InputError(f"scene file {args.scene!r} is empty")
        chk.scene = scene
        rec_rows = read_lines(args.records, "rec", "dxd")
        hist_rows = read_lines(args.hist, "hist", "dddddx") if args.hist else None
        snap_rows = read_lines(args.snap, "snap", "dxd", allow_empty=True) if args.snap else None
    except (InputError, ValueError) as err:
        chk.fail_other(str(err))
        return finish(chk, args, {})

    segments = kl_check_regs.RegReplay(scene).run()
    chk.segments = segments
    stats = {"latency": [], "latency_overrun": [], "latency_dropped": [], "range_error": [],
             "not_peak": 0}
    rec_parts = split_by_segment(segments, rec_rows)
    hist_parts = split_by_segment(segments, hist_rows) if hist_rows else None
    snap_parts = split_by_segment(segments, snap_rows) if snap_rows is not None else None
    chk.say(f"scene {args.scene}: test {scene.test or '-'} seed {scene.seed} build "
            f"{scene.pileup_en}{scene.weather_en}{scene.snapshot_en}, "
            f"{len(segments)} reset segment(s)")
    segments = replay_with_holds(chk, scene, segments, rec_parts, hist_parts)
    chk.segments = segments
    for index, segment in enumerate(segments):
        closed = sum(1 for f in segment.frames if f.close_edge >= 0)
        chk.say(f"segment {index}: {len(segment.frames)} frames opened, {closed} closed")
        if segment.held:
            chk.say(f"segment {index}: {len(segment.held)} strobe(s) held back behind a full run, "
                    f"edges {segment.held[0]} to {segment.held[-1]}")
        for warning in segment.warnings:
            chk.say(f"WARNING {warning}")
        check_segment(chk, index, segment, [(e, d, l) for e, d, l in rec_parts[index]],
                      hist_parts[index] if hist_parts else None,
                      snap_parts[index] if snap_parts else None, stats)
    if scene.reads:
        judged = kl_check_regs.check_registers(chk, scene, segments, chk.infos, snap_parts,
                                               segment_of)
        bad = sum(1 for key in chk.failed if key[0] == "read")
        chk.say(f"register reads: {judged} judged, {bad} departing from the model")
    if scene.write_responses:
        judged = kl_check_regs.check_write_responses(chk, scene)
        bad = sum(1 for key in chk.failed if key[0] == "write")
        chk.say(f"write responses: {judged} judged, {bad} departing from the model")
    return finish(chk, args, stats)


def finish(chk, args, stats):
    out = chk.out
    if stats:
        errors = stats["range_error"]
        if errors:
            value = kl_float.rms(errors)
            worst = max(abs(e) for e in errors)
            out.append(f"range error vs float model: RMS {value:.4f} bin, max {worst:.4f} bin "
                       f"over {len(errors)} hard or protected echoes "
                       f"({stats['not_peak']} not a float maximum)")
            if args.rms_limit is not None and value > args.rms_limit:
                chk.fail_other(f"RMS range error {value:.4f} above {args.rms_limit}")
        else:
            out.append("range error vs float model: no hard or protected echoes")
        latency = stats["latency"]
        if latency:
            out.append("last shot to last record (cycles): " + " ".join(
                f"{number}:{cycles}" for number, cycles, _ in latency))
            worst = max(cycles for _, cycles, _ in latency)
            over = sum(1 for _, cycles, _ in latency if cycles > LATENCY_TARGET)
            out.append(f"latency max {worst} cycles, {over} frame(s) above {LATENCY_TARGET}")
            what = "latency"
            if any(held for _, _, held in latency):
                # The target is stated without backpressure, so the cycles in which the sink
                # held a valid beat back do not count against it
                out.append("record stream held in that time (cycles): " + " ".join(
                    f"{number}:{held}" for number, _, held in latency))
                worst = max(cycles - held for _, cycles, held in latency)
                over = sum(1 for _, cycles, held in latency if cycles - held > LATENCY_TARGET)
                out.append(f"latency less held cycles max {worst}, {over} frame(s) above "
                           f"{LATENCY_TARGET}")
                what = "latency less held cycles"
            if args.latency_limit is not None and worst > args.latency_limit:
                chk.fail_other(f"{what} {worst} above {args.latency_limit}")
        if stats["latency_overrun"]:
            # An overrun means frames waited for a bank or the output was held back, and the
            # processing target is stated for frames that do neither
            out.append("bank frames of segments with overrun, not held to the latency limit "
                       "(cycles, held): " + " ".join(f"{number}:{cycles}/{held}" for
                                                     number, cycles, held
                                                     in stats["latency_overrun"]))
        if stats["latency_dropped"]:
            out.append("dropped frames, last shot to last record (cycles): " + " ".join(
                f"{number}:{cycles}" for number, cycles, _ in stats["latency_dropped"]))
    if chk.suppressed_cases:
        out.append(f"... {chk.suppressed_cases} further mismatches not printed")
    passed = len(chk.passed - chk.failed)
    failed = len(chk.failed) + len(chk.other_failures)
    out.append(f"{passed} passed, {failed} failed")
    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.report:
        with open(args.report, "w") as handle:
            handle.write(text)
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
