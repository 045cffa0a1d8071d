#!/usr/bin/env python3
"""Word-length sweep of the one-echo equalizer's products and widths against double precision."""

import argparse
import copy
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import eq_study  # noqa: E402
import eq_taps  # noqa: E402

UNIT = eq_study.UNIT
DEMOD_W = 18

CHOSEN = {"value_frac": 18, "slope_frac": 16, "interp_frac": 18, "delay_frac": 16,
          "gain_frac": 10, "amp_frac": 10, "tap_frac": 6, "ref_frac": 6, "err_frac": 2,
          "grad_frac": 8, "cross_frac": 0, "power_frac": 0, "q_frac": 0}

SWEEPS = {"value_frac": (14, 16, 18, 20), "slope_frac": (12, 14, 16, 18),
          "interp_frac": (14, 16, 18, 20), "tap_frac": (2, 4, 6, 8),
          "ref_frac": (2, 4, 6, 8), "err_frac": (0, 1, 2, 4), "grad_frac": (4, 6, 8, 12),
          "cross_frac": (-8, -4, 0, 4), "power_frac": (-16, -8, 0, 4), "q_frac": (-8, -4, 0, 4),
          "gain_frac": (8, 10, 12), "delay_frac": (12, 14, 16, 18)}

WIDTHS = {"tap": 24, "ref": 24, "err": DEMOD_W + 2 + 2, "acc": DEMOD_W + 2 + 2 + 7,
          "search": DEMOD_W + 2 + 2 + 7 + 5 + 1, "gain": 28, "amp": 28}


def rnd(value, frac):
    """Round to nearest with frac fraction bits, halves away from zero; None keeps it whole."""
    value = np.asarray(value)
    if frac is None:
        return value
    scale = 2.0 ** frac
    if np.iscomplexobj(value):
        return rnd(value.real, frac) + 1j * rnd(value.imag, frac)
    return np.sign(value) * np.floor(np.abs(value) * scale + 0.5) / scale


def bits_needed(peak):
    """Signed width that holds a magnitude, integer part only."""
    return int(math.floor(math.log2(max(peak, 1.0)))) + 2


class FixedEngine(eq_study.Engine):
    """The engine with the table words, products and estimate rounded as the widths say."""

    def __init__(self, params, table, widths, alone=False):
        self.w = dict({key: None for key in CHOSEN} if alone else CHOSEN, **widths)
        values, slopes = table
        table = (rnd(values, self.w["value_frac"]), rnd(slopes, self.w["slope_frac"]))
        super().__init__(params, table)

    def read(self, t):
        w = self.w
        t = np.asarray(t, dtype=float)
        magnitude = np.abs(t)
        index = np.floor(magnitude * self.p.table_steps + 0.5).astype(np.int64)
        inside = index < len(self.values)
        safe = np.where(inside, index, 0)
        offset = magnitude - safe / self.p.table_steps
        value = self.values[safe] + rnd(offset * self.slopes[safe], w["interp_frac"])
        value = np.where(inside, value, 0.0)
        slope = np.where(inside, np.where(t < 0.0, -self.slopes[safe], self.slopes[safe]), 0.0)
        return value, slope

    def taps(self, est):
        h, f = super().taps(est)
        return rnd(h, self.w["tap_frac"]), rnd(f, self.w["ref_frac"])

    def gradients(self, est, sums):
        t = self.where - est.tau
        value, slope = self.read(t)
        used = t <= self.p.window
        frac = self.w["grad_frac"]
        return (np.sum(rnd(value[used] * sums[used], frac)),
                np.sum(rnd(slope[used] * sums[used], frac)))

    def update(self, est, sums):
        w = self.w
        sums = rnd(sums, w["err_frac"])
        new = super().update(est, sums)
        new.a = rnd(new.a, w["gain_frac"])
        new.amp = float(rnd(new.amp, w["amp_frac"]))
        new.tau = float(rnd(new.tau, w["delay_frac"]))
        return new


class FixedEqualizer(eq_study.Equalizer):
    fixed = 2.0 ** CHOSEN["err_frac"]


