#!/usr/bin/env python3
"""Word-length sweep of the edge generators' code multiplier against a double-precision code."""
import numpy as np

NOMINAL_NS = 3.0
SAMPLES = 20000
FRACTION_UNIT = 48


def code_error(distance_bits, scale_bits, distances):
    """Error in code steps of the fixed-point code, before saturation."""
    scale = round((1 << (16 + scale_bits)) / NOMINAL_NS)
    errors = []
    for distance in distances:
        truncated = distance >> (FRACTION_UNIT - distance_bits)
        product = truncated * scale
        shift = distance_bits + scale_bits
        code = (product + (1 << (shift - 1))) >> shift
        exact = distance / 2.0**FRACTION_UNIT * 65536.0 / NOMINAL_NS
        errors.append(code - exact)
    errors = np.array(errors)
    return np.max(np.abs(errors)), np.sqrt(np.mean(errors**2))


def main():
    rng = np.random.default_rng(7)
    top = int(NOMINAL_NS * 2**FRACTION_UNIT) - 2**30
    distances = [int(x) for x in rng.integers(0, top, SAMPLES, dtype=np.int64)]
    print("distance fraction bits, scale fraction bits, max |error| (codes), rms error (codes)")
    for distance_bits in (12, 14, 16, 18, 20, 22, 24):
        peak, rms = code_error(distance_bits, 16, distances)
        print(f"{distance_bits:2d} 16 {peak:.4f} {rms:.4f}")
    for scale_bits in (0, 2, 4, 6, 8, 12):
        peak, rms = code_error(20, scale_bits, distances)
        print(f"20 {scale_bits:2d} {peak:.4f} {rms:.4f}")


if __name__ == "__main__":
    main()
