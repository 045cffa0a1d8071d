#!/usr/bin/env python3
"""Equalizer targets at the top level: echo removal and no harm from the ToA runs, and
convergence from the taps read over the bus, each against the channel's truth."""
import argparse
import collections
import math
import pathlib
import sys

import numpy as np

from eq_taps import rrc

BIN_RATE = 1.0e9 / 3.0 / 16.0
ROLL_OFF = 0.25
TX_SPAN = 8
MF_TAPS = 33
MF_CENTER = 16
FIRST_TAP = 3
TAPS = 24
LOOK_AHEAD = 3
TAP_FRACTION = 2.0 ** 12
PULSE_FRACTION = 2.0 ** 14
WINDOW = 64

# recommended constants of roll-off 0.25 by symbol rate, p_1 .. p_3 and q_-2 .. q_3 as the
# registers hold them
RECOMMENDED = {
    1.25e6: ((0x078F, 0xFFBD, 0xFFA2), (0x028F, 0xFA0B, 0x2B47, 0x2B47, 0xFA0B, 0x028F)),
    2.5e6: ((0x00D5, 0xFCF3, 0x005A), (0x0341, 0xF320, 0x28BE, 0x28BE, 0xF320, 0x0341)),
    5.0e6: ((0x0009, 0xFFF9, 0x0004), (0x05A6, 0xF411, 0x2831, 0x2831, 0xF411, 0x05A6)),
}


def signed16(word):
    return word - 0x10000 if word & 0x8000 else word


class Channel:
    """One echo on the composite pulse of the transmitter's truncated RRC and the 33-tap
    matched filter, with every half-symbol quantity a row over decisions d_j."""

    def __init__(self, symbol_rate, echo, delay_symbols, echo_phase, timing=0.0):
        self.samples_per_symbol = BIN_RATE / symbol_rate
        offsets = (np.arange(MF_TAPS) - MF_CENTER) / self.samples_per_symbol
        self.filter = rrc(offsets, ROLL_OFF)
        self.offsets = offsets
        self.scale = 1.0
        self.scale = 1.0 / self.pulse(0.0)[0]
        self.echo = echo * np.exp(1j * echo_phase)
        self.delay = delay_symbols
        self.timing = timing
        isi_words, pulse_words = RECOMMENDED[symbol_rate]
        self.p = np.array([signed16(w) for w in isi_words]) / PULSE_FRACTION
        self.q = np.array([signed16(w) for w in pulse_words]) / PULSE_FRACTION
        self.q_index = np.arange(-(LOOK_AHEAD - 1), LOOK_AHEAD + 1)
        self.j = np.arange(-WINDOW, WINDOW + 1)

    def pulse(self, t):
        t = np.atleast_1d(np.asarray(t, dtype=float))
        u = t[:, None] - self.offsets[None, :]
        values = rrc(u.ravel(), ROLL_OFF).reshape(u.shape)
        values[np.abs(u) > TX_SPAN] = 0.0
        return values @ self.filter * self.scale

    def direct(self, k):
        return self.pulse(0.5 * k + self.timing - self.j).astype(complex)

    def reflected(self, k):
        return self.echo * self.pulse(0.5 * k + self.timing - self.j - self.delay)

    def regressor(self, k):
        row = np.zeros(self.j.size, dtype=complex)
        n, phase = divmod(k, 2)
        if phase == 0:
            row[WINDOW + n] = 1.0
        else:
            row[WINDOW + n + self.q_index] += self.q
        return row

    def reference(self, k):
        n, phase = divmod(k, 2)
        if phase == 1:
            return self.regressor(k)
        row = np.zeros(self.j.size, dtype=complex)
        row[WINDOW + n] = 1.0
        for m, value in enumerate(self.p, 1):
            row[WINDOW + n + m] += value
            if m < len(self.p):
                row[WINDOW + n - m] += value
        return row

    def regressors(self, k):
        return np.array([self.regressor(k - i) for i in range(FIRST_TAP, FIRST_TAP + TAPS)])

    def correlation(self):
        rows = [self.regressors(k) for k in (0, 1)]
        return sum(np.conj(r) @ r.T for r in rows).real / 2.0

    def minimum_error_taps(self, rounds=8):
        """Taps that minimise E|y - A r|^2 over both phases, with A the on-time mean of Re(y d)."""
        rows = [self.regressors(k) for k in (0, 1)]
        signals = [self.direct(k) + self.reflected(k) for k in (0, 1)]
        correlation = self.correlation()
        amplitude = 1.0
        taps = np.zeros(TAPS, dtype=complex)
        for _ in range(rounds):
            cross = sum(np.conj(r) @ (x - amplitude * self.reference(k))
                        for k, r, x in zip((0, 1), rows, signals)) / 2.0
            taps = np.linalg.solve(correlation, cross)
            amplitude = (signals[0] - taps @ rows[0])[WINDOW].real
        return taps, amplitude

    def baseline_taps(self):
        """Taps of the same channel without the echo. The reference leaves out the direct
        wave's term three symbols behind and everything beyond the look-ahead, so the taps
        also take these tails, and they are not part of the echo."""
        echo, self.echo = self.echo, 0.0
        taps, _ = self.minimum_error_taps()
        self.echo = echo
        return taps

    def residual_db(self, taps, baseline):
        """Echo power left on the equalized path, relative to the echo."""
        left = 0.0
        echo = 0.0
        for k in (0, 1):
            reflected = self.reflected(k)
            left += np.sum(np.abs(reflected - (taps - baseline) @ self.regressors(k)) ** 2)
            echo += np.sum(np.abs(reflected) ** 2)
        return 10.0 * math.log10(max(left / echo, 1.0e-30))

    def distance_db(self, taps, reference):
        """Power of the tap difference on the regressors, relative to the echo."""
        difference = taps - reference
        power = np.real(np.conj(difference) @ self.correlation() @ difference)
        echo = sum(np.sum(np.abs(self.reflected(k)) ** 2) for k in (0, 1)) / 2.0
        return 10.0 * math.log10(max(power / echo, 1.0e-30))


