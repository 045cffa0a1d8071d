#!/usr/bin/env python3
"""Order tests by their recorded CPU time, and record those times from a test run."""
import argparse
import pathlib
import re
import sys


def read_costs(path):
    costs = {}
    if not path.exists():
        return costs
    for line in path.read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if len(fields) >= 2:
            costs[fields[0]] = float(fields[1])
    return costs


def shell_seconds(text):
    """User and system seconds of the children, the second line that the shell's times prints."""
    lines = [line for line in text.splitlines() if line.strip()]
    if len(lines) < 2:
        return None
    total = 0.0
    for minutes, seconds in re.findall(r"(\d+)m([\d.]+)s", lines[1]):
        total += 60 * int(minutes) + float(seconds)
    return total


def order(args):
    costs = read_costs(args.costs)

    # a test without a recorded cost may be long, so it starts with the longest
    unknown = [test for test in args.tests if test not in costs]
    known = sorted((test for test in args.tests if test in costs), key=lambda test: -costs[test])
    print(" ".join(args.prefix + test + args.suffix for test in unknown + known))
    return 0


def record(args):
    lines = []
    missing = []
    for test in args.tests:
        cpu = args.logs / f"{test}.cpu"
        seconds = shell_seconds(cpu.read_text()) if cpu.exists() else None
        if seconds is None:
            missing.append(test)
            continue
        lines.append((seconds, test))
    if missing:
        print("no CPU time recorded for " + " ".join(missing))
        return 1
    lines.sort(key=lambda line: (-line[0], line[1]))
    text = "# CPU seconds of each test in one run, longest first\n"
    text += "".join(f"{test} {seconds:.1f}\n" for seconds, test in lines)
    args.out.write_text(text)
    print(f"{len(lines)} tests, {sum(seconds for seconds, _ in lines):.0f} CPU seconds in all")
    return 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    order_parser = commands.add_parser("order", help="print the tests longest first")
    order_parser.add_argument("--costs", required=True, type=pathlib.Path)
    order_parser.add_argument("--prefix", default="", help="put before every name")
    order_parser.add_argument("--suffix", default="", help="put after every name")
    order_parser.add_argument("tests", nargs="*")
    record_parser = commands.add_parser("record", help="write the costs of the last run")
    record_parser.add_argument("--logs", required=True, type=pathlib.Path)
    record_parser.add_argument("--out", required=True, type=pathlib.Path)
    record_parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    return order(args) if args.command == "order" else record(args)


if __name__ == "__main__":
    sys.exit(main())
