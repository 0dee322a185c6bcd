# =============================================================================
# loopcheck.py : post-checks of the closed-loop cases
# =============================================================================

import os
from dataclasses import dataclass

import numpy as np

from . import envelope, etplant, obs
from .actuator import ActConfig
from .cfr import CfrConfig, cfr_front
from .stream import LANES

LINE_BYTES = 35
SAMPLE_RATE = 1474.56e6
CARRIER_WIDTH = 98.28e6
CHANNEL_SPACING = 100e6
WELCH_SEGMENT = 4096
# lines run through the CFR and the PA ahead of a window, for their history
PRE_ROLL = 256

PA_KINDS = {"arctan": obs.PA_ARCTAN, "wh": obs.PA_WH}
# the tracked PA takes its supply from the codes that the case recorded
TRACKED = "wh_et"

_NIBBLE = np.full(256, 255, np.uint8)
for _digit in range(10):
    _NIBBLE[ord("0") + _digit] = _digit
for _digit in range(6):
    _NIBBLE[ord("a") + _digit] = 10 + _digit
    _NIBBLE[ord("A") + _digit] = 10 + _digit


def db(value):
    return 10 * np.log10(value) if value > 0 else -np.inf


# -----------------------------------------------------------------------------
# Dump access
# -----------------------------------------------------------------------------
def dump_map(outdir):
    path = os.path.join(outdir, "dump.txt")
    if not os.path.exists(path) or os.path.getsize(path) == 0:
        return None
    return np.memmap(path, np.uint8, "r")


def decode(raw):
    """valid, samples and a known flag from fixed-width dump lines (rows of bytes)."""
    valid_char = raw[:, 0]
    nibbles = _NIBBLE[raw[:, 2:34]]
    known = (np.all(nibbles != 255, axis=1) & ((valid_char == ord("0")) | (valid_char == ord("1")))
             & (raw[:, 1] == ord(" ")) & (raw[:, 34] == ord("\n")))
    nibbles = np.where(nibbles == 255, 0, nibbles).astype(np.int64)
    samples = np.zeros((raw.shape[0], LANES), complex)
    for lane in range(LANES):
        first = 8 * (LANES - 1 - lane)
        q = np.zeros(raw.shape[0], np.int64)
        i = np.zeros(raw.shape[0], np.int64)
        for digit in range(4):
            q = (q << 4) | nibbles[:, first + digit]
            i = (i << 4) | nibbles[:, first + 4 + digit]
        q = ((q + 0x8000) & 0xFFFF) - 0x8000
        i = ((i + 0x8000) & 0xFFFF) - 0x8000
        samples[:, lane] = i + 1j * q
    return valid_char == ord("1"), samples, known


def dump_lines(dump, lo, hi):
    raw = np.asarray(dump[lo * LINE_BYTES:hi * LINE_BYTES]).reshape(-1, LINE_BYTES)
    return decode(raw)