def record(cfg):
    """Engine requests of a double-precision run: the estimate and the block's sums."""
    requests = []

    class Recorder(eq_study.Equalizer):
        def block_end(self, decisions, n):
            engine = self.engine
            saved = engine.update

            def update(est, sums):
                requests.append((copy.deepcopy(est), sums.copy()))
                return saved(est, sums)

            engine.update = update
            super().block_end(decisions, n)
            engine.update = saved

    cfg.factory = Recorder
    _, eq, _ = eq_study.simulate(cfg)
    return requests, eq


def stimuli(quick):
    base = dict(symbols=5200 if quick else 9000, esn0_db=20.0)
    cases = [("echo 2.5 nominal", dict(echoes=(eq_study.echo(0.1, 2.5, 30),))),
             ("echo 2.5 -20 dB", dict(echoes=(eq_study.echo(0.1, 2.5, 30),), level=0.1))]
    if not quick:
        cases += [("echo 12 at 5 MBd", dict(echoes=(eq_study.echo(0.1, 12.0, 200),),
                                          symbol_rate=5.0e6)),
                  ("echo 1.5 at 6 dB", dict(echoes=(eq_study.echo(0.1, 1.5, 0),), esn0_db=6.0)),
                  ("echo 0.3 full scale", dict(echoes=(eq_study.echo(0.3, 4.0, 0),), level=3.3)),
                  ("clean", dict())]
    return [(name, eq_study.Config(**dict(base, **fields))) for name, fields in cases]


def score(errors, unit):
    errors = np.abs(np.asarray(errors).ravel()) / unit
    return float(errors.max()), float(np.sqrt(np.mean(errors ** 2)))


def product_sweep(recorded, table, quick):
    """Each product at each width with the others in double precision, on the same inputs."""
    params = eq_study.Params()
    exact = eq_study.Engine(params, table)
    rows = []
    t_grid = np.concatenate([np.linspace(-15.5, 3.0, 4001)])
    pulse_exact, _ = exact.read(t_grid)
    true_pulse = eq_taps.composite(2.5e6, 0.25)(t_grid)
    requests = [r for rs in recorded for r in rs]
    tracked = [(e, s) for e, s in requests if e.state in (eq_study.TRACKING, eq_study.LIMIT)]
    for name, widths in SWEEPS.items():
        for value in widths:
            trial = FixedEngine(params, table, {name: value}, alone=True)
            result = {"field": name, "value": value, "chosen": CHOSEN.get(name) == value}
            if name in ("value_frac", "slope_frac", "interp_frac"):
                read, _ = trial.read(t_grid)
                result["metric"] = "g(t) against the exact table read, 2^-18"
                result["max"], result["rms"] = score(read - pulse_exact, 2.0 ** -18)
                result["against_pulse"] = score(read - true_pulse, 2.0 ** -18)[0]
            elif name in ("tap_frac", "ref_frac"):
                errors = []
                for est, _ in tracked[::4] or requests[::4]:
                    h0, f0 = exact.taps(est)
                    h1, f1 = trial.taps(est)
                    errors.append((h1 - h0) if name == "tap_frac" else (f1 - f0))
                result["metric"] = "tap or reference word against double, LSB"
                result["max"], result["rms"] = score(np.concatenate(errors), 1.0)
                worst = max(np.sum(np.abs(e)) for e in errors)
                result["output_bound"] = float(worst)
            elif name in ("err_frac",):
                errors = [rnd(s, value) - s for _, s in requests]
                result["metric"] = "block sum G against double, LSB"
                result["max"], result["rms"] = score(np.concatenate(errors), 1.0)
            elif name in ("grad_frac",):
                errors = []
                for est, sums in tracked:
                    g0 = exact.gradients(est, sums)
                    g1 = trial.gradients(est, sums)
                    errors.append([(g1[0] - g0[0]) * 2.0 ** -params.step_gain,
                                   (g1[1] - g0[1])])
                errors = np.array(errors)
                result["metric"] = "gain step 2^-Sa Ga against double, gain LSB 2^-10"
                result["max"], result["rms"] = score(errors[:, 0], 2.0 ** -10)
            elif name == "cross_frac":
                errors = []
                for est, sums in tracked:
                    _, gt = exact.gradients(est, sums)
                    power = abs(est.a) ** 2
                    exponent = max(0, math.floor(math.log2(power))) if power >= 1 else 0
                    cross = (np.conj(est.a) * gt).real
                    step = 2.0 ** -(params.step_delay + exponent)
                    errors.append((float(rnd(cross, value)) - cross) * step)
                result["metric"] = "delay step against double, delay LSB 2^-16"
                result["max"], result["rms"] = score(errors, 2.0 ** -16)
            elif name == "power_frac":
                flips = 0
                errors = []
                for est, _ in tracked:
                    power = abs(est.a) ** 2
                    rounded = float(rnd(power, value))
                    errors.append(rounded - power)
                    e0 = max(0, math.floor(math.log2(power))) if power >= 1 else 0
                    e1 = max(0, math.floor(math.log2(rounded))) if rounded >= 1 else 0
                    floor0 = power * 2.0 ** params.floor >= est.amp ** 2
                    floor1 = rounded * 2.0 ** params.floor >= float(rnd(est.amp ** 2, value))
                    flips += (e0 != e1) + (floor0 != floor1)
                result["metric"] = "abs(a)^2 against double, LSB^2; decisions changed"
                result["max"], result["rms"] = score(errors, 1.0)
                result["flips"] = flips
            elif name == "q_frac":
                flips, errors = search_flips(value)
                result["metric"] = "Q(l*) 2^12 - T N relative error; detections changed"
                result["max"], result["rms"] = score(errors, 1.0)
                result["flips"] = flips
            elif name in ("gain_frac", "delay_frac"):
                errors = []
                for est, sums in tracked:
                    new0 = exact.update(est, sums)
                    new1 = trial.update(est, sums)
                    errors.append(abs(new1.a - new0.a) if name == "gain_frac" else
                                  abs(new1.tau - new0.tau))
                unit = 2.0 ** -10 if name == "gain_frac" else 2.0 ** -16
                result["metric"] = "estimate against double after one update, chosen LSB"
                result["max"], result["rms"] = score(errors, unit)
            rows.append(result)
    return rows


