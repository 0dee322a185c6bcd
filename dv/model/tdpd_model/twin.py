# =============================================================================
# twin.py : float64 twin of the adaptation loop
# =============================================================================

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import align, cfr, etplant, obs, ofdm, plant

MAX_ORDER = 13
SLOTS = 160
PA_STEP_RANGE = (3, 34)
LEARN_STEP_RANGE = (1, 40)
COEF_BITS = 18
COEF_FRAC = 15
SAMPLE_MAX = 1.0 - 2.0 ** -15
SAMPLE_MIN = -1.0

BLOCK_MAX = 16384 - 528
WARM_UP = 64
# a new accepted NMSE moves the verdict level by a quarter of the difference
LEVEL_SHIFT = 2
NMSE_WORD_MIN = -32768
NMSE_WORD_MAX = 32767


def db(value):
    return 10 * np.log10(value) if value > 0 else -np.inf


def db_word(value_db):
    """dB with 8 fraction bits in the signed 16-bit range of the supervisor."""
    if value_db == -np.inf:
        return NMSE_WORD_MIN
    return int(min(max(np.floor(256 * value_db + 0.5), NMSE_WORD_MIN), NMSE_WORD_MAX))


# -----------------------------------------------------------------------------
# Memory polynomial basis and slots
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class Structure:
    order: int
    memory: int

    @property
    def size(self):
        return self.order * (self.memory + 1)

    def slots(self):
        """Slot 13 q + k of every compact index q * P + k."""
        return np.array([MAX_ORDER * q + k for q in range(self.memory + 1)
                         for k in range(self.order)])

    def orders(self):
        return np.tile(np.arange(self.order), self.memory + 1)

    def to_slots(self, w):
        out = np.zeros(SLOTS, complex)
        out[self.slots()] = w
        return out

    def limit(self):
        """Largest component of each coefficient in the 18-bit slot format."""
        return 2.0 ** (self.orders() // 2 + COEF_BITS - 1 - COEF_FRAC)


def powers(x, order):
    return np.abs(x)[:, None] ** np.arange(order)[None, :]


def basis(x, structure):
    """Rows phi(n) with column q P + k = x(n - q) |x(n - q)|^k, zero before x."""
    x = np.asarray(x, complex)
    depth = structure.memory
    padded = np.concatenate([np.zeros(depth, complex), x])
    per_sample = padded[:, None] * powers(padded, structure.order)
    columns = [per_sample[depth - q:depth - q + x.size] for q in range(depth + 1)]
    return np.concatenate(columns, axis=1)


def identity(structure):
    w = np.zeros(structure.size, complex)
    w[0] = 1.0
    return w


def saturate(y):
    """Per-component saturation to the 16-bit sample range, with the count."""
    re = np.clip(y.real, SAMPLE_MIN, SAMPLE_MAX)
    im = np.clip(y.imag, SAMPLE_MIN, SAMPLE_MAX)
    count = int(np.count_nonzero((re != y.real) | (im != y.imag)))
    return re + 1j * im, count


def actuate(u, w, structure):
    return saturate(basis(u, structure) @ w)


def normalized_steps(x, structure, alpha, bounds):
    """Power-of-two step exponents k with 2^-k near alpha / (K E|phi|^2).

    Every coefficient of one order gets the same step. The exponent is
    rounded in the log domain and clamped to bounds (smallest, largest).
    """
    x = np.asarray(x, complex)
    magnitude = np.abs(x)
    power = np.array([np.mean(magnitude ** (2 * k + 2)) for k in range(structure.order)])
    ideal = np.log2(structure.size * power / alpha)
    per_order = np.clip(np.round(ideal), bounds[0], bounds[1]).astype(int)
    return np.tile(per_order, structure.memory + 1)


def round_bank(w, structure):
    """The 18-bit bank value of float weights, as the actuator reads it."""
    lsb = 2.0 ** (structure.orders() // 2 - COEF_FRAC)
    top = 2.0 ** (COEF_BITS - 1)
    re = np.clip(np.floor(w.real / lsb + 0.5), -top, top - 1) * lsb
    im = np.clip(np.floor(w.imag / lsb + 0.5), -top, top - 1) * lsb
    return re + 1j * im


def clamp(coef, limit):
    re = np.clip(coef.real, -limit, limit)
    im = np.clip(coef.imag, -limit, limit)
    hit = bool(np.any(re != coef.real) or np.any(im != coef.imag))
    return re + 1j * im, hit


# -----------------------------------------------------------------------------
# PA characterization engine
# -----------------------------------------------------------------------------
class PaChar:
    """Memory polynomial PA model by strict complex LMS, one update per sample."""

    def __init__(self, structure, steps):
        self.structure = structure
        self.steps = np.asarray(steps, int)
        self.mu = 2.0 ** -self.steps.astype(float)
        self.limit = structure.limit()
        self.reset()

    def reset(self):
        self.h = np.zeros(self.structure.size, complex)

    def prepare(self, yc, z):
        phi = basis(yc, self.structure)
        return phi, self.mu * np.conj(phi), np.asarray(z, complex)

    def run_block(self, yc, z, observed=None):
        """One pass. With `observed` given, the positions flagged low make no update."""
        phi, step_phi, z = self.prepare(yc, z)
        h = self.h
        err = 0.0
        for n in range(z.size):
            if observed is not None and not observed[n]:
                continue
            e = complex(z[n] - phi[n] @ h)
            h += e * step_phi[n]
            err += e.real * e.real + e.imag * e.imag
        self.h, saturated = clamp(h, self.limit)
        return err, float(np.sum(np.abs(z) ** 2)), saturated


# -----------------------------------------------------------------------------
# Predistorter learning engine
# -----------------------------------------------------------------------------
@dataclass
class LearnSettings:
    """How the update is scheduled.

    form 'regrouped' applies w += mu eps(m) phi*(u)(m) with
    eps(m) = sum_r beta_r(m + r) once eps(m) is complete, M_pa samples after
    sample m; form 'direct' applies sum_r beta_r(n) phi*(u)(n - r) at sample
    n. delay is the number of further samples before an update reaches the
    forward pass. tail 'flush' applies the incomplete eps of the last M_pa
    samples at the end of the block, 'drop' discards them.
    """

    form: str = "regrouped"
    delay: int = 4
    tail: str = "flush"
    clip_forward: bool = True


class Learn:
    """Direct-learning gradient engine with the in-block error correction."""

    def __init__(self, structure, steps, settings=None):
        self.structure = structure
        self.steps = np.asarray(steps, int)
        self.mu = 2.0 ** -self.steps.astype(float)
        self.limit = structure.limit()
        self.settings = settings or LearnSettings()

    def run_block(self, w, h, pa_structure, u, yc, z, pachar=None, observed=None):
        """One learn block from weights w with the PA snapshot h.

        pachar, when given, runs beside the learning engine on the same
        tuples, one sample each, as in the lockstep pass. observed, when
        given, flags the tuples that carry an observation; elsewhere e(n)
        and so every beta_r(n) is zero, and the PA engine makes no update.
        Returns the new weights, the number of updates, the PA-model error
        and reference energies of the block and the saturation flags.
        """
        s = self.settings
        u = np.asarray(u, complex)
        z = np.asarray(z, complex)
        count = u.size
        depth = pa_structure.memory
        taps = depth + 1
        order = pa_structure.order

        phi_u = basis(u, self.structure)
        step_phi_u = self.mu * np.conj(phi_u)
        phi_c = basis(yc, pa_structure)
        model_c = phi_c @ h

        # per-sample gains from the snapshot, rows r = 0..M_pa
        # forward: h_pr |y|^p; A: (j + 2) h_(j+2)r |y|^j; B: (k + 2) h*_kr |y|^k
        hm = h.reshape(taps, order)
        k = np.arange(order)
        derivative = np.zeros((taps, order), complex)
        if order > 2:
            derivative[:, :order - 2] = (k[2:] + 0.0) * hm[:, 2:]
        gains = np.concatenate([hm, derivative, np.conj(hm) * (k + 2.0)], axis=0)
        first = hm[:, 1].tolist() if order > 1 else [0j] * taps

        if pachar is not None:
            pa_phi, pa_step_phi, _ = pachar.prepare(yc, z)
            pa_h = pachar.h
        pa_err = 0.0

        w = np.array(w, complex)
        self.forward_peak = 0.0
        self.forward_saturations = 0
        learn_err = 0.0
        forward_rows = []
        a_rows = []
        b_rows = []
        eps = [0j] * (count + taps)
        pending = deque()
        updates = 0
        r_range = range(taps)

        for n in range(count):
            seen = observed is None or observed[n]
            if pachar is not None and seen:
                e_pa = complex(z[n] - pa_phi[n] @ pa_h)
                pa_h += e_pa * pa_step_phi[n]
                pa_err += e_pa.real * e_pa.real + e_pa.imag * e_pa.imag

            # forward pass with the current weights
            y = complex(phi_u[n] @ w)
            if s.clip_forward and not (SAMPLE_MIN <= y.real <= SAMPLE_MAX
                                       and SAMPLE_MIN <= y.imag <= SAMPLE_MAX):
                y = complex(min(max(y.real, SAMPLE_MIN), SAMPLE_MAX),
                            min(max(y.imag, SAMPLE_MIN), SAMPLE_MAX))
                self.forward_saturations += 1
            magnitude = abs(y)
            self.forward_peak = max(self.forward_peak, magnitude)
            row = (gains @ (magnitude ** k)).tolist()
            phasor = y / magnitude if magnitude > 0.0 else 0j
            y2 = y * y
            forward_rows.append([y * row[m] for m in r_range])
            a_rows.append([y2 * row[taps + r] + first[r] * y * phasor for r in r_range])
            b_rows.append(row[2 * taps:])

            # error corrected by the PA model for the weights moved in the block
            if seen:
                model_w = 0j
                for m in r_range:
                    if n - m >= 0:
                        model_w += forward_rows[n - m][m]
                e = u[n] - z[n] - (model_w - model_c[n])
            else:
                e = 0j
            ec = e.conjugate()
            learn_err += e.real * e.real + e.imag * e.imag

            # gradient
            if s.form == "direct":
                total = np.zeros_like(w)
                for r in r_range:
                    if n - r >= 0:
                        beta = ec * a_rows[n - r][r] + e * b_rows[n - r][r]
                        total += beta * step_phi_u[n - r]
                pending.append((n + s.delay, total))
            else:
                for r in r_range:
                    if n - r >= 0:
                        eps[n - r] += ec * a_rows[n - r][r] + e * b_rows[n - r][r]
                done = n - depth
                if done >= 0:
                    pending.append((n + s.delay, eps[done] * step_phi_u[done]))
            while pending and pending[0][0] <= n:
                w += pending.popleft()[1]
                updates += 1

        # end of block
        if s.form != "direct" and s.tail == "flush":
            for m in range(max(0, count - depth), count):
                pending.append((count, eps[m] * step_phi_u[m]))
        while pending:
            w += pending.popleft()[1]
            updates += 1

        w, saturated = clamp(w, self.limit)
        self.err_energy = learn_err
        kept = u if observed is None else u[observed]
        self.ref_energy = float(np.sum(np.abs(kept) ** 2))
        pa_saturated = False
        ref = float(np.sum(np.abs(z) ** 2))
        if pachar is not None:
            pachar.h, pa_saturated = clamp(pa_h, pachar.limit)
        return w, updates, pa_err, ref, saturated, pa_saturated


# -----------------------------------------------------------------------------
# Stimulus and plant around the loop
# -----------------------------------------------------------------------------
class Stimulus:
    """Consecutive slices of an OFDM stream at a fixed RMS, on the 16-bit grid.

    The stream is made in chunks of `chunk` samples, each scaled to the RMS
    on its own, so the samples do not depend on how many are taken.
    clip_level, when given, is the hard clip of the CFR in 16-bit units and
    is applied with its bit-exact model. cfr, when given instead, is a whole
    CFR configuration, run by the bit-exact CFR model on every chunk.
    """

    def __init__(self, seed, rms_dbfs, clip_level=None, chunk=1 << 20, cfr=None):
        self.rng = np.random.default_rng(seed)
        self.rms_dbfs = rms_dbfs
        self.clip_level = clip_level
        self.cfr = cfr
        self.chunk = chunk
        self.samples = np.zeros(0, complex)
        self.inputs = np.zeros(0, complex)
        self.taken = 0
        self.power = 10 ** (rms_dbfs / 10)

    @property
    def envelope_level(self):
        """Level of the hard clip in 16-bit units, None with the clip off."""
        if self.cfr is not None:
            return self.cfr.clip_level if self.cfr.clip_enable else None
        return self.clip_level

    def _extend(self):
        fixed = ofdm.to_fixed(ofdm.nr_ofdm(self.chunk, self.rng), self.rms_dbfs)
        clip_input = fixed
        if self.cfr is not None:
            valid = np.ones(fixed.size // 4, bool)
            result = cfr.cfr_front(fixed, valid, self.cfr)
            last = result.stages[-1]
            clip_input = last.y_re + 1j * last.y_im
            fixed = result.u
        elif self.clip_level is not None:
            fixed, _ = cfr.hard_clip(fixed, self.clip_level)
        self.samples = np.concatenate([self.samples, fixed / ofdm.FULL_SCALE])
        self.inputs = np.concatenate([self.inputs, clip_input])

    def take_pair(self, count):
        """The next samples u at full scale 1 and the clip input v of each in 16-bit units."""
        while self.samples.size < count:
            self._extend()
        out = self.samples[:count]
        inputs = self.inputs[:count]
        self.samples = self.samples[count:]
        self.inputs = self.inputs[count:]
        self.taken += count
        return out, inputs

    def joins(self, first, last):
        """True when a chunk ends between the samples first and last, counted from the start."""
        return first // self.chunk != last // self.chunk

    def take(self, count):
        return self.take_pair(count)[0]


@dataclass
class Capture:
    """One block. u and yc are as sent, d is the PA output over G.

    A decimated capture also holds the flags of its observed positions and
    the tuples' u and y_c, which the Farrow has moved to the observation
    instants. The engines and the evaluate sums take the tuples.
    """

    u: np.ndarray
    yc: np.ndarray
    z: np.ndarray
    d: np.ndarray
    act_saturations: int
    overrange: int
    system: float = None
    observed: np.ndarray = None
    u_tuple: np.ndarray = None
    yc_tuple: np.ndarray = None

    def tuples(self):
        if self.observed is None:
            return self.u, self.yc, self.z
        return self.u_tuple, self.yc_tuple, self.z

    def system_nmse(self):
        """The evaluate pass's NMSE, over the observed tuples alone."""
        if self.system is not None:
            return self.system
        if self.observed is None:
            return nmse(self.u, self.z)
        return nmse(self.u_tuple[self.observed], self.z[self.observed])


def farrow(x, lag):
    """x(n - lag / 64) by the 8-tap Farrow of the alignment unit, taps in float.

    Samples outside x are taken as zero.
    """
    x = np.asarray(x, complex)
    whole, fraction = divmod(-int(lag), align.FRAC_ONE)
    taps = np.array(align.farrow_taps(fraction), float) / 65536.0
    reach = 8
    padded = np.concatenate([np.zeros(reach, complex), x, np.zeros(reach, complex)])
    out = np.zeros(x.size, complex)
    for tap, k in zip(taps, align.FARROW_K):
        start = reach + whole + int(k)
        out += tap * padded[start:start + x.size]
    return out


@dataclass
class AlignedPath:
    """Observation through the testbench path model and the bit-exact alignment.

    Each capture is taken with the guard of the capture unit, passed through
    the path model with its delay, noise and ADC, and aligned by one
    alignment unit that keeps its holds from capture to capture. The
    observation of the block is the unit's interpolated and normalized
    stream, and the system NMSE is formed from its evaluate sums.
    """

    kind: str
    rms_dbfs: float
    snr_db: float
    seed: int
    window: int = 4096
    lag: float = 3.25
    lead: int = 320

    def __post_init__(self):
        code = {"wh": obs.PA_WH, "arctan": obs.PA_ARCTAN}[self.kind]
        self.settings = obs.ObsSettings(pa=code, delay_samples=int(self.lag) + align.LEAD_IN,
                                        fraction=self.lag % 1, snr=self.snr_db,
                                        signal_dbfs=self.rms_dbfs)
        self.config = align.AlignConfig(window=self.window)
        self.unit = align.AlignUnit()
        self.count = 0
        self.refined = []

    def capture(self, stimulus, w, structure, pa, length):
        total = length + align.GUARD
        raw = stimulus.take(self.lead + total)
        pa.reset()
        y, _ = actuate(raw, w, structure)
        block = slice(self.lead, self.lead + length)
        _, saturations = saturate(basis(raw, structure)[block] @ w)
        out = pa.run(y)

        # path model and alignment on the integer samples
        u_int = np.round(raw * ofdm.FULL_SCALE)
        y_int = np.round(y * ofdm.FULL_SCALE)
        self.count += 1
        o = obs.observe(y_int, self.settings, rng_seed=self.seed * 65536 + self.count)
        window = slice(self.lead, self.lead + total)
        result = self.unit.evaluate(u_int[window], o[window], total, self.config)
        if result.fail:
            raise RuntimeError("alignment failed with reason %d" % result.reason)
        self.refined.append(result.correlation.refined)
        z = np.asarray(result.z, complex) / ofdm.FULL_SCALE
        return Capture(raw[block], y[block], z, out[block] / pa.gain, saturations, 0,
                       db(result.err_energy / result.ref_energy))


def capture(stimulus, w, structure, pa, path, length):
    """One aligned block: actuator with the active set, PA, observation.

    An alignment error of the path shifts the observation against u, and
    the block then takes DELAY_TAPS more samples to feed the shift.
    """
    tracked = getattr(pa, "tracked", False)
    if isinstance(path, AlignedPath):
        if tracked:
            raise ValueError("the aligned path has no supply-tracked PA")
        return path.capture(stimulus, w, structure, pa, length)
    delta = path.delay_error()
    extra = plant.DELAY_TAPS if delta else 0
    if tracked:
        extra += etplant.LOOKAHEAD
    decimated = getattr(path, "decimation", 1) > 1
    if decimated:
        extra += plant.INSTANT_TAPS
    raw, inputs = stimulus.take_pair(WARM_UP + length + extra)
    pa.reset()
    y, _ = actuate(raw, w, structure)
    block = slice(WARM_UP, WARM_UP + length)
    _, saturations = saturate(basis(raw, structure)[block] @ w)
    out = pa.run(y, inputs) if tracked else pa.run(y)
    seen = path.shift(out, delta) if delta else out
    if not decimated:
        z, overrange = path.observe(seen[block])
        return Capture(raw[block], y[block], z, out[block] / pa.gain, saturations, overrange)

    # the fractional delay moves to u and y_c, which meet the observation instants
    z, observed, overrange = path.observe_decimated(seen, block)
    return Capture(raw[block], y[block], z, out[block] / pa.gain, saturations, overrange,
                   observed=observed, u_tuple=farrow(raw, path.lag)[block],
                   yc_tuple=farrow(y, path.lag)[block])


def nmse(u, out):
    return db(np.sum(np.abs(u - out) ** 2) / np.sum(np.abs(u) ** 2))


# -----------------------------------------------------------------------------
# Supervisor loop
# -----------------------------------------------------------------------------
@dataclass
class BlockRecord:
    """One capture cycle. The NMSE figures are of the set on air in the
    capture, `updates` counts the learning updates committed before it, and
    the PA NMSE is that of the engine pass that follows."""

    cycle: int
    kind: str
    system_nmse: float
    true_nmse: float
    pa_nmse: float
    updates: int
    verdict: str
    act_saturations: int
    overrange: int


@dataclass
class LoopSettings:
    structure: Structure
    pa_structure: Structure
    pa_steps: np.ndarray
    learn_steps: np.ndarray
    block: int = BLOCK_MAX
    target_updates: int = 1 << 19
    pa_limit_db: float = -25.0
    margin_db: float = 1.0
    rollback_limit: int = 0
    max_cycles: int = 200
    bank_rounding: bool = False
    working_rounding: bool = False
    verdict: str = "level"
    recheck_db: float = 6.0
    accept_db: float = -128.0
    learn: LearnSettings = field(default_factory=LearnSettings)


class Twin:
    """Cold start, characterize-only cycles, learn cycles, verify and roll back."""

    def __init__(self, settings, stimulus, pa, path):
        self.settings = settings
        self.stimulus = stimulus
        self.pa = pa
        self.path = path
        self.pachar = PaChar(settings.pa_structure, settings.pa_steps)
        self.learn = Learn(settings.structure, settings.learn_steps, settings.learn)
        self.records = []
        self.final_set = None
        self.stopped = False

    def run(self, report=None):
        st = self.settings
        active = identity(st.structure)
        last_good = active.copy()
        verified = True
        pa_ready = False
        best = None
        baseline = True
        consecutive = 0
        updates = 0
        self.pachar.reset()

        level = None
        recheck = False
        margin = db_word(st.margin_db)
        recheck_margin = db_word(st.recheck_db)
        accept_level = db_word(st.accept_db)
        for cycle in range(st.max_cycles):
            on_air = round_bank(active, st.structure) if st.bank_rounding else active
            cap = capture(self.stimulus, on_air, st.structure, self.pa, self.path, st.block)
            system = cap.system_nmse()
            true = nmse(cap.u, cap.d)
            committed = updates

            # verification of a committed set, then the baseline, on NMSE words
            verdict = ""
            word = db_word(system)
            if not verified:
                if best is None:
                    accept = True
                elif st.verdict == "best":
                    accept = word <= best + margin
                else:
                    accept = word <= accept_level or word <= min(level + margin, best + 2 * margin)
                doubtful = (not accept and st.verdict == "level" and recheck_margin != 0
                            and not recheck and word <= level + recheck_margin)
                if doubtful:
                    verdict = "recheck"
                    recheck = True
                elif accept:
                    recheck = False
                    verdict = "accepted"
                    last_good = active.copy()
                    verified = True
                    level = word if best is None else level + ((word - level) >> LEVEL_SHIFT)
                    best = word if best is None else min(best, word)
                    consecutive = 0
                else:
                    recheck = False
                    verdict = "rolled back"
                    active = round_bank(last_good, st.structure) if st.bank_rounding \
                        else last_good.copy()
                    verified = True
                    pa_ready = False
                    baseline = True
                    consecutive += 1
            elif baseline:
                verdict = "baseline"
                if best is None or word > best + margin:
                    best = word
                    level = word
                baseline = False

            if verdict == "recheck":
                self._log(BlockRecord(cycle, "evaluate", system, true, np.nan, updates, verdict,
                                      cap.act_saturations, cap.overrange), report)
                continue

            if updates >= st.target_updates or verdict == "rolled back":
                record = BlockRecord(cycle, "evaluate", system, true, np.nan, updates, verdict,
                                     cap.act_saturations, cap.overrange)
                self._log(record, report)
                if updates >= st.target_updates:
                    # the set on air after the verdict, the last good one after a rollback
                    self.final_set = round_bank(active, st.structure) if st.bank_rounding \
                        else active
                    break
                if st.rollback_limit and consecutive >= st.rollback_limit:
                    self.stopped = True
                    break
                continue

            u_tuple, yc_tuple, z_tuple = cap.tuples()
            if not pa_ready:
                err, ref, saturated = self.pachar.run_block(yc_tuple, z_tuple, cap.observed)
                pa_nmse = db(err / ref)
                pa_ready = (not saturated) and pa_nmse < st.pa_limit_db
                kind = "char"
            else:
                snapshot = self.pachar.h.copy()
                start = round_bank(active, st.structure) if st.working_rounding else active
                new, count, err, ref, saturated, pa_saturated = self.learn.run_block(
                    start, snapshot, st.pa_structure, u_tuple, yc_tuple, z_tuple, self.pachar,
                    cap.observed)
                pa_nmse = db(err / ref)
                kind = "learn"
                if saturated or pa_saturated:
                    kind = "learn saturated"
                else:
                    active = new
                    verified = False
                    updates += count
            record = BlockRecord(cycle, kind, system, true, pa_nmse, committed, verdict,
                                 cap.act_saturations, cap.overrange)
            self._log(record, report)
        self.active = active
        return self.records

    def evaluate(self, weights, blocks):
        """NMSE of one set against G times the input over fresh blocks, and the worst block."""
        st = self.settings
        err = 0.0
        ref = 0.0
        worst = -np.inf
        for _ in range(blocks):
            cap = capture(self.stimulus, weights, st.structure, self.pa, self.path, st.block)
            block_err = float(np.sum(np.abs(cap.u - cap.d) ** 2))
            block_ref = float(np.sum(np.abs(cap.u) ** 2))
            err += block_err
            ref += block_ref
            worst = max(worst, db(block_err / block_ref))
        return db(err / ref), worst

    def spread(self, weights, captures):
        """System NMSE of one set on each of a number of fresh captures."""
        st = self.settings
        figures = []
        for _ in range(captures):
            cap = capture(self.stimulus, weights, st.structure, self.pa, self.path, st.block)
            figures.append(cap.system_nmse())
        return figures

    def _log(self, record, report):
        self.records.append(record)
        if report is not None:
            report(record)
