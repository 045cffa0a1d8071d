#!/usr/bin/env python3
"""Clock offset and cable delay of the two-way exchange against the truth and the models."""
import argparse
import math
import sys

TX_PIN_NS = 108 * 3.0
RX_DELAY_NS = 1489.5


def read_run(path):
    header = None
    rows = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "#":
                if words[1] == "seed":
                    header = dict(zip(words[1::2], words[2::2]))
                continue
            if len(words) != 7:
                raise ValueError(f"{path}: unparsed line {line.strip()!r}")
            rows.append([float(w) for w in words])
    if header is None:
        raise ValueError(f"{path}: no run header")
    return header, rows


def errors(rows, first, second):
    """Offset and delay errors from the stamps of one chain."""
    offset = []
    delay = []
    for row in rows:
        ab = row[first]
        ba = row[second]
        theta = row[5]
        cable = row[6]
        offset.append((ab - ba) / 2.0 - theta)
        delay.append((ab + ba) / 2.0 - TX_PIN_NS - RX_DELAY_NS - cable)
    return offset, delay


def one_way(rows, first, second):
    """Each direction's ToA less the far on-time point, the pin delays, the cable and the
    offset, so that a bias of one carrier shows apart from one common to both."""
    forward = []
    backward = []
    for row in rows:
        forward.append(row[first] - row[5] - TX_PIN_NS - RX_DELAY_NS - row[6])
        backward.append(row[second] + row[5] - TX_PIN_NS - RX_DELAY_NS - row[6])
    return forward, backward


def stats(values, batches):
    """Mean, RMS about zero and the standard error of the mean from batch means, because the
    receivers' loops correlate the errors of neighbouring epochs."""
    count = len(values)
    mean = sum(values) / count
    rms = math.sqrt(sum(v * v for v in values) / count)
    means = [sum(values[first:last]) / (last - first) for first, last in batches]
    spread = math.sqrt(sum((m - mean) ** 2 for m in means) / (len(means) - 1))
    return mean, rms, spread / math.sqrt(len(means))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+")
    parser.add_argument("--epochs", type=int, required=True, help="least epochs over all runs")
    parser.add_argument("--ratio", type=float, default=1.25)
    parser.add_argument("--sigmas", type=float, default=3.0)
    parser.add_argument("--batch", type=int, default=10, help="epochs per batch mean")
    parser.add_argument("--checks", default="ratio,mean",
                        help="ratio, mean (against the truth) and model (against the model's mean)")
    parser.add_argument("--report")
    args = parser.parse_args()
    checks = args.checks.split(",")

    rows = []
    batches = []
    settings = set()
    failures = []
    for path in args.runs:
        try:
            header, run_rows = read_run(path)
        except (OSError, ValueError) as error:
            failures.append(str(error))
            continue
        settings.add((header["esn0"], header["cable"], header["echo"]))
        for first in range(0, len(run_rows) - args.batch + 1, args.batch):
            batches.append((len(rows) + first, len(rows) + first + args.batch))
        rows.extend(run_rows)
    if len(settings) > 1:
        failures.append(f"runs of different settings pooled: {sorted(settings)}")
    if len(rows) < args.epochs:
        failures.append(f"{len(rows)} epochs, at least {args.epochs} expected")

    lines = []
    if len(batches) < 2:
        failures.append(f"{len(batches)} batches of {args.batch} epochs, at least 2 needed")
    else:
        esn0, cable, echo = sorted(settings)[0]
        lines.append(f"Es/N0 {esn0} dB, cable {cable} ns, echo {echo}, {len(rows)} epochs "
                     f"from {len(args.runs)} runs, standard errors from {len(batches)} batch means")
        lines.append(f"{'quantity':<8} {'block mean':>11} {'std err':>8} {'block rms':>10} "
                     f"{'model mean':>11} {'model rms':>10} {'ratio':>7}")
        notes = []
        block = errors(rows, 1, 2)
        model = errors(rows, 3, 4)
        for name, block_values, model_values in (("offset", block[0], model[0]),
                                                 ("delay", block[1], model[1])):
            mean, rms, stderr = stats(block_values, batches)
            model_mean, model_rms, _ = stats(model_values, batches)
            ratio = rms / model_rms
            lines.append(f"{name:<8} {mean:11.4f} {stderr:8.4f} {rms:10.4f} "
                         f"{model_mean:11.4f} {model_rms:10.4f} {ratio:7.3f}")
            difference = [b - m for b, m in zip(block_values, model_values)]
            shift, _, shift_error = stats(difference, batches)
            notes.append(f"{name}: block mean less model mean {shift:.4f} ns, standard error "
                         f"{shift_error:.4f} ns")
            if "model" in checks and abs(shift) > args.sigmas * shift_error:
                failures.append(f"{name}: block mean {shift:.4f} ns from the model's, beyond "
                                f"{args.sigmas} standard errors ({shift_error:.4f} ns)")
            if "ratio" in checks and ratio > args.ratio:
                failures.append(f"{name}: RMS error {rms:.4f} ns is {ratio:.3f} times the "
                                f"model's {model_rms:.4f} ns, at most {args.ratio}")
            if "mean" in checks and abs(mean) > args.sigmas * stderr:
                failures.append(f"{name}: mean error {mean:.4f} ns beyond {args.sigmas} "
                                f"standard errors ({stderr:.4f} ns) of the truth")
        lines.extend(notes)
        for chain, first, second in (("block", 1, 2), ("model", 3, 4)):
            forward, backward = one_way(rows, first, second)
            words = []
            for name, values in (("A to B", forward), ("B to A", backward)):
                mean, rms, stderr = stats(values, batches)
                words.append(f"{name} {mean:.4f} ns (standard error {stderr:.4f}, RMS {rms:.4f})")
            lines.append(f"{chain} one-way errors: " + ", ".join(words))
    lines.extend(f"FAIL: {failure}" for failure in failures)
    text = "\n".join(lines)
    print(text)
    if args.report:
        with open(args.report, "w") as handle:
            handle.write(text + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
