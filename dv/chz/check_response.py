#!/usr/bin/env python3
"""Compare the swept-tone bin magnitudes from the testbench with freqz of the prototype."""
import argparse
import sys

import numpy as np
from scipy import signal

BINS = 32
OUTPUT_SHIFT = 13
# about 80 dB below a -6 dBFS tone, where the tone's own quantization spurs sit
ABS_TOL = 100.0
REL_TOL = 1e-4


def read_prototype(path):
    values = []
    for line in open(path):
        line = line.split("//")[0].strip()
        if line:
            raw = int(line, 16)
            values.append(raw - (1 << 18) if raw & (1 << 17) else raw)
    if len(values) != 512:
        raise SystemExit(f"{path}: expected 512 taps, found {len(values)}")
    return np.array(values, dtype=float)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dump", required=True)
    parser.add_argument("--coef", required=True)
    args = parser.parse_args()

    coef = read_prototype(args.coef)
    rows = []
    for line in open(args.dump):
        if line.startswith("#") or not line.strip():
            continue
        tone, freq, amp, k, mag, frames = line.split()
        rows.append((int(tone), float(freq), float(amp), int(k), float(mag), int(frames)))
    if not rows:
        print("no measurements in the dump")
        return 1

    freqs = np.array([r[1] for r in rows])
    amps = np.array([r[2] for r in rows])
    ks = np.array([r[3] for r in rows])
    measured = np.array([r[4] for r in rows])
    frames = np.array([r[5] for r in rows])

    scale = amps / 2.0 / (1 << OUTPUT_SHIFT)
    _, main_lobe = signal.freqz(coef, worN=2 * np.pi * (freqs - ks / BINS))
    _, image = signal.freqz(coef, worN=2 * np.pi * (-freqs - ks / BINS))
    a = np.abs(main_lobe) * scale
    b = np.abs(image) * scale
    tol = ABS_TOL + REL_TOL * a
    low = np.abs(a - b) - tol
    high = a + b + tol
    ok = (measured >= low) & (measured <= high) & (frames > 0)

    peak = np.max(a)
    strong = (a > peak * 1e-2) & (b < a * 1e-2)
    deviation_db = 20 * np.log10(measured[strong] / a[strong])
    print(f"{len(rows)} tone and bin points, {np.count_nonzero(~ok)} outside the freqz bounds")
    print(f"points within 40 dB of the peak, image below -40 dB: {np.count_nonzero(strong)}, "
          f"largest deviation {np.max(np.abs(deviation_db)):.5f} dB")
    for r, good, lo, hi in zip(rows, ok, low, high):
        if not good:
            print(f"  tone {r[0]} f {r[1]:.6f} bin {r[3]}: measured {r[4]:.2f}, expected {lo:.2f} to {hi:.2f}")
    for k in (4, 5, 6):
        sel = (ks == k) & (np.abs(freqs * BINS - 5.0) <= 2.5)
        worst = np.max(np.abs(measured[sel] - a[sel]))
        print(f"bin {k}: worst |measured - freqz| {worst:.2f} lsb over {np.count_nonzero(sel)} tones")
    if np.count_nonzero(~ok):
        print("response check failed")
        return 1
    print("response check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
