#!/usr/bin/env python3
"""Measure the group delay of every used bin on the bit-level model and compare it with theory."""
import argparse
import sys

import numpy as np
from scipy import signal

import chz_fixed

FRAMES = 400
SETTLE_FRAMES = 200
AMPLITUDE = 4096.0
# tone pair spacing in cycles per sample, small enough that the phase step stays below pi
SPACING = 0.02 / chz_fixed.BINS
TOLERANCE = 0.005


def bin_response(coef, widths, dc_shift, frequency, k):
    """Mean baseband ratio of bin k to a complex tone, referred to the frame's newest sample.

    The ADC input is real, so a cosine and a sine run separately and are combined into the
    response to exp(+i 2 pi f n), which removes the image at -f.
    """
    n = np.arange(FRAMES * chz_fixed.DECIMATION)
    outputs = []
    for offset in (0.0, -np.pi / 2):
        x = np.round(AMPLITUDE * np.cos(2 * np.pi * frequency * n + offset)).astype(np.int64)
        history = chz_fixed.dc_fixed(x, True, dc_shift, widths["DcFracW"], widths["DcAccW"])
        outputs.append(chz_fixed.channelizer_fixed(history, coef, widths)[:, k])
    complex_out = outputs[0] + 1j * outputs[1]
    m = np.arange(FRAMES)
    newest = chz_fixed.DECIMATION * m + chz_fixed.DECIMATION - 1
    baseband = np.exp(1j * 2 * np.pi * (frequency - k / chz_fixed.BINS) * newest)
    return np.mean((complex_out / baseband)[SETTLE_FRAMES:])


def theory(coef, dc_shift, frequencies, k):
    """Response of bin k at the given input frequencies: the DC notch, then the prototype
    shifted to the bin centre."""
    omega = 2 * np.pi * np.asarray(frequencies)
    _, fir = signal.freqz(coef.astype(float), [1.0], worN=omega - 2 * np.pi * k / chz_fixed.BINS)
    _, notch = signal.freqz([1.0, -1.0], [1.0, -(1.0 - 2.0 ** -dc_shift)], worN=omega)
    return fir * notch, notch


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--coef", required=True)
    parser.add_argument("--dc-shift", type=int, default=10)
    args = parser.parse_args()

    widths = chz_fixed.package_widths()
    coef = chz_fixed.read_prototype(args.coef)
    centre = (len(coef) - 1) / 2
    failures = 0

    if not np.array_equal(coef, coef[::-1]):
        print("prototype is not symmetric, so its delay is not the same at every frequency")
        failures += 1

    print(f"dc shift {args.dc_shift}, delays in adc samples from the sample to the bin output")
    print("bin  measured  prototype+notch  notch alone  filter bank")
    filter_bank = []
    for k in range(1, chz_fixed.BINS // 2):
        low = k / chz_fixed.BINS - SPACING / 2
        high = k / chz_fixed.BINS + SPACING / 2
        step = np.angle(bin_response(coef, widths, args.dc_shift, high, k)
                        / bin_response(coef, widths, args.dc_shift, low, k))
        measured = -step / (2 * np.pi * SPACING)
        (fir_low, fir_high), (notch_low, notch_high) = theory(coef, args.dc_shift, [low, high], k)
        expected = -np.angle(fir_high / fir_low) / (2 * np.pi * SPACING)
        notch = -np.angle(notch_high / notch_low) / (2 * np.pi * SPACING)
        filter_bank.append(measured - notch)
        verdict = "ok"
        if abs(measured - expected) > TOLERANCE or abs(measured - notch - centre) > TOLERANCE:
            verdict = "FAIL"
            failures += 1
        print(f"{k:3d}  {measured:8.4f}  {expected:15.4f}  {notch:11.4f}  {measured - notch:11.4f}  {verdict}")

    spread = max(filter_bank) - min(filter_bank)
    print(f"filter bank delay {centre} samples expected, spread over bins 1 to 15 {spread:.4f} "
          f"(limit {TOLERANCE})")
    if spread > TOLERANCE:
        failures += 1
    print("group delay check " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
