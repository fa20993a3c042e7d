#!/usr/bin/env python3
"""Check a run of the scheduler chain: each block against its model, then every core frame
against the frame-log entry of its group and the plant's own record."""

import argparse
import os
import sys
from bisect import bisect_left, bisect_right
from collections import Counter, defaultdict
from dataclasses import dataclass, field

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

import kl_check  # noqa: E402
import kl_model as km  # noqa: E402
import kl_sched_check  # noqa: E402
import kl_sched_model as sm  # noqa: E402
import kl_xcorr_model as xm  # noqa: E402

MAX_LINES = 60
PHASE_ONE = 1 << 24
GROUP_MASK = 0xFFFF

# A strobe after scheduler edge E is taken by the correlator at E + 1 and by the core at E + 4
SHOT_LAG = 1
TOP_LAG = SHOT_LAG + xm.LATENCY

# A target counts as found when an echo's bin lies this close to its true bin
BIN_TOLERANCE = 2

# The log's first phase against the plant's true phase at the group's first strobe, in cycles:
# the phase target's 16 plus two for the drift of the period
PHASE_TOLERANCE = 18

END_NAMES = ("filled", "segment", "fault", "disable")


@dataclass
class Plant:
    """The bench's lines beside the models' own."""
    shots: dict = field(default_factory=dict)
    far: list = field(default_factory=list)
    gaps: list = field(default_factory=list)
    realigns: list = field(default_factory=list)
    logreads: list = field(default_factory=list)
    table: list = field(default_factory=list)
    targets: list = field(default_factory=list)
    settings: dict = field(default_factory=dict)
    phase: dict = field(default_factory=dict)


def parse_plant(path):
    plant = Plant()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            try:
                if kind == "shot":
                    edge, shot_id, fire, arm, fired, delay, period, phase = map(int, parts[1:9])
                    plant.shots[edge] = {"id": shot_id, "fire": fire, "arm": arm,
                                         "fired": fired, "delay": delay, "period": period,
                                         "phase": phase}
                elif kind == "far":
                    plant.far.append(tuple(map(int, parts[1:4])))
                elif kind == "gap":
                    plant.gaps.append((int(parts[1]), parts[2]))
                elif kind == "realign":
                    plant.realigns.append((int(parts[2]), parts[1]))
                elif kind == "logread":
                    plant.logreads.append(tuple(map(int, parts[1:9])))
                elif kind == "table":
                    plant.table.append(tuple(map(int, parts[1:6])))
                elif kind == "target":
                    plant.targets.append((int(parts[1]), float(parts[2]), float(parts[3])))
                elif kind == "phase":
                    plant.phase[int(parts[1])] = (float(parts[2]), float(parts[3]))
                elif kind == "setting":
                    for key, value in zip(parts[1::2], parts[2::2]):
                        plant.settings[key] = int(value)
            except (IndexError, ValueError) as err:
                raise ValueError(f"{path}:{number}: {err}: {line.strip()!r}") from err
    plant.realigns.sort()
    plant.gaps.sort()
    return plant


class Report:
    def __init__(self):
        self.lines = []
        self.failures = 0
        self.shown = 0

    def say(self, text):
        self.lines.append(text)

    def fail(self, text):
        self.failures += 1
        if self.shown < MAX_LINES:
            self.lines.append(f"FAIL {text}")
        self.shown += 1


# The models of the three blocks

def check_sched(path, report):
    lines, summary, failed = kl_sched_check.check_file(path)
    report.lines.extend(line for line in lines if line.startswith(("MISMATCH", "FAIL", "model")))
    report.say(summary)
    if failed:
        report.failures += 1
        return None, None
    scene = sm.parse(path)
    return scene, sm.run(scene, trace=True)


