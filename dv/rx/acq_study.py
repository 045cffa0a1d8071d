#!/usr/bin/env python3
"""Acquisition study of the late receive runs from the probe's log lines."""

import argparse
import re
import sys
from pathlib import Path

SOURCES = ("block", "model")

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")
CYCLES = re.compile(r"^\d+ cycles simulated$")
CHECK_FAILED = re.compile(r"check failed: (.*)$")
MISS = re.compile(r"^channel (\d+): no record with all three locks by epoch (-?\d+)$")
ACQUIRED = re.compile(
    r"^channel (\d+): onset before epoch (-?\d+), block locked at epoch (none|-?\d+), "
    r"model at (none|-?\d+), deadline (-?\d+)$")
PROBE_HEAD = re.compile(
    r"^PROBE ch(\d+) carrier (\d+) Hz onset (-?[\d.]+) us first_epoch (-?\d+) "
    r"sync_start (-?[\d.]+) sync_end (-?[\d.]+) deadline (-?\d+) release_to_onset (-?\d+)$")
PROBE_EVENTS = re.compile(r"^PROBE ch(\d+) (block|model) events:(.*)$")
PROBE_FRAMES = re.compile(r"^PROBE ch(\d+) (block|model) frames:(.*)$")
PROBE_SET = re.compile(r"^PROBE ch(\d+) onset_freq (-?[\d.]+) kHz at symbol (-?[\d.]+)$")

EVENT_ONSET = re.compile(
    r"^onset\(F=(-?[\d.]+)k,restarts=(\d+),range=(-?[\d.]+)k\.\.(-?[\d.]+)k\)$")
EVENT_LOCK = re.compile(r"^(car|sym)([01])@(-?\d+)(?:\(F=(-?[\d.]+)k\))?$")
EVENT_RESTART = re.compile(r"^restart@(-?\d+)$")
FRAME_ABSENT = re.compile(r"^e(-?\d+):-$")
FRAME = re.compile(r"^e(-?\d+):crc([01])/([01])([01])([01])\[(inv|0|unseen|(\d+)@(\d+)\.\.(\d+))\]$")


class ParseError(Exception):
    pass


def parse_events(text, where):
    events = {"onset": None, "car": [], "sym": [], "restart": []}
    for token in text.split():
        m = EVENT_ONSET.match(token)
        if m:
            events["onset"] = {"f_khz": float(m.group(1)), "restarts": int(m.group(2)),
                               "range": (float(m.group(3)), float(m.group(4)))}
            continue
        m = EVENT_LOCK.match(token)
        if m:
            if (m.group(1) == "car") != (m.group(4) is not None):
                raise ParseError(f"{where}: event {token!r}")
            events[m.group(1)].append((int(m.group(2)), int(m.group(3))))
            continue
        m = EVENT_RESTART.match(token)
        if m:
            events["restart"].append(int(m.group(1)))
            continue
        raise ParseError(f"{where}: event {token!r}")
    if events["onset"] is None:
        raise ParseError(f"{where}: no onset event")
    return events


def parse_frames(text, where):
    frames = []
    for token in text.split():
        m = FRAME_ABSENT.match(token)
        if m:
            frames.append({"epoch": int(m.group(1)), "present": False})
            continue
        m = FRAME.match(token)
        if not m:
            raise ParseError(f"{where}: frame {token!r}")
        frames.append({
            "epoch": int(m.group(1)), "present": True, "crc": m.group(2) == "1",
            "car": m.group(3) == "1", "sym": m.group(4) == "1", "frame": m.group(5) == "1",
            "errors": m.group(6) if m.group(7) is None else
                      (int(m.group(7)), int(m.group(8)), int(m.group(9))),
        })
    if not frames:
        raise ParseError(f"{where}: no frames")
    return frames


