# =============================================================================
# checks.py : post-checks of a case dump against the model
# =============================================================================

import numpy as np

from . import actuator, measure, transmit
from .cfr import cfr_front
from .stream import LANES

DBC_TARGET = -70.0


def _line_match(dump_valid, dump_data, valid, data):
    """Per line: tvalid equal, data equal where valid, zero where not."""
    same_valid = dump_valid == valid
    same_data = np.all(dump_data == np.where(valid[:, None], data, 0), axis=1)
    return same_valid & same_data


def check_expect(dump, expect):
    """Every compared expect line equals the dump line."""
    d_valid, d_data, d_known = dump
    e_valid, e_data, e_known = expect
    count = len(e_valid)
    if len(d_valid) < count:
        return False, "dump has %d lines, expect has %d" % (len(d_valid), count)
    ok = _line_match(d_valid[:count], d_data[:count], e_valid, e_data) | ~e_known
    missing = e_known & ~d_known[:count]
    bad = np.flatnonzero(~ok | missing)
    if bad.size:
        return False, "%d lines differ from expect, first at line %d" % (bad.size, bad[0])
    if not e_known.any():
        return False, "expect compares no line"
    return True, "%d compared lines equal" % int(e_known.sum())


def _path_slice(valid, lo, hi, u_regimes, switch_beat, act_regime):
    """Output lines lo..hi-1 of one actuator regime with the CFR switching at switch_beat."""
    first = max(0, lo - 3)
    last = min(len(valid), hi + 2)
    u_before, u_after = u_regimes
    u = np.where((np.arange(first, last) < switch_beat)[:, None], u_before[first:last], u_after[first:last])
    flat = u.ravel()
    result = actuator.actuate(flat.real, flat.imag, act_regime.coef, act_regime.act)
    y = actuator.apply_gain(result.samples, act_regime.gain).reshape(-1, LANES)
    return y[lo - first:hi - first]


def check_windows(dump, valid, data, regimes, windows, context, notes=None):
    """Each window holds exactly one switch from the regime before to the regime after.

    The CFR settings switch at one beat and the actuator set and modes at one
    line, each somewhere in the window, so every output group is formed from
    one set and one mode. With notes given, only the windows of those events
    are checked.
    """
    d_valid, d_data, d_known = dump
    messages = []
    passed = True
    x = transmit.gap_zeroed(valid, data).ravel()
    fronts = [cfr_front(x, valid, r.cfr).u.reshape(-1, LANES) for r in regimes]
    chosen = [index for index, window in enumerate(windows) if notes is None or window.note in notes]
    if not chosen:
        return False, "no window to check"
    for index in chosen:
        window = windows[index]
        before, after = regimes[index], regimes[index + 1]
        lo = max(0, window.lo - context[0])
        hi = min(len(valid), window.hi + context[1])
        if not d_known[lo:hi].all():
            passed = False
            messages.append("window at %d: dump lines missing" % window.line)
            continue
        cfr_changes = before.cfr != after.cfr
        beats = range(window.lo, window.hi + 1) if cfr_changes else [window.lo]
        found = []
        for beat in beats:
            u_pair = (fronts[index], fronts[index + 1])
            y_before = _path_slice(valid, lo, hi, u_pair, beat, before)
            y_after = _path_slice(valid, lo, hi, u_pair, beat, after)
            ok_before = _line_match(d_valid[lo:hi], d_data[lo:hi], valid[lo:hi], y_before)
            ok_after = _line_match(d_valid[lo:hi], d_data[lo:hi], valid[lo:hi], y_after)
            prefix = np.concatenate([[True], np.cumprod(ok_before).astype(bool)])
            suffix = np.concatenate([np.cumprod(ok_after[::-1])[::-1].astype(bool), [True]])
            for line in range(window.lo, window.hi + 1):
                split = line - lo
                if prefix[split] and suffix[split]:
                    found.append((beat, line))
        if found:
            lines = sorted({line for _, line in found})
            # the actuator takes the set and structure at edge t + 80 of input line t
            text = ("window at %d (%s): switch at line %d to %d (edge %d to %d)"
                    % (window.line, window.note, lines[0], lines[-1], lines[0] + 80, lines[-1] + 80))
            if cfr_changes:
                beats = sorted({beat for beat, _ in found})
                text += ", CFR at beat %d to %d" % (beats[0], beats[-1])
            messages.append(text)
        else:
            passed = False
            messages.append("window at %d (%s): no single switch explains the dump"
                            % (window.line, window.note))
    return passed, "; ".join(messages)


def check_groups(dump, valid, data, regimes, windows, context):
    """Every output group equals the output of one of the regimes.

    Groups near a change of the CFR settings depend on samples of both
    settings and are left to the window check.
    """
    d_valid, d_data, d_known = dump
    count = len(valid)
    skip = np.zeros(count, bool)
    for index, window in enumerate(windows):
        if regimes[index].cfr != regimes[index + 1].cfr:
            skip[max(0, window.lo - context[0]):window.hi + context[1]] = True
    matches = np.zeros((len(regimes), count), bool)
    for index, regime in enumerate(regimes):
        result = transmit.run(valid, data, regime)
        matches[index] = _line_match(d_valid[:count], d_data[:count], valid, result.data)
    known = d_known[:count] & ~skip
    unexplained = np.flatnonzero(known & ~matches.any(axis=0))
    sole = matches.sum(axis=0) == 1
    per_regime = [int((matches[i] & sole & known).sum()) for i in range(len(regimes))]
    if unexplained.size:
        return False, "%d groups match no set, first at line %d" % (unexplained.size, unexplained[0])
    return True, "every group matches a set; groups matching only set i: %s" % per_regime


def check_dbc(dump, valid, data, regime, target=DBC_TARGET):
    """Actuator error of the dumped output against the float GMP, in dBc."""
    d_valid, d_data, d_known = dump
    count = len(valid)
    x = transmit.gap_zeroed(valid, data).ravel()
    u = cfr_front(x, valid, regime.cfr).u
    reference = actuator.gmp_float(u / 32768, regime.coef, regime.act).reshape(-1, LANES)
    if len(d_valid) < count:
        return False, "dump has %d lines, the stream %d" % (len(d_valid), count)
    if not valid.any():
        return False, "the stream has no valid line"
    lost = valid & ~(d_known[:count] & d_valid[:count])
    if lost.any():
        return False, "%d of %d valid lines missing from the dump" % (lost.sum(), valid.sum())
    figure = measure.error_dbc(d_data[:count][valid] / 32768, reference[valid])
    ok = figure <= target
    return ok, "actuator error %.2f dBc against the float GMP (target %.1f dBc or better)" % (figure, target)
