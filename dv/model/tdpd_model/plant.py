# =============================================================================
# plant.py : float64 PA models and observation path
# =============================================================================

from dataclasses import dataclass

import numpy as np

# arctangent nonlinearity, thesis Section 3.1
GAMMA1 = complex(8.00335, -4.61157)
GAMMA2 = complex(-3.77167, 12.03758)
ZETA1 = 2.26895
ZETA2 = 0.8234

ARCTAN_GAIN = 10.0
WH_GAIN = 15.0

# Wiener-Hammerstein linear sections, thesis equations 3.2 and 3.3
INPUT_SCALE = 1.0 / 1.5
INPUT_ZERO2 = 0.25
INPUT_POLE = -0.4
OUTPUT_SCALE = 1.0 / 0.52
OUTPUT_ZERO1 = -0.1
OUTPUT_POLE = 0.2

ADC_BITS = 14
# half length of the windowed-sinc delay filter of an observation error
DELAY_TAPS = 32
# sampling instants of a decimated observation, error below -100 dB up to 0.45 fs
INSTANT_TAPS = 64
INSTANT_BETA = 10.0
DECIMATIONS = (1, 2, 4, 8)

# a one-pole tail below this is dropped from the scan
SCAN_FLOOR = 1e-40


def arctan_nl(x):
    """Memoryless arctangent PA on complex samples (full scale 1)."""
    x = np.asarray(x, complex)
    magnitude = np.abs(x)
    gain = GAMMA1 * np.arctan(ZETA1 * magnitude) + GAMMA2 * np.arctan(ZETA2 * magnitude)
    phasor = np.where(magnitude > 0.0, x / np.where(magnitude > 0.0, magnitude, 1.0), 0.0)
    return gain * phasor


def one_pole(x, pole, state):
    """y(n) = x(n) + pole * y(n - 1) with y(-1) = state, as a doubling scan."""
    y = np.array(x, complex)
    factor = pole
    shift = 1
    while shift < y.size and abs(factor) > SCAN_FLOOR:
        y[shift:] = y[shift:] + factor * y[:-shift]
        factor = factor * factor
        shift *= 2
    y = y + state * pole ** (np.arange(y.size) + 1.0)
    return y


class ArctanPa:
    """Memoryless arctangent PA, ideal gain 10."""

    gain = ARCTAN_GAIN
    memory = False

    def reset(self):
        pass

    def run(self, y):
        return arctan_nl(y)


class WienerHammersteinPa:
    """H(z), arctangent, G(z), ideal gain 15. The filter state runs on across calls."""

    gain = WH_GAIN
    memory = True

    def __init__(self):
        self.reset()

    def reset(self):
        self.input_history = np.zeros(2, complex)
        self.input_state = 0j
        self.nl_history = 0j
        self.output_state = 0j

    def run(self, y):
        return self._run(y, arctan_nl)

    def _run(self, y, nonlinearity):
        y = np.asarray(y, complex)
        if y.size == 0:
            return y.copy()

        # input section
        padded = np.concatenate([self.input_history, y])
        feed = INPUT_SCALE * (padded[2:] + INPUT_ZERO2 * padded[:-2])
        w = one_pole(feed, INPUT_POLE, self.input_state)
        self.input_history = padded[-2:].copy()
        self.input_state = w[-1]

        d = nonlinearity(w)

        # output section
        previous = np.concatenate([[self.nl_history], d[:-1]])
        feed = OUTPUT_SCALE * (d + OUTPUT_ZERO1 * previous)
        v = one_pole(feed, OUTPUT_POLE, self.output_state)
        self.nl_history = d[-1]
        self.output_state = v[-1]
        return v

    def run_reference(self, y):
        """Sample-by-sample difference equations of the thesis, for checking run()."""
        out = np.zeros(len(y), complex)
        x1, x2 = self.input_history[1], self.input_history[0]
        w1 = self.input_state
        d1 = self.nl_history
        v1 = self.output_state
        for n, x in enumerate(y):
            w = (x + 0.25 * x2 - 0.6 * w1) / 1.5
            d = complex(arctan_nl(np.array([w]))[0])
            v = (d - 0.1 * d1 + 0.104 * v1) / 0.52
            x2, x1, w1, d1, v1 = x1, x, w, d, v
            out[n] = v
        self.input_history = np.array([x2, x1])
        self.input_state = w1
        self.nl_history = d1
        self.output_state = v1
        return out


@dataclass(frozen=True)
class SupplyPaSettings:
    """Nonlinearity of the ET plant's PA.

    At the nominal supply it is the arctangent nonlinearity. At a supply
    s times the nominal one its input and output amplitudes scale by s, so
    compression and AM/PM follow |w| / s, and the output turns by
    phase_deg times (1 - s) as well.
    """

    nominal: float = 30.0
    phase_deg: float = 30.0


def supply_nl(w, supply, settings):
    """Supply-dependent arctangent nonlinearity for the supply in volts of each sample."""
    s = np.asarray(supply, float) / settings.nominal
    turn = np.exp(1j * np.deg2rad(settings.phase_deg) * (1.0 - s))
    return s * arctan_nl(np.asarray(w, complex) / s) * turn


class SupplyWienerHammersteinPa(WienerHammersteinPa):
    """H(z), the supply-dependent nonlinearity and G(z), ideal gain 15."""

    def __init__(self, settings):
        self.settings = settings
        super().__init__()

    def run(self, y, supply):
        supply = np.asarray(supply, float)
        if supply.size != np.asarray(y).size:
            raise ValueError("one supply value per sample is needed")
        return self._run(y, lambda w: supply_nl(w, supply, self.settings))