def parse_log(path, zero):
    if not path.exists():
        raise ParseError(f"{path}: missing")
    rc_path = path.with_suffix(".rc")
    if not rc_path.exists():
        raise ParseError(f"{rc_path}: missing")
    rc = int(rc_path.read_text().strip())
    run = {"channels": {}, "misses": {}, "acquired": {}, "other_failures": [], "sets": {}}
    summary = None
    cycles = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        where = f"{path}:{number}"
        m = SUMMARY.match(line)
        if m:
            summary = (int(m.group(1)), int(m.group(2)))
            continue
        if CYCLES.match(line):
            cycles = True
            continue
        m = CHECK_FAILED.search(line)
        if m:
            miss = MISS.match(m.group(1))
            if miss:
                run["misses"][int(miss.group(1))] = int(miss.group(2))
            else:
                run["other_failures"].append(m.group(1))
            continue
        m = ACQUIRED.match(line)
        if m:
            run["acquired"][int(m.group(1))] = {
                "first": int(m.group(2)), "block": m.group(3), "model": m.group(4),
                "deadline": int(m.group(5))}
            continue
        if not line.startswith("PROBE"):
            continue
        m = PROBE_HEAD.match(line)
        if m:
            channel = run["channels"].setdefault(int(m.group(1)), {})
            channel["head"] = {
                "carrier_hz": int(m.group(2)), "onset_us": float(m.group(3)),
                "first_epoch": int(m.group(4)), "sync_start": float(m.group(5)),
                "sync_end": float(m.group(6)), "deadline": int(m.group(7)),
                "release_to_onset": int(m.group(8))}
            continue
        m = PROBE_EVENTS.match(line)
        if m:
            channel = run["channels"].setdefault(int(m.group(1)), {})
            channel[m.group(2) + "_events"] = parse_events(m.group(3), where)
            continue
        m = PROBE_FRAMES.match(line)
        if m:
            channel = run["channels"].setdefault(int(m.group(1)), {})
            channel[m.group(2) + "_frames"] = parse_frames(m.group(3), where)
            continue
        m = PROBE_SET.match(line)
        if m:
            run["sets"][int(m.group(1))] = float(m.group(2))
            continue
        raise ParseError(f"{where}: unreadable probe line")

    if summary is None or not cycles:
        raise ParseError(f"{path}: the run did not finish (no cycle count or check summary)")
    if (rc != 0) != (summary[1] > 0):
        raise ParseError(f"{path}: exit code {rc} with {summary[1]} failed checks")
    if not run["channels"]:
        raise ParseError(f"{path}: no probe output")
    needed = ["head"] + [s + "_events" for s in SOURCES] + [s + "_frames" for s in SOURCES]
    for c, channel in run["channels"].items():
        for key in needed:
            if key not in channel:
                raise ParseError(f"{path}: channel {c} has no probe {key.replace('_', ' ')} line")
        if c not in run["acquired"]:
            raise ParseError(f"{path}: channel {c} has no acquisition line")
    for c in run["misses"]:
        if c not in run["channels"]:
            raise ParseError(f"{path}: late channel {c} has no probe output")
    if zero and set(run["sets"]) != set(run["channels"]):
        raise ParseError(f"{path}: the integrator was not set at onset on every channel")
    if summary[1] != len(run["misses"]) + len(run["other_failures"]):
        raise ParseError(f"{path}: {summary[1]} failed checks, "
                         f"{len(run['misses']) + len(run['other_failures'])} read")
    run["summary"] = summary
    return run


def held_lock(transitions):
    """Start of the lock interval that is held to the end of the run, and the losses after onset."""
    state = 0
    start = None
    losses = 0
    for value, symbol in transitions:
        if value == 1 and state == 0:
            start = symbol
        if value == 0 and state == 1 and symbol >= 0:
            losses += 1
        state = value
    if state == 0:
        return "none", losses
    text = f"{start}" if start >= 0 else f"set before onset ({start})"
    return text, losses


def good(frame):
    return frame["present"] and frame["crc"] and frame["car"] and frame["sym"] and frame["frame"]


def first_good(frames):
    for frame in frames:
        if good(frame):
            return frame["epoch"]
    return f"none by {frames[-1]['epoch']}"


def frame_text(frame):
    if not frame["present"]:
        return f"e{frame['epoch']} none"
    locks = f"{int(frame['car'])}{int(frame['sym'])}{int(frame['frame'])}"
    if frame["crc"]:
        return f"e{frame['epoch']} pass ({locks})"
    if frame["errors"] == "inv":
        errors = "all bits inverted"
    elif frame["errors"] == "unseen":
        errors = "errors only in status bits the record does not carry"
    else:
        count, first, last = frame["errors"]
        errors = f"1 bit error in bit {first}" if count == 1 else \
                 f"{count} bit errors in bits {first} to {last}"
    return f"e{frame['epoch']} fail ({locks}, {errors})"


