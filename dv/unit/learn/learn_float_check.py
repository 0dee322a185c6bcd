#!/usr/bin/env python3
# =============================================================================
# learn_float_check.py : float64 convergence check of the learning equations
# =============================================================================
"""Run the predistorter learning equations in float64 and check convergence.

The equations are those of the Predistorter learning section (Function and
Order of operations), applied to a memory-polynomial PA whose model is known
exactly. Every block captures y_c with the active set, observes z = PA(y_c),
learns over the block and commits the weights. The system NMSE of the last
block must lie at least --gain dB below that of the first block, otherwise
the script exits with status 1. Variants with a deliberate sign or
conjugation slip are run as well and must fail the same test, which shows
that the test can tell them apart.
"""

import argparse
import sys

import numpy as np

PA_ORDER = 5
PA_MEMORY = 2
ORDER = 5
MEMORY = 2
LAG = 1
LEAD = 1
CROSS_ORDER = 3
UPDATE_DELAY = 4


def pa_model():
    """Compressive PA with memory and AM/PM, h[p, m] for y |y|^p."""
    h = np.zeros((PA_ORDER, PA_MEMORY + 1), dtype=complex)
    h[0, 0] = 1.0
    h[2, 0] = -0.35 - 0.12j
    h[4, 0] = 0.08 + 0.03j
    h[0, 1] = 0.10 + 0.05j
    h[2, 1] = -0.05 + 0.02j
    h[0, 2] = -0.03 + 0.02j
    h[1, 1] = 0.02 - 0.01j
    return h


def slots():
    """(kind, k, offset) of the enabled weight slots."""
    terms = [("main", k, q) for q in range(MEMORY + 1) for k in range(ORDER)]
    cross = min(CROSS_ORDER, ORDER - 1)
    terms += [("lag", k, l) for l in range(1, LAG + 1) for k in range(1, cross + 1)]
    terms += [("lead", k, l) for l in range(1, LEAD + 1) for k in range(1, cross + 1)]
    return terms


def basis(x, terms, n):
    """phi(x)(n) for every slot, x zero outside the block."""
    count = len(x)

    def at(i):
        return x[i] if 0 <= i < count else 0.0

    values = np.zeros(len(terms), dtype=complex)
    for j, (kind, k, off) in enumerate(terms):
        if kind == "main":
            values[j] = at(n - off) * abs(at(n - off)) ** k
        elif kind == "lag":
            values[j] = at(n) * abs(at(n - off)) ** k
        else:
            values[j] = at(n) * abs(at(n + off)) ** k
    return values


def pa_output(h, y):
    z = np.zeros(len(y), dtype=complex)
    for n in range(len(y)):
        for m in range(PA_MEMORY + 1):
            if n - m >= 0:
                for p in range(PA_ORDER):
                    z[n] += h[p, m] * y[n - m] * abs(y[n - m]) ** p
    return z


def model_terms(h, y, n):
    """sum over p, m of h_pm phi_pm(y)(n)."""
    total = 0.0
    for m in range(PA_MEMORY + 1):
        if n - m >= 0:
            for p in range(PA_ORDER):
                total += h[p, m] * y[n - m] * abs(y[n - m]) ** p
    return total


def learn_block(h, w, u, yc, z, mu, slip):
    """One block in the order of operations. Returns the new weights."""
    terms = slots()
    count = len(u)
    w = w.copy()
    yw = np.zeros(count, dtype=complex)
    phi_u = [basis(u, terms, n) for n in range(count)]
    eps = np.zeros(count, dtype=complex)
    for i in range(count + PA_MEMORY + UPDATE_DELAY):
        if i < count:
            n = i
            yw[n] = w @ phi_u[n]
            e = u[n] - z[n] - (model_terms(h, yw, n) - model_terms(h, yc, n))
            for r in range(PA_MEMORY + 1):
                t = n - r
                if t < 0:
                    continue
                y = yw[t]
                mag = abs(y)
                rho = y / mag if mag > 0 else 0.0
                a_sum = h[1, r] * y * rho
                for k in range(2, PA_ORDER):
                    a_sum += y * y * h[k, r] * k * mag ** (k - 2)
                b_sum = sum(np.conj(h[k, r]) * (k + 2) * mag ** k for k in range(PA_ORDER))
                if slip == "beta":
                    beta = e * a_sum + np.conj(e) * b_sum
                else:
                    beta = np.conj(e) * a_sum + e * b_sum
                eps[t] += beta
        m = i - PA_MEMORY - UPDATE_DELAY
        if 0 <= m < count:
            if slip == "phi":
                step = mu * eps[m] * phi_u[m]
            else:
                step = mu * eps[m] * np.conj(phi_u[m])
            if slip == "sign":
                step = -step
            w = w + step
            # a diverging variant is stopped here, as the clamp would
            w = np.clip(w.real, -4, 4) + 1j * np.clip(w.imag, -4, 4)
    return w


def stimulus(rng, count, rms):
    """Band-limited complex Gaussian input."""
    white = rng.standard_normal(count + 64) + 1j * rng.standard_normal(count + 64)
    taps = np.hanning(17)
    shaped = np.convolve(white, taps / np.sqrt(np.sum(taps ** 2)), mode="same")[32:32 + count]
    shaped *= rms / np.sqrt(np.mean(np.abs(shaped) ** 2))
    return np.clip(shaped.real, -0.95, 0.95) + 1j * np.clip(shaped.imag, -0.95, 0.95)


def run(blocks, length, mu, seed, slip, verbose):
    rng = np.random.default_rng(seed)
    h = pa_model()
    terms = slots()
    w = np.zeros(len(terms), dtype=complex)
    w[0] = 1.0
    history = []
    for block in range(blocks):
        u = stimulus(rng, length, 0.25)
        yc = np.array([w @ basis(u, terms, n) for n in range(length)])
        noise = 1e-4 * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
        z = pa_output(h, yc) + noise
        nmse = 10 * np.log10(np.sum(np.abs(u - z) ** 2) / np.sum(np.abs(u) ** 2))
        history.append(nmse)
        if verbose:
            print(f"  block {block}: system NMSE {nmse:7.2f} dB")
        w = learn_block(h, w, u, yc, z, mu, slip)
    return history


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--blocks", type=int, default=8)
    parser.add_argument("--length", type=int, default=512)
    parser.add_argument("--kappa", type=int, default=2, help="step size mu = 2^-kappa")
    parser.add_argument("--gain", type=float, default=10.0,
                        help="required fall of the system NMSE in dB")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    mu = 2.0 ** -args.kappa

    print(f"specified equations, {args.blocks} blocks of {args.length} samples, "
          f"mu = 2^-{args.kappa}")
    history = run(args.blocks, args.length, mu, args.seed, None, True)
    fall = history[0] - history[-1]
    ok = fall >= args.gain
    print(f"system NMSE fell by {fall:.2f} dB, required {args.gain:.2f} dB: "
          f"{'ok' if ok else 'FAILED'}")

    for slip in ("sign", "phi", "beta"):
        slipped = run(args.blocks, args.length, mu, args.seed, slip, False)
        slip_fall = slipped[0] - slipped[-1]
        caught = slip_fall < args.gain
        print(f"slip '{slip}': NMSE {slipped[0]:.2f} dB to {slipped[-1]:.2f} dB, "
              f"{'caught' if caught else 'NOT CAUGHT'}")
        ok = ok and caught

    if not ok:
        print("learn float check: FAIL")
        sys.exit(1)
    print("learn float check: PASS")


if __name__ == "__main__":
    main()
