#!/usr/bin/env python3
"""Apply each drawn fault to a copy of the tree and run the test named for it."""
import argparse
import csv
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
from jobslots import Slots  # noqa: E402


def read_list(path):
    entries = {}
    file = pathlib.Path(path)
    if not file.exists():
        return entries
    for line in file.read_text().splitlines():
        body, _, reason = line.partition("#")
        body = body.strip()
        if body:
            entries[body.split()[0]] = reason.strip()
    return entries


def copy_tree(root, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for name in ["Makefile", "rtl", "dv", "tools", "sw", "syn"]:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, target / name)


def builds(work, logs, test):
    """Whether a failed test's own sources build.

    Only a test that is one simulator command can be built alone. Others count as built,
    and the whole large build has been built before them.
    """
    make = ["make", "--no-print-directory", "-C", str(work), f"BUILD={logs}"]
    check = subprocess.run(make + ["-n", f"build-check-{test}"], capture_output=True, text=True).stdout.strip()
    recipe = subprocess.run(make + ["-n", "-B", f"{logs}/logs/{test}.log"], capture_output=True, text=True).stdout
    if not check or check in recipe or any(mark in check for mark in ("&&", ";", "|")):
        return True
    return subprocess.run(make + [f"build-check-{test}"], capture_output=True, text=True).returncode == 0


PROOF_TIMEOUT = 600
# a faulted test that hangs past this ends as a survivor, never as a kill
TEST_TIMEOUT = 1800


def sby_job(root, work, name, faulted):
    """Write the proof's job with its sources resolved, gate/ files from the faulted copy.

    Returns the job file, or None with a reason when the proof does not read the faulted file.
    """
    source = root / "formal" / f"{name}.sby"
    if not source.exists():
        return None, f"no proof file formal/{name}.sby"
    lines = []
    section = ""
    gate_files = []
    for line in source.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("[") and stripped.endswith("]"):
            section = stripped
        elif section == "[files]" and stripped and not stripped.startswith("#"):
            fields = stripped.split()
            path = fields[-1]
            destination = fields[0] if len(fields) == 2 else pathlib.Path(path).name
            if destination.startswith("gate/"):
                gate_files.append(path)
                line = f"{destination} {work / path}"
            else:
                line = f"{destination} {root / path}"
        lines.append(line)
    if faulted not in gate_files:
        return None, f"formal/{name}.sby does not read {faulted} from the faulted copy"
    job = work / "proofs" / f"{name}.sby"
    job.parent.mkdir(parents=True, exist_ok=True)
    job.write_text("\n".join(lines) + "\n")
    return job, ""


