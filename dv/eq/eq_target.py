#!/usr/bin/env python3
"""Equalizer targets at the top level, from the result lines of the receive runs: echo
removal and the bias of echoes outside the delay range from the ToA runs, no harm from the
paired runs without an echo, and convergence from the estimate read over the bus, each
against the truth of the stimulus and against the reference model."""
import argparse
import cmath
import collections
import math
import pathlib
import sys

import numpy as np

from eq_taps import CompositePulse, pulse_table, table_read

LAG_MIN = -3
LAG_MAX = 15
WINDOW = 3.0
TRUTH_LAGS = 64
DELAY_LOW = 1.0
DELAY_HIGH = 12.5

# the fields of every kind of result line, after the kind itself
FIELDS = {
    # seed channel rate alpha delay phase esn0 epoch state block_error model_error
    "eqtoa": 11,
    # seed pair rate alpha esn0 epoch off_error on_error off_model on_model
    "eqharm": 10,
    # seed channel rate alpha esn0 polls tracked adapted
    "eqnotrack": 8,
    # seed channel rate alpha delay phase esn0 level adapted state gain_re gain_im delay amp
    # model_state model_gain_re model_gain_im model_delay model_amp
    "eqconv": 19,
}


def mean(values):
    return sum(values) / len(values)


def rms(values):
    return math.sqrt(mean([v * v for v in values]))


def batch_error(by_run, batch):
    """Standard error of the mean from batch means, batches never spanning two runs."""
    batch_means = []
    for values in by_run.values():
        batch_means += [mean(values[i:i + batch]) for i in range(0, len(values) - batch + 1, batch)]
    if len(batch_means) < 2:
        return float("nan")
    centre = mean(batch_means)
    return math.sqrt(sum((m - centre) ** 2 for m in batch_means) /
                     (len(batch_means) - 1) / len(batch_means))


def read_lines(names, lines):
    """Rows by kind; a missing file, a line of an unknown kind or a bad field fails."""
    rows = collections.defaultdict(list)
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
                if fields[0] not in FIELDS or len(fields) != FIELDS[fields[0]] + 1:
                    raise ValueError
                values = [float(f) for f in fields[1:]]
                if not all(math.isfinite(v) for v in values):
                    raise ValueError
            except ValueError:
                lines.append(f"{name}:{number}: unparsed line: {text}")
                ok = False
                continue
            rows[fields[0]].append(values)
    return rows, ok


def finish(lines, ok, report):
    text = "\n".join(lines)
    print(text)
    if report:
        pathlib.Path(report).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(report).write_text(text + "\n")
    print(f"{1 if ok else 0} passed, {0 if ok else 1} failed")
    return 0 if ok else 1


def toa_cases(rows):
    cases = collections.defaultdict(list)
    for seed, channel, rate, alpha, delay, phase, esn0, epoch, state, block, model in rows:
        key = (rate, alpha, round(delay, 2), int(phase), esn0)
        cases[key].append((seed, channel, epoch, state, block, model))
    return cases


def toa_summary(rows, batch):
    rows = sorted(rows)
    block = [r[4] for r in rows]
    model = [r[5] for r in rows]
    by_run = collections.defaultdict(list)
    for seed, channel, _, _, value, _ in rows:
        by_run[(seed, channel)].append(value)
    error = batch_error(by_run, batch)
    tracked = sum(1 for r in rows if int(r[3]) >= 2)
    return block, model, error, tracked


def wanted_cases(args):
    return {(rate, alpha, round(delay, 2), phase, esn0)
            for rate, alpha, delay in args.case for phase in range(4) for esn0 in args.points}


def echo_removal(args):
    lines = []
    rows, ok = read_lines(args.files, lines)
    cases = toa_cases(rows["eqtoa"])
    for key in sorted(wanted_cases(args) - set(cases)):
        lines.append(f"no ToA of rate {key[0]:.0f} roll-off {key[1]} delay {key[2]} "
                     f"phase {90 * key[3]} at {key[4]} dB")
        ok = False
    lines.append("ToA error against the direct wave's on-time point, after the settle count")
    lines.append(f"{'rate':>8} {'alpha':>5} {'delay':>6} {'phase':>5} {'Es/N0':>5} {'epochs':>6} "
                 f"{'tracked':>7} {'block mean':>10} {'model mean':>10} {'limit':>6} "
                 f"{'block RMS':>9} {'model RMS':>9} {'ratio':>6}")
    for key in sorted(cases):
        block, model, error, tracked = toa_summary(cases[key], args.batch)
        if len(block) < args.epochs or not math.isfinite(error):
            lines.append(f"{key}: {len(block)} epochs, {args.epochs} wanted")
            ok = False
            continue
        limit = max(3.0 * error, args.floor)
        ratio = rms(block) / rms(model)
        passed = abs(mean(block)) <= limit and ratio <= args.ratio
        ok &= passed
        lines.append(f"{key[0]:8.0f} {key[1]:5.2f} {key[2]:6.2f} {90 * key[3]:5d} {key[4]:5.1f} "
                     f"{len(block):6d} {tracked:7d} {mean(block):10.3f} {mean(model):10.3f} "
                     f"{limit:6.3f} {rms(block):9.3f} {rms(model):9.3f} {ratio:6.3f} "
                     f"{'pass' if passed else 'FAIL'}")
    return finish(lines, ok, args.report)


