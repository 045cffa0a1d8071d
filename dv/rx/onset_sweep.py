#!/usr/bin/env python3
"""Late onsets and failed checks of the onset sweep's logs, by form."""

import argparse
import re
import sys
from pathlib import Path

NAME = re.compile(r"^(\w+)_s(\d+)$")
PLACED = re.compile(
    r"^channel (\d+): (-?\d+) Hz from bin (\d+), phase ([\d.]+) cycle, onset (-?\d+) symbols "
    r"after the enable, before epoch (-?\d+)$")
EPOCH = re.compile(
    r"^channel (\d+): onset (-?[\d.]+) symbols into epoch (-?\d+), echo ([\d.]+) at "
    r"(-?[\d.]+) symbols, equalizer ([01])$")
LOOP = re.compile(
    r"^channel (\d+): at onset the model's loop is at (-?[\d.]+) kHz, present ([01]), "
    r"lock ([01])$")
JUDGED = re.compile(
    r"^channel (\d+): carrier onset, block locked at epoch (none|-?\d+), model at (none|-?\d+), "
    r"deadline (-?\d+), status ([01]{3})$")
RELATIVE = re.compile(
    r"^channel (\d+): counted from the onset's epoch, block locked at (none|-?\d+), "
    r"model at (none|-?\d+), deadline (-?\d+)$")
LOCK_TIMES = re.compile(
    r"^channel (\d+): symbols from onset to carrier lock (none|\d+), symbol lock (none|\d+) "
    r"in the block, (none|\d+) and (none|\d+) in the model$")
ACQUIRED = re.compile(r"^(\d+) of (\d+) onsets acquired within four epochs$")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")
CHECK_FAILED = re.compile(r"check failed: (.*)$")
LATE_CHECKS = (
    re.compile(r"^channel \d+: no record with all three locks by epoch -?\d+"),
    re.compile(r"^channel \d+: the model has no record with all three locks by epoch -?\d+"),
)
CPU = re.compile(r"^(\d+)m([\d.]+)s (\d+)m([\d.]+)s$")


class ParseError(Exception):
    pass


def epoch(text):
    return None if text == "none" else int(text)


def cpu_seconds(path):
    lines = path.read_text().split("\n")
    if len(lines) < 2:
        raise ParseError(f"{path}: no children's times")
    m = CPU.match(lines[1].strip())
    if not m:
        raise ParseError(f"{path}: unparsed times {lines[1]!r}")
    return 60 * int(m.group(1)) + float(m.group(2)) + 60 * int(m.group(3)) + float(m.group(4))


def parse_run(log):
    name = NAME.match(log.stem)
    if not name:
        raise ParseError(f"{log}: name is not FORM_sSEED")
    run = {"form": name.group(1), "seed": int(name.group(2)), "channels": {}, "failed": [],
           "summary": None, "acquired": None}
    rc_path = log.with_suffix(".rc")
    if not rc_path.exists():
        raise ParseError(f"{rc_path}: missing")
    run["rc"] = int(rc_path.read_text().strip())
    run["cpu"] = cpu_seconds(log.with_suffix(".cpu"))

    def channel(index):
        return run["channels"].setdefault(int(index), {})

    for line in log.read_text(errors="replace").split("\n"):
        line = line.strip()
        m = PLACED.match(line)
        if m:
            ch = channel(m.group(1))
            ch["offset_hz"] = int(m.group(2))
            ch["bin"] = int(m.group(3))
            ch["onset"] = int(m.group(5))
            continue
        m = EPOCH.match(line)
        if m:
            ch = channel(m.group(1))
            ch["into_epoch"] = float(m.group(2))
            ch["echo"] = float(m.group(4))
            ch["echo_delay"] = float(m.group(5))
            ch["equalizer"] = m.group(6) == "1"
            continue
        m = LOOP.match(line)
        if m:
            channel(m.group(1))["loop_khz"] = float(m.group(2))
            continue
        m = JUDGED.match(line)
        if m:
            ch = channel(m.group(1))
            ch["block"] = epoch(m.group(2))
            ch["model"] = epoch(m.group(3))
            ch["deadline"] = int(m.group(4))
            ch["status"] = m.group(5)
            continue
        m = RELATIVE.match(line)
        if m:
            ch = channel(m.group(1))
            ch["block_rel"] = epoch(m.group(2))
            ch["model_rel"] = epoch(m.group(3))
            ch["deadline_rel"] = int(m.group(4))
            continue
        m = LOCK_TIMES.match(line)
        if m:
            ch = channel(m.group(1))
            ch["car"], ch["sym"], ch["model_car"], ch["model_sym"] = (
                epoch(m.group(k)) for k in range(2, 6))
            continue
        m = ACQUIRED.match(line)
        if m:
            run["acquired"] = (int(m.group(1)), int(m.group(2)))
            continue
        m = SUMMARY.match(line)
        if m:
            run["summary"] = (int(m.group(1)), int(m.group(2)))
            continue
        m = CHECK_FAILED.search(line)
        if m:
            run["failed"].append(m.group(1))

    if run["summary"] is None or run["acquired"] is None:
        raise ParseError(f"{log}: the run did not finish (exit code {run['rc']})")
    keys = ("offset_hz", "onset", "into_epoch", "echo_delay", "loop_khz", "block", "model",
            "deadline", "block_rel", "model_rel", "deadline_rel", "car", "sym", "model_car", "model_sym")
    if len(run["channels"]) != run["acquired"][1]:
        raise ParseError(f"{log}: {len(run['channels'])} channels logged, "
                         f"{run['acquired'][1]} onsets counted")
    for index, ch in run["channels"].items():
        missing = [k for k in keys if k not in ch]
        if missing:
            raise ParseError(f"{log}: channel {index} lacks {', '.join(missing)}")
    if (run["rc"] == 0) != (run["summary"][1] == 0):
        raise ParseError(f"{log}: exit code {run['rc']} with {run['summary'][1]} failed checks")
    return run


