#!/usr/bin/env python3
"""Word-length sweep of the timing and carrier loops against double precision."""
import argparse

import numpy as np

DEMOD_W = 18
MU_W = 20
COEF_W = 23
CHOSEN = {"guard_w": 4, "sixth_w": 18, "mu_w": 16, "norm_frac_w": 12, "index_w": 4,
          "recip_w": 8, "amp_w": 9, "scaled_frac_w": 4, "square_w": 32}
SOFT_W = 12
LEVEL_FRAC_W = 6
LEVELS = (518, 13000, 16384, 21299)
ESN0_DB = (6.0, 10.0, 20.0, 40.0)
RATES = ((1.25e6, 0.25), (2.5e6, 0.35), (5.0e6, 0.25))
SETTLE_STROBES = 64
AMPLITUDE = (441, 428, 417, 406, 396, 386, 378, 370, 362, 355, 348, 342, 336, 330, 324, 319,
             312, 303, 295, 287, 280, 273, 267, 261, 256, 251, 246, 242, 237, 233, 229, 226)
SAMPLE_RATE = 1e9 / 3 / 16
MF_TAPS = 33


def floor_div(value, shift):
    """Floor of value / 2^shift on int64 arrays, as an arithmetic shift."""
    return value >> shift


def wrap(value, width):
    """Two's complement value of the low width bits."""
    half = 1 << (width - 1)
    return ((value + half) & ((1 << width) - 1)) - half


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


