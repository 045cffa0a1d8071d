#!/usr/bin/env python3
"""Add up the seeded ToA runs and check the block's RMS error against the model's."""
import argparse
import collections
import math
import pathlib
import sys

import mcrb


def rms_about_mean(values):
    mean = sum(values) / len(values)
    return math.sqrt(sum((v - mean) ** 2 for v in values) / len(values)), mean


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="+")
    parser.add_argument("--epochs", type=int, required=True, help="measured epochs per channel and point")
    parser.add_argument("--ratio", type=float, required=True)
    parser.add_argument("--rate", type=float, default=2.5e6)
    parser.add_argument("--alpha", type=float, default=0.25)
    parser.add_argument("--report")
    args = parser.parse_args()

    ok = True
    lines = []
    block = collections.defaultdict(list)
    model = collections.defaultdict(list)
    for name in args.files:
        path = pathlib.Path(name)
        if not path.exists():
            lines.append(f"missing result file {name}")
            ok = False
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            fields = text.split()
            if not fields:
                continue
            if fields[0] != "toa" or len(fields) != 7:
                lines.append(f"{name}:{number}: unparsed line: {text}")
                ok = False
                continue
            channel = int(fields[2])
            esn0 = float(fields[6])
            block[(esn0, channel)].append(float(fields[4]))
            model[(esn0, channel)].append(float(fields[5]))

    points = sorted({key[0] for key in block})
    if not points:
        lines.append("no ToA results")
        ok = False
    header = f"{'Es/N0':>6} {'ch':>3} {'epochs':>6} {'block ns':>9} {'model ns':>9} {'ratio':>6} " \
             f"{'bias diff':>9} {'MCRB':>7} {'loop MCRB':>9}"
    lines.append(header)
    for esn0 in points:
        bound = mcrb.delay_bound_ns(esn0, args.rate, args.alpha, 64)
        loop_bound = mcrb.delay_bound_ns(esn0, args.rate, args.alpha, mcrb.loop_symbols(0.0025))
        block_var = []
        model_var = []
        for channel in sorted(c for (p, c) in block if p == esn0):
            values = block[(esn0, channel)]
            reference = model[(esn0, channel)]
            if len(values) < args.epochs:
                lines.append(f"Es/N0 {esn0} channel {channel}: {len(values)} epochs, {args.epochs} wanted")
                ok = False
            if len(values) < 2:
                ok = False
                continue
            block_rms, block_mean = rms_about_mean(values)
            model_rms, model_mean = rms_about_mean(reference)
            block_var.append(block_rms ** 2)
            model_var.append(model_rms ** 2)
            lines.append(f"{esn0:6.1f} {channel:3d} {len(values):6d} {block_rms:9.4f} {model_rms:9.4f} "
                         f"{block_rms / model_rms:6.3f} {block_mean - model_mean:9.3f} {bound:7.3f} "
                         f"{loop_bound:9.3f}")
        if not block_var:
            ok = False
            continue
        pooled_block = math.sqrt(sum(block_var) / len(block_var))
        pooled_model = math.sqrt(sum(model_var) / len(model_var))
        ratio = pooled_block / pooled_model
        passed = ratio <= args.ratio
        ok &= passed
        lines.append(f"Es/N0 {esn0:.1f} dB: block {pooled_block:.4f} ns RMS, model {pooled_model:.4f} ns, "
                     f"ratio {ratio:.3f} (limit {args.ratio}) {'pass' if passed else 'FAIL'}; "
                     f"block/MCRB {pooled_block / bound:.2f}, block/loop MCRB {pooled_block / loop_bound:.2f}")

    text = "\n".join(lines)
    print(text)
    if args.report:
        pathlib.Path(args.report).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(args.report).write_text(text + "\n")
    print(f"{1 if ok else 0} passed, {0 if ok else 1} failed")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
