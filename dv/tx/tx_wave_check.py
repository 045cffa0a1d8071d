#!/usr/bin/env python3
"""Transmit waveform against the double-precision transmitter, from the testbench's dumps.

The dump holds one line per cycle: cycle, tau (ns), ideal V, dV/dtau, unrounded level,
DAC code less mid-scale, tx_on and the ideal carrier's cosine. The frame list holds each
latched frame and each stop (time step or soft reset).
"""
import argparse
import sys

import numpy as np
from scipy import signal

FS = 1e9 / 3.0
BINS = 32
ADDED_LIMIT_DB = -12.0
IMAGE_LIMIT_DB = -60.0
# bound on a frame's on-time error; a cycle of the pin delay is 3 ns
ON_TIME_LIMIT_NS = 0.1
SYNC_WORD = 0xC10C53D1C96ECD5F
# bound on any one level's error; a sample formed from a wrong or missing symbol is far beyond it
SAMPLE_LIMIT = 0.5
# a run of tx_on_o low longer than this ends a segment
GAP = 256


def rrc(u, a):
    u = np.abs(np.asarray(u, dtype=float))
    out = np.empty_like(u)
    zero = u < 1e-12
    edge = np.abs(u - 1.0 / (4 * a)) < 1e-9
    rest = ~(zero | edge)
    out[zero] = 1 - a + 4 * a / np.pi
    out[edge] = a / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * a)) +
                                  (1 - 2 / np.pi) * np.cos(np.pi / (4 * a)))
    x = u[rest]
    out[rest] = (np.sin(np.pi * x * (1 - a)) + 4 * a * x * np.cos(np.pi * x * (1 + a))) / (
        np.pi * x * (1 - (4 * a * x) ** 2))
    return out


def crc16(bits):
    crc = 0xFFFF
    for bit in bits:
        feedback = ((crc >> 15) & 1) ^ bit
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x8005
    return crc


def frame_bits(timecode, length):
    bits = [(SYNC_WORD >> (63 - j)) & 1 for j in range(64)]
    bits += [(timecode >> (95 - j)) & 1 for j in range(96)]
    crc = crc16(bits[64:160])
    bits += [(crc >> (15 - j)) & 1 for j in range(16)]
    pn = 0x1FF
    for _ in range(176, length):
        bits.append((pn >> 8) & 1)
        pn = ((pn << 1) & 0x1FF) | (((pn >> 8) ^ (pn >> 4)) & 1)
    return np.array(bits[:length])


def blackman_harris(n):
    k = np.arange(n)
    terms = [0.35875, -0.48829, 0.14128, -0.01168]
    return sum(c * np.cos(2 * np.pi * i * k / n) for i, c in enumerate(terms))


def band_powers(x):
    """Power per FFT bin, scaled so that the bins of white noise sum to its variance."""
    w = blackman_harris(len(x))
    spectrum = np.abs(np.fft.fft(x * w)) ** 2 / (len(x) * np.sum(w ** 2))
    return spectrum, np.fft.fftfreq(len(x), 1 / FS)


def read_frames(path):
    frames, stops = [], []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if words[0] == "frame":
                frames.append({
                    "cycle": int(words[1]), "on_time": float(words[2]), "symbol": float(words[3]),
                    "length": int(words[4]), "sec": int(words[5]), "index": int(words[6]),
                    "ref_id": int(words[7]), "status": int(words[8]), "leap": int(words[10]),
                })
            elif words[0] == "stop":
                stops.append(int(words[1]))
    return frames, sorted(stops)


def segments(cycle, on, stops):
    """Runs of tx_on_o between stops, split where it stays low for more than GAP cycles."""
    cuts = [0] + [int(np.searchsorted(cycle, stop + 1)) for stop in stops] + [len(cycle)]
    runs = []
    for start, end in zip(cuts[:-1], cuts[1:]):
        on_part = start + np.flatnonzero(on[start:end])
        if len(on_part) == 0:
            continue
        breaks = np.flatnonzero(np.diff(on_part) > GAP)
        firsts = np.concatenate(([on_part[0]], on_part[breaks + 1]))
        lasts = np.concatenate((on_part[breaks], [on_part[-1]]))
        runs += [(first, last + 1) for first, last in zip(firsts, lasts)]
    return runs


