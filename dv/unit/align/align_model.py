"""Reference arithmetic of the alignment unit, written from the specification."""

import numpy as np

LEAD_IN = 260
MAX_LAG = 257
REFINE_LAG = 252
FARROW = np.array([
    [12, -76, 166, 65408, -39, 117, -62, 10],
    [-1418, 10508, -47070, -10169, 66045, -24000, 7188, -1096],
    [1736, -13786, 69990, -109959, 54083, 1080, -3911, 778],
    [-319, 3292, -22970, 54681, -54681, 22970, -3292, 319],
], dtype=np.int64)
ATAN = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
        81, 41, 20, 10, 5, 3, 1]
INVERSE_GAIN = 79594
DELAY_MIN = -64 * MAX_LAG
DELAY_MAX = 64 * MAX_LAG - 1

QUALITY, UNIQUE, CURVATURE, EDGE, STOPPED = 1, 2, 3, 4, 5


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def sat_array(values, bits):
    top = (1 << (bits - 1)) - 1
    return np.clip(values, -top - 1, top)


def window_length(length, window):
    block = length - 528
    return min(max(4 * (window // 4), 64), 4096, block)


def correlate(u, o, w):
    """c(l) for l = -257..257 as exact integers (re, im arrays)."""
    ur, ui = u.real.astype(np.int64)[:w], u.imag.astype(np.int64)[:w]
    c_re = np.zeros(2 * MAX_LAG + 1, dtype=np.int64)
    c_im = np.zeros(2 * MAX_LAG + 1, dtype=np.int64)
    for index, lag in enumerate(range(-MAX_LAG, MAX_LAG + 1)):
        seg = o[LEAD_IN + lag:LEAD_IN + lag + w]
        sr, si = seg.real.astype(np.int64), seg.imag.astype(np.int64)
        c_re[index] = np.sum(sr * ur + si * ui)
        c_im[index] = np.sum(si * ur - sr * ui)
    return c_re, c_im


def cordic_vector(x, y):
    a = 0
    if x < 0:
        x, y, a = -x, -y, 1 << 19
    for i in range(18):
        if y >= 0:
            x, y, a = x + (y >> i), y - (x >> i), a + ATAN[i]
        else:
            x, y, a = x - (y >> i), y + (x >> i), a - ATAN[i]
    return a % (1 << 20)


def cordic_rotate(x, y, angle):
    r = angle % (1 << 20)
    if r >= 1 << 19:
        r -= 1 << 20
    if r > 1 << 18:
        x, y, r = -x, -y, r - (1 << 19)
    elif r < -(1 << 18):
        x, y, r = -x, -y, r + (1 << 19)
    for i in range(18):
        if r >= 0:
            x, y, r = x - (y >> i), y + (x >> i), r - ATAN[i]
        else:
            x, y, r = x + (y >> i), y - (x >> i), r + ATAN[i]
    return x, y


def farrow_taps(m):
    taps = []
    for k in range(8):
        t = ((int(FARROW[3][k]) * m + 64 * int(FARROW[2][k])) * m
             + 4096 * int(FARROW[1][k])) * m + 262144 * int(FARROW[0][k])
        taps.append((t + (1 << 17)) >> 18)
    return taps


def interpolate(corr_at, delay):
    """A(d): the correlation interpolated to d / 64 samples."""
    lag = delay // 64
    taps = farrow_taps(delay - 64 * lag)
    acc_re = acc_im = 0
    for k in range(8):
        a, b = corr_at(lag - 3 + k)
        acc_re += taps[k] * a
        acc_im += taps[k] * b
    return sat(acc_re >> 16, 24), sat(acc_im >> 16, 24)


def balance(corr_at, delay):
    late = interpolate(corr_at, delay + 64)
    early = interpolate(corr_at, delay - 64)
    return late[0] ** 2 + late[1] ** 2 - early[0] ** 2 - early[1] ** 2


def refine(corr_at, start, max_steps=16):
    """Refined delay d_r and the number of steps made."""
    previous = balance(corr_at, start)
    direction = (previous > 0) - (previous < 0)
    if direction == 0:
        return start, 0
    for step in range(1, max_steps + 1):
        delay = start + step * direction
        current = balance(corr_at, delay)
        if direction * current <= 0:
            if direction * (previous + current) > 0:
                return delay, step
            return delay - direction, step
        previous = current
    return start + max_steps * direction, max_steps


def divide(num, den, bits):
    if den == 0:
        return 0
    return min((1 << bits) - 1, num // den)


def hold_delay(applied, refined, held, shift):
    """New applied delay, and whether the update is a jump that releases the phase hold."""
    difference = refined - applied
    jump = held and abs(difference) > 64
    if not held or jump or shift == 0:
        delay = refined
    else:
        delay = applied + ((difference + (1 << (shift - 1))) >> shift)
    return max(DELAY_MIN, min(DELAY_MAX, delay)), jump


class AlignModel:
    def __init__(self):
        self.hold = False
        self.factor = (0, 0)
        self.block_valid = False
        self.delay_hold = False
        self.delay = 0

    def release(self):
        self.hold = False
        self.delay_hold = False

    def apply(self):
        self.release()

    def stop(self):
        """An evaluate pass stopped before its stream ends."""
        self.release()
        self.block_valid = False

    def evaluate(self, u, y, o, length, cfg, apply_at=None):
        """One evaluate pass. Returns a result dict, with 'z' when it streams.

        apply_at places a configuration apply inside the correlation: 'early' before
        either hold is read, 'middle' after the delay hold is read and before the phase
        hold is, 'late' after both reads up to the cycle of the update. Each hold is
        used as read, and both end released.
        """
        if apply_at == 'early':
            self.release()
        res = {'fail': 0, 'reason': 0}
        if length < 1024 or length > 16384 or length % 4:
            self.release()
            self.block_valid = False
            res.update(fail=1, reason=QUALITY)
            return res
        block = length - 528
        w = window_length(length, cfg['window'])
        c_re, c_im = correlate(u, o, w)
        cc_re = sat_array(c_re >> 18, 24)
        cc_im = sat_array(c_im >> 18, 24)
        power = [int(a) * int(a) + int(b) * int(b) for a, b in zip(cc_re, cc_im)]
        lags = list(range(-MAX_LAG, MAX_LAG + 1))

        # peak and lobes
        peak = max(power)
        pk = power.index(peak)
        lobes = []
        lobe_max = power[0]
        falling = False
        for k in range(1, len(power)):
            if falling and power[k] > power[k - 1]:
                lobes.append(lobe_max)
                lobe_max = power[k]
                falling = False
            else:
                lobe_max = max(lobe_max, power[k])
                if power[k] < power[k - 1]:
                    falling = True
        lobes.append(lobe_max)
        ranked = sorted(lobes, reverse=True)
        side = ranked[1] if len(ranked) > 1 else 0
        peak_lag = lags[pk]
        minus = power[pk - 1] if pk > 0 else 0
        plus = power[pk + 1] if pk + 1 < len(power) else 0

        uu = u[:w]
        energy_u = int(np.sum(uu.real.astype(np.int64) ** 2 + uu.imag.astype(np.int64) ** 2))
        p_pk = (peak_lag + 257) // 32
        oo = o[3 + 32 * p_pk:3 + 32 * p_pk + w]
        energy_o = int(np.sum(oo.real.astype(np.int64) ** 2 + oo.imag.astype(np.int64) ** 2))
        den = (energy_u >> 18) * (energy_o >> 18)
        q = divide(peak << 16, den, 16)
        bend = 2 * peak - minus - plus
        kappa = divide(bend << 16, peak, 16)
        delta = plus - minus
        if bend == 0:
            f = 0
        else:
            f = (64 * abs(delta) + bend) // (2 * bend)
            f = -f if delta < 0 else f
        res.update(lag=peak_lag, peak=peak, side=side, quality=q, window=w)

        reason = 0
        if q < cfg['quality']:
            reason = QUALITY
        elif abs(peak_lag) == MAX_LAG:
            reason = EDGE
        elif 16 * peak <= cfg['unique_ratio'] * side:
            reason = UNIQUE
        elif kappa < cfg['min_curvature']:
            reason = CURVATURE
        if reason:
            # figures that the failed checks did not form read zero
            res.update(curvature=kappa if reason == CURVATURE else 0, fraction=0, parabola=0,
                       phase=0)
            self.release()
            self.block_valid = False
            res.update(fail=1, reason=reason)
            return res
        def corr_at(lag):
            if abs(lag) > MAX_LAG:
                return 0, 0
            return int(cc_re[lag + MAX_LAG]), int(cc_im[lag + MAX_LAG])

        # refinement, held at the parabola near the ends of the lag range
        if abs(peak_lag) > REFINE_LAG:
            refined, steps = 64 * peak_lag + f, 0
        else:
            refined, steps = refine(corr_at, 64 * peak_lag + f)
        res.update(curvature=kappa, parabola=f, fraction=refined - 64 * peak_lag, steps=steps)

        # applied delay, its Farrow taps, and the phase at the refined delay
        self.delay, jump = hold_delay(self.delay, refined, self.delay_hold,
                                      cfg.get('delay_shift', 0))
        self.delay_hold = True
        if jump:
            self.hold = False
        if apply_at == 'middle':
            self.release()
        tap_lag = self.delay // 64
        taps = farrow_taps(self.delay - 64 * tap_lag)
        cs_re, cs_im = interpolate(corr_at, refined)
        n_re, n_im = cfg['norm']
        v_re = cs_re * n_re - cs_im * n_im
        v_im = cs_re * n_im + cs_im * n_re
        phi = cordic_vector(v_re, v_im)
        res['phase'] = phi
        if not self.hold:
            s_re = (n_re * INVERSE_GAIN + (1 << 16)) >> 17
            s_im = (n_im * INVERSE_GAIN + (1 << 16)) >> 17
            x, yy = cordic_rotate(16 * s_re, 16 * s_im, -phi)
            self.factor = (sat((x + 8) >> 4, 18), sat((yy + 8) >> 4, 18))
            self.hold = True
        res['factor'] = self.factor
        self.block_valid = True
        if apply_at is not None:
            self.release()

        # stream
        base = LEAD_IN + tap_lag - 3
        o_re = o.real.astype(np.int64)
        o_im = o.imag.astype(np.int64)
        x_re = np.zeros(block, dtype=np.int64)
        x_im = np.zeros(block, dtype=np.int64)
        for k in range(8):
            x_re += taps[k] * o_re[base + k:base + k + block]
            x_im += taps[k] * o_im[base + k:base + k + block]
        w_re = sat_array((x_re + (1 << 15)) >> 16, 18)
        w_im = sat_array((x_im + (1 << 15)) >> 16, 18)
        f_re, f_im = self.factor
        z_re = sat_array((w_re * f_re - w_im * f_im + (1 << 14)) >> 15, 16)
        z_im = sat_array((w_re * f_im + w_im * f_re + (1 << 14)) >> 15, 16)
        u_re = u.real.astype(np.int64)[:block]
        u_im = u.imag.astype(np.int64)[:block]
        err = int(np.sum((u_re - z_re) ** 2 + (u_im - z_im) ** 2))
        ref = int(np.sum(u_re ** 2 + u_im ** 2))
        obs = int(np.sum(z_re ** 2 + z_im ** 2))
        s_re = int(np.sum(z_re * u_re + z_im * u_im))
        s_im = int(np.sum(z_im * u_re - z_re * u_im))
        g_re = divide(abs(s_re) << 14, ref, 15) * (-1 if s_re < 0 else 1)
        g_im = divide(abs(s_im) << 14, ref, 15) * (-1 if s_im < 0 else 1)
        res.update(block=block, z_re=z_re, z_im=z_im, err=err, ref=ref, obs=obs,
                   gain=(g_re, g_im), tap_lag=tap_lag, taps=taps, delay=self.delay,
                   jump=jump)
        return res
