# =============================================================================
# envcheck.py : post-checks of the supply stream
# =============================================================================

import os

import numpy as np

from . import cfrcheck, envelope
from .case import env_schedule_from
from .envelope import EnvConfig, EnvRegime, EnvSchedule
from .stream import read_stream

CHECKS = {"env_expect", "env_edges", "env_accuracy", "env_protection", "env_found"}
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


# With the supervisor stopped and no CFR peak to drain, the apply edge follows
# the edge that completes the apply command by two edges.
APPLY_EDGE = 2
COMMAND = 0x0000C


def _tries(outdir):
    """(setup, done, addr, data, pslverr) of every logged try."""
    tries = []
    with open(os.path.join(outdir, "tries.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 6:
                raise ValueError("bad line in tries.txt: %r" % line)
            tries.append((int(fields[0]), int(fields[1]), int(fields[2], 16), int(fields[3], 16),
                          fields[4] == "1"))
    return tries


def _logged(outdir):
    with open(os.path.join(outdir, "reads.txt")) as handle:
        return [line.split() for line in handle if line.strip()]


# table write: taken one edge after the edge that samples the setup phase,
# completed two edges after that; last protected edge after an apply edge D
TABLE_TAKE = 1
TABLE_SPAN = 3
PROTECT_LAST = 20


def check_protection(meta, outdir):
    """Writes to a replaced bank: refused up to edge D + 20, accepted from D + 21.

    The apply edge is D = X + 2 for the apply command completed at edge X,
    and the unit takes a table write at the edge after the one that samples
    its setup phase, with two wait states. Every write of both banks must
    have the outcome that its take edge gives, and each bank's sweep must
    turn from refused to accepted once.
    """
    trials = meta.get("env_protection", [])
    if not trials:
        return False, "the case plans no write"
    if not os.path.exists(os.path.join(outdir, "tries.txt")) or not os.path.exists(os.path.join(outdir, "reads.txt")):
        return False, "tries.txt or reads.txt missing"
    tries = _tries(outdir)
    logged = _logged(outdir)
    applies = [int(f[2]) for f in logged if f[0] == "w" and int(f[3], 16) == COMMAND]
    readback = [(int(f[3], 16), int(f[4], 16)) for f in logged if f[0] == "r"]
    if not len(tries) == len(applies) == len(readback) == len(trials):
        return False, "%d writes, %d apply commands and %d reads logged for %d planned" % (
            len(tries), len(applies), len(readback), len(trials))
    spans = {done - setup for setup, done, _, _, _ in tries}
    if spans != {TABLE_SPAN}:
        return False, "table writes took %s edges, expected %d" % (sorted(spans), TABLE_SPAN)

    failures = []
    rows = []
    for trial, (setup, done, addr, data, refused), apply, (read_addr, read_data) in zip(
            trials, tries, applies, readback):
        if addr != read_addr or data != trial["word"]:
            return False, "logged write %05x %08x does not follow the plan" % (addr, data)
        kept = trial["before"] if refused else data
        if read_data != kept:
            failures.append("bank %d word %d reads %08x after a %s write, expected %08x" % (
                trial["bank"], trial["index"], read_data, "refused" if refused else "accepted", kept))
        rows.append((trial["bank"], trial["wait"], setup - (apply + APPLY_EDGE), refused))
    for bank, wait, setup_from_d, refused in rows:
        if refused != (setup_from_d + TABLE_TAKE <= PROTECT_LAST):
            failures.append("bank %d: write taken at D + %d was %s" % (
                bank, setup_from_d + TABLE_TAKE, "refused" if refused else "accepted"))
    for bank in (0, 1):
        mine = sorted((wait, refused) for b, wait, _, refused in rows if b == bank)
        outcome = [refused for _, refused in mine]
        turns = [i for i in range(1, len(outcome)) if outcome[i] != outcome[i - 1]]
        if len(turns) != 1 or not outcome[0] or outcome[-1]:
            failures.append("bank %d: outcomes over waits %s are not refused then accepted" % (
                bank, "".join("r" if r else "a" for r in outcome)))
    if failures:
        return False, "; ".join(failures)
    last = max(s + TABLE_TAKE for _, _, s, refused in rows if refused)
    first = min(s + TABLE_TAKE for _, _, s, refused in rows if not refused)
    return True, ("%d writes, refused when taken up to edge D + %d and accepted from D + %d"
                  % (len(rows), last, first))


STATUS = 0x00010
APPLY_PENDING = 0x1
DRAINING = 0x2
SAFE = 0x4
# output lines ahead of an apply edge that its settings can reach: the
# look-ahead of the path, the filter and a lead of 16 samples
APPLY_REACH = envelope.CLIP_LOAD + envelope.LOOKAHEAD + 2 + 4


def _brackets(logged, count):
    """Per apply command: completing edge X and the edges between which the status saw the apply end.

    A read that shows the pending bit saw the value of a cycle from its setup
    cycle on, and one that shows it clear saw a cycle up to its completing
    edge, so D lies from the setup edge of the last read with the bit set
    minus one to the completing edge of the first read with it clear.
    """
    commands = [i for i, f in enumerate(logged) if f[0] == "w" and int(f[3], 16) == COMMAND]
    if len(commands) != count:
        return None, "%d apply commands logged for %d planned" % (len(commands), count)
    brackets = []
    for number, position in enumerate(commands):
        following = commands[number + 1] if number + 1 < len(commands) else len(logged)
        reads = [f for f in logged[position + 1:following] if f[0] == "r" and int(f[3], 16) == STATUS]
        done = int(logged[position][2])
        pending = [int(f[1]) for f in reads if int(f[4], 16) & APPLY_PENDING]
        clear = [int(f[2]) for f in reads if not int(f[4], 16) & APPLY_PENDING]
        if not clear:
            return None, "apply %d: no status read after it saw the pending bit clear" % number
        if pending and max(pending) > min(clear):
            return None, "apply %d: the pending bit set again after it cleared" % number
        low = max(pending) - 1 if pending else done
        waits = set()
        for f in reads:
            status = int(f[4], 16)
            if status & APPLY_PENDING and not status & SAFE:
                waits.add("supervisor")
            if status & DRAINING:
                waits.add("drain")
        brackets.append((done, low, min(clear), waits))
    return brackets, ""


def check_found(meta, arrays, outdir):
    """Supply stream against the model, with each apply edge found from the status and the stream.

    The clip input comes from the CFR model with the drain edges that explain
    the transmit dump. For each apply in turn, every edge that the status
    reads allow is tried, and the ones whose model matches the supply dump
    up to the reach of the next apply are kept. The whole dump must then
    equal the model with the first kept edge of each apply, every apply edge
    must follow its command by two edges or more and the previous apply edge
    by 20 or more.
    """
    plan = meta.get("env_found")
    if not plan:
        return False, "the case plans no apply"
    valid = np.asarray(arrays["valid"], bool)
    data = arrays["data"]
    lines = len(valid)
    for name in ("dump.txt", "env_dump.txt", "reads.txt"):
        if not os.path.exists(os.path.join(outdir, name)):
            return False, "no %s" % name
    logged = _logged(outdir)
    line0 = max(int(f[6]) for f in logged)
    brackets, text = _brackets(logged, plan["steps"])
    if brackets is None:
        return False, text

    dump = read_stream(os.path.join(outdir, "dump.txt"))
    segments, _ = cfrcheck.load_plan(meta)
    if len(segments) != 1:
        return False, "the check takes one segment"
    lost = cfrcheck.lost_lines(segments, lines)
    drains, text = cfrcheck.find_drains(dump, valid, data, segments[0], lost, lines)
    if drains is None:
        return False, "transmit dump: " + text
    _, schedule = cfrcheck.segment_front(valid, data, segments[0], drains)
    v = envelope.clip_input(valid, data, schedule)

    index, d_valid, d_codes = envelope.read_dump(os.path.join(outdir, "env_dump.txt"))
    keep = (index >= 0) & (index < lines)
    seen = np.zeros(lines, bool)
    seen[index[keep]] = True
    if not seen.all():
        return False, "%d supply lines missing from the dump" % int((~seen).sum())
    got_valid = np.zeros(lines, bool)
    got_codes = np.zeros((lines, 4), np.int64)
    got_valid[index[keep]] = d_valid[keep]
    got_codes[index[keep]] = d_codes[keep]

    regimes = [EnvRegime(env=EnvConfig.from_dict(r["env"]), clip_enable=r["clip_enable"],
                         clip_level=r["clip_level"], table=tuple(r["table"])) for r in plan["regimes"]]

    def mismatch(applies, count, upto):
        result = envelope.run(v, EnvSchedule(regimes=regimes[:count + 1], apply=list(applies)))
        bad = (result.valid != got_valid) | np.any(result.codes != got_codes, axis=1)
        bad[upto:] = False
        return np.flatnonzero(bad)

    found = []
    notes = []
    for number, (done, low, high, waits) in enumerate(brackets):
        following = brackets[number + 1][0] - line0 if number + 1 < len(brackets) else lines
        upto = max(0, following - APPLY_REACH)
        fits = []
        best = (-1, None)
        for edge in range(low, high + 1):
            bad = mismatch(found + [edge - line0], number + 1, upto)
            if not bad.size:
                fits.append(edge)
            elif bad[0] > best[0]:
                best = (int(bad[0]), edge)
        if not fits:
            return False, ("apply %d: no edge from %d to %d explains the supply stream; best edge %s "
                           "matches up to line %d" % (number, low - line0, high - line0,
                                                      None if best[1] is None else best[1] - line0, best[0]))
        edge = fits[0]
        if edge < done + APPLY_EDGE:
            return False, "apply %d: edge D = X + %d, before X + 2" % (number, edge - done)
        if found and edge - line0 < found[-1] + envelope.SETTLE_EDGES:
            return False, "apply %d: edge %d edges after the previous apply edge" % (
                number, edge - line0 - found[-1])
        found.append(edge - line0)
        notes.append("D = X + %d%s%s" % (edge - done, "" if len(fits) == 1 else " (%d edges fit)" % len(fits),
                                         "".join(" waiting for the %s" % w for w in sorted(waits))))
    bad = mismatch(found, len(found), lines)
    if bad.size:
        return False, "%d supply lines differ with the found edges, first at line %d" % (bad.size, bad[0])
    seen = set().union(*(b[3] for b in brackets))
    missing = [w for w in plan.get("waits", []) if w not in seen]
    text = "%d supply lines equal the model; applies at %s" % (lines, ", ".join(notes))
    if missing:
        return False, text + "; no status read saw an apply waiting for the %s" % " or the ".join(missing)
    return True, text


def run(name, meta, arrays, outdir):
    if name == "env_protection":
        return check_protection(meta, outdir)
    if name == "env_found":
        return check_found(meta, arrays, outdir)
    if "env" not in meta:
        return False, "the case has no supply stream"
    if name == "env_expect":
        return check_expect(meta, outdir)
    if name == "env_edges":
        return check_edges(meta, outdir)
    if name == "env_accuracy":
        return check_accuracy(meta, arrays, outdir)
    return False, "unknown check"
