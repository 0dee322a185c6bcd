# =============================================================================
# envcheck.py : post-checks of the supply stream
# =============================================================================

import os

import numpy as np

from . import envelope
from .case import env_schedule_from

CHECKS = {"env_expect", "env_edges", "env_accuracy"}
ACCURACY_LIMIT = 3.0


def _dump(outdir):
    path = os.path.join(outdir, "env_dump.txt")
    if not os.path.exists(path):
        return None
    return envelope.read_dump(path)


def _expect(outdir):
    valid, codes, known = [], [], []
    with open(os.path.join(outdir, "env_expect.txt")) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0].upper() == "X":
                valid.append(False)
                codes.append([0] * 4)
                known.append(False)
                continue
            value = int(fields[1], 16)
            valid.append(fields[0] == "1")
            codes.append([(value >> (16 * lane)) & 0xFFFF for lane in range(4)])
            known.append(True)
    return np.array(valid, bool), np.array(codes, np.int64).reshape(-1, 4), np.array(known, bool)


def _aligned(meta, outdir, count):
    """Dumped tvalid and codes on the lines of the expected stream, and which were dumped."""
    dump = _dump(outdir)
    first = meta["env"]["first_line"]
    valid = np.zeros(count, bool)
    codes = np.zeros((count, 4), np.int64)
    seen = np.zeros(count, bool)
    if dump is None:
        return None
    index, d_valid, d_codes = dump
    offset = index - first
    keep = (offset >= 0) & (offset < count)
    valid[offset[keep]] = d_valid[keep]
    codes[offset[keep]] = d_codes[keep]
    seen[offset[keep]] = True
    return valid, codes, seen


def check_expect(meta, outdir):
    e_valid, e_codes, known = _expect(outdir)
    aligned = _aligned(meta, outdir, e_valid.size)
    if aligned is None:
        return False, "no supply dump"
    valid, codes, seen = aligned
    missing = known & ~seen
    if missing.any():
        return False, "%d supply lines missing from the dump" % missing.sum()
    bad = known & ((valid != e_valid) | np.any(codes != e_codes, axis=1))
    if bad.any():
        first = int(np.flatnonzero(bad)[0])
        return False, "%d supply lines differ, first at line %d" % (
            bad.sum(), first + meta["env"]["first_line"])
    if not known.any():
        return False, "the supply expect compares no line"
    return True, "%d supply lines equal, %d of them with a code other than 0xFFFF" % (
        known.sum(), _computed(meta, e_codes))


def _computed(meta, e_codes):
    return int(np.any(e_codes != envelope.CODE_MAX, axis=1).sum())


def check_edges(meta, outdir):
    """Every logged apply command completed at the edge that the case predicted."""
    applies = meta["env"]["applies"]
    if not applies:
        return False, "the case logs no apply"
    path = os.path.join(outdir, "reads.txt")
    if not os.path.exists(path):
        return False, "no reads.txt"
    logged = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "w" and int(fields[3], 16) == 0x0000C:
                logged.append(int(fields[2]) - int(fields[6]))
    if len(logged) != len(applies):
        return False, "%d apply writes logged, %d predicted" % (len(logged), len(applies))
    wrong = [(a["complete"], line) for a, line in zip(applies, logged) if a["complete"] != line]
    if wrong:
        return False, "apply completed at line %d, predicted %d" % (wrong[0][1], wrong[0][0])
    return True, "%d applies completed at the predicted edges, applied at lines %s" % (
        len(applies), ", ".join(str(a["apply"]) for a in applies))


def check_accuracy(meta, arrays, outdir, limit=ACCURACY_LIMIT):
    """Dumped codes against the float path with the same table, filter and weights."""
    schedule, resets = env_schedule_from(meta)
    first = meta["env"]["first_line"]
    v = arrays["env_v"]
    result = envelope.run_exact(v, schedule, first_line=first, resets=resets)
    aligned = _aligned(meta, outdir, result.codes.shape[0])
    if aligned is None:
        return False, "no supply dump"
    valid, codes, seen = aligned
    use = result.computed & seen & valid
    if not use.any():
        return False, "no computed supply line in the dump"
    error, line = envelope.worst_error(codes, result.exact, use)
    model_error, _ = envelope.worst_error(result.codes, result.exact, result.computed)
    text = ("worst error %.3f LSB against the float path at line %d over %d lines (model %.3f LSB, limit %g)"
            % (error, line + first, use.sum(), model_error, limit))
    return error <= limit, text


def run(name, meta, arrays, outdir):
    if "env" not in meta:
        return False, "the case has no supply stream"
    if name == "env_expect":
        return check_expect(meta, outdir)
    if name == "env_edges":
        return check_edges(meta, outdir)
    if name == "env_accuracy":
        return check_accuracy(meta, arrays, outdir)
    return False, "unknown check"