def check_xcorr(path, report):
    scene = xm.parse(path)
    if not scene.strobes:
        report.fail("no strobes at the correlator")
        return None, None
    result = xm.run(scene)
    bad = xm.check(scene, result)
    for text in bad[:MAX_LINES]:
        report.say(f"MISMATCH {text}")
    report.say(f"correlator: {xm.summary(scene, result)}")
    report.say(f"correlator: {len(scene.outs)} events, {len(scene.strobes_out)} strobes, "
               f"{len(scene.codes)} code values and {len(scene.reads)} reads checked, "
               f"{len(bad)} mismatches")
    if bad:
        report.failures += 1
    return scene, result


def check_top(args, report):
    top_args = ["--scene", args.top_scene, "--records", args.records or "",
                "--report", args.top_scene + ".check"]
    for flag, value in (("--hist", args.hist), ("--snap", args.snap),
                        ("--rms-limit", args.rms_limit), ("--latency-limit", args.latency_limit)):
        if value is not None:
            top_args += [flag, str(value)]
    saved = sys.stdout
    sys.stdout = open(os.devnull, "w")
    try:
        failed = kl_check.main(top_args)
    finally:
        sys.stdout.close()
        sys.stdout = saved
    with open(args.top_scene + ".check") as handle:
        lines = handle.read().splitlines()
    report.lines.extend("core: " + line for line in lines[-MAX_LINES:])
    if failed:
        report.failures += 1


# The scheduler's groups, from its model

@dataclass
class Group:
    segment: int
    number: int
    strobes: list
    kinds: list
    entry: dict = None


def sched_segments(scene):
    """Edges at which each reset run of kl_sched ends, so that segment k follows the k-th."""
    ends = []
    values = sorted(scene.resets)
    low = False
    for edge, value in values:
        if value == 0:
            low = True
        elif low:
            ends.append(edge)
            low = False
    return ends


def build_groups(scene, result, report):
    """Every pushed group with its strobes, and the groups cut short by a reset."""
    starts = sched_segments(scene)
    segment_of = lambda edge: bisect_right(starts, edge) - 1
    strobes = result.strobes
    edges = [item[0] for item in strobes]
    pushed = {}
    cut = []
    previous = -1
    for entry in result.log:
        size = entry["fired"] + entry["denied"] + entry["filled"]
        last = bisect_left(edges, entry["edge"])
        first = last - size + 1
        if last >= len(edges) or edges[last] != entry["edge"] or first <= previous:
            report.fail(f"group {entry['group']}: its {size} strobes cannot be found before "
                        f"edge {entry['edge']}")
            continue
        segment = segment_of(entry["edge"])
        if first > previous + 1:
            orphans = strobes[previous + 1:first]
            cut.append(Group(segment_of(orphans[0][0]), -1, [s[0] for s in orphans],
                             [s[3] for s in orphans]))
        members = strobes[first:last + 1]
        if segment_of(members[0][0]) != segment:
            report.fail(f"group {entry['group']} spans a reset of the scheduler")
        group = Group(segment, entry["group"], [s[0] for s in members], [s[3] for s in members],
                      entry)
        pushed[(segment, entry["group"])] = group
        previous = last
    if previous + 1 < len(strobes):
        orphans = strobes[previous + 1:]
        cut.append(Group(segment_of(orphans[0][0]), -1, [s[0] for s in orphans],
                         [s[3] for s in orphans]))
    return pushed, cut, segment_of


# The plant's view of the table

class Runs:
    """Runs of consecutive FIRE segments, numbered over the periods, and the slot phases."""

    def __init__(self, table):
        self.slots = []
        clear_before = 0
        entries = sorted(table)
        for position, (_, start, step, _, fire) in enumerate(entries):
            bound = entries[position + 1][1] if position + 1 < len(entries) else PHASE_ONE
            if not fire:
                clear_before += 1
                continue
            phase = start
            while True:
                self.slots.append((phase, clear_before))
                if step == 0 or phase + step >= bound:
                    break
                phase += step
        self.clear = clear_before
        self.phases = [phase for phase, _ in self.slots]

    def run_of(self, period, phase, cycles):
        """(run number, slot phase, distance in cycles) of the slot nearest to the true phase."""
        best = None
        for shift in (-1, 0, 1):
            where = phase - shift * PHASE_ONE
            index = bisect_left(self.phases, where)
            for near in (index - 1, index):
                if 0 <= near < len(self.phases):
                    distance = abs(where - self.phases[near]) * cycles / PHASE_ONE
                    if best is None or distance < best[2]:
                        best = ((period + shift) * self.clear + self.slots[near][1],
                                self.phases[near], distance)
        return best