def mean_taps(channel, target, step, outputs):
    """Mean taps after this many outputs of adaptation from zero towards the target taps."""
    values, vectors = np.linalg.eigh(channel.correlation())
    decay = (1.0 - 2.0 ** -step * values) ** outputs
    return vectors @ ((1.0 - decay) * (vectors.conj().T @ target))


def tap_noise(channel, step, esn0_db, window):
    """Power on the regressors of the LMS tap noise of taps averaged over a window of
    outputs, relative to the echo."""
    mu = 2.0 ** -step
    values = np.linalg.eigvalsh(channel.correlation())
    noise = 10.0 ** (-esn0_db / 10.0)
    spread = 0.0
    lags = np.arange(1, window)
    for lam in values:
        rho = 1.0 - mu * lam
        variance = mu * noise / (2.0 - mu * lam)
        shrink = (window + 2.0 * np.sum((window - lags) * rho ** lags)) / window ** 2
        spread += lam * variance * shrink
    echo = sum(np.sum(np.abs(channel.reflected(k)) ** 2) for k in (0, 1)) / 2.0
    return spread / echo


class Judgement:
    """Taps of one channel after a number of adapted outputs, against the truth. The taps
    also take the direct wave's post-cursor tails, along directions of the regressors that
    converge far more slowly than the echo's, so the echo's part of the taps is taken as the
    taps less the mean trajectory of the channel's taps without the echo."""

    def __init__(self, channel, step, esn0_db, outputs, window):
        self.channel = channel
        self.reference, _ = channel.minimum_error_taps()
        self.baseline = channel.baseline_taps()
        middle = outputs - window / 2.0
        self.mean = mean_taps(channel, self.reference, step, middle)
        self.direct = mean_taps(channel, self.baseline, step, middle)
        self.floor = channel.residual_db(self.reference, self.baseline)
        self.noise = tap_noise(channel, step, esn0_db, window)
        self.expected = 10.0 * math.log10(10.0 ** (channel.residual_db(self.mean, self.direct) / 10.0)
                                          + self.noise)

    def residual_db(self, taps):
        return self.channel.residual_db(taps, self.direct)

    def distance_db(self, taps):
        return self.channel.distance_db(taps, self.mean)


def mean(values):
    return sum(values) / len(values)


