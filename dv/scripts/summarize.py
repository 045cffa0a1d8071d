#!/usr/bin/env python3
"""Summarize test exit codes; known failures are reported but do not fail the run."""
import argparse
import pathlib
import sys


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    logs = pathlib.Path(args.logs)
    known = set()
    known_path = pathlib.Path(args.known)
    if known_path.exists():
        for line in known_path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line)

    passed, failed, known_failed, unexpected_pass = [], [], [], []
    for test in args.tests:
        rc_file = logs / f"{test}.rc"
        if not rc_file.exists():
            status = "no result"
            ok = False
        else:
            code = rc_file.read_text().strip()
            ok = code == "0"
            status = "pass" if ok else f"fail (exit {code})"
        seconds = ""
        time_file = logs / f"{test}.time"
        if time_file.exists():
            seconds = f"{time_file.read_text().strip()} s"
        tag = ""
        if test in known:
            tag = " [known issue]"
            if ok:
                unexpected_pass.append(test)
            else:
                known_failed.append(test)
        if ok:
            passed.append(test)
        elif test not in known:
            failed.append(test)
        print(f"{test:40s} {status:16s} {seconds:>7s}{tag}")

    for test in failed:
        log = logs / f"{test}.log"
        print(f"--- tail of {log}")
        if log.exists():
            print("\n".join(log.read_text(errors="replace").splitlines()[-25:]))

    if unexpected_pass:
        print("listed as known issues but passed: " + " ".join(unexpected_pass))
    if known_failed:
        print("known issues still failing: " + " ".join(known_failed))
    print(f"{len(passed)} passed, {len(failed) + len(known_failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