def report_late(name, run):
    for c in sorted(run["misses"]):
        channel = run["channels"][c]
        head = channel["head"]
        print(f"{name} channel {c}: onset {head['onset_us']:.1f} us, "
              f"{head['release_to_onset']} symbols after release, deadline epoch {head['deadline']}")
        print(f"  first sync word (epoch {head['first_epoch']}): symbols "
              f"{head['sync_start']:.1f} to {head['sync_end']:.1f} after onset")
        for source in SOURCES:
            events = channel[source + "_events"]
            sym, sym_losses = held_lock(events["sym"])
            car, car_losses = held_lock(events["car"])
            frames = []
            for frame in channel[source + "_frames"]:
                frames.append(frame_text(frame))
                if good(frame):
                    break
            else:
                frames.append("no good frame")
            onset = events["onset"]
            print(f"  {source}: F at onset {onset['f_khz']:.1f} kHz "
                  f"(range {onset['range'][0]:.1f} to {onset['range'][1]:.1f} kHz, "
                  f"{onset['restarts']} restarts before onset, {len(events['restart'])} in all)")
            print(f"  {source}: symbol lock {sym} (lost {sym_losses} after onset), "
                  f"carrier lock {car} (lost {car_losses} after onset), "
                  f"first good epoch {first_good(channel[source + '_frames'])}")
            print(f"  {source}: frames {', '.join(frames)}")


def locked_counts(run, source):
    total = 0
    failed = 0
    for channel in run["channels"].values():
        for frame in channel[source + "_frames"]:
            if frame["present"] and frame["car"] and frame["sym"]:
                total += 1
                failed += 0 if frame["crc"] else 1
    return total, failed


def run_key(run):
    return tuple(
        (c, tuple(tuple(sorted(f.items())) for f in run["channels"][c][s + "_frames"]))
        for c in sorted(run["channels"]) for s in SOURCES)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--logs", required=True, type=Path)
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    try:
        probe = {name: parse_log(args.logs / "probe" / f"{name}.log", False) for name in args.runs}
        zero = {name: parse_log(args.logs / "zero" / f"{name}.log", True) for name in args.runs}
    except (ParseError, ValueError) as error:
        print(f"acq_study: {error}", file=sys.stderr)
        return 1

    print("Late channels, block and model (symbols counted from onset)")
    for name in args.runs:
        if not probe[name]["misses"]:
            print(f"{name}: no late channel")
        report_late(name, probe[name])
        if probe[name]["other_failures"]:
            print(f"{name}: other failed checks: {'; '.join(probe[name]['other_failures'])}")

    # runs with the same frames on every channel are counted once
    distinct = {}
    for name in args.runs:
        distinct.setdefault(run_key(probe[name]), name)
    print()
    print("Frames decoded with both loops locked that fail their CRC")
    for label, names in (("distinct runs", list(distinct.values())), ("all runs", args.runs)):
        parts = []
        for source in SOURCES:
            counts = [locked_counts(probe[n], source) for n in names]
            total = sum(count[0] for count in counts)
            failed = sum(count[1] for count in counts)
            if total == 0:
                print(f"acq_study: no locked frames in the {source}", file=sys.stderr)
                return 1
            parts.append(f"{source} {100.0 * failed / total:.1f}% ({failed} of {total})")
        print(f"  {len(names)} {label}: {', '.join(parts)}")
    print(f"  distinct runs: {' '.join(distinct.values())}")

    print()
    print("Frequency integrator set to zero at onset")
    still = []
    for name in args.runs:
        run = zero[name]
        late = ", ".join(
            f"channel {c} block at {first_good(run['channels'][c]['block_frames'])}, "
            f"model at {first_good(run['channels'][c]['model_frames'])}, "
            f"deadline {run['channels'][c]['head']['deadline']}" for c in sorted(run["misses"]))
        print(f"  {name}: {'misses, ' + late if late else 'acquires in time'}")
        if run["misses"]:
            still.append(name)
    print(f"  still missing: {len(still)} of {len(args.runs)}: {' '.join(still) if still else 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