def outside_bias(args):
    """Echoes outside the delay range: the mean error against the stated bias of the echo left
    on the path, or, where the channel tracked, no worse than that bias."""
    lines = []
    rows, ok = read_lines(args.files, lines)
    cases = toa_cases(rows["eqtoa"])
    stated = {(r, a, round(d, 2), p): b for r, a, d, p, b in args.bias}
    for key in sorted(wanted_cases(args) - set(cases)):
        lines.append(f"no ToA of rate {key[0]:.0f} roll-off {key[1]} delay {key[2]} "
                     f"phase {90 * key[3]} at {key[4]} dB")
        ok = False
    lines.append("ToA error of echoes outside the delay range against the stated bias")
    lines.append(f"{'rate':>8} {'alpha':>5} {'delay':>6} {'phase':>5} {'Es/N0':>5} {'epochs':>6} "
                 f"{'tracked':>7} {'stated':>7} {'block mean':>10} {'model mean':>10} "
                 f"{'limit':>6} {'ratio':>6}")
    for key in sorted(cases):
        block, model, error, tracked = toa_summary(cases[key], args.batch)
        bias = stated.get(key[:4])
        if bias is None:
            lines.append(f"{key}: no stated bias")
            ok = False
            continue
        if len(block) < args.epochs or not math.isfinite(error):
            lines.append(f"{key}: {len(block)} epochs, {args.epochs} wanted")
            ok = False
            continue
        limit = max(3.0 * error, args.floor)
        ratio = rms(block) / rms(model)
        near = abs(mean(block) - bias) <= limit
        no_worse = tracked > 0 and abs(mean(block)) <= abs(bias) + limit
        passed = (near or no_worse) and ratio <= args.ratio
        ok &= passed
        lines.append(f"{key[0]:8.0f} {key[1]:5.2f} {key[2]:6.2f} {90 * key[3]:5d} {key[4]:5.1f} "
                     f"{len(block):6d} {tracked:7d} {bias:7.3f} {mean(block):10.3f} "
                     f"{mean(model):10.3f} {limit:6.3f} {ratio:6.3f} {'pass' if passed else 'FAIL'}")
    return finish(lines, ok, args.report)


def no_harm(args):
    lines = []
    rows, ok = read_lines(args.files, lines)
    points = collections.defaultdict(list)
    for seed, pair, rate, alpha, esn0, epoch, off, on, off_model, on_model in rows["eqharm"]:
        points[(rate, alpha, esn0)].append((seed, pair, epoch, off, on, off_model, on_model))
    searches = collections.defaultdict(list)
    for seed, channel, rate, alpha, esn0, polls, tracked, adapted in rows["eqnotrack"]:
        searches[(rate, alpha, esn0)].append((seed, channel, polls, tracked, adapted))
    lines.append("ToA error against the on-time point, the same carrier with the equalizer off "
                 "and adapting from a clear")
    lines.append(f"{'rate':>8} {'alpha':>5} {'Es/N0':>5} {'symbols':>7} {'off RMS':>8} "
                 f"{'on RMS':>8} {'ratio':>6} {'moved':>7} {'3 SE':>6} {'model ratio':>11} "
                 f"{'polls':>6} {'tracked':>7}")
    if not points:
        lines.append("no no-harm result")
        ok = False
    for key in sorted(set(points) | set(searches)):
        rate, alpha, esn0 = key
        rows_here = sorted(points.get(key, []))
        states = searches.get(key, [])
        symbols = len(rows_here) * args.epoch_len
        polls = int(sum(s[2] for s in states))
        tracked = int(sum(s[3] for s in states))
        if symbols < args.symbols or not states or polls == 0:
            lines.append(f"{rate:.0f} Bd, roll-off {alpha}, {esn0} dB: {symbols} adapted symbols "
                         f"measured ({args.symbols} wanted), {polls} echo-state reads")
            ok = False
            continue
        off = [r[3] for r in rows_here]
        on = [r[4] for r in rows_here]
        model_ratio = rms([r[6] for r in rows_here]) / rms([r[5] for r in rows_here])
        by_run = collections.defaultdict(list)
        for seed, pair, _, a, b, _, _ in rows_here:
            by_run[(seed, pair)].append(b - a)
        error = batch_error(by_run, args.batch)
        moved = mean(on) - mean(off)
        passed = (rms(on) <= args.ratio * rms(off) and abs(moved) < 3.0 * error and tracked == 0)
        ok &= passed
        lines.append(f"{rate:8.0f} {alpha:5.2f} {esn0:5.1f} {symbols:7d} {rms(off):8.3f} "
                     f"{rms(on):8.3f} {rms(on) / rms(off):6.3f} {moved:7.3f} {3.0 * error:6.3f} "
                     f"{model_ratio:11.3f} {polls:6d} {tracked:7d} {'pass' if passed else 'FAIL'}")
    for rate, alpha, esn0 in args.require:
        if (rate, alpha, esn0) not in points:
            lines.append(f"no result at {rate:.0f} Bd, roll-off {alpha}, {esn0} dB")
            ok = False
    return finish(lines, ok, args.report)


