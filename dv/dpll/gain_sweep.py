#!/usr/bin/env python3
"""Word-length sweep of the discipline loop's gain mantissa against the double-precision loop."""
import math

import numpy as np

EPOCH_NS = 1.0e6
NOMINAL_NS = 3.0
NOISE_NS = 0.3
FREQ_STEP = 1.0e-9
DAMPING = 1.0 / math.sqrt(2.0)
LIFT = 12
INTEG_FRACTION = 24
CASES = ((10.0, 1000, 20000), (1.0, 8000, 20000), (0.1, 100000, 20000))


def encode(per_ns, mantissa_bits):
    """Gain word as (mantissa, shift, lift); the lift grows as the mantissa narrows."""
    lift = LIFT + 24 - mantissa_bits
    for shift in range(64):
        mantissa = per_ns * 2.0 ** (shift - lift + 8)
        if mantissa >= 2.0 ** (mantissa_bits - 1):
            return min(int(mantissa + 0.5), 2**mantissa_bits - 1), shift, lift
    raise ValueError("gain below the word's range")


def term(error, word):
    mantissa, shift, lift = word
    value = (error * mantissa) << lift
    return value >> shift


def run(bandwidth, settle, span, mantissa_bits, integ_bits, noise):
    omega = 2.0 * bandwidth / (DAMPING + 1.0 / (4.0 * DAMPING))
    kp = 2.0 * DAMPING * omega * EPOCH_NS * 1.0e-9
    ki = (omega * EPOCH_NS * 1.0e-9) ** 2
    scale = NOMINAL_NS * 2.0**48 / EPOCH_NS
    kp_word = encode(kp * scale, mantissa_bits)
    ki_word = encode(ki * scale, mantissa_bits)

    integ = 0
    fixed_x = 0.0
    model_integ = 0.0
    model_x = 0.0
    sum_fixed = 0.0
    sum_model = 0.0
    for k in range(settle + span):
        measured = fixed_x + noise[k]
        error = int(math.floor(measured * 65536.0 + 0.5))
        integ = max(min(integ - term(error, ki_word), 2**63 - 1), -(2**63))
        drop = INTEG_FRACTION - integ_bits
        integ = (integ >> drop) << drop
        freq = (integ - term(error, kp_word)) >> INTEG_FRACTION
        freq = max(min(freq, 2**39 - 1), -(2**39))
        fixed_x += (freq * 2.0**-48 / NOMINAL_NS - FREQ_STEP) * EPOCH_NS

        model_integ -= ki * scale * (model_x + noise[k])
        model_freq = model_integ - kp * scale * (model_x + noise[k])
        model_x += (model_freq * 2.0**-48 / NOMINAL_NS - FREQ_STEP) * EPOCH_NS

        if k >= settle:
            sum_fixed += fixed_x * fixed_x
            sum_model += model_x * model_x
    return math.sqrt(sum_fixed / span), math.sqrt(sum_model / span)


def main():
    rng = np.random.default_rng(11)
    print("bandwidth (Hz), mantissa bits, integrator fraction bits, rms time error (ps), model (ps), ratio")
    for bandwidth, settle, span in CASES:
        noise = NOISE_NS * rng.standard_normal(settle + span)
        for mantissa_bits, integ_bits in ((6, 24), (8, 24), (12, 24), (16, 24), (24, 24),
                                          (24, 0), (24, 4), (24, 8), (24, 12), (24, 16)):
            fixed, model = run(bandwidth, settle, span, mantissa_bits, integ_bits, noise)
            print(f"{bandwidth:5.2f} {mantissa_bits:2d} {integ_bits:2d} {fixed * 1e3:9.3f} "
                  f"{model * 1e3:9.3f} {fixed / model:.4f}")


if __name__ == "__main__":
    main()