class DriftingPa:
    """A PA whose gain, phase and AM/PM step at a chosen sample.

    From sample `step_at` on, counted over every sample passed through the
    PA since construction, the output is scaled by `gain_db` and rotated by
    `phase_deg` plus `ampm_deg` times |y|^2. A reset clears the filter state
    and keeps the sample count.
    """

    memory = True

    def __init__(self, base, step_at, gain_db=-1.0, phase_deg=20.0, ampm_deg=10.0):
        self.base = base
        self.gain = base.gain
        self.step_at = int(step_at)
        self.gain_db = gain_db
        self.phase_deg = phase_deg
        self.ampm_deg = ampm_deg
        self.position = 0

    def reset(self):
        self.base.reset()

    def run(self, y):
        y = np.asarray(y, complex)
        d = self.base.run(y)
        index = self.position + np.arange(y.size)
        turn = np.deg2rad(self.phase_deg + self.ampm_deg * np.abs(y) ** 2)
        change = 10 ** (self.gain_db / 20) * np.exp(1j * turn)
        d = np.where(index >= self.step_at, d * change, d)
        self.position += y.size
        return d


def make_pa(kind, step_at=0, gain_db=-1.0, phase_deg=20.0, ampm_deg=10.0):
    if kind == "arctan":
        return ArctanPa()
    if kind == "wh":
        return WienerHammersteinPa()
    if kind == "drift":
        return DriftingPa(WienerHammersteinPa(), step_at, gain_db, phase_deg, ampm_deg)
    raise ValueError("unknown PA %r" % kind)


def adc(x, bits=ADC_BITS):
    """Round half up per component to the ADC grid and clamp at full scale."""
    top = float(1 << (bits - 1))
    re = np.clip(np.floor(x.real * top + 0.5), -top, top - 1)
    im = np.clip(np.floor(x.imag * top + 0.5), -top, top - 1)
    overrange = int(np.count_nonzero((np.abs(re) >= top - 1) | (np.abs(im) >= top - 1)))
    return (re + 1j * im) / top, overrange


@dataclass
class ObservationPath:
    """Aligned observation: PA output over G, noise at an SNR, ADC.

    The SNR is taken against `reference_power`, the mean power of G times
    the input, so the noise level does not follow the predistorter.
    """

    gain: float
    reference_power: float
    snr_db: float = None
    bits: int = ADC_BITS
    seed: int = 1
    delay_errors: tuple = ()
    decimation: int = 1
    phase: int = 0
    lag: int = 0

    def __post_init__(self):
        if self.decimation not in DECIMATIONS:
            raise ValueError("decimation %r is not one of %s" % (self.decimation, DECIMATIONS))
        if not 0 <= self.phase < self.decimation:
            raise ValueError("sampling phase %r outside 0 to %d"
                             % (self.phase, self.decimation - 1))
        if not 0 <= self.lag < 64:
            raise ValueError("fraction %r outside 0 to 63 in 1/64 sample" % self.lag)
        self.rng = np.random.default_rng(self.seed)
        self.delay_rng = np.random.default_rng(self.seed + 1)

    def delay_error(self):
        """Alignment error of the next capture in samples, drawn from delay_errors."""
        if not self.delay_errors:
            return 0.0
        return float(self.delay_rng.choice(self.delay_errors))

    @staticmethod
    def shift(x, delta):
        """x(n + delta) by a Kaiser-windowed sinc, DELAY_TAPS samples either side."""
        taps = np.arange(-DELAY_TAPS, DELAY_TAPS + 1)
        h = np.sinc(taps + delta) * np.kaiser(taps.size, 8.0)
        return np.convolve(x, h / h.sum(), mode="same")

    def noisy(self, d):
        z = np.asarray(d, complex) / self.gain
        if self.snr_db is not None:
            sigma = np.sqrt(self.reference_power * 10 ** (-self.snr_db / 10) / 2)
            z = z + sigma * (self.rng.standard_normal(z.size) + 1j * self.rng.standard_normal(z.size))
        return z

    def observe(self, d):
        z = self.noisy(d)
        if self.bits:
            return adc(z, self.bits)
        return z, 0

    def observed(self, count):
        """Flags of the block positions that the decimated ADC samples."""
        return (np.arange(count) - self.phase) % self.decimation == 0

    def observe_decimated(self, d, block):
        """Observation of the block at one position in R, zero elsewhere.

        d is the PA output over a stretch that holds INSTANT_TAPS samples
        either side of the block. Each observed sample is d at its instant,
        lag / 64 sample behind the position, over G, with noise, and only
        those samples are quantized and counted for overrange.
        """
        instant = fractional_delay(d, self.lag / 64.0)[block]
        flags = self.observed(instant.size)
        z = self.noisy(instant)
        if self.bits:
            kept, overrange = adc(z[flags], self.bits)
        else:
            kept, overrange = z[flags], 0
        out = np.zeros(instant.size, complex)
        out[flags] = kept
        return out, flags, overrange


def fractional_delay(x, lag, half=INSTANT_TAPS, beta=INSTANT_BETA):
    """x(n - lag) by a Kaiser-windowed sinc, `half` samples either side."""
    taps = np.arange(-half, half + 1)
    h = np.sinc(taps - lag) * np.kaiser(taps.size, beta)
    return np.convolve(np.asarray(x, complex), h / h.sum(), mode="same")
