#!/usr/bin/env python3
"""False-assert probability of the lock detectors and the power step on noise alone."""
import argparse
import math

import numpy as np

RECIP = np.array([248, 234, 221, 210, 200, 191, 182, 174, 167, 161, 155, 149, 144, 139, 134, 130],
                 dtype=np.int64)
WARM = 16
NOISE_RMS = 8200.0
CAR_LOCK_OFF = 1024
# strobes after which a clear leaves less than 2^-80 of the level
CLEAR_MEMORY = 60 << 7


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def rrc(t, alpha):
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * alpha * t) - 1) < 1e-9
    rest = ~(zero | edge)
    out[zero] = 1 - alpha + 4 * alpha / np.pi
    out[edge] = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha))
                                      + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
    x = np.pi * t[rest]
    out[rest] = (np.sin(x * (1 - alpha)) + 4 * alpha * t[rest] * np.cos(x * (1 + alpha))) / (
        x * (1 - (4 * alpha * t[rest]) ** 2))
    return out


def scale(power_avg):
    """Exponent and reciprocal of the specification's scale(Pf)."""
    mean = np.maximum(power_avg >> 4, 1)
    exponent = np.frexp(mean.astype(float))[1].astype(np.int64) - 1
    index = (power_avg >> exponent) & 15
    return exponent, RECIP[index]


def norm(value, exponent, recip):
    return np.clip((((value * recip) << 12) + (1 << (exponent + 7))) >> (exponent + 8), -32768, 32767)


class Noise:
    """Matched-filter noise at the on-time and mid points, half a symbol apart."""

    def __init__(self, channels, alpha, rng):
        self.rng = rng
        self.channels = channels
        self.taps = rrc(np.arange(-16, 17) / 2.0, alpha)
        self.taps /= np.sqrt(np.sum(self.taps ** 2))
        self.state = np.zeros((channels, self.taps.size - 1), dtype=complex)

    def block(self, symbols):
        white = (self.rng.standard_normal((self.channels, 2 * symbols))
                 + 1j * self.rng.standard_normal((self.channels, 2 * symbols))) / np.sqrt(2)
        history = np.concatenate((self.state, white), axis=1)
        width = white.shape[1]
        out = np.zeros_like(white)
        for k, tap in enumerate(self.taps):
            out += tap * history[:, self.taps.size - 1 - k:self.taps.size - 1 - k + width]
        self.state = history[:, -(self.taps.size - 1):]
        out = np.round(out * NOISE_RMS)
        return out.real.astype(np.int64), out.imag.astype(np.int64)


def run(channels, symbols, alpha, car_shift, sym_shift, floor_shift, seed):
    rng = np.random.default_rng(seed)
    noise = Noise(channels, alpha, rng)
    power_avg = np.zeros(channels, dtype=np.int64)
    warm = 0
    car_avg = np.zeros(channels, dtype=np.int64)
    car_free = np.zeros(channels, dtype=np.int64)
    clears = 0
    sym_avg = np.zeros(channels, dtype=np.int64)
    floor_avg = np.zeros(channels, dtype=np.int64)
    prev_exp = np.zeros(channels, dtype=np.int64)
    prev_recip = np.zeros(channels, dtype=np.int64)
    prev_re = np.zeros(channels, dtype=np.int64)
    prev_im = np.zeros(channels, dtype=np.int64)
    last_mid_re = np.zeros(channels, dtype=np.int64)
    last_mid_im = np.zeros(channels, dtype=np.int64)
    car_levels, free_levels, sym_levels, step_ratio = [], [], [], []
    settle = 8 << max(car_shift, sym_shift + 1, floor_shift)
    done = 0
    chunk = 1000
    while done < symbols:
        re, im = noise.block(chunk)
        for j in range(chunk):
            on_re, on_im = re[:, 2 * j], im[:, 2 * j]
            if j:
                mid_re, mid_im = re[:, 2 * j - 1], im[:, 2 * j - 1]
            else:
                mid_re, mid_im = last_mid_re, last_mid_im
            power = on_re * on_re + on_im * on_im
            exponent, recip = scale(power_avg)
            ready = warm == WARM
            if ready:
                # carrier lock metric with this strobe's scale
                eb = norm(on_re * on_re - on_im * on_im, exponent, recip)
                car_avg += eb - (car_avg >> car_shift)
                car_free += eb - (car_free >> car_shift)
                quarter = (car_avg >> car_shift) < -(CAR_LOCK_OFF >> 1)
                # symbol lock metric on transitions with the previous strobe's scale
                transition = (prev_re * on_re + prev_im * on_im) < 0
                eye = ((prev_re * prev_re - prev_im * prev_im + on_re * on_re - on_im * on_im) >> 1) - (
                    mid_re * mid_re - mid_im * mid_im)
                ev = norm(eye, prev_exp, prev_recip)
                sym_avg = np.where(transition, sym_avg + ev - (sym_avg >> sym_shift), sym_avg)
                # power step against the slow floor, before the floor's own update
                if done + j >= settle:
                    car_levels.append(car_avg >> car_shift)
                    free_levels.append(car_free >> car_shift)
                    clears += int(np.sum(quarter))
                    sym_levels.append(sym_avg >> sym_shift)
                    step_ratio.append((power_avg >> 4) / np.maximum(floor_avg >> floor_shift, 1))
                floor_avg += power - (floor_avg >> floor_shift)
                # the quarter-cycle turn clears the average after its decision
                car_avg = np.where(quarter, 0, car_avg)
            else:
                floor_avg = power << floor_shift
            prev_exp, prev_recip = exponent, recip
            power_avg = power_avg + power - (power_avg >> 4) if warm else power << 4
            warm = min(warm + 1, WARM)
            prev_re, prev_im = on_re, on_im
        last_mid_re, last_mid_im = re[:, -1], im[:, -1]
        done += chunk
    car = np.concatenate(car_levels)
    return (car / 4096.0, np.concatenate(free_levels) / 4096.0, clears / car.size,
            np.concatenate(sym_levels) / 4096.0, np.concatenate(step_ratio))


