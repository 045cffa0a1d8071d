#!/usr/bin/env python3
"""Waveform targets of the transmitter, measured on a testbench dump of the RTL.

The dump holds one line per cycle with tx_on_o high: the cycle, the output
stage's unrounded level (8 fraction bits), the DAC code less mid-scale and the
double-precision ideal of the specification. The longest run of consecutive
cycles is measured.
"""
import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from sweep_tx import CLOCK_HZ, band_power  # noqa: E402

LEVEL_FRAC = 8


def longest_run(cycles):
    breaks = np.flatnonzero(np.diff(cycles) != 1)
    starts = np.concatenate([[0], breaks + 1])
    ends = np.concatenate([breaks + 1, [len(cycles)]])
    best = np.argmax(ends - starts)
    return starts[best], ends[best]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dump", required=True)
    parser.add_argument("--period", type=float, required=True, help="symbol period in ns")
    parser.add_argument("--roll-off", type=float, required=True)
    parser.add_argument("--bin", type=int, required=True)
    args = parser.parse_args()

    data = np.loadtxt(args.dump)
    if data.ndim != 2 or len(data) < 4096:
        sys.exit(f"dump {args.dump} holds too few samples")
    first, last = longest_run(data[:, 0].astype(np.int64))
    level = data[first:last, 1] / 2.0**LEVEL_FRAC
    codes = data[first:last, 2]
    ideal = data[first:last, 3]

    carrier_hz = args.bin * CLOCK_HZ / 32
    width = (1 + args.roll_off) / (args.period * 1e-9)
    inband = band_power(level - ideal, carrier_hz - width / 2, carrier_hz + width / 2)
    quant = (1 / 12) * width / (CLOCK_HZ / 2)
    added_db = 10 * math.log10(inband / quant)

    bin_hz = CLOCK_HZ / 32
    own = band_power(ideal, carrier_hz - bin_hz / 2, carrier_hz + bin_hz / 2)
    worst_db = -math.inf
    worst_bin = None
    for other in range(17):
        if other == args.bin:
            continue
        power = band_power(codes - ideal, max(other * bin_hz - bin_hz / 2, 0), other * bin_hz + bin_hz / 2)
        level_db = 10 * math.log10(power / own)
        if level_db > worst_db:
            worst_db, worst_bin = level_db, other

    print(f"{last - first} cycles measured")
    print(f"added error in band {added_db:.1f} dB against 14-bit quantization (target -12.0)")
    print(f"worst other bin {worst_bin}: {worst_db:.1f} dBc (target -60.0)")
    if added_db > -12 or worst_db > -60:
        print("target missed")
        sys.exit(1)
    print("targets met")


if __name__ == "__main__":
    main()
