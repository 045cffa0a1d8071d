#!/usr/bin/env python3
"""Miss and false-hit rates of the relative sync threshold.

The rates at the reset threshold are computed from the exact binomial distribution of the
data symbols under the correlator, with Gaussian noise. A simulation of the integer rule of
frame sync (rounded soft symbols, power, the level E and the exact compare) at lower
thresholds, where false hits are frequent enough to count, checks the computation.
"""
import argparse
import math
import sys

import numpy as np

SYNC_WORD = 0xC10C53D1C96ECD5F
SYNC_LEN = 64
RESET_THRESH = 0x999A


def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def sync_signs():
    return np.array([1 - 2 * ((SYNC_WORD >> (SYNC_LEN - 1 - i)) & 1) for i in range(SYNC_LEN)])


def threshold(thresh, esn0_db):
    """Threshold on C in units of the symbol amplitude, with the mean power as the level."""
    esn0 = 10.0 ** (esn0_db / 10.0)
    sigma2 = 1.0 / (2.0 * esn0)
    return thresh / 65536.0 * SYNC_LEN * math.sqrt(1.0 + 2.0 * sigma2), math.sqrt(sigma2)


def exceed(level, mean, sd):
    return q_function((level - mean) / sd) + q_function((level + mean) / sd)


def false_hit_data(thresh, esn0_db, known=0, known_sum=0):
    """Probability that a window of random data (with a known part) passes either polarity."""
    level, sigma = threshold(thresh, esn0_db)
    sd = math.sqrt(SYNC_LEN) * sigma
    random = SYNC_LEN - known
    total = 0.0
    for agree in range(random + 1):
        weight = math.comb(random, agree) / 2.0 ** random
        total += weight * exceed(level, known_sum + 2 * agree - random, sd)
    return total


def miss(thresh, esn0_db):
    level, sigma = threshold(thresh, esn0_db)
    return 1.0 - q_function((level - SYNC_LEN) / (math.sqrt(SYNC_LEN) * sigma))


def worst_overlap(thresh, esn0_db):
    """Worst position where part of the sync word lies under the correlator."""
    signs = sync_signs()
    worst = 0.0
    for shift in range(1, SYNC_LEN):
        partial = int(np.dot(signs[shift:], signs[:SYNC_LEN - shift]))
        worst = max(worst, false_hit_data(thresh, esn0_db, SYNC_LEN - shift, partial))
    return worst


def noise_only(thresh):
    level = thresh / 65536.0 * SYNC_LEN * math.sqrt(2.0)
    return 2.0 * q_function(level / math.sqrt(SYNC_LEN))


def simulate(thresh, esn0_db, symbols, amplitude, rng):
    """The integer rule on random data: soft symbols, power, level E and the compare."""
    esn0 = 10.0 ** (esn0_db / 10.0)
    sigma = amplitude / math.sqrt(2.0 * esn0)
    data = rng.integers(0, 2, symbols) * 2 - 1
    i_part = amplitude * data + sigma * rng.standard_normal(symbols)
    q_part = sigma * rng.standard_normal(symbols)
    soft = np.clip(np.floor(i_part + 0.5), -2048, 2047).astype(np.int64)
    power = np.minimum(np.floor(i_part ** 2 + q_part ** 2 + 0.5), 2 ** 24 - 1).astype(np.int64)

    level = np.zeros(symbols, dtype=np.int64)
    total = 0
    for n in range(symbols):
        if n < SYNC_LEN:
            total = total + int(power[n])
        else:
            total = total - (total >> 6) + int(power[n])
        level[n] = total

    signs = sync_signs()[::-1]
    corr = np.convolve(soft, signs[::-1], mode="full")[SYNC_LEN - 1:symbols]
    hits = corr.astype(object) ** 2 * 2 ** 26 >= (thresh ** 2) * level[SYNC_LEN - 1:].astype(object)
    return int(np.count_nonzero(hits)), len(hits)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--esn0", type=float, default=6.0)
    parser.add_argument("--symbols", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    failed = False

    print(f"reset threshold 0x{RESET_THRESH:04X} at Es/N0 {args.esn0} dB")
    p_miss = miss(RESET_THRESH, args.esn0)
    p_data = false_hit_data(RESET_THRESH, args.esn0)
    p_overlap = worst_overlap(RESET_THRESH, args.esn0)
    print(f"  missed sync word          {p_miss:.3e}")
    print(f"  false hit per position    {p_data:.3e}")
    for epoch_len in (250, 2500, 10000):
        per_epoch = 1.0 - (1.0 - p_data) ** epoch_len
        print(f"  false hit per epoch of {epoch_len:5d} {per_epoch:.3e}")
    print(f"  worst overlap position    {p_overlap:.3e}")
    print(f"  noise alone per position  {noise_only(RESET_THRESH):.3e}")

    # frame lock waits for a frame whose 112 decoded bits are all correct
    bit_error = q_function(math.sqrt(2.0 * 10.0 ** (args.esn0 / 10.0)))
    frame_fail = 1.0 - (1.0 - bit_error) ** 112
    print(f"  hard bit error            {bit_error:.3e}")
    print(f"  frame failing its CRC     {frame_fail:.3e}")
    for frames in (1, 2, 3, 4):
        print(f"  no passing CRC in {frames} frames {frame_fail ** frames:.3e}")

    # the computation against the integer rule where hits are countable
    for fraction in (0.35, 0.40, 0.45):
        thresh = round(fraction * 65536)
        hits, trials = simulate(thresh, args.esn0, args.symbols, 400.0, rng)
        expected = false_hit_data(thresh, args.esn0) * trials
        limit = 4.0 * math.sqrt(expected) + 0.1 * expected + 3.0
        ok = abs(hits - expected) <= limit
        failed |= not ok
        print(f"  threshold {fraction:.2f}: {hits} hits in {trials} positions, "
              f"computed {expected:.1f}, {'ok' if ok else 'MISMATCH'}")

    if failed:
        sys.exit("the computed false-hit rate does not match the integer rule")


if __name__ == "__main__":
    main()