def batch_error(by_run, batch):
    """Standard error of the mean from batch means, batches never spanning two runs."""
    batch_means = []
    for values in by_run.values():
        batch_means += [mean(values[i:i + batch]) for i in range(0, len(values) - batch + 1, batch)]
    centre = mean(batch_means)
    return math.sqrt(sum((m - centre) ** 2 for m in batch_means) /
                     (len(batch_means) - 1) / len(batch_means))


def read_lines(names, kind, width, lines):
    rows = []
    ok = True
    for name in names:
        path = pathlib.Path(name)
        if not path.is_file():
            lines.append(f"missing result file {name}")
            ok = False
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            fields = text.split()
            if not fields or fields[0] != kind:
                if fields and fields[0] not in ("eqtoa", "eqharm", "eqtaps", "eqmodel"):
                    lines.append(f"{name}:{number}: unparsed line: {text}")
                    ok = False
                continue
            try:
                if len(fields) != width:
                    raise ValueError
                values = [float(f) for f in fields[1:]]
                if not all(math.isfinite(v) for v in values):
                    raise ValueError
            except ValueError:
                lines.append(f"{name}:{number}: unparsed line: {text}")
                ok = False
                continue
            rows.append(values)
    return rows, ok


def finish(lines, ok, report):
    text = "\n".join(lines)
    print(text)
    if report:
        pathlib.Path(report).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(report).write_text(text + "\n")
    print(f"{1 if ok else 0} passed, {0 if ok else 1} failed")
    return 0 if ok else 1


# eqtoa seed channel rate delay_symbols phase_index esn0 epoch block_error model_error
def echo_removal(args):
    lines = []
    rows, ok = read_lines(args.files, "eqtoa", 10, lines)
    cases = collections.defaultdict(list)
    for seed, channel, rate, delay, phase, esn0, epoch, block, model in rows:
        cases[(rate, delay, int(phase), esn0)].append((seed, channel, epoch, block, model))
    wanted = {(r, d, p, e) for r, d in args.case for p in range(4) for e in args.points}
    for key in sorted(wanted - set(cases)):
        lines.append(f"no ToA of rate {key[0]:.0f} delay {key[1]} phase {key[2]} at {key[3]} dB")
        ok = False
    lines.append("ToA error against the direct wave's on-time point, after the settle count")
    lines.append(f"{'rate':>8} {'delay':>6} {'phase':>5} {'Es/N0':>5} {'epochs':>6} {'block mean':>10} "
                 f"{'model mean':>10} {'limit':>6} {'block RMS':>9} {'model RMS':>9} {'ratio':>6} {'':>4}")
    for key in sorted(cases):
        rows = sorted(cases[key])
        block = [r[3] for r in rows]
        model = [r[4] for r in rows]
        if len(block) < args.epochs:
            lines.append(f"{key}: {len(block)} epochs, {args.epochs} wanted")
            ok = False
            continue
        # batches never span two runs or channels
        by_run = collections.defaultdict(list)
        for seed, channel, _, value, _ in rows:
            by_run[(seed, channel)].append(value)
        error = batch_error(by_run, args.batch)
        limit = max(3.0 * error, 0.05)
        block_rms = math.sqrt(mean([v * v for v in block]))
        model_rms = math.sqrt(mean([v * v for v in model]))
        ratio = block_rms / model_rms
        passed = abs(mean(block)) <= limit and ratio <= args.ratio
        ok &= passed
        lines.append(f"{key[0]:8.0f} {key[1]:6.2f} {90 * key[2]:5d} {key[3]:5.1f} {len(block):6d} "
                     f"{mean(block):10.3f} {mean(model):10.3f} {limit:6.3f} {block_rms:9.3f} "
                     f"{model_rms:9.3f} {ratio:6.3f} {'pass' if passed else 'FAIL'}")
    return finish(lines, ok, args.report)