# -----------------------------------------------------------------------------
# Case model
# -----------------------------------------------------------------------------
class LoopModel:
    """Input, CFR and PA of a loop case, evaluated over a window of lines."""

    def __init__(self, meta, arrays, outdir=None):
        self.meta = meta
        self.loop = meta["loop"]
        self.segment = arrays["segment"]
        regime = meta["regimes"][0]
        self.cfr = CfrConfig.from_dict(regime["cfr"])
        self.act = ActConfig(**regime["act"])
        self.codes = {}
        if self.loop["pa"] == TRACKED:
            self.et = etplant.build(etplant.design_from_dict(self.loop["et"]),
                                    self.cfr.clip_level if self.cfr.clip_enable else None)
            path = os.path.join(outdir, "env_record.txt")
            if os.path.exists(path):
                index, valid, codes = envelope.read_dump(path)
                self.codes = {int(i): c for i, v, c in zip(index.tolist(), valid.tolist(), codes)
                              if v}

    def supply_codes(self, lo, hi):
        """Recorded codes of output lines lo..hi-1, flat, or None where one is missing."""
        if any(line not in self.codes for line in range(lo, hi)):
            return None
        return np.concatenate([self.codes[line] for line in range(lo, hi)])

    def actuator_input(self, lo, hi):
        """u of output lines lo..hi-1 (the CFR output of the same input lines)."""
        first = max(0, lo - PRE_ROLL)
        index = np.arange(first, hi) % self.segment.shape[0]
        lines = self.segment[index]
        valid = np.ones(hi - first, bool)
        u = cfr_front(lines.ravel(), valid, self.cfr).u
        return u[(lo - first) * LANES:]

    def pa_output(self, y, gain=1.0, phase=0.0, first=None):
        """PA output over its ideal gain, for flat block output samples at full scale 32768.

        The tracked PA runs on the supply of the recorded codes of the lines
        from `first` on, and gives None where a code was not recorded.
        """
        if self.loop["pa"] == TRACKED:
            codes = self.supply_codes(first, first + y.size // LANES)
            if codes is None:
                return None
            supply = etplant.Modulator(self.et.modulator).run(codes)
            pa = etplant.plant.SupplyWienerHammersteinPa(self.et.pa)
            return pa.run(y / obs.FULL_SCALE, supply) / pa.gain
        pa = obs.PaModel(kind=PA_KINDS[self.loop["pa"]], out_gain=gain, out_phase_deg=phase)
        i, q = pa.run(y.real / obs.FULL_SCALE, y.imag / obs.FULL_SCALE)
        return i + 1j * q


def window_signals(dump, model, span, gain=1.0, phase=0.0):
    """u and the PA output over a window, with a pre-roll for the PA memory."""
    lo, hi = span
    first = max(0, lo - PRE_ROLL)
    valid, y, known = dump_lines(dump, first, hi)
    if not (known.all() and valid.all()):
        return None
    d = model.pa_output(y.ravel(), gain, phase, first)
    if d is None:
        return None
    d = d[(lo - first) * LANES:]
    u = model.actuator_input(lo, hi) / obs.FULL_SCALE
    return u, d


def nmse_against(u, d):
    """NMSE of d against G u on the definition, with the phase of G fitted, and with G fitted.

    d is the PA output over the plant's G. That G is real (10 for the
    arctangent PA, 15 for the Wiener-Hammerstein and the tracked PA), so a
    phase of G u is no term of the definition. The block adopts the phase
    that its alignment measures at the first correlation, and the fitted
    phase shows how far that turns the output. Returns the three NMSEs in dB
    and the fitted G over the plant's G.
    """
    cross = np.vdot(u, d)
    power = np.vdot(u, u).real
    rotated = np.exp(1j * np.angle(cross)) * u
    fitted = cross / power * u
    return (db(np.sum(np.abs(d - u) ** 2) / power),
            db(np.sum(np.abs(d - rotated) ** 2) / power),
            db(np.sum(np.abs(d - fitted) ** 2) / power),
            cross / power)


def aligned_nmse(segments):
    """NMSE of d against G u with |G| = 1, the phase and a delay of u fitted, for diagnosis.

    The delay is searched over plus or minus one sample, first in 1/64 and
    then in 1/1024 sample, with u shifted by the observation path's
    interpolator. Each segment is a pair (u, d), and its ends are left out
    by the interpolator's length. Returns the NMSE in dB and the delay in
    samples.
    """
    from .plant import DELAY_TAPS, ObservationPath

    def figure(tau):
        err = 0.0
        ref = 0.0
        for u, d in segments:
            shifted = ObservationPath.shift(u, tau) if tau else u
            inner = slice(DELAY_TAPS, -DELAY_TAPS)
            cross = np.vdot(shifted[inner], d[inner])
            rotated = np.exp(1j * np.angle(cross)) * shifted[inner]
            err += float(np.sum(np.abs(d[inner] - rotated) ** 2))
            ref += float(np.sum(np.abs(shifted[inner]) ** 2))
        return err / ref

    coarse = min(np.arange(-64, 65) / 64.0, key=figure)
    fine = min(coarse + np.arange(-16, 17) / 1024.0, key=figure)
    return db(figure(fine)), float(fine)


@dataclass
class Measure:
    """NMSE of a set against G u on the definition, and the fitted figures beside it."""

    definition: float
    phase_fitted: float
    gain_fitted: float
    gain: complex
    aligned: float
    delay: float

    @classmethod
    def of(cls, segments):
        u = np.concatenate([pair[0] for pair in segments])
        d = np.concatenate([pair[1] for pair in segments])
        definition, phase_fitted, gain_fitted, gain = nmse_against(u, d)
        aligned, delay = aligned_nmse(segments)
        return cls(definition, phase_fitted, gain_fitted, gain, aligned, delay)

    def diagnosis(self):
        return ("%.2f dB with the phase of G fitted (%+.2f deg), %.2f dB with G fitted "
                "(%.4f of G), %.2f dB with the phase and a delay fitted (%+.4f sample)"
                % (self.phase_fitted, np.degrees(np.angle(self.gain)), self.gain_fitted,
                   abs(self.gain), self.aligned, self.delay))


def acpr(signal):
    """Worse adjacent channel against the carrier, in dB, from a Welch PSD."""
    from scipy.signal import welch

    freq, psd = welch(signal, fs=SAMPLE_RATE, window="hann", nperseg=WELCH_SEGMENT,
                      return_onesided=False, detrend=False)
    half = CARRIER_WIDTH / 2
    main = psd[np.abs(freq) < half].sum()
    upper = psd[(freq > CHANNEL_SPACING - half) & (freq < CHANNEL_SPACING + half)].sum()
    lower = psd[(freq > -CHANNEL_SPACING - half) & (freq < -CHANNEL_SPACING + half)].sum()
    return db(max(upper, lower) / main)


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------
def check_clean(dump, meta):
    """Every dumped line is known and valid, and the dump covers the stream."""
    lines = meta["lines"]
    if dump is None:
        return False, "no dump"
    if dump.size < lines * LINE_BYTES:
        return False, "dump has %d lines, the stream %d" % (dump.size // LINE_BYTES, lines)
    chunk = 1 << 18
    for lo in range(0, lines, chunk):
        hi = min(lines, lo + chunk)
        valid, _, known = dump_lines(dump, lo, hi)
        if not known.all():
            return False, "unknown or malformed output at line %d" % (lo + np.flatnonzero(~known)[0])
        if not valid.all():
            return False, "output not valid at line %d" % (lo + np.flatnonzero(~valid)[0])
    return True, "%d lines known and valid" % lines


@dataclass
class TwinResult:
    measure: Measure
    updates: int
    last_block: float
    rollbacks: int


def twin_figure(meta):
    """The float twin's set after the same number of updates, measured as the block is.

    The twin runs its own loop on its own capture blocks of the same kind of
    stimulus, with the structure, steps, block length, PA limit, divergence
    margin, rollback limit, clip level, RMS, SNR and observation decimation
    of the case, and with the bank rounded to 18 bits as the actuator reads
    it. Its final set is then measured over fresh blocks that hold at least
    as many samples as the measurement window of the case.
    """
    from . import plant, twin

    loop = meta["loop"]
    structure = twin.Structure(13, 3)
    pa_steps = np.tile(np.array(loop["pa_steps"], int), 4)
    learn_steps = np.tile(np.array(loop["learn_steps"], int), 4)
    settings = twin.LoopSettings(structure=structure, pa_structure=structure, pa_steps=pa_steps,
                                 learn_steps=learn_steps, target_updates=loop["updates"],
                                 block=loop["block"], pa_limit_db=loop["pa_limit_db"],
                                 margin_db=loop["margin_db"],
                                 rollback_limit=loop["rollback_limit"],
                                 recheck_db=loop["recheck_db"], accept_db=loop["accept_db"],
                                 bank_rounding=True)
    if loop.get("twin_cfr"):
        cfr = CfrConfig.from_dict(meta["regimes"][0]["cfr"])
        stimulus = twin.Stimulus(meta["seed"], loop["rms_dbfs"], cfr=cfr)
    else:
        stimulus = twin.Stimulus(meta["seed"], loop["rms_dbfs"], clip_level=loop["clip_level"])
    if loop["pa"] == TRACKED:
        level = stimulus.envelope_level
        pa = etplant.EtPlant(etplant.build(etplant.design_from_dict(loop["et"]), level))
    else:
        pa = plant.make_pa(loop["pa"])
    path = plant.ObservationPath(gain=pa.gain, reference_power=10 ** (loop["rms_dbfs"] / 10),
                                 snr_db=loop["snr"], seed=meta["seed"],
                                 decimation=loop.get("decimation", 1),
                                 phase=loop.get("sample_phase", 0), lag=loop.get("lag", 0))
    runner = twin.Twin(settings, stimulus, pa, path)
    runner.run()
    final = runner.records[-1]
    if final.updates < loop["updates"] or runner.final_set is None:
        raise RuntimeError("twin stopped after %d updates" % final.updates)
    blocks = -(-loop["measure_samples"] // loop["block"])
    segments = []
    for _ in range(blocks):
        cap = twin.capture(runner.stimulus, runner.final_set, structure, runner.pa, runner.path,
                           loop["block"])
        segments.append((cap.u, cap.d))
    rollbacks = sum(record.verdict == "rolled back" for record in runner.records)
    return TwinResult(Measure.of(segments), final.updates, final.true_nmse, rollbacks)


# The block's figures serve loop_nmse and loop_twin, so each case measures
# its final window once.
_measured = {}


def block_measure(dump, meta, arrays, outdir):
    key = (meta["name"], outdir)
    if key not in _measured:
        model = LoopModel(meta, arrays, outdir)
        signals = window_signals(dump, model, meta["loop"]["after"])
        _measured[key] = None if signals is None else Measure.of([signals])
    return _measured[key]


def check_nmse(dump, meta, arrays, outdir=None):
    """The block's NMSE against G u on the definition, within the case's target."""
    loop = meta["loop"]
    block = block_measure(dump, meta, arrays, outdir)
    if block is None:
        return False, "final window not known and valid in the dump"
    return (block.definition <= loop["nmse_target"],
            "NMSE against G u %.2f dB on the definition (G of the plant, nothing fitted), "
            "target %.1f dB; diagnosis: %s"
            % (block.definition, loop["nmse_target"], block.diagnosis()))


def check_twin(dump, meta, arrays, outdir=None):
    """The block's NMSE on the definition within the case's margin of the float twin's."""
    loop = meta["loop"]
    block = block_measure(dump, meta, arrays, outdir)
    if block is None:
        return False, "final window not known and valid in the dump"
    try:
        twin = twin_figure(meta)
    except Exception as error:  # a twin that cannot run fails the check
        return False, "NMSE against G u %.2f dB; float twin did not run: %r" % (
            block.definition, error)
    difference = block.definition - twin.measure.definition
    return (abs(difference) <= loop["twin_margin"],
            "NMSE against G u on the definition %.2f dB, float twin %.2f dB after %d updates "
            "(%.2f dB in its verifying block, %d rollbacks), difference %.2f dB (within %.1f dB "
            "required); diagnosis, block: %s; twin: %s"
            % (block.definition, twin.measure.definition, twin.updates, twin.last_block,
               twin.rollbacks, difference, loop["twin_margin"], block.diagnosis(),
               twin.measure.diagnosis()))


def check_acpr(dump, meta, arrays, outdir=None):
    loop = meta["loop"]
    model = LoopModel(meta, arrays, outdir)
    before = window_signals(dump, model, loop["before"])
    after = window_signals(dump, model, loop["after"])
    if before is None or after is None:
        return False, "a measurement window is not known and valid in the dump"
    input_acpr = acpr(before[0])
    first = acpr(before[1])
    last = acpr(after[1])
    improvement = first - last
    return (improvement >= loop["acpr_improvement"],
            "ACPR at the PA output %.2f dB before and %.2f dB after learning, improvement "
            "%.2f dB (at least %.1f dB required); CFR output %.2f dB"
            % (first, last, improvement, loop["acpr_improvement"], input_acpr))


def check_recovery(dump, meta, arrays):
    loop = meta["loop"]
    model = LoopModel(meta, arrays)
    before = window_signals(dump, model, loop["before"])
    after = window_signals(dump, model, loop["after"], loop["pa_gain"], loop["pa_phase"])
    if before is None or after is None:
        return False, "a measurement window is not known and valid in the dump"
    start = nmse_against(*before)[0]
    end = Measure.of([after])
    return (end.definition <= loop["recovered_nmse"],
            "NMSE against G u on the definition %.2f dB before learning, %.2f dB after the step "
            "and the resumed learning (%.1f dB or better required); diagnosis, after: %s"
            % (start, end.definition, loop["recovered_nmse"], end.diagnosis()))


def check_pa_energy(meta, outdir):
    """E_err and E_ref of the PA engine's last block against the case's bounds."""
    from .statcheck import read_transfers

    energy = meta["loop"]["pa_energy"]
    values = {}
    for transfer in read_transfers(os.path.join(outdir, "reads.txt")):
        if not transfer.write:
            values[transfer.addr] = transfer.data
    lo_err, hi_err, lo_ref, hi_ref = energy["addresses"]
    if not all(addr in values for addr in energy["addresses"]):
        return False, "E_err and E_ref were not all read"
    err = values[hi_err] << 32 | values[lo_err]
    ref = values[hi_ref] << 32 | values[lo_ref]
    ok = err < energy["err_bound"] and ref >= energy["ref_least"] and ref > 0
    nmse = db(err / ref) if ref else float("inf")
    return ok, ("E_err %d (below %.4g required), E_ref %d (at least %.4g required), "
                "PA NMSE of the block %.2f dB (limit %.1f dB)"
                % (err, energy["err_bound"], ref, energy["ref_least"], nmse, energy["limit_db"]))


CHECKS = {"loop_clean", "loop_nmse", "loop_twin", "loop_acpr", "loop_recovery",
          "loop_pa_energy"}


def run(name, meta, arrays, outdir):
    dump = dump_map(outdir)
    if name == "loop_clean":
        return check_clean(dump, meta)
    if name == "loop_pa_energy":
        return check_pa_energy(meta, outdir)
    if dump is None:
        return False, "no dump"
    if name == "loop_nmse":
        return check_nmse(dump, meta, arrays, outdir)
    if name == "loop_twin":
        return check_twin(dump, meta, arrays, outdir)
    if name == "loop_acpr":
        return check_acpr(dump, meta, arrays, outdir)
    if name == "loop_recovery":
        return check_recovery(dump, meta, arrays)
    return False, "unknown check"
