#!/usr/bin/env python3
"""Word-length sweep of the epoch arithmetic against double precision."""
import argparse
import math
import sys

import numpy as np

POS_FRAC = 20
NS_FRAC = 48
TOA_FRAC = 16
SECOND = 10**9


def fit_intercept(positions):
    """Least-squares intercept at k = 0, in bin samples relative to the newest position."""
    x = (np.array(positions, dtype=np.int64) - positions[-1]).astype(float) / 2.0**POS_FRAC
    k = np.arange(64, dtype=float)
    return (85344.0 * x.sum() - 2016.0 * (k * x).sum()) / 1397760.0


def fixed_toa_offset(positions, frame, increment, delay, icpt_frac, inc_frac):
    """ToA less the stamp's local time, in 2^-16 ns, as the epoch unit computes it."""
    newest = positions[-1]
    s0 = sum(p - newest for p in positions)
    s1 = sum(k * (p - newest) for k, p in enumerate(positions))
    num = 254 * s0 - 6 * s1
    divisor = 4160
    scale = 1 << icpt_frac
    magnitude = (abs(num) * scale + divisor // 2) // divisor
    icpt = magnitude if num >= 0 else -magnitude
    delta = ((newest - (frame << POS_FRAC)) << icpt_frac) + icpt
    inc = increment >> (NS_FRAC - inc_frac)
    shift = POS_FRAC + icpt_frac - 4 + inc_frac - NS_FRAC
    product = abs(delta) * inc
    offset = product >> shift if shift >= 0 else product << -shift
    offset = offset if delta >= 0 else -offset
    offset -= delay << (NS_FRAC - TOA_FRAC)
    return (offset + (1 << (NS_FRAC - TOA_FRAC - 1))) >> (NS_FRAC - TOA_FRAC)


def toa_cases(rng, count):
    for _ in range(count):
        sps = rng.uniform(4.17, 16.67)
        start = rng.uniform(0.0, 2.0**31)
        jitter = rng.uniform(0.001, 0.2)
        times = start + sps * np.arange(64) + rng.normal(0.0, jitter, 64)
        positions = [int(round(t * 2.0**POS_FRAC)) for t in times]
        frame = (positions[-1] >> POS_FRAC) + int(rng.integers(0, 4))
        increment = int(round(3.0 * (1.0 + rng.uniform(-1e-4, 1e-4)) * 2.0**NS_FRAC))
        delay = int(rng.integers(-(2**31), 2**31))
        yield positions, frame, increment, delay


def sweep_toa(rng, count, settings):
    cases = list(toa_cases(rng, count))
    rows = []
    for icpt_frac, inc_frac in settings:
        errors = []
        for positions, frame, increment, delay in cases:
            exact = ((positions[-1] - (frame << POS_FRAC)) / 2.0**POS_FRAC
                     + fit_intercept(positions)) * 16.0 * increment / 2.0**NS_FRAC
            exact -= delay / 2.0**TOA_FRAC
            got = fixed_toa_offset(positions, frame, increment, delay, icpt_frac, inc_frac)
            errors.append(got - exact * 2.0**TOA_FRAC)
        errors = np.array(errors)
        rows.append((icpt_frac, inc_frac, np.abs(errors).max(), math.sqrt((errors**2).mean())))
    return rows


def isqrt_floor(value):
    return math.isqrt(value) if value > 0 else 0


def fixed_esn0(m2, m4, n):
    diff = 2 * m2 * m2 - n * m4
    if diff <= 0:
        return 0
    root = isqrt_floor(diff)
    den = m2 - root
    if den <= 0:
        return 0xFFFF
    return min(((root << 9) // den + 1) >> 1, 0xFFFF)


def esn0_cases(rng, count):
    for _ in range(count):
        snr_db = rng.uniform(0.0, 30.0)
        n = int(rng.integers(250, 10001))
        amplitude = rng.uniform(200.0, 1400.0)
        sigma = amplitude / math.sqrt(2.0 * 10.0 ** (snr_db / 10.0))
        y = amplitude * rng.choice([-1.0, 1.0], n) + rng.normal(0.0, sigma, n)
        y = y + 1j * rng.normal(0.0, sigma, n)
        power = np.minimum(np.round(np.abs(y) ** 2), 2**24 - 1).astype(np.int64)
        yield [int(p) for p in power]


def sweep_esn0(rng, count, widths):
    cases = list(esn0_cases(rng, count))
    rows = []
    for width in widths:
        errors = []
        for power in cases:
            n = len(power)
            m2_ref = sum(power) / n
            m4_ref = sum(p * p for p in power) / n
            inner = 2.0 * m2_ref**2 - m4_ref
            if inner <= 0.0:
                exact = 0.0
            else:
                s = math.sqrt(inner)
                exact = 65535.0 if m2_ref - s <= 0.0 else min(256.0 * s / (m2_ref - s), 65535.0)
            drop = max(0, 24 - width)
            kept = [(p >> drop) for p in power]
            got = fixed_esn0(sum(kept), sum(p * p for p in kept), n)
            errors.append(got - exact)
        errors = np.array(errors)
        rows.append((width, np.abs(errors).max(), math.sqrt((errors**2).mean())))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    toa_rows = sweep_toa(rng, args.cases, [(0, 48), (2, 48), (4, 48), (6, 48),
                                           (4, 40), (4, 32), (4, 24)])
    print("ToA offset, error in 2^-16 ns")
    print(f"{'icpt frac':>9} {'inc frac':>8} {'max':>10} {'rms':>10}")
    for icpt_frac, inc_frac, worst, rms in toa_rows:
        print(f"{icpt_frac:9d} {inc_frac:8d} {worst:10.3f} {rms:10.3f}")

    esn0_rows = sweep_esn0(rng, args.cases // 4, [24, 20, 16, 12, 8])
    print("Es/N0, error in Q8.8 LSB")
    print(f"{'power bits':>10} {'max':>10} {'rms':>10}")
    for width, worst, rms in esn0_rows:
        print(f"{width:10d} {worst:10.3f} {rms:10.3f}")

    # the design's choice: 4 intercept fraction bits, the full 48-bit increment, 24-bit power
    design_toa = [row for row in toa_rows if row[0] == 4 and row[1] == 48][0]
    design_esn0 = [row for row in esn0_rows if row[0] == 24][0]
    ok = design_toa[2] <= 1.0 and design_esn0[1] <= 1.0
    print(f"design ToA max {design_toa[2]:.3f}, Es/N0 max {design_esn0[1]:.3f}: "
          f"{'within' if ok else 'outside'} one LSB")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
