#!/usr/bin/env python3
import argparse
import sys

# the integrator's share of the step after settling, and local time against the master
TAKE_UP_TOLERANCE = 0.05
MEAN_MOVE_NS = 2.0
EPOCH_MOVE_NS = 5.0


def read_dump(path):
    with open(path) as handle:
        words = handle.readline().split()
        header = dict(zip(words[0::2], words[1::2]))
        rows = {}
        for line in handle:
            epoch, integ, error = line.split()
            rows[int(epoch)] = (float(integ), float(error))
    return header, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("still")
    parser.add_argument("step")
    args = parser.parse_args()

    still_header, still = read_dump(args.still)
    step_header, step = read_dump(args.step)
    failures = []
    for key in ("step", "settle", "window", "lsb"):
        if still_header.get(key) != step_header.get(key):
            failures.append(f"dumps disagree on {key}")
    if float(still_header["ratio"]) != 0.0 or float(step_header["ratio"]) == 0.0:
        failures.append("the first dump must be the run without the step, the second the run with it")
    if sorted(still) != sorted(step) or not still:
        failures.append("the dumps hold different epochs")
    if failures:
        for failure in failures:
            print("FAIL", failure)
        return 1

    step_epoch = int(step_header["step"])
    settled = step_epoch + int(step_header["settle"])
    lsb = float(step_header["lsb"])
    epochs = sorted(step)

    # the runs share their noise up to the step
    before = [e for e in epochs if e <= step_epoch]
    same = all(still[e] == step[e] for e in before)
    print(f"epochs {epochs[0]} to {step_epoch} identical in both runs: {same}")
    if not same:
        failures.append("the runs differ before the step, so they do not share their noise")

    # step response of the integrator, in steps
    for e in epochs:
        if e >= step_epoch and (e - step_epoch) % 250 == 0:
            share = (step[e][0] - still[e][0]) / lsb
            move = step[e][1] - still[e][1]
            print(f"epoch {e}: integrator {share:.4f} of the step, local time moved {move:.4f} ns")

    window = [e for e in epochs if e >= settled]
    if not window:
        failures.append("no epoch after settling")
    else:
        share = sum(step[e][0] - still[e][0] for e in window) / len(window) / lsb
        print(f"integrator over epochs {window[0]} to {window[-1]}: {share:.4f} of the step")
        if abs(share - 1.0) > TAKE_UP_TOLERANCE:
            failures.append(f"integrator took up {share:.4f} of the step, 1 +- {TAKE_UP_TOLERANCE} expected")

        still_mean = sum(still[e][1] for e in window) / len(window)
        step_mean = sum(step[e][1] for e in window) / len(window)
        worst = max(abs(step[e][1] - still_mean) for e in window)
        largest_move = max(abs(step[e][1] - still[e][1]) for e in window)
        print(f"local time less master time after settling: {step_mean:.4f} ns with the step, "
              f"{still_mean:.4f} ns without, worst epoch {worst:.4f} ns off, "
              f"largest move of one epoch {largest_move:.4f} ns")
        if abs(step_mean - still_mean) > MEAN_MOVE_NS:
            failures.append(f"mean local time moved {step_mean - still_mean:.4f} ns, at most {MEAN_MOVE_NS} ns")
        if worst > EPOCH_MOVE_NS:
            failures.append(f"an epoch after settling {worst:.4f} ns off, at most {EPOCH_MOVE_NS} ns")

    for failure in failures:
        print("FAIL", failure)
    print("step response", "failed" if failures else "passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
