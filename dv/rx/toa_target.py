#!/usr/bin/env python3
"""Add up the seeded ToA runs and check the block's error against the model's, both taken
about one calibration constant per channel that serves every Es/N0 point."""
import argparse
import collections
import math
import pathlib
import sys

import mcrb


def mean(values):
    return sum(values) / len(values)


def rms_about(values, constant):
    return math.sqrt(sum((v - constant) ** 2 for v in values) / len(values))


def standard_error(run_means):
    """Standard error of the mean of independent run means."""
    centre = mean(run_means)
    variance = sum((m - centre) ** 2 for m in run_means) / (len(run_means) - 1)
    return math.sqrt(variance / len(run_means))


def read_results(names, lines):
    """Errors per (Es/N0, channel) in file order, each as (seed, block, model)."""
    results = collections.defaultdict(list)
    ok = True
    for name in names:
        path = pathlib.Path(name)
        if not path.is_file():
            lines.append(f"missing result file {name}")
            ok = False
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            fields = text.split()
            if not fields:
                continue
            try:
                if fields[0] != "toa" or len(fields) != 7:
                    raise ValueError
                seed, channel = int(fields[1]), int(fields[2])
                block, model, esn0 = float(fields[4]), float(fields[5]), float(fields[6])
                if not all(math.isfinite(v) for v in (block, model, esn0)):
                    raise ValueError
            except ValueError:
                lines.append(f"{name}:{number}: unparsed line: {text}")
                ok = False
                continue
            results[(esn0, channel)].append((seed, block, model))
    return results, ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="+")
    parser.add_argument("--points", type=float, nargs=2, default=[10.0, 20.0],
                        help="the two Es/N0 points in dB, lower first")
    parser.add_argument("--channels", type=int, required=True)
    parser.add_argument("--epochs", type=int, required=True, help="measured epochs per channel and point")
    parser.add_argument("--ratio", type=float, required=True)
    parser.add_argument("--sigmas", type=float, default=3.0,
                        help="standard errors allowed between the block's and the model's change of mean")
    parser.add_argument("--rate", type=float, default=2.5e6)
    parser.add_argument("--alpha", type=float, default=0.25)
    parser.add_argument("--report")
    parser.add_argument("--checks", choices=["all", "ratio"], default="all",
                        help="ratio leaves the change-of-mean check out of the outcome")
    args = parser.parse_args()

    lines = []
    results, ok = read_results(args.files, lines)
    low, high = args.points
    channels = range(args.channels)

    # every channel at both points, with the wanted epochs from at least two runs
    complete = True
    for key in sorted(results):
        if key[0] not in args.points or key[1] not in channels:
            lines.append(f"Es/N0 {key[0]} channel {key[1]}: not a measured point or channel")
            ok = False
    for esn0 in args.points:
        for channel in channels:
            rows = results.get((esn0, channel), [])
            runs = {seed for seed, _, _ in rows}
            if len(rows) != args.epochs or len(runs) < 2:
                lines.append(f"Es/N0 {esn0} channel {channel}: {len(rows)} epochs from {len(runs)} runs, "
                             f"{args.epochs} wanted from two or more")
                complete = False
    if not complete:
        ok = False
        lines.append("incomplete results, no figures")
        finish(lines, ok, args.report)
        return 1

    # calibration constant per channel, the mean over both points with equal weight
    constant_block = {}
    constant_model = {}
    for channel in channels:
        constant_block[channel] = mean([mean([b for _, b, _ in results[(p, channel)]]) for p in args.points])
        constant_model[channel] = mean([mean([m for _, _, m in results[(p, channel)]]) for p in args.points])

    lines.append("Errors against the transmitted on-time point, RMS about each channel's constant")
    lines.append(f"{'Es/N0':>6} {'ch':>3} {'epochs':>6} {'block ns':>9} {'model ns':>9} {'ratio':>6} "
                 f"{'block mean':>10} {'model mean':>10} {'block std':>9} {'model std':>9} "
                 f"{'MCRB':>7} {'loop MCRB':>9}")
    pooled = {}
    for esn0 in args.points:
        bound = mcrb.delay_bound_ns(esn0, args.rate, args.alpha, 64)
        loop_bound = mcrb.delay_bound_ns(esn0, args.rate, args.alpha, mcrb.loop_symbols(0.0025))
        block_square = []
        model_square = []
        for channel in channels:
            block = [b for _, b, _ in results[(esn0, channel)]]
            model = [m for _, _, m in results[(esn0, channel)]]
            block_rms = rms_about(block, constant_block[channel])
            model_rms = rms_about(model, constant_model[channel])
            block_square.append(block_rms ** 2)
            model_square.append(model_rms ** 2)
            lines.append(f"{esn0:6.1f} {channel:3d} {len(block):6d} {block_rms:9.4f} {model_rms:9.4f} "
                         f"{block_rms / model_rms:6.3f} {mean(block):10.3f} {mean(model):10.3f} "
                         f"{rms_about(block, mean(block)):9.4f} {rms_about(model, mean(model)):9.4f} "
                         f"{bound:7.3f} {loop_bound:9.3f}")
        pooled_block = math.sqrt(mean(block_square))
        pooled_model = math.sqrt(mean(model_square))
        pooled[esn0] = (pooled_block, pooled_model, bound, loop_bound)

    for esn0 in args.points:
        pooled_block, pooled_model, bound, loop_bound = pooled[esn0]
        ratio = pooled_block / pooled_model
        passed = ratio <= args.ratio
        ok &= passed
        lines.append(f"Es/N0 {esn0:.1f} dB: block {pooled_block:.4f} ns RMS, model {pooled_model:.4f} ns, "
                     f"ratio {ratio:.3f} (limit {args.ratio}) {'pass' if passed else 'FAIL'}, "
                     f"block/MCRB {pooled_block / bound:.2f}, block/loop MCRB {pooled_block / loop_bound:.2f}")

    # change of mean error from the lower to the higher point, block against model
    lines.append(f"Change of mean error from {low:.0f} to {high:.0f} dB, standard error from the run means "
                 f"of block less model")
    lines.append(f"{'ch':>3} {'block ns':>9} {'model ns':>9} {'diff ns':>8} {'std err':>8} {'limit':>7} {'':>4}")
    for channel in channels:
        shift = {}
        errors = {}
        for esn0 in args.points:
            rows = results[(esn0, channel)]
            by_run = collections.defaultdict(list)
            for seed, block, model in rows:
                by_run[seed].append(block - model)
            errors[esn0] = standard_error([mean(values) for values in by_run.values()])
            shift[esn0] = (mean([b for _, b, _ in rows]), mean([m for _, _, m in rows]))
        block_change = shift[high][0] - shift[low][0]
        model_change = shift[high][1] - shift[low][1]
        difference = block_change - model_change
        error = math.sqrt(errors[low] ** 2 + errors[high] ** 2)
        limit = args.sigmas * error
        passed = abs(difference) <= limit
        if args.checks == "all":
            ok &= passed
        lines.append(f"{channel:3d} {block_change:9.3f} {model_change:9.3f} {difference:8.3f} {error:8.3f} "
                     f"{limit:7.3f} {'pass' if passed else 'FAIL'}")

    finish(lines, ok, args.report)
    return 0 if ok else 1


def finish(lines, ok, report):
    text = "\n".join(lines)
    print(text)
    if report:
        pathlib.Path(report).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(report).write_text(text + "\n")
    print(f"{1 if ok else 0} passed, {0 if ok else 1} failed")


if __name__ == "__main__":
    sys.exit(main())
