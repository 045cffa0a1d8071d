#!/usr/bin/env python3
"""Word-length sweeps of the loop gain terms, the selector's index times period and the ToA sliding sums."""
import argparse
import math
import sys

import numpy as np

NOMINAL_NS = 3.0
LIFT = 12
CASES = 20000
DESIGN_GAINS = (("10 Hz", 1000.0, 10.0), ("1 Hz", 1000.0, 1.0), ("0.1 Hz", 1000.0, 0.1))
DAMPING = 1.0 / math.sqrt(2.0)
POSITION_W = 52
POSITION_FRACTION = 20
WINDOW = 64
SUM_W = 48


def design_gains(epoch_hz, bandwidth):
    """Proportional and integral gains in frequency-word LSBs per ns."""
    epoch_ns = 1.0e9 / epoch_hz
    omega = 2.0 * bandwidth / (DAMPING + 1.0 / (4.0 * DAMPING))
    scale = NOMINAL_NS * 2.0**48 / epoch_ns
    return (2.0 * DAMPING * omega * epoch_ns * 1.0e-9 * scale,
            (omega * epoch_ns * 1.0e-9) ** 2 * scale)


def encode(per_ns, mantissa_bits):
    """Gain word as (mantissa, shift, lift), with the lift widened as the mantissa narrows."""
    lift = LIFT + 24 - mantissa_bits
    for shift in range(64):
        mantissa = per_ns * 2.0 ** (shift - lift + 8)
        if mantissa >= 2.0 ** (mantissa_bits - 1):
            return min(int(mantissa + 0.5), 2**mantissa_bits - 1), shift, lift
    raise ValueError("gain below the word's range")


def gain_term_errors(per_ns, mantissa_bits, errors):
    """Term T = floor(e m 2^lift / 2^s) against e G 2^8 in double precision, in frequency-word LSBs."""
    mantissa, shift, lift = encode(per_ns, mantissa_bits)
    fixed = np.array([((int(e) * mantissa) << lift) >> shift for e in errors], dtype=np.float64)
    exact = errors.astype(np.float64) * per_ns * 2.0**8
    return (fixed - exact) / 2.0**24


def index_product_errors(result_bits, indexes, periods):
    """Index times period kept in result_bits, against the product in double precision, in ns."""
    exact = indexes.astype(np.float64) * periods.astype(np.float64)
    kept = np.array([(int(n) * int(p)) % (1 << result_bits) for n, p in zip(indexes, periods)],
                    dtype=np.float64)
    return kept - exact


def signed(value, bits):
    value %= 1 << bits
    return value - (1 << bits) if value >= 1 << (bits - 1) else value


def sliding_sum_errors(sum_bits, rng, windows):
    """Relative sums S0 - 64 P and S1 - 2016 P from the modular recurrence, against exact sums."""
    errors = []
    modulus = 1 << sum_bits
    for _ in range(windows):
        start = int(rng.integers(0, 1 << POSITION_W))
        spacing = rng.uniform(4.17, 32.0)
        steps = spacing + rng.normal(0.0, 0.2, 3 * WINDOW)
        positions = [start]
        for step in steps:
            positions.append(positions[-1] + int(step * 2**POSITION_FRACTION))
        positions = [p % (1 << POSITION_W) for p in positions]

        first = positions[0]
        sum0 = (first << 6) % modulus
        sum1 = ((first << 11) - (first << 5)) % modulus
        window = [first] * WINDOW
        for position in positions[1:]:
            oldest = window.pop(0)
            sum1 = (sum1 - sum0 + oldest + 63 * position) % modulus
            sum0 = (sum0 - oldest + position) % modulus
            window.append(position)

        newest = window[-1]
        unwrapped = [newest - ((newest - p) % (1 << POSITION_W)) for p in window]
        exact0 = sum(p - newest for p in unwrapped)
        exact1 = sum(k * (p - newest) for k, p in enumerate(unwrapped))
        errors.append(signed(sum0 - 64 * newest, sum_bits) - exact0)
        errors.append(signed(sum1 - 2016 * newest, sum_bits) - exact1)
    return np.array(errors, dtype=np.float64)


def figures(errors):
    return float(np.max(np.abs(errors))), float(np.sqrt(np.mean(errors**2)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true",
                        help="fail unless the chosen widths meet their limits")
    args = parser.parse_args()
    rng = np.random.default_rng(5)
    failures = []

    # loop gain terms, phase errors up to 1 ns
    errors = rng.integers(-(1 << 16), 1 << 16, CASES)
    print("gain term: bandwidth, gain, mantissa bits, max |error| (word LSB), rms error (word LSB), "
          "max relative error")
    for name, epoch_hz, bandwidth in DESIGN_GAINS:
        for label, per_ns in zip(("kp", "ki"), design_gains(epoch_hz, bandwidth)):
            for mantissa_bits in (6, 8, 12, 16, 20, 24):
                diff = gain_term_errors(per_ns, mantissa_bits, errors)
                peak, rms = figures(diff)
                relative = peak / (float(np.max(np.abs(errors))) * per_ns / 2.0**16)
                print(f"{name:6s} {label} {mantissa_bits:2d} {peak:.3e} {rms:.3e} "
                      f"{relative:.2e}")
                if mantissa_bits == 24 and relative > 2.0**-23:
                    failures.append(f"{name} {label} term off by {relative:.2e} of full scale")

    # selector index times period over legal periods (divisors of 10^9 of at least 16 ns)
    divisors = [d for d in range(16, 1 << 16) if 10**9 % d == 0]
    divisors += [10**9 // d for d in range(1, 63) if 10**9 % d == 0]
    periods = rng.choice(np.array(divisors, dtype=np.int64), CASES)
    indexes = rng.integers(0, 1024, CASES)
    print("index times period: result bits, max |error| (ns), rms error (ns)")
    for result_bits in (36, 38, 39, 40, 44):
        peak, rms = figures(index_product_errors(result_bits, indexes, periods))
        print(f"{result_bits:2d} {peak:.4e} {rms:.4e}")
        if result_bits == 44 and peak != 0.0:
            failures.append("index times period not exact in 44 bits")

    # ToA sliding sums with the 63 P term, spacings up to the 32-sample restart limit
    print("sliding sums: sum bits, max |error| (2^-20 samples), rms error (2^-20 samples)")
    for sum_bits in (40, 42, 44, 46, SUM_W):
        peak, rms = figures(sliding_sum_errors(sum_bits, rng, 200))
        print(f"{sum_bits:2d} {peak:.4e} {rms:.4e}")
        if sum_bits == SUM_W and peak != 0.0:
            failures.append("sliding sums not exact in 48 bits")

    for failure in failures:
        print(f"FAIL: {failure}")
    if args.check and failures:
        sys.exit(1)
    if args.check:
        print("product sweep: chosen widths within their limits")


if __name__ == "__main__":
    main()
