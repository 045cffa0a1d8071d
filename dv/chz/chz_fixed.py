"""Bit-level model of the channelizer's arithmetic and the double-precision reference."""
import pathlib
import re

import numpy as np

BINS = 32
DECIMATION = 16
TAPS = 512
ADC_W = 14
HIST_W = 20
HIST_FRAC_W = 4
COEF_W = 18
BIN_W = 24
OUTPUT_SHIFT = 13
TABLE_FRAC_W = 28

ROOT = pathlib.Path(__file__).resolve().parents[2]


def package_widths():
    """Read the chosen widths from the unit's package so the model follows the RTL."""
    text = (ROOT / "rtl" / "chz" / "cbm_chz_pkg.sv").read_text()
    widths = {}
    for name in ("DcFracW", "DcAccW", "WinProdDrop", "WinOutShift", "WinOutW", "FftW", "TwW"):
        match = re.search(rf"localparam int unsigned {name} = (\d+);", text)
        if not match:
            raise SystemExit(f"{name} not found in cbm_chz_pkg.sv")
        widths[name] = int(match.group(1))
    return widths


def read_prototype(path):
    values = []
    for line in open(path):
        line = line.split("//")[0].strip()
        if line:
            raw = int(line, 16)
            values.append(raw - (1 << COEF_W) if raw & (1 << (COEF_W - 1)) else raw)
    if len(values) != TAPS:
        raise SystemExit(f"{path}: expected {TAPS} taps, found {len(values)}")
    return np.array(values, dtype=np.int64)


def round_half_up(value, shift):
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    top = (1 << (width - 1)) - 1
    return np.clip(value, -top - 1, top)


def bit_reverse4(value):
    return ((value & 1) << 3) | ((value & 2) << 1) | ((value & 4) >> 1) | ((value & 8) >> 3)


def dc_fixed(x, enable, shift, frac_w, acc_w, hist_frac_w=HIST_FRAC_W, hist_w=HIST_W):
    """History samples, integer with hist_frac_w fraction bits."""
    out = np.zeros(len(x), dtype=np.int64)
    estimate = 0
    for n, sample in enumerate(x):
        scaled = int(sample) << frac_w
        diff = scaled - estimate
        out[n] = diff
        estimate = (estimate - (estimate >> shift) + (scaled >> shift)) if enable else 0
    return saturate(round_half_up(out, frac_w - hist_frac_w), hist_w)


def dc_double(x, enable, shift):
    out = np.zeros(len(x))
    estimate = 0.0
    for n, sample in enumerate(x):
        out[n] = sample - estimate
        estimate = estimate + (sample - estimate) * 2.0 ** (-shift) if enable else 0.0
    return out


def frame_matrix(samples, frames):
    """Row m holds y[N - j], j = 0..511, N = 16 m + 15, zero before the first sample."""
    padded = np.concatenate([np.zeros(TAPS, dtype=samples.dtype), samples])
    newest = np.arange(frames) * DECIMATION + DECIMATION - 1 + TAPS
    return padded[newest[:, None] - np.arange(TAPS)[None, :]]


def twiddles(tw_w):
    frac = tw_w - 2
    angle = 2 * np.pi * np.arange(BINS // 2) / BINS
    table_re = np.round(np.cos(angle) * (1 << TABLE_FRAC_W)).astype(np.int64)
    table_im = np.round(np.sin(angle) * (1 << TABLE_FRAC_W)).astype(np.int64)
    return round_half_up(table_re, TABLE_FRAC_W - frac), round_half_up(table_im, TABLE_FRAC_W - frac)


def cmul(re, im, index, tw, tw_w, fft_w):
    wr, wi = tw[0][index], tw[1][index]
    frac = tw_w - 2
    out_re = saturate(round_half_up(re * wr - im * wi, frac), fft_w)
    out_im = saturate(round_half_up(re * wi + im * wr, frac), fft_w)
    return out_re, out_im


def channelizer_fixed(history, coef, widths):
    """Bins [frames, 32] as complex integers from the history samples."""
    drop = widths["WinProdDrop"]
    out_shift = widths["WinOutShift"]
    fft_w = widths["FftW"]
    tw_w = widths["TwW"]
    guard = fft_w - BIN_W
    frames = len(history) // DECIMATION
    taps = frame_matrix(history, frames)
    products = (taps * coef[None, :]) >> drop
    branch = products.reshape(frames, TAPS // BINS, BINS).sum(axis=1)
    if drop > 0:
        branch += (TAPS // BINS) // 2
    u = saturate(round_half_up(branch, out_shift - drop), widths["WinOutW"])
    odd = (np.arange(frames) % 2) == 1
    u[odd] = np.roll(u[odd], BINS // 2, axis=1)

    tw = twiddles(tw_w)
    a, b = u[:, :16], u[:, 16:]
    lanes = []
    even_re = saturate(a + b, fft_w)
    odd_re, odd_im = cmul(a - b, np.zeros_like(a), np.arange(16)[None, :], tw, tw_w, fft_w)
    lanes = [[even_re, np.zeros_like(even_re)], [odd_re, odd_im]]
    for lane in lanes:
        re, im = lane
        delay = 8
        while delay >= 1:
            re = re.copy()
            im = im.copy()
            for start in range(0, 16, 2 * delay):
                upper = slice(start, start + delay)
                lower = slice(start + delay, start + 2 * delay)
                sum_re = saturate(re[:, upper] + re[:, lower], fft_w)
                sum_im = saturate(im[:, upper] + im[:, lower], fft_w)
                diff_re = saturate(re[:, upper] - re[:, lower], fft_w)
                diff_im = saturate(im[:, upper] - im[:, lower], fft_w)
                if delay > 1:
                    step = (16 // delay) * np.arange(delay)[None, :]
                    diff_re, diff_im = cmul(diff_re, diff_im, step, tw, tw_w, fft_w)
                re[:, upper], im[:, upper] = sum_re, sum_im
                re[:, lower], im[:, lower] = diff_re, diff_im
            delay //= 2
        lane[0], lane[1] = re, im

    result = np.zeros((frames, BINS), dtype=complex)
    positions = np.arange(16)
    for parity, (re, im) in enumerate(lanes):
        bins = 2 * bit_reverse4(positions) + parity
        result[:, bins] = (saturate(round_half_up(re, guard), BIN_W)
                           + 1j * saturate(round_half_up(im, guard), BIN_W))
    return result


def channelizer_double(history, coef):
    """X_k[m] = (-1)^(k m) sum_j c_j y[N - j] exp(+i 2 pi j k / 32), in output lsb."""
    frames = len(history) // DECIMATION
    taps = frame_matrix(history, frames)
    branch = (taps * coef[None, :]).reshape(frames, TAPS // BINS, BINS).sum(axis=1)
    spectrum = np.fft.ifft(branch, axis=1) * BINS
    sign = np.where(np.outer(np.arange(frames) % 2, np.arange(BINS) % 2) == 1, -1.0, 1.0)
    return spectrum * sign / (1 << OUTPUT_SHIFT)


def adc_noise_power(coef):
    return np.sum(np.asarray(coef, dtype=float) ** 2) / 12.0 / (1 << OUTPUT_SHIFT) ** 2