def search_flips(frac, draws=20000):
    """Detections of the threshold rule with Q truncated to frac fraction bits (LSB^2), for
    search sums at the noise of the lowest level and best Es/N0 (about 2^12 LSB)."""
    rng = np.random.default_rng(3)
    params = eq_study.Params()
    flips = 0
    errors = []
    scale = 2.0 ** 12
    for _ in range(draws):
        s = (rng.standard_normal(24) + 1j * rng.standard_normal(24)) * scale
        s[rng.integers(24)] *= rng.uniform(2.0, 6.0)
        s = rnd(s, CHOSEN["err_frac"])
        q = np.abs(s) ** 2
        qt = np.floor(q * 2.0 ** frac) / 2.0 ** frac
        results = []
        for values in (q, qt):
            peak = int(np.argmax(values))
            noise = values.sum() - values[peak] - (values[peak - 1] if peak > 0 else 0.0) - (
                values[peak + 1] if peak < 23 else 0.0)
            margin = values[peak] * 2.0 ** 12 - params.threshold * noise
            results.append((peak, margin >= 0.0, margin / (values[peak] * 2.0 ** 12)))
        flips += results[0][1] != results[1][1]
        errors.append(results[1][2] - results[0][2])
    return flips, errors


def ranges(recorded):
    """Largest magnitudes of the stored quantities against their widths."""
    peaks = {"sums": 0.0, "search": 0.0, "gain": 0.0, "amp": 0.0}
    for requests in recorded:
        for est, sums in requests:
            peaks["sums"] = max(peaks["sums"], np.max(np.abs(sums.real)), np.max(np.abs(sums.imag)))
            peaks["search"] = max(peaks["search"], np.max(np.abs(est.sums.real)),
                                  np.max(np.abs(est.sums.imag)))
            peaks["gain"] = max(peaks["gain"], abs(est.a.real), abs(est.a.imag))
            peaks["amp"] = max(peaks["amp"], abs(est.amp))
    return peaks