class EchoPath:
    """The echo on the equalized path of one channel: the true echo through the composite
    pulse at every lag, and the taps that an estimate forms from the recommended table."""

    def __init__(self, rate, alpha):
        self.pulse = CompositePulse(rate, alpha)
        self.values, self.slopes, _, _ = pulse_table(rate, alpha)
        self.truth_lags = np.arange(-TRUTH_LAGS, TRUTH_LAGS + 1)

    def truth(self, gain, delay):
        return [gain * self.pulse(self.truth_lags + 0.5 * p - delay) for p in (0, 1)]

    def taps(self, gain, delay):
        delay = min(max(delay, DELAY_LOW), DELAY_HIGH)
        rows = []
        for p in (0, 1):
            row = np.zeros(self.truth_lags.size, dtype=complex)
            for j in range(LAG_MIN, LAG_MAX + 1):
                t = j + 0.5 * p - delay
                if t <= WINDOW:
                    value, _ = table_read(self.values, self.slopes, t)
                    row[j + TRUTH_LAGS] = gain * float(value)
            rows.append(row)
        return rows

    def residual_db(self, true_gain, true_delay, gain, delay):
        echo = self.truth(true_gain, true_delay)
        left = 0.0
        power = 0.0
        for e, h in zip(echo, self.taps(gain, delay)):
            left += np.sum(np.abs(e - h) ** 2)
            power += np.sum(np.abs(e) ** 2)
        return 10.0 * math.log10(max(left / power, 1.0e-30))