def run_sby(root, work, name, faulted):
    """Run one proof on the faulted copy; every task must end in PASS."""
    job, reason = sby_job(root, work, name, faulted)
    if job is None:
        return False, reason
    prefix = work / "proofs" / name
    start = time.monotonic()
    try:
        result = subprocess.run(["sby", "-f", "--prefix", str(prefix), str(job)], cwd=job.parent,
                                capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, f"{name} timed out after {PROOF_TIMEOUT} s"
    except OSError as error:
        return False, f"{name} did not run: {error}"
    (work / "proofs" / f"{name}.log").write_text(result.stdout + result.stderr)
    seconds = time.monotonic() - start
    statuses = sorted(prefix.parent.glob(prefix.name + "*/status"))
    verdicts = [(path.read_text().split() or [""])[0] for path in statuses]
    if result.returncode != 0 or not verdicts or any(verdict != "PASS" for verdict in verdicts):
        summary = [line for line in result.stdout.splitlines()
                   if "DONE" in line or "Assert failed" in line]
        return False, f"{name} not proved: " + " | ".join(summary[-4:])
    return True, f"{name} proved in {seconds:.0f} s"


def run_one(root, build, row):
    work = build / row["id"]
    copy_tree(root, work)
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # a line that moved is found by its text when that text is unique in the file
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row["id"], "line gone", ""
        number = matches[0]
    original = lines[number - 1]
    indent = original[: len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    logs = work / "build"
    tests = row["test"].split()
    check = subprocess.run(
        ["make", "--no-print-directory", "-C", str(work), f"BUILD={logs}", "build-check-rtl"],
        capture_output=True,
        text=True,
    )
    if check.returncode != 0:
        return row["id"], "does not build", check.stdout[-400:] + check.stderr[-400:]
    # sby:<proof> entries must all pass, each reading the faulted file from the copy
    proofs = [test.split(":", 1)[1] for test in tests if test.startswith("sby:")]
    if proofs:
        details = []
        for name in proofs:
            passed, detail = run_sby(root, work, name, row["file"])
            details.append(detail)
            if not passed:
                return row["id"], "survived", "; ".join(details)
        return row["id"], "proved equivalent by sby", "; ".join(details)
    for test in tests:
        # eqy:<module>:<target>+<target> proves the fault equivalent instead of killing it
        if test.startswith("eqy:"):
            _, module, targets = test.split(":", 2)
            proof = subprocess.run(
                [sys.executable, str(root / "dv/kill/equiv.py"), "--gold", str(root), "--gate", str(work),
                 "--top", module, "--targets", *targets.split("+"), "--work", str(work / "equiv")],
                capture_output=True,
                text=True,
            )
            if proof.returncode == 0:
                return row["id"], "proved equivalent by eqy", ""
            return row["id"], "survived", "equivalence not proved: " + proof.stdout.strip()[-300:]
        process = subprocess.Popen(
            ["make", "--no-print-directory", "-C", str(work), f"BUILD={logs}", f"test-{test}"],
            stdout=subprocess.DEVNULL,
            stderr=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            returncode = process.wait(timeout=TEST_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return row["id"], "survived", f"{test} timed out after {TEST_TIMEOUT} s"
        if returncode != 0:
            if not builds(work, logs, test):
                return row["id"], f"does not build for {test}", ""
            return row["id"], f"killed by {test}", ""
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--enabled", default="dv/mutants/enabled_units.txt")
    parser.add_argument("--waivers", default="dv/mutants/waivers.txt")
    parser.add_argument("--survivors", default="dv/mutants/known_survivors.txt")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--rows", nargs="*", default=[], help="run these rows only")
    args = parser.parse_args()

    root = pathlib.Path(".").resolve()
    build = pathlib.Path(args.build).resolve()
    enabled = read_list(args.enabled)
    waivers = read_list(args.waivers)
    survivors = read_list(args.survivors)
    if len(waivers) > 2:
        print("more than two waived survivors")
        return 1
    with open(args.table) as handle:
        rows = [row for row in csv.DictReader(handle) if row["unit"] in enabled]
    if args.rows:
        rows = [row for row in rows if row["id"] in args.rows]
    if not rows:
        print("no mutant rows for the enabled units")
        return 1

    # every row holds one slot, from the calling make's jobserver where there is one
    build.mkdir(parents=True, exist_ok=True)
    slots = Slots(args.jobs, build / "jobserver")

    def timed(index, row):
        token = slots.acquire(index)
        try:
            start = time.monotonic()
            outcome = run_one(root, build, row)
            return outcome + (time.monotonic() - start,)
        finally:
            slots.release(token)

    try:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            outcomes = list(pool.map(timed, range(len(rows)), rows))
    finally:
        slots.close()

    failed = 0
    known = 0
    killed = 0
    proved = 0
    for (identifier, outcome, detail, seconds), row in zip(outcomes, rows):
        note = ""
        if outcome == "survived" and identifier in waivers:
            note = f" waived: {waivers[identifier]}"
        elif outcome == "survived" and identifier in survivors:
            note = f" [known issue] {survivors[identifier]}"
            failed += 1
            known += 1
        elif outcome in ("survived", "line gone") or outcome.startswith("does not build"):
            failed += 1
        if outcome.startswith("killed"):
            killed += 1
        if outcome.startswith("proved"):
            proved += 1
        print(f"{identifier} {row['unit']:12s} {row['file']}:{row['line']} {outcome}{note} ({seconds:.0f} s)")
        if detail:
            print("   " + detail.replace("\n", "\n   "))
    unexpected = [row["id"] for (identifier, outcome, _, _), row in zip(outcomes, rows)
                  if identifier in survivors and outcome.startswith("killed")]
    if unexpected:
        print("listed as known survivors but killed: " + " ".join(unexpected))
    print(f"{len(rows)} rows: {killed} killed, {proved} proved equivalent, {failed} failed")
    return 1 if failed > known else 0


if __name__ == "__main__":
    sys.exit(main())
