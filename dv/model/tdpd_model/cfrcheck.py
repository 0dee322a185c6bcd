# =============================================================================
# cfrcheck.py : CFR case plans, block output and post-checks
# =============================================================================

import os
from dataclasses import dataclass, field, replace

import numpy as np

from . import actuator, measure
from .cfr import BUSY_EDGES, CfrConfig, CfrResult, Schedule, apply_edge, cfr_front
from .stream import LANES
from .transmit import LATENCY, gap_zeroed

CHECKS = {"cfr_path", "cfr_papr"}

# Lines before an apply whose output can depend on the drain edge. A dropped
# stage B peak reaches 16 beats before its own beat, 44 lines before its
# allocation edge.
EFFECT_BEFORE = 64
# lines without tvalid ahead of a segment, over the 16-beat pulse pre-cursor
PRE_ROLL = 20
# drain edges tried below the first line that the apply changes
SEARCH_SPAN = 256

PAPR_TARGET_DB = 7.5
EVM_TARGET_PERCENT = 3.0


@dataclass
class Apply:
    """An apply whose drain edge lies in lines lo to hi (edge i samples line i)."""
    lo: int
    hi: int
    note: str


@dataclass
class Segment:
    """Lines taken between resets, with their own configurations and applies."""
    start: int
    stop: int
    configs: list
    applies: list = field(default_factory=list)


@dataclass
class Record:
    """A counter read whose value the post-check takes from the model."""
    segment: int
    kind: str


COUNTER_KINDS = ("clip", "over_a", "over_b", "peaks_a", "cancel_a", "drop_a", "peaks_b", "cancel_b", "drop_b")


def counter(front, valid, kind):
    if kind == "clip":
        return int(front.clipped.sum())
    stage = 0 if kind.endswith("_a") else 1
    name = kind[:-2]
    table = {"over": front.over, "peaks": front.peaks, "cancel": front.cancelled, "drop": front.dropped}[name]
    return int(np.asarray(table[stage])[valid].sum())


# -----------------------------------------------------------------------------
# Block output of a plan
# -----------------------------------------------------------------------------
def segment_front(valid, data, segment, drains, applies=None, stop=None):
    """CFR output of a segment for the given drain edges (global line numbers).

    The segment is run after PRE_ROLL lines without tvalid, because stage A
    subtracts the pre-cursors of the first pulses from the zero samples that
    precede the segment, and stage B interpolates and compares across them.
    Counts, outputs and allocations of the pre-roll are dropped. Apply edges
    are found from the allocations unless given (global), and `stop` ends
    the run early for a search that needs only the lines before it.
    """
    lo = segment.start
    hi = segment.stop if stop is None else max(lo, min(segment.stop, stop))
    origin = lo - PRE_ROLL
    seg_valid = np.concatenate([np.zeros(PRE_ROLL, bool), valid[lo:hi]])
    x = np.concatenate([np.zeros(PRE_ROLL * LANES, complex), gap_zeroed(valid[lo:hi], data[lo:hi]).ravel()])
    configs = list(segment.configs[:len(drains) + 1])
    if applies is not None:
        schedule = Schedule(configs=configs, drain=[d - origin for d in drains],
                            apply=[a - origin for a in applies])
        front = cfr_front(x, seg_valid, schedule)
    else:
        schedule = Schedule(configs=configs[:1])
        front = cfr_front(x, seg_valid, schedule)
        for index, drain in enumerate(drains):
            local = drain - origin
            edge = apply_edge(front.allocations, local)
            schedule = Schedule(configs=configs[:index + 2],
                                drain=schedule.drain + [local], apply=schedule.apply + [edge])
            front = cfr_front(x, seg_valid, schedule)
    trimmed = CfrResult(u=front.u[PRE_ROLL * LANES:], clipped=front.clipped[PRE_ROLL:],
                        over=tuple(c[PRE_ROLL:] for c in front.over),
                        peaks=tuple(c[PRE_ROLL:] for c in front.peaks),
                        cancelled=tuple(c[PRE_ROLL:] for c in front.cancelled),
                        dropped=tuple(c[PRE_ROLL:] for c in front.dropped),
                        allocations=[replace(a, line=a.line - PRE_ROLL, edge=a.edge - PRE_ROLL,
                                             position=a.position - 8 * PRE_ROLL)
                                     for a in front.allocations if a.line >= PRE_ROLL],
                        stages=front.stages)
    local = Schedule(configs=schedule.configs, drain=[d - PRE_ROLL for d in schedule.drain],
                     apply=[a - PRE_ROLL for a in schedule.apply])
    return trimmed, local


