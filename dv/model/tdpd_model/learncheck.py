# =============================================================================
# learncheck.py : post-checks of the learning mode cases
# =============================================================================

import numpy as np

from . import ofdm
from .cfr import cfr_front
from .loopcheck import LoopModel, dump_lines, dump_map, nmse_against, window_signals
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
        margin_db=loop["margin_db"], rollback_limit=loop["rollback_limit"], bank_rounding=True)
    stimulus = twin.Stimulus(meta["seed"], loop["rms_dbfs"], clip_level=loop["clip_level"])
    pa = plant.make_pa(loop["pa"])
    path = plant.ObservationPath(gain=pa.gain, reference_power=10 ** (loop["rms_dbfs"] / 10),
                                 snr_db=loop["snr"], seed=meta["seed"])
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
    fixed, _, gain = nmse_against(*signals)
    message = "NMSE against G u %.2f dB (|G| = 1, phase fitted), target %.1f dB" % (
        fixed, loop["nmse_target"])
    try:
        reference = twin_result(meta)
    except Exception as error:  # a twin that cannot run fails the check
        return False, message + "; float twin did not run: %r" % (error,)
    ok = fixed <= loop["nmse_target"] and abs(fixed - reference) <= loop["twin_margin"]
    message += "; float twin %.2f dB after %d updates, difference %.2f dB (within %.1f dB)" % (
        reference, loop["updates"], fixed - reference, loop["twin_margin"])
    return ok, message


CHECKS = {"learn_identity", "learn_twin"}


def run(name, meta, arrays, outdir):
    dump = dump_map(outdir)
    if dump is None:
        return False, "no dump"
    if name == "learn_identity":
        return check_identity(dump, meta, arrays)
    if name == "learn_twin":
        return check_twin(dump, meta, arrays)
    return False, "unknown check"
