# =============================================================================
# coefsets.py : coefficient sets for the cases
# =============================================================================

import numpy as np

from . import actuator
from .actuator import ActConfig, SLOTS, COEF_MIN, COEF_MAX, COEF_ONE


def random_full(rng):
    """Every slot uniform over the whole 18-bit range."""
    return rng.integers(COEF_MIN, COEF_MAX + 1, (SLOTS, 2))


def random_small(rng, low_bits=2, high_bits=13, unity_spread=4096):
    """Log-uniform slot magnitudes with a_00 near one, so most outputs stay in range."""
    bits = rng.integers(low_bits, high_bits + 1, (SLOTS, 2))
    coef = rng.integers(-(1 << 20), 1 << 20, (SLOTS, 2)) >> (20 - bits)
    coef[0] = [COEF_ONE + int(rng.integers(-unity_spread, unity_spread + 1)),
               int(rng.integers(-unity_spread, unity_spread + 1))]
    return np.clip(coef, COEF_MIN, COEF_MAX)


def random_config(rng):
    order = int(rng.integers(1, actuator.MAX_ORDER + 1))
    cross = int(rng.integers(1, min(actuator.MAX_CROSS_ORDER, order - 1) + 1)) if order > 1 else 1
    return ActConfig(order=order,
                     memory=int(rng.integers(0, actuator.MAX_MEMORY + 1)),
                     lag=int(rng.integers(0, actuator.MAX_CROSS + 1)),
                     lead=int(rng.integers(0, actuator.MAX_CROSS + 1)),
                     cross_order=cross).check()


# Mild memory-polynomial PA, h[(k, q)] on x(n-q)|x(n-q)|^k in full-scale units
PA_TERMS = {
    (0, 0): 1.0,
    (2, 0): -0.12 + 0.05j,
    (4, 0): 0.03 - 0.02j,
    (0, 1): 0.06 - 0.03j,
    (2, 1): -0.03 + 0.01j,
    (0, 2): -0.02 + 0.01j,
    (2, 2): 0.01,
}


def pa_model(x):
    """The mild PA applied to full-scale-unit complex samples."""
    x = np.asarray(x, complex)
    z = np.zeros_like(x)
    for (k, q), h in PA_TERMS.items():
        delayed = np.concatenate([np.zeros(q, complex), x[:x.size - q]])
        z += h * delayed * np.abs(delayed) ** k
    return z


def gmp_basis(x, cfg):
    """Float basis columns of every enabled slot, so that y = basis @ values[slots]."""
    slots = cfg.enabled_slots()
    columns = []
    for slot in slots:
        single = np.zeros((SLOTS, 2), np.int64)
        single[slot, 0] = 1
        unit = actuator.coef_values(single)[slot]
        columns.append(actuator.gmp_float(x, single, cfg) / unit)
    return slots, np.stack(columns, axis=1)


def pa_inverse(x, cfg):
    """Postinverse of the mild PA fitted by least squares on the stimulus x (full-scale units).

    The fit finds the GMP that maps the PA output back to its input, and
    that GMP is used as the predistorter. Returns the quantized slot pairs.
    """
    z = pa_model(x)
    gain = np.vdot(x, z) / np.vdot(x, x)
    slots, basis = gmp_basis(z / gain, cfg)
    solution, *_ = np.linalg.lstsq(basis, x, rcond=None)
    values = np.zeros(SLOTS, complex)
    values[slots] = solution
    return actuator.quantize_values(values)