# Frames of the core against the groups

def top_frames(top_scene):
    scene = km.parse_scene(top_scene)
    segments = km.Replay(scene).run()
    strobes = sorted(edge for edge, _ in scene.strobes)
    frames = []
    for index, segment in enumerate(segments):
        for frame in segment.frames:
            if frame.close_edge < 0:
                continue
            low = bisect_left(strobes, frame.open_edge)
            high = bisect_left(strobes, frame.close_edge)
            frames.append((index, frame, strobes[low:high]))
    frames.sort(key=lambda item: item[1].open_edge)
    return scene, segments, frames


def check_frames(args, plant, sscene, sresult, xresult, report, seen):
    pushed, cut, segment_of = build_groups(sscene, sresult, report)
    tscene, tsegments, frames = top_frames(args.top_scene)
    reached = {edge - TOP_LAG for edge, _ in xresult.strobes_out}
    runs = Runs(plant.table)
    period = plant.settings.get("period", 166500)
    slot_min = plant.settings.get("slot_min", 834)
    gap_edges = [(edge, kind) for edge, kind in plant.gaps if kind != "enable"]
    gap_edges += [(edge, f"{old} to {new}") for edge, old, new, _ in sresult.transitions
                  if old == "Locked"]
    gap_edges.sort()
    realigns = plant.realigns
    if not realigns or realigns[0][1] != "start":
        report.fail("the run has no start of the core")
        return []
    by_epoch = defaultdict(list)
    for item in frames:
        index = bisect_left([edge for edge, _ in realigns], item[1].open_edge) - 1
        if index < 0:
            report.fail(f"frame {item[1].number} opened before the core was enabled")
            continue
        by_epoch[index].append(item)

    checked = []
    used = set()
    for epoch, items in sorted(by_epoch.items()):
        why = realigns[epoch][1]
        first_segment, first_frame, first_strobes = items[0]
        open_strobe = first_frame.open_edge - TOP_LAG
        segment = segment_of(open_strobe)
        if why in ("start", "top") and first_frame.number != 0:
            report.fail(f"{why}: the first frame after ENABLE is {first_frame.number}, not 0")
        if why in ("start", "sched"):
            base = 0
        else:
            owner = [g for g in pushed.values() if g.segment == segment and g.strobes
                     and g.strobes[0] == open_strobe]
            if not owner:
                report.fail(f"{why}: frame {first_frame.number} opens at a strobe that starts "
                            f"no group (edge {open_strobe})")
                continue
            base = owner[0].number
        seen["epochs"][why] += 1
        report.say(f"epoch {why} from core edge {realigns[epoch][0]}: frame "
                   f"{first_frame.number} is group {base} of scheduler segment {segment}")
        for top_segment, frame, strobes in items:
            number = (base + frame.number - first_frame.number) & GROUP_MASK
            got = [edge - TOP_LAG for edge in strobes]
            what = f"frame {frame.number} (core segment {top_segment})"
            if frame.short:
                match = [g for g in cut if [e for e in g.strobes if e in reached] == got]
                if not match:
                    report.fail(f"{what} closed short, but its strobes are no group cut by a "
                                f"reset: {len(got)} from edge {got[0] if got else '-'}")
                elif frame.span != len(match[0].strobes):
                    report.fail(f"{what} closed short with span {frame.span}, its cut group "
                                f"held {len(match[0].strobes)} strobes")
                else:
                    seen["short"] += 1
                    report.say(f"{what} closed short holds the {len(got)} strobes of the group "
                               f"that the scheduler's reset cut")
                continue
            group = pushed.get((segment, number))
            if group is None:
                report.fail(f"{what} has no frame-log entry: group {number} of scheduler "
                            f"segment {segment}")
                continue
            used.add((segment, number))
            check_one(what, frame, got, group, reached, plant, runs, gap_edges, period,
                      slot_min, report, seen)
            checked.append((top_segment, frame, group))
    spare = [key for key in pushed if key not in used]
    report.say(f"frames: {len(checked)} core frames matched against frame-log entries, "
               f"{seen['short']} closed short after a scheduler reset, {len(spare)} groups "
               f"without a frame while the core was down")
    if not checked:
        report.fail("no core frame was matched against a frame-log entry")
    return checked