def matched_filter_output(count, rate, alpha, esn0_db, rng, scale=16384, phase=None):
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
    # a given phase still takes its draw, so that the earlier sweeps' stream is unchanged
    drawn = rng.uniform(0, 2 * np.pi)
    phase = drawn if phase is None else phase
    sigma = np.sqrt(sps / 10 ** (esn0_db / 10))
    rx = signal * np.exp(1j * phase) + sigma * (
        rng.standard_normal(n.size) + 1j * rng.standard_normal(n.size)) / np.sqrt(2)
    taps = rrc((np.arange(MF_TAPS) - MF_TAPS // 2) / sps, alpha)
    out = np.convolve(rx, taps)[MF_TAPS:MF_TAPS + count] / np.sum(taps ** 2) * scale
    return (sat(np.round(out.real).astype(np.int64), DEMOD_W),
            sat(np.round(out.imag).astype(np.int64), DEMOD_W))


def farrow_coefficients(x, coef_w=COEF_W):
    """Coefficients c1, c2, c3 scaled by six, wrapped to coef_w bits as the sums are."""
    a, b, c, d = x
    c1 = -2 * a - 3 * b + 6 * c - d
    c2 = 3 * a - 6 * b + 3 * c
    c3 = -a + 3 * b - 3 * c + d
    return wrap(c1, coef_w), wrap(c2, coef_w), wrap(c3, coef_w)


def farrow_fixed(x, mu, guard_w, sixth_w, mu_w, coef_w=COEF_W):
    """Bit-exact interpolator; x is (4, N) with rows x(n-3) .. x(n), mu has MU_W bits."""
    b = x[1]
    c1, c2, c3 = farrow_coefficients(x, coef_w)
    m = mu >> (MU_W - mu_w)
    horner_w = COEF_W + guard_w + 1
    h2 = wrap((c2 << guard_w) + floor_div(c3 * m, mu_w - guard_w), horner_w)
    h1 = wrap((c1 << guard_w) + floor_div(h2 * m, mu_w), horner_w)
    sixth = int(round(2 ** sixth_w / 6))
    k = wrap(floor_div(h1 * m, mu_w), horner_w) * sixth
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


def quantize(values):
    return sat(np.round(values).astype(np.int64), DEMOD_W)


def loop_waveforms(samples, rng):
    """Matched-filter outputs at the loop testbench's rates, levels and Es/N0, carrier locked."""
    waves = []
    for rate, alpha in RATES:
        for level in LEVELS:
            for esn0_db in ESN0_DB:
                re, im = matched_filter_output(samples, rate, alpha, esn0_db, rng,
                                               scale=level, phase=0.0)
                waves.append({"rate": rate, "re": re, "im": im})
    return waves


def windows(values):
    return np.stack([values[i:values.size - 3 + i] for i in range(4)])


def coefficient_sets(waves, rng):
    """Interpolator inputs: the loop waveforms, and the full-scale set."""
    loop_signals = np.concatenate(
        [windows(w[part]) for w in waves for part in ("re", "im")], axis=1)
    low = -(1 << (DEMOD_W - 1))
    high = (1 << (DEMOD_W - 1)) - 1
    corners = np.array([[high if (pattern >> bit) & 1 else low for pattern in range(16)]
                        for bit in range(4)], dtype=np.int64)
    corners = np.tile(corners, 64)
    uniform = rng.integers(low, high + 1, size=(4, 200000), dtype=np.int64)
    re, im = matched_filter_output(50000, 5.0e6, 0.25, 20.0, rng, scale=4 * high, phase=0.3)
    extreme = np.concatenate([corners, uniform, windows(re), windows(im)], axis=1)
    sets = {}
    for name, x in (("loop signals", loop_signals), ("full scale", extreme)):
        mu = rng.integers(0, 1 << MU_W, size=x.shape[1], dtype=np.int64)
        if name == "full scale":
            mu[:64] = np.repeat([0, 1, 1 << (MU_W - 1), (1 << MU_W) - 1], 16)
        sets[name] = (x, mu)
    return sets


def coefficient_sweep(sets):
    exact = {}
    for name, (x, mu) in sets.items():
        a, b, c, d = x.astype(float)
        coefficients = (-2 * a - 3 * b + 6 * c - d, 3 * a - 6 * b + 3 * c,
                        -a + 3 * b - 3 * c + d)
        interpolant = np.clip(farrow_double(x, mu), -(1 << (DEMOD_W - 1)),
                              (1 << (DEMOD_W - 1)) - 1)
        exact[name] = (coefficients, interpolant)

    rows = []
    for coef_w in range(16, 25):
        row = [coef_w]
        for name, (x, mu) in sets.items():
            fixed = farrow_coefficients(x, coef_w)
            error = np.concatenate([f - e for f, e in zip(fixed, exact[name][0])])
            peak, rms = score(error)
            row.append(f"{peak:.0f} / {rms:.1f}")
        for name, (x, mu) in sets.items():
            interpolant = farrow_fixed(x, mu, CHOSEN["guard_w"], CHOSEN["sixth_w"],
                                       CHOSEN["mu_w"], coef_w)
            peak, rms = score(interpolant - exact[name][1])
            row.append(f"{peak:.3f} / {rms:.4f}")
        rows.append(row)
    table("Farrow coefficient width",
          ["Coefficient bits", "Coefficients, loop signals, max / RMS (LSB)",
           "Coefficients, full scale, max / RMS (LSB)",
           "Interpolant, loop signals, max / RMS (LSB)",
           "Interpolant, full scale, max / RMS (LSB)"], rows)

    x, mu = sets["full scale"]
    peak, rms = score(farrow_fixed(x, mu, CHOSEN["guard_w"], 24, MU_W) - exact["full scale"][1])
    print(f"Full scale with all {MU_W} fraction bits and a 24-bit one sixth: "
          f"{peak:.3f} / {rms:.4f}")
    print()

    rows = []
    for name, (x, mu) in sets.items():
        c1, c2, c3 = (int(np.max(np.abs(c))) for c in exact[name][0])
        m = mu >> (MU_W - CHOSEN["mu_w"])
        g = CHOSEN["guard_w"]
        h2 = (exact[name][0][1].astype(np.int64) << g) + floor_div(
            exact[name][0][2].astype(np.int64) * m, CHOSEN["mu_w"] - g)
        h1 = (exact[name][0][0].astype(np.int64) << g) + floor_div(h2 * m, CHOSEN["mu_w"])
        rows.append([name] + [f"{v:,}" for v in (c1, c2, c3, int(np.max(np.abs(h2))),
                                                  int(np.max(np.abs(h1))), x.shape[1])])
    table("Farrow coefficient range",
          ["Inputs", "c1", "c2", "c3", "h2", "h1", "Interpolants"], rows)


def level_sequence(re, im):
    """Level Pl before each on-time strobe's update, 0 at the first strobe after a reset."""
    power = re * re + im * im
    level = np.zeros(power.size, dtype=np.int64)
    current = 0
    for k, p in enumerate(power.tolist()):
        level[k] = current
        current = current + p - (current >> LEVEL_FRAC_W) if k else p << LEVEL_FRAC_W
    return level


def soft_sets(waves, rng):
    """On-time interpolants with their level: the loop waveforms once the level has settled,
    and the full-scale set of every level bin against full-range samples."""
    re_all, im_all, level_all = [], [], []
    for wave in waves:
        y = wave["re"] + 1j * wave["im"]
        sps = SAMPLE_RATE / wave["rate"]
        count = int((y.size - MF_TAPS) / sps) - 8
        on = lagrange_at(y, (np.arange(count) + 4) * sps - MF_TAPS // 2 - 1)
        re, im = quantize(on.real), quantize(on.imag)
        level = level_sequence(re, im)
        re_all.append(re[SETTLE_STROBES:])
        im_all.append(im[SETTLE_STROBES:])
        level_all.append(level[SETTLE_STROBES:])
    loop_signals = tuple(np.concatenate(v) for v in (re_all, im_all, level_all))

    low = -(1 << (DEMOD_W - 1))
    high = (1 << (DEMOD_W - 1)) - 1
    exponent = np.repeat(np.arange(0, 2 * DEMOD_W), 16 * 3)
    index = np.tile(np.repeat(np.arange(16), 3), 2 * DEMOD_W)
    place = np.tile(np.array([0, 0.5, 1 - 2 ** -20]), 2 * DEMOD_W * 16)
    level = np.floor(2.0 ** (exponent + LEVEL_FRAC_W) * (1 + (index + place) / 16))
    level = np.maximum(level.astype(np.int64), 1 << LEVEL_FRAC_W)
    count = 40
    level = np.repeat(level, count)
    re = rng.integers(low, high + 1, size=level.size, dtype=np.int64)
    im = rng.integers(low, high + 1, size=level.size, dtype=np.int64)
    re[::count] = low
    re[1::count] = high
    im[2::count] = low
    im[3::count] = high
    return {"loop signals": loop_signals, "full scale": (re, im, level)}


def level_terms(level, index_w):
    """Exponent of the level and the bits below its leading one."""
    floor_level = level >> LEVEL_FRAC_W
    exponent = np.zeros(level.size, dtype=np.int64)
    for bit in range(1, 64):
        exponent[(floor_level >> bit) > 0] = bit
    index = (level >> (exponent + LEVEL_FRAC_W - index_w)) & ((1 << index_w) - 1)
    return exponent, index


def mantissa(exponent, index, index_w):
    return (1 + exponent % 2) * (1 + (index + 0.5) / 2 ** index_w)


def amplitude(exponent, index, amp_w, index_w):
    return np.round(448 * 2.0 ** (amp_w - 9) / np.sqrt(mantissa(exponent, index, index_w)))


def scale_fixed(sample, level, amp_w, frac_w, index_w):
    """Scaled symbol with frac_w bits below the soft symbol, saturated to SOFT_W + frac_w bits."""
    exponent, index = level_terms(level, index_w)
    amp = amplitude(exponent, index, amp_w, index_w).astype(np.int64)
    shift = exponent // 2 + amp_w - 5 - frac_w
    value = floor_div((sample * amp) << 16, shift + 16)
    return sat(value, SOFT_W + frac_w)


def scale_rule(sample, level):
    """The specification's rule, written out with its table, for the chosen widths."""
    floor_level = level >> LEVEL_FRAC_W
    exponent = np.array([max(int(v).bit_length() - 1, 0) for v in floor_level])
    index = (level >> (exponent + 2)) & 15
    amp = np.array(AMPLITUDE)[16 * (exponent % 2) + index]
    return sat((sample * amp) >> (exponent // 2), 16)


def scale_double(sample, level, index_w):
    """Scaled symbol in soft symbol LSBs, with the exact table value and with 448 / sqrt(level)."""
    exponent, index = level_terms(level, index_w)
    table_scale = 448 / np.sqrt(mantissa(exponent, index, index_w)) / 2.0 ** (exponent // 2)
    ideal_scale = 448 / np.sqrt(level / 2 ** LEVEL_FRAC_W)
    return sample * table_scale / 16, sample * ideal_scale / 16


def soft_symbol(scaled, frac_w):
    if frac_w == 0:
        return sat(scaled, SOFT_W)
    return sat(floor_div(scaled + (1 << (frac_w - 1)), frac_w), SOFT_W)


def soft_scale_sweep(sets):
    entry = np.arange(32)
    amp = amplitude(entry >> 4, entry & 15, CHOSEN["amp_w"], CHOSEN["index_w"]).astype(int)
    if tuple(amp.tolist()) != AMPLITUDE:
        raise SystemExit(f"scale model gives {amp.tolist()}, not the specified table")
    for name, (re, im, level) in sets.items():
        for part in (re, im):
            model = scale_fixed(part, level, CHOSEN["amp_w"], CHOSEN["scaled_frac_w"],
                                CHOSEN["index_w"])
            if np.any(model != scale_rule(part, level)):
                raise SystemExit(f"scale model departs from the specified rule on the {name} set")
    top = 1 << (SOFT_W - 1)
    settings = ([(amp_w, 4, 4) for amp_w in range(6, 13)]
                + [(9, frac_w, 4) for frac_w in (0, 1, 2, 3, 5, 6, 8)]
                + [(9, 4, index_w) for index_w in (3, 5, 6)])
    rows = []
    for amp_w, frac_w, index_w in settings:
        row = [amp_w, frac_w, index_w]
        for name, (re, im, level) in sets.items():
            fixed = [scale_fixed(part, level, amp_w, frac_w, index_w) for part in (re, im)]
            same, ideal = zip(*(scale_double(part, level, index_w) for part in (re, im)))
            word_top = top - 2.0 ** -frac_w
            scaled_error = np.concatenate([f / 2 ** frac_w - np.clip(e, -top, word_top)
                                           for f, e in zip(fixed, same)])
            if name == "full scale":
                row.append(f"{score(scaled_error)[0]:.2f}")
                continue
            soft_error = soft_symbol(fixed[0], frac_w) - np.clip(ideal[0], -top, top - 1)
            power = (fixed[0] * fixed[0] + fixed[1] * fixed[1]
                     + (1 << (2 * frac_w) >> 1)) >> (2 * frac_w)
            power_exact = sum(np.clip(e, -top, word_top) ** 2 for e in same)
            row += [f"{peak:.3f} / {rms:.3f}" for peak, rms in
                    map(score, (scaled_error, soft_error, power - power_exact))]
        rows.append(row)
    table("Soft symbol scale",
          ["Scale bits", "Fraction bits", "Index bits",
           "Scaled symbol, same arithmetic, max / RMS",
           "Soft symbol, 448 / sqrt(level), max / RMS", "Power, same arithmetic, max / RMS",
           "Full scale, scaled symbol, same arithmetic, max"], rows)

    re, im, level = sets["loop signals"]
    fixed = scale_fixed(re, level, CHOSEN["amp_w"], CHOSEN["scaled_frac_w"], CHOSEN["index_w"])
    soft = soft_symbol(fixed, CHOSEN["scaled_frac_w"]).astype(float)
    print(f"Loop signals: {re.size} on-time interpolants, soft symbol RMS "
          f"{np.sqrt(np.mean(soft ** 2)):.1f} LSB, largest soft symbol {np.max(np.abs(soft)):.0f}")
    print()


def square_sweep(sets):
    scaled = {}
    for name, (re, im, level) in sets.items():
        scaled[name] = [scale_fixed(part, level, CHOSEN["amp_w"], CHOSEN["scaled_frac_w"],
                                    CHOSEN["index_w"]) for part in (re, im)]
    low = -(1 << 15)
    high = (1 << 15) - 1
    corners = np.array([[low, low], [low, high], [high, low], [high, high], [0, 0], [1, -1]],
                       dtype=np.int64).T
    scaled["full scale"] = [np.concatenate([part, corner]) for part, corner
                            in zip(scaled["full scale"], corners)]
    frac_w = CHOSEN["scaled_frac_w"]
    rows = []
    for dropped in (0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 12):
        row = [CHOSEN["square_w"] - dropped, dropped]
        for name, (re, im) in scaled.items():
            kept = [((part * part) >> dropped) << dropped for part in (re, im)]
            power = (kept[0] + kept[1] + (1 << (2 * frac_w - 1))) >> (2 * frac_w)
            exact = (re.astype(float) ** 2 + im.astype(float) ** 2) / 2 ** (2 * frac_w)
            peak, rms = score(power - exact)
            row.append(f"{peak:.3f} / {rms:.3f}")
        rows.append(row)
    table("Soft symbol power",
          ["Kept width", "Low bits dropped", "Loop signals, max / RMS",
           "Full scale, max / RMS"], rows)
    for name, (re, im) in scaled.items():
        square = re * re + im * im
        print(f"{name}: largest square {np.max(np.maximum(re * re, im * im))}, "
              f"largest sum {np.max(square)}, largest power "
              f"{np.max((square + 128) >> 8)}, mean power {np.mean((square + 128) >> 8):.1f}")
    print()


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
    waves = loop_waveforms(args.samples // 10, rng)
    coefficient_sweep(coefficient_sets(waves, rng))
    carrier_sets = soft_sets(waves, rng)
    soft_scale_sweep(carrier_sets)
    square_sweep(carrier_sets)


if __name__ == "__main__":
    main()