def late(lock, deadline):
    return lock is None or lock > deadline


def text(value):
    return "none" if value is None else str(value)


def spread(values):
    """Median, 99th percentile and largest of lock times, an absent lock counted as largest."""
    ordered = sorted(float("inf") if v is None else v for v in values)
    count = len(ordered)

    def show(v):
        return "none" if v == float("inf") else f"{v:.0f}"

    return (f"median {show(ordered[count // 2])}, 99th percentile "
            f"{show(ordered[min(count - 1, int(0.99 * count))])}, largest {show(ordered[-1])}")


def report(runs):
    lines = []
    worst = 0
    forms = sorted({r["form"] for r in runs})
    for form in forms:
        these = [r for r in runs if r["form"] == form]
        onsets = [(r, c, ch) for r in these for c, ch in sorted(r["channels"].items())]
        block_late = [o for o in onsets if late(o[2]["block"], o[2]["deadline"])]
        model_late = [o for o in onsets if late(o[2]["model"], o[2]["deadline"])]
        past_four = [o for o in onsets if late(o[2]["block_rel"], 4)]
        other = [(r, f) for r in these for f in r["failed"]
                 if not any(p.match(f) for p in LATE_CHECKS)]
        lines.append(f"form {form}: {len(these)} runs, {len(onsets)} onsets, "
                     f"{sum(r['cpu'] for r in these):.0f} s CPU "
                     f"({min(r['cpu'] for r in these):.1f} to {max(r['cpu'] for r in these):.1f} s a run)")
        lines.append(f"  block late against the deadline: {len(block_late)}, "
                     f"model late: {len(model_late)}")
        lines.append(f"  block locked after epoch 4 counted from the onset's epoch: "
                     f"{len(past_four)}")
        for who, car in (("block", "car"), ("model", "model_car")):
            times = [o[2][car] for o in onsets]
            lines.append(f"  {who} symbols from onset to carrier lock: {spread(times)}, "
                         f"{sum(t is None or t > 600 for t in times)} beyond 600")
        lines.append(f"  other failed checks: {len(other)} in "
                     f"{len({id(r) for r, _ in other})} runs")
        shown = sorted({(r["seed"], c): (r, c, ch) for r, c, ch in block_late + model_late}.values(),
                       key=lambda o: (o[0]["seed"], o[1]))
        if shown:
            lines.append("  late onsets (epochs counted from the onset's epoch):")
            lines.append("    seed  ch  offset kHz  onset sym  into epoch  echo sym  loop kHz  "
                         "block  model  deadline  carrier lock sym (block, model)")
        for r, c, ch in shown:
            lines.append(
                f"    {r['seed']:4d}  {c:2d}  {ch['offset_hz'] / 1e3:+10.1f}  {ch['onset']:9d}  "
                f"{ch['into_epoch']:10.0f}  {ch['echo_delay']:8.3f}  {ch['loop_khz']:+8.1f}  "
                f"{text(ch['block_rel']):>5}  {text(ch['model_rel']):>5}  {ch['deadline_rel']:8d}  "
                f"{text(ch['car']):>5}  {text(ch['model_car']):>5}")
        for r, f in other:
            lines.append(f"  seed {r['seed']}: {f}")
        if block_late or model_late or other:
            worst = 1
    return lines, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--report", type=Path, help="file to write the report to as well")
    parser.add_argument("logs", nargs="+", type=Path)
    args = parser.parse_args()
    runs = []
    try:
        for log in args.logs:
            if not log.exists():
                raise ParseError(f"{log}: missing")
            runs.append(parse_run(log))
    except ParseError as error:
        print(f"onset sweep: {error}", file=sys.stderr)
        return 2
    lines, status = report(runs)
    print("\n".join(lines))
    if args.report:
        args.report.write_text("\n".join(lines) + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
