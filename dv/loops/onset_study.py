#!/usr/bin/env python3
"""Summarize the loop testbench's onset runs: lock after onset and carrier lock after the pass."""
import pathlib
import re
import statistics
import sys

RECORD = re.compile(
    r"^onset (\d+) channel (\d) offset (\S+) Hz lead (\S+): pass (-?\d+), carrier lock (-?\d+) "
    r"after pass, lock (-?\d+) after onset, releases (\d+), drops (\d+), quadrature (\d+)$")
SUMMARY = re.compile(r"^onsets (\d+) at (\S+) MBd")
LIMIT = 600


def describe(name, values):
    reached = [v for v in values if v >= 0]
    never = len(values) - len(reached)
    late = sum(1 for v in values if v < 0 or v > LIMIT)
    ordered = sorted(v if v >= 0 else float("inf") for v in values)
    p99 = ordered[int(0.99 * (len(ordered) - 1))]
    print(f"  {name}: mean {statistics.mean(reached):.0f}, sd {statistics.pstdev(reached):.0f}, "
          f"99th percentile {p99}, latest {max(reached)}, above {LIMIT} {late}, never {never}")


def main(folders):
    status = 0
    for folder in folders:
        logs = sorted(pathlib.Path(folder).glob("seed_*.log"))
        records = []
        runs = 0
        for log in logs:
            lines = log.read_text().splitlines()
            if any(SUMMARY.match(line) for line in lines):
                runs += 1
            else:
                print(f"no summary in {log}")
                status = 1
            records += [RECORD.match(line) for line in lines if RECORD.match(line)]
        if not records:
            print(f"{folder}: no onsets")
            status = 1
            continue
        early = sum(1 for r in records if int(r[5]) < 0)
        dropped = sum(1 for r in records if int(r[9]) > 0)
        print(f"{folder}: {len(records)} onsets in {runs} runs, {early} passes ahead of the onset, "
              f"{dropped} onsets with a drop")
        describe("carrier lock after the pass (strobes)", [int(r[6]) for r in records])
        describe("carrier and symbol lock after the onset (symbols)", [int(r[7]) for r in records])
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