def timecode_word(frame):
    return (frame["sec"] << 48) | (frame["index"] << 38) | (frame["ref_id"] << 22) | (
        frame["leap"] << 20) | frame["status"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dump")
    parser.add_argument("frames")
    parser.add_argument("--alpha", type=float, required=True)
    parser.add_argument("--bin", type=int, required=True, help="carrier bin of the first run")
    parser.add_argument("--min-frames", type=int, default=1, help="frames that must decode")
    parser.add_argument("--edge-symbols", type=int, default=0,
                        help="symbols at each frame edge left out of the waveform targets")
    parser.add_argument("--no-targets", action="store_true", help="decode and on-time only")
    args = parser.parse_args()

    try:
        data = np.loadtxt(args.dump, ndmin=2)
        frames, stops = read_frames(args.frames)
    except (OSError, ValueError, IndexError) as err:
        print(f"cannot read the dumps: {err}")
        return 1
    if data.shape[0] < 1000 or data.shape[1] != 8:
        print(f"{args.dump} holds {data.shape}, expected 8 columns and a run")
        return 1
    cycle = data[:, 0].astype(np.int64)
    tau, ideal, slope, level, code = data[:, 1], data[:, 2], data[:, 3], data[:, 4], data[:, 5]
    on = data[:, 6] > 0.5
    cosine = data[:, 7]
    failures = []

    runs = segments(cycle, on, stops)
    if not runs:
        print("no cycle with tx_on_o high in the dump")
        return 1

    # symbol edges of broken frames are left out of the waveform targets
    keep = np.ones(len(cycle), bool)
    if args.edge_symbols:
        for frame in frames:
            span = args.edge_symbols * frame["symbol"]
            head = frame["on_time"]
            tail = frame["on_time"] + (frame["length"] - 1) * frame["symbol"]
            keep &= ~((np.abs(tau - head) < span) | (np.abs(tau - tail) < span))

    # a missing, late or stale baseband sample shows as an error of many codes
    for number, (start, end) in enumerate(runs):
        inside = np.zeros(len(cycle), bool)
        inside[start:end] = True
        inside &= keep
        if not inside.any():
            continue
        worst = np.abs(level[inside] - ideal[inside]).max()
        ok = worst <= SAMPLE_LIMIT
        print(f"segment {number}: largest error of the level {worst:.4f} codes "
              f"(bound {SAMPLE_LIMIT}) {'pass' if ok else 'FAIL'}")
        if not ok:
            where = int(cycle[start + np.argmax(np.abs(level[start:end] - ideal[start:end]) * keep[start:end])])
            failures.append(f"level {worst:.3f} codes from the ideal at cycle {where}")

    quant_band = None
    if not args.no_targets:
        for number, (start, end) in enumerate(runs):
            part = slice(start, end)
            if end - start < 20000:
                print(f"segment {number}: {end - start} cycles, too short for the targets, left out")
                continue
            frame = next((f for f in frames if f["on_time"] <= tau[end - 1]), frames[0])
            symbol_ns = frame["symbol"]
            half_band = (1 + args.alpha) / (2 * symbol_ns * 1e-9)

            # the carrier's bin is the one that holds most of the ideal's power; a case may retune
            wanted, freq = band_powers(ideal[part])
            bin_of = np.round(freq / (FS / BINS)).astype(int) % BINS
            positive = freq >= 0
            carrier_bin = int(np.argmax([wanted[(bin_of == k) & positive].sum() for k in range(BINS // 2 + 1)]))
            carrier_hz = carrier_bin * FS / BINS
            quant_band = (1.0 / 12.0) * (2 * half_band) / (FS / 2)

            # added error of the unrounded level in the occupied band
            error = np.where(keep[part], level[part] - ideal[part], 0.0)
            spectrum, freq = band_powers(error)
            band = np.abs(np.abs(freq) - carrier_hz) <= half_band
            added = spectrum[band].sum()
            if number == 0 and carrier_bin != args.bin:
                failures.append(f"carrier in bin {carrier_bin}, expected {args.bin}")
            added_db = 10 * np.log10(max(added, 1e-30) / quant_band)
            ok = added_db <= ADDED_LIMIT_DB
            print(f"segment {number}: {end - start} cycles, added in-band error {added:.3e} codes^2, "
                  f"{added_db:.2f} dB against the 14-bit quantization noise {quant_band:.3e} "
                  f"(limit {ADDED_LIMIT_DB} dB) {'pass' if ok else 'FAIL'}")
            if not ok:
                failures.append(f"added error {added_db:.2f} dB in segment {number}")

            # images and spurs of the codes in every other channelizer bin
            error = np.where(keep[part], code[part] - ideal[part], 0.0)
            spectrum, freq = band_powers(error)
            mirror = (-carrier_bin) % BINS
            carrier_power = wanted[(bin_of == carrier_bin) & (freq >= 0)].sum() if carrier_bin else \
                wanted[bin_of == 0].sum()
            worst_db, worst_bin = -400.0, -1
            for k in range(BINS):
                if k in (carrier_bin, mirror):
                    continue
                power = spectrum[bin_of == k].sum()
                level_db = 10 * np.log10(max(power, 1e-30) / carrier_power)
                if level_db > worst_db:
                    worst_db, worst_bin = level_db, k
            ok = worst_db <= IMAGE_LIMIT_DB
            print(f"segment {number}: carrier bin {carrier_bin}, worst other bin {worst_bin} at "
                  f"{worst_db:.2f} dB (limit {IMAGE_LIMIT_DB} dB) {'pass' if ok else 'FAIL'}")
            if not ok:
                failures.append(f"bin {worst_bin} at {worst_db:.2f} dB in segment {number}")

    # decode and on-time point of every frame that lies whole in one segment
    stop_cycles = [-1] + stops + [cycle[-1] + 1]
    decoded = 0
    worst_on_time = 0.0
    for frame in frames:
        first = frame["on_time"] - 4 * frame["symbol"]
        last = frame["on_time"] + (frame["length"] + 3) * frame["symbol"]
        # the frame lives between the stop before its latch and the next stop
        after = max(s for s in stop_cycles if s < frame["cycle"])
        before = min(s for s in stop_cycles if s > frame["cycle"])
        inside = (cycle > after) & (cycle <= before)
        window = inside & (tau >= first) & (tau <= last)
        indices = np.flatnonzero(window)
        if len(indices) == 0 or tau[inside].min() > first or tau[inside].max() < last:
            continue
        if not np.all(on[indices[len(indices) // 10: -len(indices) // 10]]):
            failures.append(f"frame {frame['sec']}.{frame['index']}: tx_on_o low inside it")
            continue
        start, end = indices[0], indices[-1] + 1
        step = np.median(np.diff(tau[start:end]))

        # coherent matched filter in double precision, sampled at each symbol's center
        half = int(4 * frame["symbol"] / step) + 1
        taps = rrc(np.arange(-half, half + 1) * step / frame["symbol"], args.alpha)
        mixed = np.where(inside, code * cosine, 0.0)
        filtered = signal.fftconvolve(mixed[start - half if start >= half else 0:end + half], taps,
                                      mode="same")
        offset = start - half if start >= half else 0
        centers = frame["on_time"] + np.arange(frame["length"]) * frame["symbol"]
        positions = np.interp(centers, tau[start:end], np.arange(start, end))
        values = np.interp(positions - offset, np.arange(len(filtered)), filtered)
        bits = (values < 0).astype(int)
        expected = frame_bits(timecode_word(frame), frame["length"])
        counted = np.ones(frame["length"], bool)
        if args.edge_symbols:
            counted[:args.edge_symbols] = False
            counted[-args.edge_symbols:] = False
        errors = int(np.sum((bits != expected) & counted))
        word = int("".join(str(b) for b in bits[64:160]), 2)
        crc_ok = crc16(list(bits[64:160])) == int("".join(str(b) for b in bits[160:176]), 2)
        sec, index = word >> 48, (word >> 38) & 0x3FF

        # on-time error from the frame's symbols: code(tau) = V(tau - delta)
        symbols = (tau[start:end] >= frame["on_time"]) & (
            tau[start:end] <= frame["on_time"] + (frame["length"] - 1) * frame["symbol"])
        if args.edge_symbols:
            symbols &= keep[start:end]
        e = (level - ideal)[start:end][symbols]
        d = slope[start:end][symbols]
        delta = -np.sum(e * d) / np.sum(d * d)
        worst_on_time = max(worst_on_time, abs(delta))
        good = errors == 0 and crc_ok and sec == frame["sec"] and index == frame["index"] and \
            abs(delta) <= ON_TIME_LIMIT_NS
        print(f"frame latched at cycle {frame['cycle']}: decoded sec {sec} index {index}, "
              f"expected sec {frame['sec']} index {frame['index']}, {errors} symbol errors, "
              f"CRC {'good' if crc_ok else 'bad'}, on-time error {delta * 1e3:+.3f} ps "
              f"{'pass' if good else 'FAIL'}")
        if not good:
            failures.append(f"frame {frame['sec']}.{frame['index']} decoded as {sec}.{index}, "
                            f"{errors} symbol errors, on-time {delta * 1e3:+.3f} ps")
        decoded += 1

    if decoded < args.min_frames:
        failures.append(f"{decoded} whole frames decoded, expected at least {args.min_frames}")
    print(f"{decoded} frames decoded, worst on-time error {worst_on_time * 1e3:.3f} ps "
          f"(bound {ON_TIME_LIMIT_NS * 1e3:.0f} ps)")
    for failure in failures:
        print(f"FAIL: {failure}")
    print("wave check " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