def check_one(what, frame, got, group, reached, plant, runs, gap_edges, period, slot_min,
              report, seen):
    entry = group.entry
    size = entry["fired"] + entry["denied"] + entry["filled"]
    lost = [edge for edge in group.strobes if edge not in reached]
    want = [edge for edge in group.strobes if edge in reached]
    head = f"{what} against group {group.number}"
    before = report.failures

    # The frame's shots are the group's F strobes, those lost on the way made up by skips
    if frame.span != size:
        report.fail(f"{head}: span {frame.span}, the group holds {size} strobes")
    if got != want:
        extra = sorted(set(got) - set(want))
        missing = sorted(set(want) - set(got))
        report.fail(f"{head}: strobes differ, {len(extra)} not in the group (first "
                    f"{extra[:1]}), {len(missing)} of the group not in the frame "
                    f"(first {missing[:1]})")
    if lost:
        seen["lost"] += len(lost)

    # Counts against what the plant saw: pulses, and strobes without one
    shots = [plant.shots.get(edge + SHOT_LAG) for edge in group.strobes]
    if None in shots:
        report.fail(f"{head}: a strobe the plant never saw")
        return
    pulses = sum(shot["fired"] for shot in shots)
    if entry["fired"] != pulses:
        report.fail(f"{head}: FIRED {entry['fired']}, the laser emitted {pulses}")
    if entry["denied"] + entry["filled"] != size - pulses:
        report.fail(f"{head}: DENIED {entry['denied']} and FILLED {entry['filled']}, "
                    f"{size - pulses} strobes without a pulse")
    fills = [i for i, kind in enumerate(group.kinds) if kind == "fill"]
    slots = [group.strobes[i] for i, kind in enumerate(group.kinds) if kind != "fill"]
    if len(fills) != entry["filled"] or (fills and fills != list(range(size - len(fills), size))):
        report.fail(f"{head}: FILLED {entry['filled']} is not the group's trailing strobes")
    for i in fills:
        shot = shots[i]
        if shot["fire"]:
            report.fail(f"{head}: a completion strobe at edge {group.strobes[i]} has fire high")
        if i > fills[0] and group.strobes[i] - group.strobes[i - 1] != slot_min:
            report.fail(f"{head}: completion strobes {group.strobes[i] - group.strobes[i - 1]} "
                        f"edges apart at edge {group.strobes[i]}, not {slot_min}")
    if fills and fills[0] > 0 and group.strobes[fills[0]] - group.strobes[fills[0] - 1] < slot_min:
        report.fail(f"{head}: the first completion strobe comes within SLOT_MIN")

    # No frame holds slots from both sides of a gap: one run of FIRE segments by the true
    # phase, and no fault, disable or reset between its first and last slot
    run_ids = set()
    for edge in slots:
        shot = plant.shots[edge + SHOT_LAG]
        run, _, distance = runs.run_of(shot["period"], shot["phase"], period)
        if distance > 50:
            report.fail(f"{head}: slot strobe at edge {edge} lies {distance:.0f} cycles from "
                        f"every slot of the table")
        run_ids.add(run)
    if len(run_ids) > 1:
        report.fail(f"{head}: slots from {len(run_ids)} runs of FIRE segments "
                    f"{sorted(run_ids)}")
    if slots:
        for edge, kind in gap_edges:
            if slots[0] <= edge < slots[-1]:
                report.fail(f"{head}: slots on both sides of a {kind} at edge {edge}")

    # END from the plant: a disable or a fault after the last slot, otherwise the run ended
    end = 0
    if entry["filled"]:
        first_fill = group.strobes[fills[0]]
        last_slot = slots[-1] if slots else first_fill
        kinds = {kind for edge, kind in plant.gaps if last_slot <= edge < first_fill}
        end = 3 if "disable" in kinds else 2 if "fault" in kinds else 1
    if entry["end"] != end:
        report.fail(f"{head}: END {entry['end']}, the plant saw {END_NAMES[end]}")
    seen["end"][entry["end"]] += 1
    seen["denied"] += entry["denied"]

    # The first phase against the true phase at the group's first strobe
    first = plant.shots[group.strobes[0] + SHOT_LAG]
    offset = ((first["phase"] - entry["phase"] + PHASE_ONE // 2) % PHASE_ONE) - PHASE_ONE // 2
    cycles = abs(offset) * period / PHASE_ONE
    if cycles > PHASE_TOLERANCE:
        report.fail(f"{head}: FIRST_PHASE {entry['phase']:06x} is {cycles:.1f} cycles from the "
                    f"true phase {first['phase']:06x} at its first strobe")
    seen["phase_worst"] = max(seen["phase_worst"], cycles)
    if report.failures == before:
        seen["matched"] += 1


def check_logreads(plant, sresult, sscene, report):
    """The entries software read are the model's entries of the same groups."""
    starts = sched_segments(sscene)
    model = {}
    for entry in sresult.log:
        segment = bisect_right(starts, entry["edge"]) - 1
        model[(segment, entry["group"])] = entry
    for edge, group, period, phase, fired, denied, filled, end in plant.logreads:
        segment = bisect_right(starts, edge) - 1
        entry = model.get((segment, group))
        read = (period, phase, fired, denied, filled, end)
        if entry is None:
            report.fail(f"log read at edge {edge}: group {group} was never pushed")
        elif read != (entry["period"], entry["phase"], entry["fired"], entry["denied"],
                      entry["filled"], entry["end"]):
            report.fail(f"log read at edge {edge}: group {group} reads {read}")
    report.say(f"frame log: {len(plant.logreads)} entries read by software, "
               f"{len(sresult.log)} pushed")


def check_phase(plant, sresult, report):
    """Every walk slot's strobe, fired or not, within its allowance of the edge at which the
    true mirror phase equals its slot phase, as the bench measured it on the plant."""
    worst = 0.0
    margin = None
    fired = 0
    slots = [(edge, fire) for edge, _, fire, kind, *_ in sresult.strobes if kind == "slot"]
    for edge, fire in slots:
        item = plant.phase.get(edge + SHOT_LAG)
        if item is None:
            report.fail(f"slot strobe at edge {edge} has no phase figure")
            continue
        error, allowance = item
        fired += fire
        if margin is None or allowance - abs(error) < margin:
            margin = allowance - abs(error)
            worst = error
        if abs(error) > allowance:
            report.fail(f"MISS target phase: slot strobe at edge {edge} is {error:+.0f} cycles "
                        f"off (allowance {allowance:.2f})")
    report.say(f"target phase: {len(slots)} slot strobes ({fired} fired, {len(slots) - fired} "
               f"with fire low), worst {worst:+.0f} cycles, "
               f"{margin if margin is not None else 0:.2f} cycles inside its allowance")
    if not slots:
        report.fail("MISS target phase: no slot strobe")


# Far echoes

def check_far(plant, xscene, xresult, frames, report):
    """Every late event of a shot reaches the correlator before the next strobe and the core
    before its frame closes, and every frame whose shots all fired has far echoes of the
    span's largest delay in its last shot."""
    inputs = sorted(edge for edge, _ in xscene.strobes)
    forwarded = {(edge, lane) for edge, items in xresult.outs.items() for lane, _, _ in items}
    frame_spans = sorted((frame.open_edge, frame.close_edge, frame.number, top_segment)
                         for top_segment, frame, _ in frames)
    opens = [item[0] for item in frame_spans]
    per_shot = Counter()
    bad = 0
    for edge, lane, shot in plant.far:
        per_shot[shot] += 1
        following = inputs[bisect_right(inputs, shot):]
        if following and following[0] <= edge:
            bad += 1
            report.fail(f"event of the shot at edge {shot} reached the correlator at edge "
                        f"{edge}, at or after the next strobe at {following[0]}")
            continue
        if (edge + xm.LATENCY, lane) not in forwarded:
            continue
        index = bisect_right(opens, shot + xm.LATENCY) - 1
        if index < 0:
            continue
        open_edge, close_edge, number, _ = frame_spans[index]
        if shot + xm.LATENCY >= close_edge:
            continue
        if edge + xm.LATENCY >= close_edge:
            bad += 1
            report.fail(f"event of the shot at edge {shot} reached the core at edge "
                        f"{edge + xm.LATENCY}, after frame {number} closed at {close_edge}")
    full = 0
    for top_segment, frame, group in frames:
        shots = [plant.shots[edge + SHOT_LAG] for edge in group.strobes]
        if not all(shot["fired"] for shot in shots):
            continue
        full += 1
        last = group.strobes[-1] + SHOT_LAG
        if shots[-1]["delay"] != 255 or per_shot[last] == 0:
            report.fail(f"frame {frame.number}: its last shot at edge {last} has delay "
                        f"{shots[-1]['delay']} and {per_shot[last]} far events, so it tests "
                        f"nothing")
    report.say(f"far echoes: {len(plant.far)} events after {2200} ns raw, {bad} outside their "
               f"own shot or frame, {full} frames with every shot fired")
    if full < 3:
        report.fail(f"only {full} frames with every shot fired")


# Targets in the records

def read_records(path, segments):
    """{(core segment, frame, pixel): [bins of filled echo slots]}."""
    rows = kl_check.read_lines(path, "rec", "dxd", allow_empty=True)
    found = {}
    for start in range(0, len(rows) - len(rows) % km.RECORD_BEATS, km.RECORD_BEATS):
        chunk = rows[start:start + km.RECORD_BEATS]
        segment = kl_check.segment_of(segments, chunk[0][0])
        status = km.unpack(km.STATUS_FIELDS, chunk[0][1])
        bins = []
        for row in chunk[1:]:
            echo = km.unpack(km.ECHO_FIELDS, row[1])
            if echo["VALID"]:
                bins.append(echo["BIN"])
        found[(segment, status["FRAME"], status["PIXEL"])] = (bins, status["OVERRUN"])
    return found


def check_targets(args, plant, frames, report):
    """A frame whose shots all fired shows every target, one with none fired shows none."""
    _, segments, _ = top_frames(args.top_scene)
    records = read_records(args.records, segments)
    full = dark = misses = 0
    for top_segment, frame, group in frames:
        shots = [plant.shots[edge + SHOT_LAG] for edge in group.strobes]
        pulses = sum(shot["fired"] for shot in shots)
        if 0 < pulses < len(shots):
            continue
        keys = [(top_segment, frame.number, pixel) for pixel in range(km.LANES)]
        if any(key not in records or records[key][1] for key in keys):
            continue
        if pulses:
            full += 1
        else:
            dark += 1
        for pixel, true_bin, _ in plant.targets:
            bins = records[(top_segment, frame.number, pixel)][0]
            near = any(abs(found - true_bin) <= BIN_TOLERANCE for found in bins)
            if pulses and not near:
                misses += 1
                report.fail(f"frame {frame.number} pixel {pixel}: every shot fired, but no echo "
                            f"within {BIN_TOLERANCE} bins of the target at {true_bin:.1f} "
                            f"(echoes at {bins})")
            elif not pulses and near:
                misses += 1
                report.fail(f"frame {frame.number} pixel {pixel}: no shot fired, but an echo "
                            f"lies at the target's bin {true_bin:.1f}")
    report.say(f"targets: {full} frames with every shot fired, {dark} with none, "
               f"{len(plant.targets)} targets each, {misses} misses")


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scene", required=True, help="scene of the correlator and the core")
    parser.add_argument("--sched-scene", required=True, help="scene of the scheduler")
    parser.add_argument("--top-scene", required=True, help="derived scene of the core, written")
    parser.add_argument("--records", required=True)
    parser.add_argument("--hist")
    parser.add_argument("--snap")
    parser.add_argument("--report")
    parser.add_argument("--rms-limit", type=float)
    parser.add_argument("--latency-limit", type=int)
    parser.add_argument("--far", action="store_true",
                        help="check the far echoes of a run with the largest delays")
    parser.add_argument("--require", action="append", default=[],
                        help="comma list of what the run must contain: end1, end2, end3, "
                             "denied, short, lost, sched, top")
    args = parser.parse_args(argv)

    report = Report()
    seen = {"epochs": Counter(), "end": Counter(), "short": 0, "lost": 0, "denied": 0,
            "matched": 0, "phase_worst": 0.0}
    try:
        plant = parse_plant(args.scene)
        sscene, sresult = check_sched(args.sched_scene, report)
        xscene, xresult = check_xcorr(args.scene, report)
    except (OSError, ValueError, sm.SceneError) as err:
        report.fail(str(err))
        sscene = sresult = xscene = xresult = None

    if xresult is not None:
        xm.derive_top_scene(args.scene, args.top_scene, xscene, xresult)
        check_top(args, report)
    if sresult is not None and xresult is not None:
        # The scheduler's strobes are the correlator's inputs, one edge later
        want = [(edge + SHOT_LAG, shot_id) for edge, shot_id, *_ in sresult.strobes]
        if want != sorted(xscene.strobes):
            report.fail(f"{len(want)} scheduler strobes, {len(xscene.strobes)} correlator "
                        f"inputs, not the same")
        frames = check_frames(args, plant, sscene, sresult, xresult, report, seen)
        check_logreads(plant, sresult, sscene, report)
        check_phase(plant, sresult, report)
        if args.far:
            check_far(plant, xscene, xresult, frames, report)
        check_targets(args, plant, frames, report)
        ends = " ".join(f"{END_NAMES[k]} {v}" for k, v in sorted(seen["end"].items()))
        report.say(f"target frames: {seen['matched']} of {len(frames)} frames match their "
                   f"frame-log entries (ends: {ends}; {seen['denied']} denied strobes, "
                   f"{seen['lost']} strobes lost in a correlator reset), first phase within "
                   f"{seen['phase_worst']:.1f} cycles")
        if seen["matched"] != len(frames):
            report.fail(f"MISS target frames: {len(frames) - seen['matched']} frames do not "
                        f"match")
        needs = {"end1": seen["end"][1], "end2": seen["end"][2], "end3": seen["end"][3],
                 "denied": seen["denied"], "short": seen["short"], "lost": seen["lost"],
                 "sched": seen["epochs"]["sched"], "top": seen["epochs"]["top"]}
        for name in filter(None, ",".join(args.require).split(",")):
            if name not in needs:
                report.fail(f"unknown requirement {name}")
            elif not needs[name]:
                report.fail(f"the run was to contain {name}, and did not")
    elif not report.failures:
        report.fail("a model did not run")

    report.say("FAIL" if report.failures else "PASS")
    text = "\n".join(report.lines) + "\n"
    sys.stdout.write(text)
    if args.report:
        with open(args.report, "w") as handle:
            handle.write(text)
    return 1 if report.failures else 0


if __name__ == "__main__":
    sys.exit(main())