# eqharm seed pair epoch esn0 off_error on_error off_model on_model
def no_harm(args):
    lines = []
    rows, ok = read_lines(args.files, "eqharm", 9, lines)
    points = collections.defaultdict(list)
    for seed, pair, epoch, esn0, off, on, off_model, on_model in rows:
        points[esn0].append((seed, pair, epoch, off, on, off_model, on_model))
    lines.append("ToA error against the on-time point, the same carrier with the equalizer off and adapting")
    lines.append(f"{'Es/N0':>5} {'symbols':>7} {'off RMS':>8} {'on RMS':>8} {'ratio':>6} {'off mean':>8} "
                 f"{'on mean':>8} {'moved':>7} {'3 SE':>6} {'model ratio':>11} {'':>4}")
    for esn0 in args.points:
        rows = sorted(points.get(esn0, []))
        symbols = len(rows) * args.epoch_len
        if symbols < args.symbols:
            lines.append(f"{esn0} dB: {symbols} adapted symbols, {args.symbols} wanted")
            ok = False
            continue
        off = [r[3] for r in rows]
        on = [r[4] for r in rows]
        off_rms = math.sqrt(mean([v * v for v in off]))
        on_rms = math.sqrt(mean([v * v for v in on]))
        model_ratio = math.sqrt(mean([r[6] ** 2 for r in rows])) / math.sqrt(mean([r[5] ** 2 for r in rows]))
        by_run = collections.defaultdict(list)
        for seed, pair, _, a, b, _, _ in rows:
            by_run[(seed, pair)].append(b - a)
        error = batch_error(by_run, args.batch)
        moved = mean(on) - mean(off)
        passed = on_rms <= args.ratio * off_rms and abs(moved) < 3.0 * error
        ok &= passed
        lines.append(f"{esn0:5.1f} {symbols:7d} {off_rms:8.3f} {on_rms:8.3f} {on_rms / off_rms:6.3f} "
                     f"{mean(off):8.3f} {mean(on):8.3f} {moved:7.3f} {3.0 * error:6.3f} "
                     f"{model_ratio:11.3f} {'pass' if passed else 'FAIL'}")
    return finish(lines, ok, args.report)


# eqtaps seed channel rate delay_ns phase esn0 level_db step amplitude adapted reads w0 .. w47,
# the taps averaged over the reads of one window
def convergence(args):
    lines = []
    rows, ok = read_lines(args.files, "eqtaps", 12 + 2 * TAPS, lines)
    model_rows, model_ok = read_lines(args.files, "eqmodel", 12 + 2 * TAPS, lines)
    ok &= model_ok
    model_taps = {tuple(row[i] for i in (0, 1, 5, 6)): np.array(row[11:]) for row in model_rows}
    if not rows:
        lines.append("no taps read")
        ok = False
    lines.append("Epoch-averaged taps from zero at the default step, against the minimum-error taps")
    lines.append(f"{'rate':>8} {'delay':>6} {'phase':>5} {'Es/N0':>5} {'level':>5} {'adapted':>7} "
                 f"{'reads':>5} {'floor':>6} {'expected':>8} {'residual':>8} {'model':>6} {'distance':>8} "
                 f"{'limit':>6} {'':>4}")
    counted = collections.Counter()
    for row in rows:
        seed, channel, rate, delay_ns, phase, esn0, level, step, amplitude, adapted, reads = row[:11]
        words = np.array(row[11:])
        taps = (words[0::2] + 1j * words[1::2]) / TAP_FRACTION / amplitude
        delay = delay_ns * 1.0e-9 * rate
        truth = Channel(rate, args.echo, delay, phase)
        judged = Judgement(truth, int(step), esn0, 2.0 * adapted, 2 * args.window)
        residual = judged.residual_db(taps)
        distance = judged.distance_db(taps)
        key = (seed, channel, esn0, level)
        if key in model_taps:
            words = model_taps[key]
            model = judged.residual_db((words[0::2] + 1j * words[1::2]) / TAP_FRACTION / amplitude)
        else:
            lines.append(f"seed {seed:.0f} channel {channel:.0f}: no model taps")
            ok = False
            model = float("nan")
        floor = judged.floor
        expected = judged.expected
        noise = 10.0 * math.log10(judged.noise)
        limit = noise + args.margin
        passed = distance <= limit and adapted <= args.symbols
        if args.residual is not None:
            passed &= residual <= args.residual
        ok &= passed
        counted[(esn0, level)] += 1
        lines.append(f"{rate:8.0f} {delay:6.2f} {math.degrees(phase):5.0f} {esn0:5.1f} {level:5.0f} "
                     f"{adapted:7.0f} {reads:5.0f} {floor:6.1f} {expected:8.1f} {residual:8.1f} {model:6.1f} "
                     f"{distance:8.1f} {limit:6.1f} {'pass' if passed else 'FAIL'}")
    for esn0 in args.points:
        for level in args.levels:
            if counted[(esn0, level)] < args.cases:
                lines.append(f"{esn0} dB at level {level} dB: {counted[(esn0, level)]} channels, "
                             f"{args.cases} wanted")
                ok = False
    lines.append("In dB relative to the echo's power: floor, the echo residual of the minimum-error taps;")
    lines.append("expected, that of the mean taps at this count with their tap noise; residual and model,")
    lines.append("that of the block's and the model's taps; distance, the block's taps from the mean taps,")
    lines.append("whose limit is the expected tap noise of the window average plus the margin.")
    return finish(lines, ok, args.report)