def saddlepoint_tail(cumulant, threshold, t_high):
    """Lugannani-Rice approximation of P(S > threshold) from S's cumulant generating function."""
    low, high = 1e-9, t_high * (1 - 1e-12)
    for _ in range(200):
        t = 0.5 * (low + high)
        if cumulant(t, 1) < threshold:
            low = t
        else:
            high = t
    t = 0.5 * (low + high)
    w = math.sqrt(2 * (t * threshold - cumulant(t, 0)))
    u = t * math.sqrt(cumulant(t, 2))
    return q_function(w) + math.exp(-0.5 * w * w) / math.sqrt(2 * math.pi) * (1 / u - 1 / w)


def average_weights(shift, spread=1.0):
    alpha = 1.0 / (1 << shift)
    return spread * alpha * (1 - alpha) ** np.arange(60 << shift)


def quadratic_form_cumulant(weights):
    """Cumulants of sum w_k Re(z_k^2), z_k ~ CN(0,1) independent: K(t) = -1/2 sum log(1 - t^2 w^2)."""
    def cumulant(t, order):
        x = (t * weights) ** 2
        if order == 0:
            return -0.5 * float(np.sum(np.log1p(-x)))
        if order == 1:
            return float(np.sum(t * weights ** 2 / (1 - x)))
        return float(np.sum(weights ** 2 * (1 + x) / (1 - x) ** 2))
    return cumulant


def exponential_cumulant(weights, mean):
    """Cumulants of sum w_k E_k - mean, E_k exponential with unit mean."""
    def cumulant(t, order):
        x = t * weights
        if order == 0:
            return -float(np.sum(np.log1p(-x))) - t * mean
        if order == 1:
            return float(np.sum(weights / (1 - x))) - mean
        return float(np.sum((weights / (1 - x)) ** 2))
    return cumulant


def report(name, levels, thresholds):
    mean, std = float(np.mean(levels)), float(np.std(levels))
    print(f"{name}: {levels.size} decisions, mean {mean:+.4f}, std {std:.4f}")
    for threshold in thresholds:
        count = int(np.sum(levels > threshold))
        gauss = q_function((threshold - mean) / std)
        print(f"  level > {threshold:.4f} ({threshold * 4096:.0f}): {threshold / std:.2f} std, "
              f"measured {count / levels.size:.2e} ({count}), Gaussian {gauss:.2e}")
    return mean, std


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=2000)
    parser.add_argument("--symbols", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    car_on, sym_on, step_ratio = 2048 / 4096, 2048 / 4096, 2.5
    ideal_std = math.sqrt(1.0 / 255)
    fail = False
    for alpha in (0.25, 0.35):
        car, free, clear_rate, sym, ratio = run(args.channels, args.symbols, alpha, 7, 6, 8,
                                                args.seed)
        print(f"alpha {alpha}")
        _, car_std = report("carrier lock level, 128-strobe average without the clear", free,
                            (0.15, 0.2, 0.25, 0.3, car_on))
        car_mean, cleared_std = report("carrier lock level with the clear below "
                                       f"{-(CAR_LOCK_OFF >> 1) / 4096:.4f}", car,
                                       (0.15, 0.2, 0.25, 0.3, car_on))
        _, sym_std = report("symbol lock level, 64-transition average", sym,
                            (0.2, 0.25, 0.3, 0.35, 0.4, sym_on))
        car_gauss = q_function(car_on / car_std)
        sym_gauss = q_function(sym_on / sym_std)
        spread = car_std / ideal_std
        weights = average_weights(7, spread)
        car_saddle = saddlepoint_tail(quadratic_form_cumulant(weights), car_on, 1 / weights[0])
        print(f"  carrier lock at {car_on:.4f}: Gaussian {car_gauss:.2e}, saddlepoint with the "
              f"measured spread {spread:.3f}: {car_saddle:.2e} per decision")
        # the cleared level is the average since the last clear, and each partial sum exceeds
        # the threshold at most twice as often as the whole sum, whose older terms are symmetric
        cleared_gauss = q_function((car_on - car_mean) / cleared_std)
        cleared_bound = 2 * (1 + CLEAR_MEMORY * clear_rate) * car_saddle
        print(f"  with the clear: {clear_rate:.2e} clears per decision, Gaussian with the measured "
              f"mean and spread {cleared_gauss:.2e}, bound over the last clear {cleared_bound:.2e} "
              f"per decision")
        print(f"  symbol lock at {sym_on:.4f}: Gaussian {sym_gauss:.2e} per decision")
        fail |= max(car_gauss, car_saddle, cleared_gauss, cleared_bound, sym_gauss) > 1e-9
        weights = average_weights(4)
        step_saddle = saddlepoint_tail(exponential_cumulant(weights, step_ratio), 0.0,
                                       1 / weights[0])
        print(f"power step: {ratio.size} decisions, ratio mean {np.mean(ratio):.4f}, "
              f"std {np.std(ratio):.4f}")
        for k in (1.75, 2.0, step_ratio):
            count = int(np.sum(ratio > k))
            print(f"  Pf / 16 > {k} floor: measured {count / ratio.size:.2e} ({count})")
        print(f"  16-strobe average above {step_ratio} times the exact power: saddlepoint "
              f"{step_saddle:.2e} per decision")
    print("FAIL" if fail else "PASS")
    return 1 if fail else 0


if __name__ == "__main__":
    raise SystemExit(main())
