#!/usr/bin/env python3
"""Compare the interpolants dumped by the loop testbench with the bit-exact model."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import sweep_loops  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    args = parser.parse_args()
    rows = np.loadtxt(args.dump, dtype=np.int64, ndmin=2)
    if rows.shape[0] == 0 or rows.shape[1] != 11:
        print("no interpolants in the dump")
        return 1
    mu = rows[:, 0]
    widths = (sweep_loops.CHOSEN["guard_w"], sweep_loops.CHOSEN["sixth_w"],
              sweep_loops.CHOSEN["mu_w"])
    model_re = sweep_loops.farrow_fixed(rows[:, 1:5].T, mu, *widths)
    model_im = sweep_loops.farrow_fixed(rows[:, 5:9].T, mu, *widths)
    bad = (model_re != rows[:, 9]) | (model_im != rows[:, 10])
    for index in np.flatnonzero(bad)[:5]:
        print(f"mismatch at line {index + 1}: rtl {rows[index, 9]} {rows[index, 10]}, "
              f"model {model_re[index]} {model_im[index]}")
    failed = int(np.count_nonzero(bad))
    print(f"{rows.shape[0] - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