def block_output(front, seg_valid):
    """Output lines of the identity set with unity gain."""
    u = front.u
    result = actuator.actuate(u.real, u.imag, actuator.identity_set(), actuator.ActConfig())
    y = actuator.apply_gain(result.samples, actuator.UNITY_GAIN).reshape(-1, LANES)
    return np.where(seg_valid[:, None], y, 0)


def lost_lines(segments, lines):
    """Output lines that a reset empties: tvalid low and zero data."""
    lost = np.zeros(lines, bool)
    for before, after in zip(segments[:-1], segments[1:]):
        lost[max(0, before.stop - LATENCY + 1):after.start] = True
    return lost


def model_lines(valid, data, segments, drains):
    """Expected valid and data of every output line, and the fronts of the segments."""
    lines = len(valid)
    out_valid = np.zeros(lines, bool)
    out_data = np.zeros((lines, LANES), complex)
    fronts = []
    for segment, seg_drains in zip(segments, drains):
        front, schedule = segment_front(valid, data, segment, seg_drains)
        fronts.append((front, schedule))
        lo, hi = segment.start, segment.stop
        out_valid[lo:hi] = valid[lo:hi]
        out_data[lo:hi] = block_output(front, valid[lo:hi])
    lost = lost_lines(segments, lines)
    out_valid[lost] = False
    out_data[lost] = 0
    return out_valid, out_data, fronts


# -----------------------------------------------------------------------------
# Serialization
# -----------------------------------------------------------------------------
def plan_meta(segments, records):
    return {
        "segments": [{"start": s.start, "stop": s.stop,
                      "configs": [c.__dict__ for c in s.configs],
                      "applies": [a.__dict__ for a in s.applies]} for s in segments],
        "records": [r.__dict__ for r in records],
    }


def load_plan(meta):
    plan = meta["cfr"]
    segments = []
    for entry in plan["segments"]:
        segments.append(Segment(start=entry["start"], stop=entry["stop"],
                                configs=[CfrConfig.from_dict(c) for c in entry["configs"]],
                                applies=[Apply(**a) for a in entry["applies"]]))
    records = [Record(**r) for r in plan["records"]]
    return segments, records


def read_records(outdir):
    path = os.path.join(outdir, "record.txt")
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [int(line.split()[1], 16) for line in handle if line.strip()]


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def _match(dump, out_valid, out_data, lo, hi):
    d_valid, d_data, d_known = dump
    same = (d_known[lo:hi] & (d_valid[lo:hi] == out_valid[lo:hi])
            & np.all(d_data[lo:hi] == out_data[lo:hi], axis=1))
    return same


def _segment_match(dump, valid, segment, front, lost, lines, until=None):
    """Per line of the segment, dump equal to the front's output; lines from `until` on count as equal."""
    lo = segment.start
    hi = lo + front.clipped.shape[0]
    y = block_output(front, valid[lo:hi])
    same = _match(dump, valid, np.pad(y, ((lo, lines - hi), (0, 0))), lo, hi) | lost[lo:hi]
    if until is not None:
        same[max(0, until - lo):] = True
    return same


