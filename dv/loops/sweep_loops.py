#!/usr/bin/env python3
"""Word-length sweep of the timing and carrier loops against double precision.

Prints reStructuredText tables of maximum absolute and RMS error for the Farrow
interpolator, the reciprocal table and the normalized detector outputs, one
width varied at a time around the chosen point, and the open-loop lock point of
the timing detector under the newest and the previous power scale.
"""
import argparse

import numpy as np

DEMOD_W = 18
MU_W = 20
CHOSEN = {"guard_w": 4, "sixth_w": 18, "mu_w": 16, "norm_frac_w": 12, "index_w": 4,
          "recip_w": 8}
SAMPLE_RATE = 1e9 / 3 / 16
MF_TAPS = 33


def floor_div(value, shift):
    """Floor of value / 2^shift on int64 arrays, as an arithmetic shift."""
    return value >> shift


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return np.clip(value, low, high)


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


def matched_filter_output(count, rate, alpha, esn0_db, rng):
    """Quantized matched-filter samples of noisy BPSK, as the timing loop sees them."""
    sps = SAMPLE_RATE / rate
    symbols = rng.choice([-1.0, 1.0], size=int(count / sps) + 40)
    n = np.arange(count + MF_TAPS)
    u = n / sps
    signal = np.zeros(n.size)
    base = np.floor(u).astype(np.int64)
    for offset in range(-8, 9):
        k = base + offset
        valid = (k >= 0) & (k < symbols.size)
        signal[valid] += symbols[k[valid]] * rrc(u[valid] - k[valid], alpha)
    phase = rng.uniform(0, 2 * np.pi)
    sigma = np.sqrt(sps / 10 ** (esn0_db / 10))
    rx = signal * np.exp(1j * phase) + sigma * (
        rng.standard_normal(n.size) + 1j * rng.standard_normal(n.size)) / np.sqrt(2)
    taps = rrc((np.arange(MF_TAPS) - MF_TAPS // 2) / sps, alpha)
    out = np.convolve(rx, taps)[MF_TAPS:MF_TAPS + count] / np.sum(taps ** 2) * 16384
    return (sat(np.round(out.real).astype(np.int64), DEMOD_W),
            sat(np.round(out.imag).astype(np.int64), DEMOD_W))


def farrow_fixed(x, mu, guard_w, sixth_w, mu_w):
    """Bit-exact interpolator; x is (4, N) with rows x(n-3) .. x(n), mu has MU_W bits."""
    a, b, c, d = x
    c3 = -a + 3 * b - 3 * c + d
    c2 = 3 * a - 6 * b + 3 * c
    c1 = -2 * a - 3 * b + 6 * c - d
    m = mu >> (MU_W - mu_w)
    h2 = (c2 << guard_w) + floor_div(c3 * m, mu_w - guard_w)
    h1 = (c1 << guard_w) + floor_div(h2 * m, mu_w)
    sixth = int(round(2 ** sixth_w / 6))
    k = floor_div(h1 * m, mu_w) * sixth
    shift = sixth_w + guard_w
    return sat(b + floor_div(k + (1 << (shift - 1)), shift), DEMOD_W)


def farrow_double(x, mu):
    a, b, c, d = (row.astype(float) for row in x)
    u = mu / 2 ** MU_W
    return (-u * (u - 1) * (u - 2) / 6 * a + (u + 1) * (u - 1) * (u - 2) / 2 * b
            - (u + 1) * u * (u - 2) / 2 * c + (u + 1) * u * (u - 1) / 6 * d)


def score(error):
    return np.max(np.abs(error)), np.sqrt(np.mean(error ** 2))


def table(title, header, rows):
    print(title)
    print("^" * len(title))
    print()
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for row in [header] + rows:
        print("   * - " + str(row[0]))
        for cell in row[1:]:
            print("     - " + str(cell))
    print()


def farrow_sweep(samples, rng):
    re, im = matched_filter_output(samples + 3, 2.5e6, 0.35, 6.0, rng)
    x = np.stack([re[i:i + samples] for i in range(4)])
    xi = np.stack([im[i:i + samples] for i in range(4)])
    mu = rng.integers(0, 1 << MU_W, size=samples, dtype=np.int64)
    exact = farrow_double(x, mu)
    exact_im = farrow_double(xi, mu)

    def measure(**widths):
        setting = dict(CHOSEN)
        setting.update(widths)
        args = (setting["guard_w"], setting["sixth_w"], setting["mu_w"])
        error = np.concatenate([farrow_fixed(x, mu, *args) - exact,
                                farrow_fixed(xi, mu, *args) - exact_im])
        return score(error)

    rows = []
    for guard_w in range(0, 9):
        peak, rms = measure(guard_w=guard_w)
        rows.append([guard_w, f"{peak:.3f}", f"{rms:.4f}"])
    table("Horner guard bits", ["Guard bits", "Max error (LSB)", "RMS error (LSB)"], rows)

    rows = []
    for sixth_w in (8, 10, 12, 14, 16, 18, 20):
        peak, rms = measure(sixth_w=sixth_w)
        rows.append([sixth_w, f"{peak:.3f}", f"{rms:.4f}"])
    table("Constant one sixth", ["Bits", "Max error (LSB)", "RMS error (LSB)"], rows)

    rows = []
    for mu_w in (8, 10, 12, 14, 16, 18, 20):
        peak, rms = measure(mu_w=mu_w)
        rows.append([mu_w, f"{peak:.3f}", f"{rms:.4f}"])
    table("Fraction bits at the multipliers",
          ["Bits of mu", "Max error (LSB)", "RMS error (LSB)"], rows)


def reciprocal(index, index_w, recip_w):
    return np.round(2 ** recip_w / (1 + (index + 0.5) / 2 ** index_w)).astype(np.int64)


def normalize_fixed(values, power_avg_f, frac_w, index_w, recip_w):
    """Bit-exact normalization; power_avg_f is the average with four fraction bits."""
    exponent = int(power_avg_f >> 4).bit_length() - 1
    index = (power_avg_f >> exponent) & ((1 << index_w) - 1) if index_w <= 4 else (
        (power_avg_f << (index_w - 4)) >> exponent) & ((1 << index_w) - 1)
    recip = int(reciprocal(np.array([index]), index_w, recip_w)[0])
    scaled = (values * recip) << frac_w
    return sat(scaled >> (exponent + recip_w), 16)


def reciprocal_sweep():
    mantissa = 1 + (np.arange(1 << 16) + 0.5) / (1 << 16)
    rows = []
    for index_w, recip_w in ((2, 8), (3, 8), (4, 8), (5, 8), (6, 8), (4, 6), (4, 7), (4, 9),
                             (4, 10)):
        index = np.floor((mantissa - 1) * 2 ** index_w).astype(np.int64)
        gain = reciprocal(index, index_w, recip_w) * mantissa / 2 ** recip_w - 1
        peak, rms = score(gain)
        rows.append([index_w, recip_w, f"{100 * peak:.2f}", f"{100 * rms:.2f}"])
    table("Reciprocal table", ["Index bits", "Value bits", "Max gain error (%)",
                               "RMS gain error (%)"], rows)


def detector_sweep(samples, rng):
    """Normalized detector outputs against double precision, on on-time and mid points."""
    rate = 2.5e6
    sps = SAMPLE_RATE / rate
    re, im = matched_filter_output(int(samples * sps) + 64, rate, 0.35, 6.0, rng)
    y = re + 1j * im
    centers = (np.arange(samples) * sps + 40).astype(int)
    mids = (centers + sps / 2).astype(int)
    on_prev = y[centers[:-1]]
    on = y[centers[1:]]
    mid = y[mids[:-1]]
    power = np.abs(on) ** 2
    power_avg_f = int(16 * np.mean(power))
    average = power_avg_f / 16

    gardner = ((on_prev.real - on.real) * mid.real + (on_prev.imag - on.imag) * mid.imag)
    costas = on.real * on.imag
    cross = on_prev.real * on.imag - on_prev.imag * on.real
    dot = on_prev.real * on.real + on_prev.imag * on.imag
    freq = np.where(dot < 0, -cross, cross)
    metrics = {"Gardner": gardner, "Costas": costas, "frequency": freq}

    rows = []
    for frac_w in (6, 8, 10, 12, 14):
        row = [frac_w]
        for values in metrics.values():
            fixed = normalize_fixed(values.astype(np.int64), power_avg_f, frac_w,
                                    CHOSEN["index_w"], CHOSEN["recip_w"]) / 2 ** frac_w
            error = fixed - values / average
            peak, rms = score(error)
            noise = np.std(values / average)
            row.append(f"{peak:.2e} / {rms:.2e} ({rms / noise:.1e})")
        rows.append(row)
    table("Fraction bits of the normalized detectors",
          ["Bits"] + [f"{name} max / RMS (RMS / detector std)" for name in metrics], rows)


def lag_sweep(symbols, rng):
    """Mean Gardner output at the true timing, normalized by the newest or the previous scale."""
    rate = 2.5e6
    sps = SAMPLE_RATE / rate
    rows = []
    for esn0_db in (6.0, 10.0, 20.0, 40.0):
        re, im = matched_filter_output(int((symbols + 8) * sps), rate, 0.25, esn0_db, rng)
        y = re + 1j * im
        offsets = {}
        for shift in (-0.01, 0.0, 0.01):
            on_points = (np.arange(symbols) + 4 + shift) * sps - MF_TAPS // 2 - 1
            mid_points = on_points + sps / 2
            on = lagrange_at(y, on_points)
            mid = lagrange_at(y, mid_points)
            gardner = ((on[:-1] - on[1:]) * np.conj(mid[:-1])).real
            power = np.abs(on) ** 2
            average = np.empty(symbols)
            level = 16 * power[0]
            for k in range(symbols):
                average[k] = level / 16
                level += power[k] - level / 16
            newest = gardner[16:] / average[17:]
            previous = gardner[16:] / average[16:-1]
            offsets[shift] = (np.mean(newest), np.mean(previous))
        slope = [(offsets[0.01][i] - offsets[-0.01][i]) / 0.02 for i in range(2)]
        rows.append([f"{esn0_db:.0f}"] + [f"{-offsets[0.0][i] / slope[i]:+.4f}" for i in range(2)])
    table("Scale of the timing detector",
          ["Es/N0 (dB)", "Lock point, newest scale (symbol)",
           "Lock point, previous scale (symbol)"], rows)


def lagrange_at(y, points):
    """Cubic Lagrange value of y at fractional sample positions."""
    base = np.floor(points).astype(np.int64)
    u = points - base
    a, b, c, d = y[base - 1], y[base], y[base + 1], y[base + 2]
    return (-u * (u - 1) * (u - 2) / 6 * a + (u + 1) * (u - 1) * (u - 2) / 2 * b
            - (u + 1) * u * (u - 2) / 2 * c + (u + 1) * u * (u - 1) / 6 * d)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--samples", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    farrow_sweep(args.samples, rng)
    reciprocal_sweep()
    detector_sweep(args.samples // 10, rng)
    lag_sweep(args.samples // 2, rng)


if __name__ == "__main__":
    main()