def theory(args):
    lines = ["Minimum-error taps, and the expected echo residual and tap noise of taps averaged over",
             "the last window before the adapted count, in dB relative to the echo"]
    for rate, delay in args.case:
        for phase in range(4):
            truth = Channel(rate, args.echo, delay, phase * math.pi / 2.0)
            parts = []
            for esn0 in (6.0, 10.0, 20.0):
                judged = Judgement(truth, args.step, esn0, 2 * args.symbols, 2 * args.window)
                parts.append(f"{esn0:.0f} dB {judged.expected:6.1f} {10 * math.log10(judged.noise):6.1f}")
            lines.append(f"{rate:8.0f} {delay:5.2f} {90 * phase:4d} |c-c0| "
                         f"{np.linalg.norm(judged.reference - judged.baseline):.4f} floor "
                         f"{judged.floor:6.1f}  " + "  ".join(parts))
    return finish(lines, True, args.report)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    def case(text):
        rate, delay = text.split(":")
        return float(rate), float(delay)

    removal = commands.add_parser("echo", help="echo removal from the ToA runs")
    removal.add_argument("files", nargs="+")
    removal.add_argument("--case", type=case, action="append", required=True,
                         help="rate:delay in symbols, four phases each")
    removal.add_argument("--points", type=float, nargs="+", default=[10.0, 20.0])
    removal.add_argument("--epochs", type=int, required=True, help="least epochs per case and point")
    removal.add_argument("--ratio", type=float, default=1.25)
    removal.add_argument("--batch", type=int, default=5)
    removal.add_argument("--report")
    removal.set_defaults(run=echo_removal)

    harm = commands.add_parser("harm", help="no harm without an echo")
    harm.add_argument("files", nargs="+")
    harm.add_argument("--points", type=float, nargs="+", default=[10.0, 20.0])
    harm.add_argument("--symbols", type=int, default=40000)
    harm.add_argument("--epoch-len", type=int, default=250)
    harm.add_argument("--ratio", type=float, default=1.1)
    harm.add_argument("--batch", type=int, default=5)
    harm.add_argument("--report")
    harm.set_defaults(run=no_harm)

    converge = commands.add_parser("converge", help="convergence of the taps from zero")
    converge.add_argument("files", nargs="+")
    converge.add_argument("--echo", type=float, default=0.1)
    converge.add_argument("--points", type=float, nargs="+", default=[6.0, 10.0, 20.0])
    converge.add_argument("--levels", type=float, nargs="+", default=[0.0, -20.0])
    converge.add_argument("--cases", type=int, default=8, help="channels wanted per point and level")
    converge.add_argument("--symbols", type=float, default=5000.0)
    converge.add_argument("--window", type=int, default=250, help="symbols averaged")
    converge.add_argument("--margin", type=float, default=6.0,
                          help="dB allowed above the expected distance")
    converge.add_argument("--residual", type=float, help="largest echo residual in dB")
    converge.add_argument("--report")
    converge.set_defaults(run=convergence)

    model = commands.add_parser("theory", help="minimum-error taps and expected distances")
    model.add_argument("--case", type=case, action="append",
                       default=[(2.5e6, 1.5), (2.5e6, 2.5), (2.5e6, 4.0), (5.0e6, 5.0)])
    model.add_argument("--echo", type=float, default=0.1)
    model.add_argument("--step", type=int, default=10)
    model.add_argument("--symbols", type=int, default=5000)
    model.add_argument("--window", type=int, default=250)
    model.add_argument("--report")
    model.set_defaults(run=theory)

    args = parser.parse_args()
    return args.run(args)


if __name__ == "__main__":
    sys.exit(main())
