#!/usr/bin/env python3
"""Sweep the word length of every channelizer multiplication against the double-precision model."""
import sys

import numpy as np

import chz_fixed
import design_prototype

FRAMES = 320
DC_SHIFT = 10
USED = slice(1, 16)
LIMIT_DB = 12.0


def signals():
    n = np.arange(FRAMES * chz_fixed.DECIMATION)
    rng = np.random.default_rng(1)
    tone = 2 * np.pi * 5.3 / 32 * n + 0.7
    return {
        "full-scale tone": np.clip(np.round(8191 * np.cos(tone)), -8192, 8191),
        "-40 dBFS tone": np.clip(np.round(81.91 * np.cos(tone)), -8192, 8191),
        "white noise": np.clip(np.round(2048 * rng.standard_normal(len(n))), -8192, 8191),
    }


def score(error, noise_power):
    power = np.mean(np.abs(error[:, USED]) ** 2, axis=0)
    margin = 10 * np.log10(noise_power / np.max(power))
    return np.max(np.abs(error[:, USED])), np.sqrt(np.max(power)), margin


def widths_with(base, **changes):
    widths = dict(base)
    widths.update(changes)
    return widths


def guard_widths(base, guard):
    fft_w = chz_fixed.BIN_W + guard
    return widths_with(base, FftW=fft_w, WinOutShift=17 - guard, WinOutW=fft_w - 4)


def main():
    base = chz_fixed.package_widths()
    coef = chz_fixed.read_prototype(design_prototype.pathlib.Path(__file__).parent / "cases" / "prototype.hex")
    coef_float = design_prototype.prototype_float()
    noise_power = chz_fixed.adc_noise_power(coef)
    cases = {}
    for name, x in signals().items():
        x = x.astype(np.int64)
        history = chz_fixed.dc_fixed(x, True, DC_SHIFT, base["DcFracW"], base["DcAccW"])
        exact = chz_fixed.dc_double(x.astype(float), True, DC_SHIFT)
        cases[name] = (history, exact)

    print(f"adc quantization noise per bin: {np.sqrt(noise_power):.2f} lsb rms, "
          f"limit {np.sqrt(noise_power) / 10 ** (LIMIT_DB / 20):.2f} lsb rms ({LIMIT_DB:.0f} dB below)")
    print("scores: worst used bin, max |error| lsb / rms error lsb / dB below the adc noise")

    def run(label, widths, coefficients, reference_coef, arithmetic_only=True):
        row = []
        for name, (history, exact) in cases.items():
            fixed = chz_fixed.channelizer_fixed(history, coefficients, widths)
            if arithmetic_only:
                reference = chz_fixed.channelizer_double(history / 2 ** chz_fixed.HIST_FRAC_W,
                                                         reference_coef.astype(float))
            else:
                reference = chz_fixed.channelizer_double(exact, reference_coef.astype(float))
            row.append(score(fixed - reference, noise_power))
        worst = min(r[2] for r in row)
        cells = "  ".join(f"{m:7.2f} {r:6.3f} {d:5.1f}" for m, r, d in row)
        print(f"{label:28s} {cells}  {'meets' if worst >= LIMIT_DB else 'misses'}")

    header = "  ".join(f"{name:>20s}" for name in cases)
    print(f"\nstage budget at the chosen widths{'':6s}{header}")
    for name, (history, exact) in cases.items():
        reference = chz_fixed.channelizer_double(exact, coef.astype(float))
        dc_only = chz_fixed.channelizer_double(history / 2 ** chz_fixed.HIST_FRAC_W, coef.astype(float))
        m, r, d = score(dc_only - reference, noise_power)
        print(f"  dc removal alone, {name}: max {m:.3f} rms {r:.3f} lsb, {d:.1f} dB below")
    run("window and fft", base, coef, coef)
    run("whole channelizer", base, coef, coef, arithmetic_only=False)

    print(f"\nwindow coefficient width{'':5s}{header}")
    for coef_w in range(10, 19):
        step = 1 << (chz_fixed.COEF_W - coef_w)
        quantized = (np.round(coef_float / step) * step).astype(np.int64)
        run(f"coefficient {coef_w} bits", base, quantized, coef_float)

    # the history lsb moves the product lsb, so the drop and the branch shift follow it
    print(f"\nwindow history sample width{'':3s}{header}")
    for hist_frac in range(2, 7):
        shift = hist_frac - chz_fixed.HIST_FRAC_W
        widths = widths_with(base, WinProdDrop=base["WinProdDrop"] + shift,
                             WinOutShift=base["WinOutShift"] + shift)
        row = []
        for name, x in signals().items():
            x = x.astype(np.int64)
            history = chz_fixed.dc_fixed(x, True, DC_SHIFT, base["DcFracW"], base["DcAccW"], hist_frac,
                                         chz_fixed.HIST_W + shift)
            fixed = chz_fixed.channelizer_fixed(history, coef, widths)
            reference = chz_fixed.channelizer_double(cases[name][1], coef.astype(float))
            row.append(score(fixed - reference, noise_power))
        worst = min(r[2] for r in row)
        cells = "  ".join(f"{m:7.2f} {r:6.3f} {d:5.1f}" for m, r, d in row)
        label = f"history {chz_fixed.HIST_W + shift} bits ({hist_frac} fraction)"
        print(f"{label:28s} {cells}  {'meets' if worst >= LIMIT_DB else 'misses'}")

    print(f"\nwindow product width{'':9s}{header}")
    for drop in range(0, 17, 2):
        run(f"product {chz_fixed.HIST_W + chz_fixed.COEF_W - drop} bits", widths_with(base, WinProdDrop=drop),
            coef, coef)

    print(f"\nfft data and product width{'':3s}{header}")
    for guard in range(0, 5):
        run(f"data {chz_fixed.BIN_W + guard} bits", guard_widths(base, guard), coef, coef)

    print(f"\nfft twiddle width{'':12s}{header}")
    for tw_w in range(14, 27, 2):
        run(f"twiddle {tw_w} bits", widths_with(base, TwW=tw_w), coef, coef)

    print("\nchosen: " + ", ".join(f"{k} {v}" for k, v in base.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