def find_drains(dump, valid, data, segment, lost, lines):
    """Drain edges of the applies of a segment that explain the dump, in order."""
    drains = []
    applies = []
    notes = []
    for index, apply in enumerate(segment.applies):
        following = segment.applies[index + 1:]
        until = following[0].lo - EFFECT_BEFORE if following else None
        # the output of a line depends on input lines up to 20 later
        stop = None if until is None else until + EFFECT_BEFORE
        front, _ = segment_front(valid, data, segment, drains, applies, stop)
        same = _segment_match(dump, valid, segment, front, lost, lines, until)
        first = segment.start + int(np.argmin(same)) if not same.all() else segment.stop
        if first < apply.lo - EFFECT_BEFORE:
            return None, "output differs at line %d, before the %s window" % (first, apply.note)
        top = min(apply.hi, first + EFFECT_BEFORE)
        found = []
        best = (-1, None)
        for drain in range(top, max(apply.lo, top - SEARCH_SPAN) - 1, -1):
            edge = apply_edge(front.allocations, drain - segment.start) + segment.start
            trial, _ = segment_front(valid, data, segment, drains + [drain], applies + [edge], stop)
            ok = _segment_match(dump, valid, segment, trial, lost, lines, until)
            if ok.all():
                found.append((drain, edge))
                continue
            if found:
                break
            reach = int(np.argmin(ok))
            if reach > best[0]:
                best = (reach, drain)
        if not found:
            return None, ("no drain edge in lines %d to %d explains the output after the %s; best D %s "
                          "matches up to line %d" % (apply.lo, top, apply.note, best[1], segment.start + best[0]))
        drain, edge = found[-1]
        drains.append(drain)
        applies.append(edge)
        span = sorted({e - d for d, e in found})
        local = drain - segment.start
        busy = [sum(1 for a in front.allocations if a.stage == stage and local - BUSY_EDGES < a.edge <= local)
                for stage in range(2)]
        notes.append("%s: drain at line %d to %d, apply %s edges after the drain, %d and %d generators "
                     "playing at line %d" % (apply.note, found[-1][0], found[0][0],
                                             "/".join(str(s) for s in span), busy[0], busy[1], drain))
    return drains, "; ".join(notes)


def check_path(meta, arrays, dump, outdir):
    """Every output line equals the model with one drain edge per apply; recorded counters match."""
    valid = arrays["valid"]
    data = arrays["data"]
    lines = len(valid)
    segments, records = load_plan(meta)
    lost = lost_lines(segments, lines)
    d_valid, d_data, d_known = dump
    if len(d_valid) < lines or not d_known[:lines].all():
        return False, "dump has %d known lines of %d" % (int(d_known[:lines].sum()), lines)

    all_drains = []
    messages = []
    for segment in segments:
        drains, text = find_drains(dump, valid, data, segment, lost, lines)
        if drains is None:
            return False, text
        all_drains.append(drains)
        if text:
            messages.append(text)
    out_valid, out_data, fronts = model_lines(valid, data, segments, all_drains)
    bad = np.flatnonzero(~_match(dump, out_valid, out_data, 0, lines))
    if bad.size:
        return False, "%d lines differ from the model, first at line %d" % (bad.size, bad[0])
    for segment, (_, schedule) in zip(segments, fronts):
        for drain, edge in zip(schedule.drain, schedule.apply):
            if not 1 <= edge - drain <= 32:
                return False, "apply %d edges after the drain request" % (edge - drain)

    values = read_records(outdir)
    if len(values) != len(records):
        return False, "%d recorded reads, %d expected" % (len(values), len(records))
    for record, value in zip(records, values):
        segment = segments[record.segment]
        front = fronts[record.segment][0]
        want = counter(front, valid[segment.start:segment.stop], record.kind)
        if want != value:
            return False, "counter %s reads %d, model %d" % (record.kind, value, want)
        messages.append("%s %d" % (record.kind, value))
    messages.insert(0, "%d lines equal the model" % lines)
    return True, "; ".join(messages)


def papr_figures(valid, output, reference):
    """PAPR of the output and input, and EVM of the output against the input, over valid lines."""
    y = output[valid].ravel()
    x = reference[valid].ravel()
    return measure.papr(y), measure.papr(x), measure.evm(y, x)


def check_papr(arrays, dump):
    valid = arrays["valid"]
    lines = len(valid)
    d_valid, d_data, d_known = dump
    if len(d_valid) < lines or not (d_known[:lines] & (d_valid[:lines] == valid)).all():
        return False, "dump lines missing or tvalid differs"
    x = gap_zeroed(valid, arrays["data"])
    out, inp, evm = papr_figures(valid, d_data[:lines], x)
    ok = out.db <= PAPR_TARGET_DB and evm.percent <= EVM_TARGET_PERCENT
    text = ("PAPR at 1e-4 %.2f dB (95 %% %.2f to %.2f, target %.1f), input %.2f dB, EVM %.2f %% (target %.1f), "
            "%d samples" % (out.db, out.low_db, out.high_db, PAPR_TARGET_DB, inp.db, evm.percent,
                            EVM_TARGET_PERCENT, out.samples))
    return ok, text


def run(name, meta, arrays, dump, outdir):
    if name == "cfr_path":
        return check_path(meta, arrays, dump, outdir)
    if name == "cfr_papr":
        return check_papr(arrays, dump)
    return False, "unknown check"
