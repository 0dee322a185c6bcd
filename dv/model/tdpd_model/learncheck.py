# =============================================================================
# learncheck.py : post-checks of the learning mode cases
# =============================================================================

import os

import numpy as np

from . import ofdm, regmap
from .actuator import actuate, identity_set
from .cfr import cfr_front
from .loopcheck import LoopModel, Measure, dump_lines, dump_map, window_signals
from .stream import LANES

CHUNK = 1 << 17
PRE_ROLL = 256
# lanes below this magnitude can carry the same value under a learned set
MIX_MAGNITUDE = 4096


# -----------------------------------------------------------------------------
# Stimulus of a case with sections
# -----------------------------------------------------------------------------
def section_lines(meta, segment, lo, hi):
    """Transmit input lines lo..hi-1: the tiled OFDM segment, zeros or a tone."""
    index = np.arange(lo, hi)
    lines = segment[index % segment.shape[0]].copy()
    for start, end, kind, amplitude, cycles in meta["loop"].get("sections", []):
        inside = (index >= start) & (index < end)
        if not inside.any():
            continue
        if kind == "zero":
            lines[inside] = 0
        elif kind == "tone":
            lines[inside] = tone_lines(index[inside], amplitude, cycles)
        else:
            raise ValueError("unknown section %s" % kind)
    return lines


def tone_lines(index, amplitude, cycles):
    """A tone of `cycles` turns per 256 samples at `amplitude` of full scale."""
    sample = index[:, None] * LANES + np.arange(LANES)[None, :]
    phase = 2 * np.pi * cycles * (sample % 256) / 256
    level = amplitude * ofdm.FULL_SCALE
    re = np.clip(np.round(level * np.cos(phase)), -32768, 32767)
    im = np.clip(np.round(level * np.sin(phase)), -32768, 32767)
    return re + 1j * im


def actuator_input(meta, segment, cfr, lo, hi):
    first = max(0, lo - PRE_ROLL)
    lines = section_lines(meta, segment, first, hi)
    u = cfr_front(lines.ravel(), np.ones(hi - first, bool), cfr).u
    return u[(lo - first) * LANES:].reshape(-1, LANES)


# -----------------------------------------------------------------------------
# Identity set after every structure change
# -----------------------------------------------------------------------------
def identity_runs(dump, meta, arrays):
    """Runs of output lines equal to the actuator input, as (first, end) pairs.

    The identity set passes u through unchanged in every structure, so a run
    marks a span in which the identity set was on air.
    """
    model = LoopModel(meta, arrays)
    lines = meta["lines"]
    runs = []
    start = None
    mixed = []
    previous = None
    for lo in range(0, lines, CHUNK):
        hi = min(lines, lo + CHUNK)
        valid, y, known = dump_lines(dump, lo, hi)
        u = actuator_input(meta, model.segment, model.cfr, lo, hi)
        lane_equal = (y == u) & known[:, None] & valid[:, None]
        equal = lane_equal.all(axis=1)
        large = np.abs(u) >= MIX_MAGNITUDE
        # a group that carries some lanes of each set
        partial = (lane_equal & large).any(axis=1) & (~lane_equal & large).any(axis=1)
        for offset in np.flatnonzero(partial):
            mixed.append(lo + int(offset))
        edges = np.flatnonzero(np.diff(np.concatenate([[previous if previous is not None
                                                        else False], equal]).astype(int)))
        for edge in edges:
            line = lo + int(edge)
            if start is None:
                start = line
            else:
                runs.append((start, line))
                start = None
        previous = bool(equal[-1])
    if start is not None:
        runs.append((start, lines))
    return runs, mixed


def check_identity(dump, meta, arrays):
    loop = meta["loop"]
    runs, mixed = identity_runs(dump, meta, arrays)
    long_runs = [run for run in runs if run[1] - run[0] >= loop["identity_hold"]]
    # a mixed group can only sit next to a change of the set on air
    edges = {line for run in runs for line in (run[0] - 1, run[1])}
    stray = [line for line in mixed if line in edges]
    message = ("%d identity spans of %d lines or more at lines %s (%d needed), %d groups "
               "that mix the identity set with another at a set change"
               % (len(long_runs), loop["identity_hold"], [run[0] for run in long_runs],
                  loop["identity_spans"], len(stray)))
    ok = long_runs and long_runs[0][0] == 0 and len(long_runs) >= loop["identity_spans"]
    return bool(ok and not stray), message


