#!/usr/bin/env python3
"""Modified Cramer-Rao bound on epoch time of arrival for RRC-shaped BPSK."""
import argparse
import math

import numpy as np
from scipy import integrate


def raised_cosine_power(f, alpha):
    """|G(f)|^2 of a unit-rate root-raised-cosine pulse (a raised-cosine spectrum)."""
    f = abs(f)
    low = (1.0 - alpha) / 2.0
    high = (1.0 + alpha) / 2.0
    if f <= low:
        return 1.0
    if f >= high:
        return 0.0
    return 0.5 * (1.0 + math.cos(math.pi / alpha * (f - low)))


def rms_bandwidth_squared(alpha):
    """Normalized mean-square bandwidth xi, in units of the symbol rate squared."""
    edge = (1.0 + alpha) / 2.0
    points = [(1.0 - alpha) / 2.0]
    num = integrate.quad(lambda f: f * f * raised_cosine_power(f, alpha), 0.0, edge, points=points)[0]
    den = integrate.quad(lambda f: raised_cosine_power(f, alpha), 0.0, edge, points=points)[0]
    return num / den


def delay_bound_ns(esn0_db, symbol_rate, alpha, symbols):
    """Standard deviation bound of a delay common to all symbols, data known."""
    esn0 = 10.0 ** (esn0_db / 10.0)
    xi = rms_bandwidth_squared(alpha)
    return 1.0e9 / symbol_rate / math.sqrt(8.0 * math.pi ** 2 * xi * symbols * esn0)


def loop_symbols(noise_bandwidth):
    """Symbols a tracking loop of one-sided noise bandwidth BL T averages over, 1 / (2 BL T)."""
    return 1.0 / (2.0 * noise_bandwidth)


def intercept_factor(symbols):
    """Standard deviation of a line fit's intercept at its first point over that of the mean."""
    k = np.arange(symbols, dtype=float)
    sxx = np.sum(k * k)
    sx = np.sum(k)
    var_intercept = sxx / (symbols * sxx - sx * sx)
    return math.sqrt(var_intercept * symbols)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--esn0", type=float, nargs="+", default=[10.0, 20.0])
    parser.add_argument("--rate", type=float, default=2.5e6)
    parser.add_argument("--alpha", type=float, default=0.25)
    parser.add_argument("--symbols", type=int, default=64)
    parser.add_argument("--loop-bandwidth", type=float, default=0.0025,
                        help="timing loop noise bandwidth in tracking, times the symbol period")
    args = parser.parse_args()

    xi = rms_bandwidth_squared(args.alpha)
    closed = 1.0 / 12.0 + args.alpha ** 2 * (0.25 - 2.0 / math.pi ** 2)
    if abs(xi - closed) > 1e-6:
        raise SystemExit(f"xi {xi:.8f} disagrees with the closed form {closed:.8f}")
    print(f"xi {xi:.6f}, line-fit intercept factor {intercept_factor(args.symbols):.4f}")
    for esn0 in args.esn0:
        bound = delay_bound_ns(esn0, args.rate, args.alpha, args.symbols)
        loop = delay_bound_ns(esn0, args.rate, args.alpha, loop_symbols(args.loop_bandwidth))
        print(f"Es/N0 {esn0:5.1f} dB: MCRB {bound:.4f} ns over {args.symbols} symbols, "
              f"{bound * intercept_factor(args.symbols):.4f} ns for the line fit's intercept, "
              f"{loop:.4f} ns over the timing loop's {loop_symbols(args.loop_bandwidth):.0f} symbols")


if __name__ == "__main__":
    main()