def closed_loop(cfg):
    """The chosen widths in the receiver against double precision on the same noise."""
    cfg = copy.copy(cfg)
    cfg.integer_input = True
    cfg.factory = None
    double_errors, double_eq, _ = eq_study.simulate(copy.copy(cfg))
    fixed_cfg = copy.copy(cfg)

    def factory(params, table):
        return FixedEqualizer(params, table, FixedEngine(params, table, {}))

    fixed_cfg.factory = factory
    fixed_errors, fixed_eq, _ = eq_study.simulate(fixed_cfg)
    n = min(len(double_eq.blocks), len(fixed_eq.blocks))
    gain = np.array([fixed_eq.blocks[i][1] - double_eq.blocks[i][1] for i in range(n)])
    delay = np.array([fixed_eq.blocks[i][2] - double_eq.blocks[i][2] for i in range(n)])
    start = cfg.adapt_from
    toa_double = eq_study.epoch_toa(double_errors, start + 3000, 40)
    toa_fixed = eq_study.epoch_toa(fixed_errors, start + 3000, 40)
    return {"gain_max_lsb": float(np.max(np.abs(gain)) / 2.0 ** -10),
            "gain_rms_lsb": float(np.sqrt(np.mean(np.abs(gain) ** 2)) / 2.0 ** -10),
            "delay_max": float(np.max(np.abs(delay))),
            "toa_max_ns": float(np.max(np.abs(toa_fixed - toa_double))),
            "toa_mean_ns": float(np.mean(toa_fixed - toa_double)),
            "rms_ratio": float(np.std(toa_fixed) / np.std(toa_double)),
            "starts": (double_eq.starts, fixed_eq.starts),
            "positions_rms": float(np.sqrt(np.nanmean((fixed_errors - double_errors) ** 2)))}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="short form for CI")
    parser.add_argument("--out", type=Path, default=Path("build/eq/eq_sweep.json"))
    args = parser.parse_args()
    began = time.time()
    checks = []

    def check(name, passed, detail):
        checks.append((name, bool(passed), detail))
        print(f"  {'met   ' if passed else 'MISSED'} {name} ({detail})")

    table = eq_taps.pulse_table(2.5e6, 0.25)[:2]
    recorded = []
    names = []
    print("stimuli (2.5 MBd, 0.25, double precision)")
    for name, cfg in stimuli(args.quick):
        requests, eq = record(cfg)
        recorded.append(requests)
        names.append(name)
        print(f"  {name}: {len(requests)} block requests, {len(eq.starts)} track starts")
    rows = product_sweep(recorded, table, args.quick)
    print("\nproduct and table widths, one varied at a time (chosen marked *)")
    for row in rows:
        extra = ""
        if "flips" in row:
            extra = f", {row['flips']} decisions changed"
        if "output_bound" in row:
            extra = f", worst sum over the lags {row['output_bound']:.3f} LSB"
        if "against_pulse" in row:
            extra = f", against the pulse {row['against_pulse']:.1f}"
        print(f"  {row['field']:12s} {row['value']:4d}{'*' if row['chosen'] else ' '} "
              f"max {row['max']:10.4f} RMS {row['rms']:10.4f}  ({row['metric']}{extra})")
    chosen = {row["field"]: row for row in rows if row["chosen"]}
    check("table words add at most 1.5 value LSB to the read", chosen["value_frac"]["max"] <= 1.5,
          f"{chosen['value_frac']['max']:.2f}")
    check("slope words add at most 1.5 value LSB to the read",
          chosen["slope_frac"]["max"] <= 1.5, f"{chosen['slope_frac']['max']:.2f}")
    check("interpolation product rounding at most 0.5 value LSB",
          chosen["interp_frac"]["max"] <= 0.51, f"{chosen['interp_frac']['max']:.2f}")
    check("tap rounding moves an output by under 1 LSB at most",
          chosen["tap_frac"]["output_bound"] < 1.0, f"{chosen['tap_frac']['output_bound']:.3f}")
    check("reference rounding moves an error by under 1 LSB at most",
          chosen["ref_frac"]["output_bound"] < 1.0, f"{chosen['ref_frac']['output_bound']:.3f}")
    check("gradient products change the gain step by under 1 gain LSB",
          chosen["grad_frac"]["max"] < 1.0, f"{chosen['grad_frac']['max']:.3f}")
    check("delay product changes the delay step by under 1 delay LSB",
          chosen["cross_frac"]["max"] < 1.0, f"{chosen['cross_frac']['max']:.3f}")
    check("abs(a)^2 rounding changes no exponent or floor decision",
          chosen["power_frac"]["flips"] == 0, f"{chosen['power_frac']['flips']}")
    check("search sums and threshold product change no detection",
          chosen["q_frac"]["flips"] == 0, f"{chosen['q_frac']['flips']}")

    peaks = ranges(recorded)
    print("\nlargest magnitudes in the stimuli against the widths")
    needed = {"acc": bits_needed(peaks["sums"]) + CHOSEN["err_frac"],
              "search": bits_needed(peaks["search"]) + CHOSEN["err_frac"],
              "gain": bits_needed(peaks["gain"]) + CHOSEN["gain_frac"],
              "amp": bits_needed(peaks["amp"]) + CHOSEN["amp_frac"]}
    full_scale = 2.0 ** (DEMOD_W - 1) - 1.0
    values = table[0]
    lags = np.arange(-3, 16)
    spread = max(np.sum(np.abs(values[8 * np.abs(2 * lags + p)])) for p in (0, 1))
    error_peak = full_scale * 2.25
    bound = {"err": bits_needed(error_peak) + CHOSEN["err_frac"],
             "acc": bits_needed(error_peak * 33) + CHOSEN["err_frac"],
             "search": bits_needed(error_peak * 33 * 32) + CHOSEN["err_frac"],
             "tap": bits_needed(full_scale) + CHOSEN["tap_frac"],
             "ref": bits_needed(full_scale) + CHOSEN["ref_frac"]}
    print(f"  error bound: the full-scale input plus a reference row 1.25 times the largest "
          f"amplitude whose pulse sum ({spread:.2f}) fits full scale, {error_peak:.0f} LSB")
    for key in ("acc", "search", "gain", "amp"):
        print(f"  {key:6s} stimuli need {needed[key]:2d} bits, width {WIDTHS[key]:2d}")
    for key, bits in bound.items():
        print(f"  {key:6s} full-scale bound needs {bits:2d} bits, width {WIDTHS[key]:2d}")
        check(f"{key} width holds the full-scale bound", bits <= WIDTHS[key],
              f"{bits} of {WIDTHS[key]}")
    for key in ("acc", "search", "gain", "amp"):
        check(f"{key} width holds the stimuli", needed[key] <= WIDTHS[key],
              f"{needed[key]} of {WIDTHS[key]}")

    print("\nchosen widths in the receiver against double precision, same noise")
    loops = []
    for name, cfg in stimuli(args.quick)[:1 if args.quick else 2]:
        cfg.symbols = 1000 + 3300 + 3000 + 40 * eq_study.EPOCH + 200
        result = closed_loop(cfg)
        loops.append(dict(result, stimulus=name))
        print(f"  {name}: gain max {result['gain_max_lsb']:.2f} LSB RMS "
              f"{result['gain_rms_lsb']:.2f}, delay max {result['delay_max']:.2e} symbols, "
              f"ToA difference mean {result['toa_mean_ns']:+.4f} ns, largest "
              f"{result['toa_max_ns']:.4f} ns, RMS ratio {result['rms_ratio']:.4f}, starts "
              f"{result['starts']}")
        check(f"{name}: fixed point moves the mean ToA by under 0.01 ns",
              abs(result["toa_mean_ns"]) < 0.01, f"{result['toa_mean_ns']:+.4f} ns")
        check(f"{name}: fixed point changes the ToA RMS by under 1 percent",
              abs(result["rms_ratio"] - 1.0) < 0.01, f"{result['rms_ratio']:.4f}")
        check(f"{name}: the same track starts", result["starts"][0] == result["starts"][1],
              f"{result['starts']}")

    out = {"chosen": CHOSEN, "widths": WIDTHS, "rows": rows, "peaks": peaks,
           "needed": needed, "bound": bound, "closed_loop": loops,
           "checks": [{"check": n, "met": p, "detail": d} for n, p, d in checks]}
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(json.dumps(out, indent=1, default=str))
    missed = [n for n, p, _ in checks if not p]
    print(f"\n{len(checks) - len(missed)} of {len(checks)} checks met, {time.time() - began:.0f} s")
    if missed or not checks:
        sys.exit(1)


if __name__ == "__main__":
    main()
