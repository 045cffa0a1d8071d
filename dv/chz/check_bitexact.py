#!/usr/bin/env python3
"""Replay the testbench's adc samples through the bit-level model and compare every bin."""
import argparse
import sys

import numpy as np

import chz_fixed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dump", required=True)
    parser.add_argument("--coef", required=True)
    parser.add_argument("--dc-shift", type=int, default=10)
    args = parser.parse_args()

    widths = chz_fixed.package_widths()
    coef = chz_fixed.read_prototype(args.coef)
    samples = []
    bins = {}
    for line in open(args.dump):
        fields = line.split()
        if fields[0] == "s":
            samples.append(int(fields[1]))
        elif fields[0] == "b":
            frame, even = int(fields[1]), int(fields[2])
            bins[(frame, even)] = complex(int(fields[3]), int(fields[4]))
            bins[(frame, even + 1)] = complex(int(fields[5]), int(fields[6]))
    if not bins:
        print("no bins in the dump")
        return 1

    history = chz_fixed.dc_fixed(np.array(samples, dtype=np.int64), True, args.dc_shift,
                                 widths["DcFracW"], widths["DcAccW"])
    expected = chz_fixed.channelizer_fixed(history, coef, widths)
    mismatches = 0
    for (frame, k), value in bins.items():
        if frame >= len(expected) or expected[frame, k] != value:
            mismatches += 1
            if mismatches <= 5:
                model = expected[frame, k] if frame < len(expected) else None
                print(f"frame {frame} bin {k}: rtl {value} model {model}")
    print(f"{len(bins)} bins compared with the bit-level model, {mismatches} differ")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
