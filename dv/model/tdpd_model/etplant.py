# =============================================================================
# etplant.py : float envelope path, supply modulator and tracked PA
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

from . import envelope, plant

SAMPLE_RATE = 1474.56e6
FULL_SCALE = 32768.0
CODE_MAX = envelope.CODE_MAX
SEGMENTS = envelope.SEGMENTS
DELAY_STEPS = 64

# PA code of the observation path for the tracked Wiener-Hammerstein PA
PA_WH_ET = 3

# A code depends on samples up to 7 filter taps, 16 samples of lead and 2
# interpolator taps later than its own.
LOOKAHEAD = 32


# -----------------------------------------------------------------------------
# Envelope path in float
# -----------------------------------------------------------------------------
def regime(config, table, level):
    """Settings of the envelope path with the clip at level, None with the clip off."""
    return envelope.EnvRegime(env=config, clip_enable=level is not None,
                              clip_level=level if level is not None else envelope.LEVEL_MAX,
                              table=table)


def float_codes(v, settings):
    """Supply codes of the float path for the flat clip input v in 16-bit units.

    Samples outside v are zero, as in a transmit gap. The codes are real,
    clamped and not rounded.
    """
    v = np.asarray(v, complex)
    lines = -(-v.size // envelope.LANES)
    padded = np.zeros(lines * envelope.LANES, complex)
    padded[:v.size] = v
    schedule = envelope.EnvSchedule(regimes=[settings])
    result = envelope.run(padded.reshape(lines, envelope.LANES), schedule, exact=True)
    return result.codes.ravel()[:v.size]


def detrough_table(knee, floor, vmin, vmax):
    """Shaping bank of the supply min(vmax, sqrt(floor^2 + (vmax^2 - floor^2)(|u| / knee)^2)).

    The supply is in volts and reaches vmax at |u| = knee. Each segment
    joins the codes of the curve at its two ends.
    """
    def code(m):
        volts = np.sqrt(floor ** 2 + (vmax ** 2 - floor ** 2) * min(m / knee, 1.0) ** 2)
        return (volts - vmin) / (vmax - vmin) * CODE_MAX

    return envelope.table_from_points([code(i / SEGMENTS) for i in range(SEGMENTS + 1)])


# -----------------------------------------------------------------------------
# Supply modulator
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class ModulatorSettings:
    """Code to volts, a one-pole bandwidth limit and a linearly interpolated delay."""

    vmin: float = 5.0
    vmax: float = 30.0
    bandwidth: float = 150e6
    delay: float = 3.375

    @property
    def pole(self):
        return float(np.exp(-2 * np.pi * self.bandwidth / SAMPLE_RATE))

    @property
    def group_delay(self):
        """Delay from code to supply at low frequencies, in samples."""
        return self.pole / (1 - self.pole) + self.delay

    def volts(self, codes):
        return self.vmin + (self.vmax - self.vmin) * np.asarray(codes, float) / CODE_MAX


class Modulator:
    """Supply in volts for each code, state carried across calls.

    Before the first code the filter and the delay line hold `start`
    volts, the highest supply unless given.
    """

    def __init__(self, settings, start=None):
        self.settings = settings
        self.whole = int(np.floor(settings.delay))
        self.fraction = settings.delay - self.whole
        self.reset(start)

    def reset(self, start=None):
        level = self.settings.vmax if start is None else start
        self.state = level
        self.history = np.full(self.whole + 1, level)

    def run(self, codes, valid=None):
        """Supply of each code. A code with valid False drives the highest supply."""
        s = self.settings
        volts = s.volts(codes)
        if valid is not None:
            volts = np.where(np.asarray(valid, bool), volts, s.vmax)
        if volts.size == 0:
            return volts
        smooth = plant.one_pole((1 - s.pole) * volts, s.pole, self.state).real
        self.state = smooth[-1]
        line = np.concatenate([self.history, smooth])
        start = self.history.size
        index = np.arange(volts.size) + start
        late = line[index - self.whole - 1]
        out = (1 - self.fraction) * line[index - self.whole] + self.fraction * late
        self.history = line[-(self.whole + 1):].copy()
        return out

    def run_reference(self, codes):
        """The same as a loop over the difference equations, for checking run()."""
        s = self.settings
        out = np.zeros(len(codes))
        history = list(self.history)
        state = self.state
        for n, code in enumerate(codes):
            state = s.pole * state + (1 - s.pole) * s.volts(code)
            history.append(state)
            out[n] = (1 - self.fraction) * history[-1 - self.whole] \
                + self.fraction * history[-2 - self.whole]
        self.state = state
        self.history = np.array(history[-(self.whole + 1):])
        return out


# -----------------------------------------------------------------------------
# Whole plant
# -----------------------------------------------------------------------------
@dataclass(frozen=True)
class EtPlantSettings:
    regime: envelope.EnvRegime
    modulator: ModulatorSettings = field(default_factory=ModulatorSettings)
    pa: plant.SupplyPaSettings = field(default_factory=plant.SupplyPaSettings)


class EtPlant:
    """Envelope path in float, modulator and the supply-dependent Wiener-Hammerstein PA.

    run(y, v) takes the actuator output y and the clip input v of the same
    samples (v in 16-bit units, y at full scale 1). The supply of the last
    LOOKAHEAD samples sees zeros after v, so a caller that keeps them
    gives LOOKAHEAD more samples than it keeps.
    """

    memory = True
    tracked = True

    def __init__(self, settings):
        self.settings = settings
        self.pa = plant.SupplyWienerHammersteinPa(settings.pa)
        self.gain = self.pa.gain
        self.modulator = Modulator(settings.modulator)

    def reset(self):
        self.pa.reset()
        self.modulator.reset()

    def supply(self, v):
        codes = float_codes(v, self.settings.regime)
        self.modulator.reset(self.settings.modulator.volts(codes[0]))
        return self.modulator.run(codes)

    def run(self, y, v):
        return self.pa.run(y, self.supply(v))


# -----------------------------------------------------------------------------
# Settings of the closed-loop case
# -----------------------------------------------------------------------------
# delay of the PA's input section H(z) at low frequencies, in samples
PA_INPUT_DELAY = 0.5 / 1.25 - 0.4 / 1.4


@dataclass(frozen=True)
class Design:
    """Choices behind the plant of the closed-loop case.

    The supply floor is in volts, and the knee, at which the supply
    reaches the modulator's highest voltage, is a multiple of the clip
    level. A delay of None compensates the modulator.
    """

    floor: float = 12.0
    knee: float = 1.1
    delay: int = None
    modulator: ModulatorSettings = field(default_factory=ModulatorSettings)
    pa: plant.SupplyPaSettings = field(default_factory=plant.SupplyPaSettings)


def compensating_delay(modulator):
    """ENV_DELAY that lets the supply lead by the modulator's delay less that of H(z)."""
    return -int(np.floor(DELAY_STEPS * (modulator.group_delay - PA_INPUT_DELAY) + 0.5))


def build(design, level):
    """Plant settings of a design for the clip level in 16-bit units, None with the clip off.

    The filter keeps its reset value, and the floor code is the table's
    value at zero, so the fractional filter's overshoot never takes the
    supply below it.
    """
    m = design.modulator
    knee = design.knee * (level if level is not None else FULL_SCALE) / FULL_SCALE
    table = detrough_table(knee, design.floor, m.vmin, m.vmax)
    delay = compensating_delay(m) if design.delay is None else design.delay
    floor, _ = envelope.word_parts(table[0])
    config = envelope.EnvConfig(enable=True, delay=delay, floor=floor).check()
    return EtPlantSettings(regime=regime(config, table, level), modulator=m, pa=design.pa)


def design_dict(design):
    m = design.modulator
    return {"floor": design.floor, "knee": design.knee, "delay": design.delay,
            "vmin": m.vmin, "vmax": m.vmax, "bandwidth": m.bandwidth, "lag": m.delay,
            "nominal": design.pa.nominal, "phase_deg": design.pa.phase_deg}


def design_from_dict(entry):
    return Design(floor=entry["floor"], knee=entry["knee"], delay=entry["delay"],
                  modulator=ModulatorSettings(vmin=entry["vmin"], vmax=entry["vmax"],
                                              bandwidth=entry["bandwidth"], delay=entry["lag"]),
                  pa=plant.SupplyPaSettings(nominal=entry["nominal"],
                                            phase_deg=entry["phase_deg"]))
