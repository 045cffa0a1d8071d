#!/usr/bin/env python3
"""Spurious-free dynamic range of the sine and cosine dumped by the sine table testbench."""
import argparse
import sys

import numpy as np

LIMIT_DBC = 90.0
SAMPLES = 65536
# the carrier's main lobe under the window, in bins either side of the peak
LOBE = 10
# a double-precision tone must show this much range, or the window hides spurs
FLOOR_DBC = 150.0

# seven-term Blackman-Harris window
WINDOW_TERMS = [
    0.27105140069342,
    -0.43329793923448,
    0.21812299954311,
    -0.06592544638803,
    0.01081174209837,
    -0.00077658482522,
    0.00001388721735,
]


def window(n):
    k = np.arange(n)
    w = np.zeros(n)
    for i, a in enumerate(WINDOW_TERMS):
        w += a * np.cos(2 * np.pi * i * k / n)
    return w


def sfdr(x):
    """Carrier over the largest spur, in dB."""
    n = len(x)
    power = np.abs(np.fft.fft(x * window(n))) ** 2
    peak = int(np.argmax(power))
    keep = np.ones(n, bool)
    keep[np.arange(peak - LOBE, peak + LOBE + 1) % n] = False
    if np.isrealobj(x):
        keep[np.arange(-peak - LOBE, -peak + LOBE + 1) % n] = False
    return 10 * np.log10(power[peak] / power[keep].max())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    args = parser.parse_args()

    try:
        data = np.loadtxt(args.dump, dtype=np.int64, ndmin=2)
    except (OSError, ValueError) as err:
        print(f"cannot read {args.dump}: {err}")
        return 1
    if data.shape != (SAMPLES, 2):
        print(f"{args.dump} holds {data.shape}, expected {SAMPLES} rows of sine and cosine")
        return 1

    sin = data[:, 0].astype(float)
    cos = data[:, 1].astype(float)
    tone = np.exp(2j * np.pi * 81.2 * np.arange(SAMPLES) / SAMPLES)

    results = [
        ("window floor, double-precision tone", sfdr(tone), FLOOR_DBC),
        ("sine", sfdr(sin), LIMIT_DBC),
        ("cosine", sfdr(cos), LIMIT_DBC),
        ("cosine + j sine", sfdr(cos + 1j * sin), LIMIT_DBC),
    ]
    failed = 0
    for name, value, limit in results:
        ok = value >= limit
        failed += not ok
        print(f"{name:38s} {value:7.1f} dBc  limit {limit:.0f}  {'pass' if ok else 'FAIL'}")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
