#!/usr/bin/env python3
"""Summarize loop testbench runs over many model seeds: lock per rate and failed runs."""
import re
import statistics
import sys

RATES = {0: 1.25, 1: 1.25, 2: 2.5, 3: 2.5, 4: 5.0, 5: 5.0, 6: 2.5}


def main(paths):
    locks = {1.25: [], 2.5: [], 5.0: []}
    failed = []
    missing = []
    first = [0, 0]
    late = [0, 0]
    for path in sorted(paths):
        text = open(path).read()
        result = re.search(r"(\d+) passed, (\d+) failed", text)
        if not result:
            missing.append(path)
            continue
        if result.group(2) != "0":
            failed.append((path, re.findall(r"^ERROR: .*?: (.*)$", text, re.MULTILINE)))
        for channel, lock in re.findall(r"channel (\d) rate .*?lock at symbol (-?\d+)", text):
            locks[RATES[int(channel)]].append(int(lock))
        for errors, count, later, later_count in re.findall(
                r"decision errors (\d+) of the first (\d+) symbols after lock, (\d+) of (\d+)", text):
            first[0] += int(errors)
            first[1] += int(count)
            late[0] += int(later)
            late[1] += int(later_count)
    print(f"{len(paths)} runs")
    for rate, values in locks.items():
        if values:
            print(f"{rate} MBd: {len(values)} channels, mean lock {statistics.mean(values):.0f}, "
                  f"latest {max(values)}")
    if first[1] and late[1]:
        print(f"decision errors: {first[0]} of {first[1]} in the first symbols after lock, "
              f"{late[0]} of {late[1]} later")
    for path, checks in failed:
        print(f"failed: {path}")
        for check in checks:
            print(f"   {check}")
    for path in missing:
        print(f"no result: {path}")
    return 1 if missing or failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