def convergence(args):
    lines = []
    rows, ok = read_lines(args.files, lines)
    limits = {esn0: (gain, delay) for esn0, gain, delay in args.distance}
    paths = {}
    counted = collections.Counter()
    if not rows["eqconv"]:
        lines.append("no estimate read")
        ok = False
    lines.append("Estimate from a clear at the adapted count, against the true echo (gain relative "
                 "to the direct wave, its distance relative to the echo, residual in dB of the echo)")
    lines.append(f"{'rate':>8} {'alpha':>5} {'delay':>6} {'phase':>5} {'Es/N0':>5} {'level':>5} "
                 f"{'adapted':>7} {'state':>5} {'gain':>14} {'est delay':>9} {'gain off':>8} "
                 f"{'delay off':>9} {'residual':>8} {'model':>6}")
    for row in sorted(rows["eqconv"]):
        (seed, channel, rate, alpha, delay, phase, esn0, level, adapted, state, gain_re, gain_im,
         est_delay, amp, model_state, model_re, model_im, model_delay, model_amp) = row
        if (rate, alpha) not in paths:
            paths[(rate, alpha)] = EchoPath(rate, alpha)
        path = paths[(rate, alpha)]
        truth = args.echo * cmath.exp(1j * math.pi / 2.0 * phase)
        if amp <= 0.0 or model_amp <= 0.0:
            lines.append(f"seed {seed:.0f} channel {channel:.0f}: amplitude {amp} (model "
                         f"{model_amp}) leaves no relative gain")
            ok = False
            continue
        gain = complex(gain_re, gain_im) / amp
        model_gain = complex(model_re, model_im) / model_amp
        residual = path.residual_db(truth, delay, gain, est_delay)
        model_residual = path.residual_db(truth, delay, model_gain, model_delay)
        gain_off = abs(gain - truth) / abs(truth)
        delay_off = abs(est_delay - delay)
        if esn0 not in limits:
            lines.append(f"no stated distance at {esn0} dB")
            ok = False
            continue
        gain_limit, delay_limit = limits[esn0]
        passed = (int(state) == 2 and adapted <= args.symbols and residual <= args.residual and
                  gain_off <= gain_limit and delay_off <= delay_limit)
        ok &= passed
        counted[(esn0, level)] += 1
        lines.append(f"{rate:8.0f} {alpha:5.2f} {delay:6.3f} {90 * int(phase):5d} {esn0:5.1f} "
                     f"{level:5.0f} {adapted:7.0f} {int(state):5d} "
                     f"{gain.real:+7.4f}{gain.imag:+7.4f}j {est_delay:9.4f} {gain_off:8.4f} "
                     f"{delay_off:9.4f} {residual:8.1f} {model_residual:6.1f} "
                     f"{'pass' if passed else 'FAIL'}")
        if int(model_state) != int(state):
            lines.append(f"  model's echo state {int(model_state)}")
    for esn0 in args.points:
        for level in args.levels:
            if counted[(esn0, level)] < args.cases:
                lines.append(f"{esn0} dB at level {level} dB: {counted[(esn0, level)]} channels, "
                             f"{args.cases} wanted")
                ok = False
    lines.append(f"Limits: echo state tracking, at most {args.symbols:.0f} adapted symbols, "
                 f"residual at most {args.residual} dB, gain and delay within the distances "
                 + ", ".join(f"{g} of the echo and {d} symbols at {e:g} dB" for e, g, d in args.distance)
                 + ".")
    return finish(lines, ok, args.report)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    def case(text):
        rate, alpha, delay = text.split(":")
        return float(rate), float(alpha), float(delay)

    def bias(text):
        rate, alpha, delay, phase, value = text.split(":")
        return float(rate), float(alpha), float(delay), int(phase), float(value)

    def point(text):
        rate, alpha, esn0 = text.split(":")
        return float(rate), float(alpha), float(esn0)

    def distance(text):
        esn0, gain, delay = text.split(":")
        return float(esn0), float(gain), float(delay)

    def toa_options(sub):
        sub.add_argument("files", nargs="+")
        sub.add_argument("--case", type=case, action="append", required=True,
                         help="rate:roll-off:delay in symbols, four phases each")
        sub.add_argument("--points", type=float, nargs="+", default=[10.0, 20.0])
        sub.add_argument("--epochs", type=int, required=True, help="least epochs per case")
        sub.add_argument("--ratio", type=float, default=1.25)
        sub.add_argument("--floor", type=float, default=0.05, help="least mean limit in ns")
        sub.add_argument("--batch", type=int, default=5)
        sub.add_argument("--report")

    removal = commands.add_parser("echo", help="echo removal from the ToA runs")
    toa_options(removal)
    removal.set_defaults(run=echo_removal)

    outside = commands.add_parser("outside", help="echoes outside the delay range")
    toa_options(outside)
    outside.add_argument("--bias", type=bias, action="append", default=[],
                         help="rate:roll-off:delay:phase index:stated bias in ns")
    outside.set_defaults(run=outside_bias)

    harm = commands.add_parser("harm", help="no harm without an echo")
    harm.add_argument("files", nargs="+")
    harm.add_argument("--symbols", type=int, default=40000)
    harm.add_argument("--epoch-len", type=int, default=250)
    harm.add_argument("--ratio", type=float, default=1.1)
    harm.add_argument("--batch", type=int, default=5)
    harm.add_argument("--require", type=point, action="append", default=[],
                      help="rate:roll-off:Es/N0 that must be present")
    harm.add_argument("--report")
    harm.set_defaults(run=no_harm)

    converge = commands.add_parser("converge", help="convergence of the estimate from a clear")
    converge.add_argument("files", nargs="+")
    converge.add_argument("--echo", type=float, default=0.1)
    converge.add_argument("--points", type=float, nargs="+", default=[6.0, 10.0, 20.0])
    converge.add_argument("--levels", type=float, nargs="+", default=[0.0, -20.0])
    converge.add_argument("--cases", type=int, default=8, help="channels wanted per point and level")
    converge.add_argument("--symbols", type=float, default=5000.0)
    converge.add_argument("--residual", type=float, default=-20.0)
    converge.add_argument("--distance", type=distance, action="append", default=[],
                          help="Es/N0:gain distance relative to the echo:delay distance in symbols")
    converge.add_argument("--report")
    converge.set_defaults(run=convergence)

    args = parser.parse_args()
    return args.run(args)


if __name__ == "__main__":
    sys.exit(main())