# -----------------------------------------------------------------------------
# NMSE against the float twin
# -----------------------------------------------------------------------------
def twin_result(meta):
    """NMSE of the float twin's set after the case's number of updates."""
    from . import plant, twin

    loop = meta["loop"]
    structure = twin.Structure(loop["order"], loop["memory"])
    pa_structure = twin.Structure(loop["pa_order"], loop["pa_memory"])
    settings = twin.LoopSettings(
        structure=structure, pa_structure=pa_structure,
        pa_steps=np.tile(np.array(loop["pa_steps"], int), loop["pa_memory"] + 1),
        learn_steps=np.tile(np.array(loop["learn_steps"], int), loop["memory"] + 1),
        target_updates=loop["updates"], block=loop["block"], pa_limit_db=loop["pa_limit_db"],
        margin_db=loop["margin_db"], rollback_limit=loop["rollback_limit"],
        recheck_db=loop["recheck_db"], accept_db=loop["accept_db"], bank_rounding=True)
    stimulus = twin.Stimulus(meta["seed"], loop["rms_dbfs"], clip_level=loop["clip_level"])
    pa = plant.make_pa(loop["pa"])
    # a case at R > 1 names its decimation, and the phase and fraction of its first tuple
    path = plant.ObservationPath(gain=pa.gain, reference_power=10 ** (loop["rms_dbfs"] / 10),
                                 snr_db=loop["snr"], seed=meta["seed"],
                                 decimation=loop.get("decimation", 1),
                                 phase=loop.get("sample_phase", 0) % loop.get("decimation", 1),
                                 lag=loop.get("lag", 0))
    runner = twin.Twin(settings, stimulus, pa, path)
    runner.run()
    if runner.final_set is None:
        raise RuntimeError("twin stopped after %d updates" % runner.records[-1].updates)
    blocks = -(-loop["measure_samples"] // loop["block"])
    measured, _ = runner.evaluate(runner.final_set, blocks)
    return measured


def check_twin(dump, meta, arrays):
    loop = meta["loop"]
    signals = window_signals(dump, LoopModel(meta, arrays), loop["after"])
    if signals is None:
        return False, "final window not known and valid in the dump"
    block = Measure.of([signals])
    message = ("NMSE against G u %.2f dB on the definition (G of the plant, nothing fitted), "
               "target %.1f dB" % (block.definition, loop["nmse_target"]))
    diagnosis = "; diagnosis: %s" % block.diagnosis()
    try:
        reference = twin_result(meta)
    except Exception as error:  # a twin that cannot run fails the check
        return False, message + "; float twin did not run: %r" % (error,) + diagnosis
    difference = block.definition - reference
    ok = block.definition <= loop["nmse_target"] and abs(difference) <= loop["twin_margin"]
    message += ("; float twin %.2f dB on the definition after %d updates, difference %.2f dB "
                "(within %.1f dB)" % (reference, loop["updates"], difference, loop["twin_margin"]))
    return ok, message + diagnosis


# -----------------------------------------------------------------------------
# Learned sets read back through the bank window
# -----------------------------------------------------------------------------
SLOTS = 160
STATUS_ACTIVE = 1 << 0
STATUS_LEARNED_ACTIVE = 1 << 3
STATUS_LEARNED_SHADOW = 1 << 6
# lines before a switch whose lanes are counted as telling the two sets apart
SWITCH_SPAN = 256


def bank_sets(outdir):
    """The active and shadow sets as read back last, after the last logged BANK_STATUS.

    Both banks must be marked as learned, so that each holds the set that
    its last write-back wrote and nothing has written it since.
    """
    from .statcheck import read_transfers

    transfers = read_transfers(os.path.join(outdir, "reads.txt"))
    status = [t for t in transfers if not t.write and t.addr == regmap.BANK_STATUS]
    if not status:
        return None, "BANK_STATUS was not logged"
    word = status[-1].data
    if not (word & STATUS_LEARNED_ACTIVE and word & STATUS_LEARNED_SHADOW):
        return None, "BANK_STATUS %08x: a bank is not marked as learned" % word
    values = {}
    for t in transfers:
        if not t.write:
            values[t.addr] = t.data
    sets = []
    for bank in (word & STATUS_ACTIVE, 1 - (word & STATUS_ACTIVE)):
        coef = np.zeros((SLOTS, 2), np.int64)
        for slot in range(SLOTS):
            for part in (0, 1):
                addr = regmap.slot_address(bank, slot, part == 1)
                if addr not in values:
                    return None, "slot %d of bank %d was not read back" % (slot, bank)
                coef[slot, part] = ((values[addr] + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
        sets.append(coef)
    return {"active": sets[0], "shadow": sets[1], "identity": identity_set()}, "banks read"


def set_matches(dump, model, sets, lo, hi):
    """Per set, the lines lo..hi-1 whose four lanes all equal the output of that set."""
    first = max(0, lo - 2)
    last = min(hi + 1, model.meta["lines"])
    u = actuator_input(model.meta, model.segment, model.cfr, first, last).ravel()
    valid, y, known = dump_lines(dump, lo, hi)
    usable = valid & known
    matches = {}
    outputs = {}
    for name, coef in sets.items():
        out = actuate(u.real, u.imag, coef, model.act).samples.reshape(-1, LANES)
        out = out[lo - first:hi - first]
        outputs[name] = out
        matches[name] = np.all(out == y, axis=1) & usable
    return matches, outputs, usable


def check_sets(dump, meta, arrays, outdir):
    """Every output line follows the schedule of sets, switching only between whole groups.

    Each line must equal, in all four lanes, the output of the set on air
    or of the next set of the schedule, and the schedule moves on at the
    first line that only the next set explains. A group formed from two sets
    matches neither and fails the check, as does a set that never appears.
    """
    sets, message = bank_sets(outdir)
    if sets is None:
        return False, message
    model = LoopModel(meta, arrays)
    used = model.act.enabled_slots()
    active, shadow = sets["active"][used], sets["shadow"][used]
    identity = sets["identity"][used]
    if np.array_equal(active, identity) or np.array_equal(shadow, identity) or np.array_equal(active, shadow):
        return False, "the read-back sets are not two distinct learned sets"
    schedule = meta["loop"]["set_schedule"]
    lines = meta["lines"]
    position = 0
    switches = []
    apart = []
    for lo in range(0, lines, CHUNK):
        hi = min(lines, lo + CHUNK)
        matches, outputs, usable = set_matches(dump, model, sets, lo, hi)
        if not usable.all():
            bad = lo + int(np.flatnonzero(~usable)[0])
            return False, "dump line %d is not valid and known" % bad
        for offset in range(hi - lo):
            if matches[schedule[position]][offset]:
                continue
            if position + 1 < len(schedule) and matches[schedule[position + 1]][offset]:
                before, after = outputs[schedule[position]], outputs[schedule[position + 1]]
                span = slice(max(0, offset - SWITCH_SPAN), offset)
                apart.append(int(np.sum(before[span] != after[span])))
                position += 1
                switches.append(lo + offset)
                continue
            line = lo + offset
            return False, "line %d matches neither %s nor %s%s" % (
                line, schedule[position], schedule[min(position + 1, len(schedule) - 1)],
                ", after switches at %s" % switches if switches else "")
    if position + 1 != len(schedule):
        return False, "%d of %d sets seen, switches at %s" % (position + 1, len(schedule), switches)
    pairs = ", ".join("%s to %s at line %d (%d lanes of the %d lines before tell them apart)"
                      % (schedule[i], schedule[i + 1], switches[i], apart[i], SWITCH_SPAN)
                      for i in range(len(switches)))
    return True, "%d lines follow the sets %s, no group mixes two: %s" % (lines, schedule, pairs)


CHECKS = {"learn_identity", "learn_twin", "learn_sets"}


def run(name, meta, arrays, outdir):
    dump = dump_map(outdir)
    if dump is None:
        return False, "no dump"
    if name == "learn_identity":
        return check_identity(dump, meta, arrays)
    if name == "learn_sets":
        return check_sets(dump, meta, arrays, outdir)
    if name == "learn_twin":
        return check_twin(dump, meta, arrays)
    return False, "unknown check"
