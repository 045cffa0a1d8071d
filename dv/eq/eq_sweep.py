#!/usr/bin/env python3
"""Word-length sweep of the equalizer's output and update arithmetic against double precision."""

import argparse
import json
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import eq_study  # noqa: E402
import eq_taps  # noqa: E402

DEMOD_W = 18
UNIT = 16384.0
TAP_INT = 16

CHOSEN = {"pulse_frac": 14, "mid_frac": 10, "tap_frac": 12, "tap_op_frac": 2, "acc_frac": 2,
          "err_frac": 0, "err_w": 18, "update_round": "nearest", "amp_frac": 8,
          "timing_frac": 16, "slope_frac": 10}


def round_shift(value, shift, mode="nearest"):
    if shift <= 0:
        return value << -shift
    if mode == "floor":
        return value >> shift
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, value))


def quantize(values, frac):
    return np.round(np.asarray(values) * 2.0 ** frac).astype(np.int64)


class FixedCanceller:
    """The equalizer of the study in integer arithmetic, interpolant LSB units."""

    def __init__(self, cfg, total_outputs, widths):
        self.cfg = cfg
        self.w = dict(CHOSEN, **widths)
        w = self.w
        L = cfg.look_ahead
        pulse = eq_taps.Pulse(cfg.symbol_rate, cfg.roll_off)
        self.mid_m, mid_q = eq_taps.pulse_constants(pulse, L)
        self.mid_q = quantize(mid_q, w["pulse_frac"])
        self.mid_low = -(L - 1)
        self.back = cfg.lookback
        table = eq_taps.reference_constants(pulse, L, self.back)
        self.ref_on = quantize(table["on"], w["pulse_frac"])
        self.ref_mid = quantize(table["mid"], w["pulse_frac"])
        self.slope_on = quantize(table["on_slope"], w["slope_frac"])
        self.slope_mid = quantize(table["mid_slope"], w["slope_frac"])
        self.c_re = np.zeros(cfg.taps, dtype=np.int64)
        self.c_im = np.zeros(cfg.taps, dtype=np.int64)
        self.s = np.zeros(total_outputs + 64, dtype=np.int64)
        self.d = np.zeros(total_outputs // 2 + 64, dtype=np.int64)
        self.amplitude = 0
        self.timing = 0
        self.first = cfg.first_tap
        self.base = 64
        self.tap_limit = 1 << (TAP_INT + w["tap_frac"] - 1)
        self.saturated = 0

    @property
    def c(self):
        return (self.c_re + 1j * self.c_im) / 2.0 ** self.w["tap_frac"] / UNIT

    def decide(self, n, x):
        self.d[self.base // 2 + n] = 1 if x.real >= 0.0 else -1

    def output(self, k, x, adapt):
        return self.output_lsb(k, to_lsb(x), adapt) / UNIT

    def output_lsb(self, k, x, adapt):
        w = self.w
        n, phase = divmod(k, 2)
        b = self.base
        dn = b // 2 + n
        L = self.cfg.look_ahead

        # regressor, mid points rounded to the multiplier operand
        if phase == 0:
            s = int(self.d[dn]) << w["mid_frac"]
        else:
            s = round_shift(int(self.mid_q @ self.d[dn + self.mid_low:dn + L + 1]),
                            w["pulse_frac"] - w["mid_frac"])
        self.s[b + k] = s
        regs = self.s[b + k - self.first - self.cfg.taps + 1:b + k - self.first + 1][::-1]

        # output products, tap operands rounded from the stored taps
        shift = w["tap_frac"] - w["tap_op_frac"]
        op_re = round_shift(self.c_re, shift)
        op_im = round_shift(self.c_im, shift)
        product = w["tap_op_frac"] + w["mid_frac"] - w["acc_frac"]
        acc_re = int(np.sum(round_shift(op_re * regs, product)))
        acc_im = int(np.sum(round_shift(op_im * regs, product)))
        full_re = (int(x.real) << w["acc_frac"]) - acc_re
        full_im = (int(x.imag) << w["acc_frac"]) - acc_im
        y = complex(saturate(round_shift(full_re, w["acc_frac"]), DEMOD_W),
                    saturate(round_shift(full_im, w["acc_frac"]), DEMOD_W))

        # reference and timing term
        window = self.d[dn - self.back:dn + L + 1]
        r = int((self.ref_on if phase == 0 else self.ref_mid) @ window)
        u = int((self.slope_on if phase == 0 else self.slope_mid) @ window)
        if adapt:
            model = (self.amplitude * r >> (w["amp_frac"] + w["pulse_frac"] - w["acc_frac"])) + (
                self.timing * u >> (w["timing_frac"] + w["slope_frac"] - w["acc_frac"]))
            e_re = saturate(round_shift(full_re - model, w["acc_frac"] - w["err_frac"]),
                            w["err_w"])
            e_im = saturate(round_shift(full_im, w["acc_frac"] - w["err_frac"]), w["err_w"])

            # update products and their rounding into the taps
            step = self.cfg.step + w["err_frac"] + w["mid_frac"] - w["tap_frac"]
            mode = w["update_round"]
            new_re = self.c_re + round_shift(e_re * regs, step, mode)
            new_im = self.c_im + round_shift(e_im * regs, step, mode)
            self.saturated += int(np.sum(np.abs(new_re) >= self.tap_limit) +
                                  np.sum(np.abs(new_im) >= self.tap_limit))
            self.c_re = np.clip(new_re, -self.tap_limit, self.tap_limit - 1)
            self.c_im = np.clip(new_im, -self.tap_limit, self.tap_limit - 1)
            self.timing += round_shift(e_re * u, self.cfg.timing_step + w["err_frac"] +
                                       w["slope_frac"] - w["timing_frac"])
        if phase == 0:
            self.amplitude += round_shift((int(y.real) * int(self.d[dn]) << w["amp_frac"]) -
                                          self.amplitude, eq_study.AMPLITUDE_SHIFT)
        return y


def to_lsb(x):
    return complex(saturate(int(round(x.real * UNIT)), DEMOD_W),
                   saturate(int(round(x.imag * UNIT)), DEMOD_W))


def interpolants(cfg):
    """Interpolants at the true strobes (no timing loop), 18-bit, and the symbol count."""
    rng = np.random.default_rng(cfg.seed)
    symbols = rng.choice([-1.0, 1.0], cfg.symbols + 40)
    z, first, sps = eq_study.received(cfg, rng, symbols)
    positions = first + np.arange(2 * cfg.symbols) * sps / 2.0
    positions = positions[positions < len(z) - 4]
    base = positions.astype(int)
    mu = positions - base
    weights = [-mu * (mu - 1.0) * (mu - 2.0) / 6.0, (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
               -(mu + 1.0) * mu * (mu - 2.0) / 2.0, (mu + 1.0) * mu * (mu - 1.0) / 6.0]
    x = sum(weights[i] * z[base - 1 + i] for i in range(4))
    return [to_lsb(v) for v in x]


def score(cfg, samples, widths, adapt_from):
    """Maximum and RMS error of y (LSB) and RMS tap error (LSB) against double precision."""
    L = cfg.look_ahead
    fixed = FixedCanceller(cfg, len(samples), widths)
    double = eq_study.Canceller(cfg, len(samples))
    y_error = []
    tap_error = []
    for j, x in enumerate(samples):
        if j % 2 == 0:
            fixed.decide(j // 2, x)
            double.decide(j // 2, x)
        k = j - 2 * L
        if k < 0:
            continue
        adapt = k // 2 >= adapt_from
        xk = samples[k]
        yf = fixed.output_lsb(k, xk, adapt)
        yd = double.output(k, xk, adapt)
        if adapt:
            y_error.append(yf - yd)
            if k % 50 == 0:
                tap_error.append(fixed.c * UNIT - double.c)
    y_error = np.array(y_error)
    tap_error = np.array(tap_error)
    magnitude = np.concatenate([y_error.real, y_error.imag])
    taps = np.concatenate([tap_error.real.ravel(), tap_error.imag.ravel()])
    return {"y_max": float(np.abs(magnitude).max()), "y_rms": float(np.sqrt(np.mean(magnitude ** 2))),
            "tap_rms": float(np.sqrt(np.mean(taps ** 2))), "saturated": fixed.saturated}


SWEEP = [("pulse_frac", (10, 12, 14, 16)),
         ("mid_frac", (8, 10, 12, 14)),
         ("tap_frac", (6, 8, 10, 12, 14)),
         ("tap_op_frac", (-2, 0, 2, 4)),
         ("acc_frac", (0, 2, 4)),
         ("err_frac", (-2, 0, 2)),
         ("err_w", (12, 14, 16, 18)),
         ("update_round", ("floor", "nearest"))]


def closed_loop(quick, step):
    """ToA of the fixed-point equalizer in the loop against the double-precision one."""
    epochs = 30 if quick else 120
    settle = 5000
    rows = []
    cases = [(0.0, 0.0, 20.0), (0.0, 0.0, 10.0), (0.1, 2.5, 20.0), (0.1, 2.5, 10.0)]
    if quick:
        cases = cases[:1]
    for echo, delay, esn0 in cases:
        common = dict(esn0_db=esn0, echo=echo, delay=delay, symbols=1000 + settle +
                      epochs * eq_study.EPOCH + 200, adapt_from=1000, mode="full", step=step)
        double = eq_study.measure(eq_study.Config(**common), settle, epochs)
        cfg = eq_study.Config(**common)
        cfg.factory = lambda c, total: FixedCanceller(c, total, {})
        fixed = eq_study.measure(cfg, settle, epochs)
        rows.append({"echo": echo, "delay": delay, "esn0": esn0,
                     "double": [double.mean(), double.std()], "fixed": [fixed.mean(), fixed.std()]})
        print(f"  echo {echo:.1f} at {delay:.1f}, {esn0:.0f} dB: double {double.mean():+.3f}/"
              f"{double.std():.3f} ns, fixed {fixed.mean():+.3f}/{fixed.std():.3f} ns, "
              f"RMS ratio {fixed.std() / double.std():.3f}")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="short form for CI")
    parser.add_argument("--step", type=int, default=10)
    parser.add_argument("--out", type=Path, default=Path("build/eq/eq_sweep.json"))
    args = parser.parse_args()
    began = time.time()
    symbols = 3000 if args.quick else 9000
    adapt_from = 1000
    results = {"chosen": CHOSEN, "step": args.step, "sweep": [], "loop": []}
    stimuli = []
    for level, echo in ((1.0, 0.1), (0.1, 0.1), (1.0, 0.0)):
        cfg = eq_study.Config(mode="full", esn0_db=20.0, level=level, echo=echo, delay=2.5,
                              symbols=symbols, step=args.step, seed=7)
        stimuli.append((f"level {level:g}, echo {echo:g}", cfg, interpolants(cfg)))
    print("word-length sweep, one width varied at a time around the chosen point "
          f"(S = {args.step}, 20 dB)")
    for name, cfg, samples in stimuli:
        print(f"\n{name}")
        print("field          value     y max LSB  y RMS LSB  tap RMS LSB  saturations")
        for field, values in SWEEP:
            quick_values = tuple(dict.fromkeys((values[0], CHOSEN[field])))
            for value in (quick_values if args.quick else values):
                result = score(cfg, samples, {field: value}, adapt_from)
                mark = " *" if CHOSEN[field] == value else ""
                print(f"{field:14s} {str(value):8s}  {result['y_max']:9.3f}  {result['y_rms']:9.4f}"
                      f"  {result['tap_rms']:11.4f}  {result['saturated']:11d}{mark}")
                results["sweep"].append(dict(stimulus=name, field=field, value=value, **result))
    print("\nclosed loop, chosen widths against double precision")
    results["loop"] = closed_loop(args.quick, args.step)
    failures = []
    for row in results["sweep"]:
        if all(CHOSEN[k] == row["value"] for k in (row["field"],)) and (
                row["tap_rms"] > 0.2 or row["y_rms"] > 0.8 or row["saturated"]):
            failures.append(f"{row['stimulus']}: chosen point y RMS {row['y_rms']:.3f}, "
                            f"tap RMS {row['tap_rms']:.3f}, saturations {row['saturated']}")
    for row in results["loop"]:
        ratio = row["fixed"][1] / row["double"][1]
        moved = row["fixed"][0] - row["double"][0]
        if abs(ratio - 1.0) > 0.02 or abs(moved) > 0.05:
            failures.append(f"loop, echo {row['echo']} at {row['delay']}, {row['esn0']} dB: "
                            f"RMS ratio {ratio:.3f}, mean moved {moved:+.3f} ns")
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(json.dumps(results, indent=1))
    print(f"\n{time.time() - began:.0f} s")
    for line in failures:
        print("MISSED " + line)
    if failures:
        sys.exit(1)
    print("chosen point: y RMS at most 0.8 LSB, tap RMS at most 0.2 LSB, no saturation; "
          "closed loop within 2 % RMS and 0.05 ns mean of double precision")


if __name__ == "__main__":
    main()
