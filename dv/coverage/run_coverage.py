#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import fnmatch
import pathlib
import re
import shlex
import subprocess
import sys

BUILD_FLAGS = [
    "--cc",
    "--exe",
    "--build",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]


def read_runs(path):
    runs = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#")[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        if len(words) < 4:
            sys.exit(f"{path}:{number}: expected name, file list, top and seed")
        runs.append(
            {
                "name": words[0],
                "file_list": words[1],
                "top": words[2],
                "seed": int(words[3]),
                "args": words[4:],
            }
        )
    return runs


def read_exclusions(path):
    exclusions = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        pattern, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: every exclusion needs a reason")
        exclusions.append((pattern, reason.strip()))
    return exclusions


def build(model, verilator, build_dir, jobs):
    file_list, top = model
    target = build_dir / f"obj_{top}"
    log = build_dir / f"build_{top}.log"
    main = pathlib.Path(__file__).with_name("coverage_main.cpp").resolve()
    command = [verilator, *BUILD_FLAGS, "-f", file_list, "--top-module", top, str(main)]
    command += ["-CFLAGS", f"-DTOP_CLASS=V{top}"]
    command += ["-Mdir", str(target), "-o", "sim", "-j", str(jobs)]
    with log.open("w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    return model, result.returncode, target / "sim", log


def run(case, binary, build_dir, timeout):
    data = build_dir / "data" / f"{case['name']}.dat"
    log = build_dir / "logs" / f"{case['name']}.log"
    data.unlink(missing_ok=True)
    command = [str(binary), f"+verilator+seed+{case['seed']}", f"+verilator+coverage+file+{data}"]
    command += case["args"]
    with log.open("w") as handle:
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = "time-out"
    summary = re.findall(r"^(\d+) passed, (\d+) failed$", log.read_text(errors="replace"), re.M)
    return case["name"], code, data, summary[-1] if summary else None


def parse_points(path):
    """Coverage points keyed by file, type, kind, line span and comment, merged over instances."""
    points = collections.defaultdict(int)
    for raw in path.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        body, _, count = raw[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        key = (
            fields.get("f", ""),
            fields.get("t", ""),
            fields.get("o", ""),
            int(fields.get("l", "0")),
            fields.get("S", ""),
        )
        points[key] = max(points[key], int(count))
    return points


def parse_lines(path):
    """Executed source lines per file, as the merged report lists them."""
    lines = collections.defaultdict(dict)
    file_name = None
    for raw in path.read_text(errors="replace").splitlines():
        if raw.startswith("SF:"):
            file_name = raw[3:]
        elif raw.startswith("DA:") and file_name:
            number, count = raw[3:].split(",")[:2]
            lines[file_name][int(number)] = max(lines[file_name].get(int(number), 0), int(count))
    return lines


def rtl_name(file_name):
    if file_name.startswith("rtl/"):
        return file_name
    if "/rtl/" in file_name:
        return file_name[file_name.index("/rtl/") + 1 :]
    return None


def build_and_run(args, runs, problems):
    models = sorted({(case["file_list"], case["top"]) for case in runs})

    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(models)) as pool:
        per_build = args.jobs
        for model, code, binary, log in pool.map(
            lambda m: build(m, args.verilator, args.build, per_build), models
        ):
            if code != 0:
                problems.append(f"build of {model[1]} failed, see {log}")
            else:
                binaries[model] = binary
    if problems:
        return None, None

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [
            pool.submit(run, case, binaries[(case["file_list"], case["top"])], args.build, args.timeout)
            for case in runs
        ]
        results = [future.result() for future in futures]
    # a run whose checks fail still counts, because the test target judges it; one that
    # stops without its summary line or its data does not
    data_files = []
    run_lines = []
    for name, code, data, summary in results:
        verdict = f"{summary[0]} passed, {summary[1]} failed" if summary else "no summary line"
        run_lines.append(f"run {name}: exit {code}, {verdict}")
        if summary is None or code == "time-out":
            problems.append(f"run {name} ended without its result (exit {code})")
        if data.exists():
            data_files.append(str(data))
        else:
            problems.append(f"run {name} wrote no coverage data")

    return data_files, run_lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, type=pathlib.Path)
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--report-only", action="store_true", help="merge the data of the last runs")
    args = parser.parse_args()

    runs = read_runs(args.runs)
    exclusions = read_exclusions(args.exclusions)
    for sub in ("data", "logs"):
        (args.build / sub).mkdir(parents=True, exist_ok=True)

    problems = []
    if args.report_only:
        data_files = sorted(str(path) for path in (args.build / "data").glob("*.dat"))
        run_lines = [f"report of {len(data_files)} earlier runs"]
    else:
        data_files, run_lines = build_and_run(args, runs, problems)
        if data_files is None:
            print("\n".join(problems))
            return 1

    merged = args.build / "merged.dat"
    merge = subprocess.run([args.merge_tool, "--write", str(merged), *data_files])
    if merge.returncode != 0 or not merged.exists():
        print("merge of the coverage data failed")
        return 1
    subprocess.run([args.merge_tool, "--write-info", str(args.build / "merged.info"), str(merged)], check=True)
    subprocess.run(
        [args.merge_tool, "--annotate", str(args.build / "annotated"), "--annotate-min", "1", str(merged)],
        check=True,
        stdout=subprocess.DEVNULL,
    )

    # lines from the merged report, branch arms and cover points from the merged data
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "user": [0, 0]})
    excluded = collections.Counter()

    def tally(file_name, kind, count):
        name = rtl_name(file_name)
        if name is None:
            return
        if any(fnmatch.fnmatch(name, pattern) for pattern, _ in exclusions):
            excluded[name] += 1
            return
        per_file[name][kind][1] += 1
        if count > 0:
            per_file[name][kind][0] += 1

    for file_name, counts in parse_lines(args.build / "merged.info").items():
        for count in counts.values():
            tally(file_name, "line", count)
    for (file_name, kind, _comment, _line, _span), count in parse_points(merged).items():
        if kind in ("branch", "user"):
            tally(file_name, kind, count)

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    totals = {"line": [0, 0], "branch": [0, 0], "user": [0, 0]}
    lines = [f"{'file':<34} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'covers':>9}"]
    for file_name in sorted(per_file):
        entry = per_file[file_name]
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        lines.append(
            f"{file_name:<34} {entry['line'][0]:>6}/{entry['line'][1]:<6} {percent(entry['line']):6.1f} "
            f"{entry['branch'][0]:>6}/{entry['branch'][1]:<6} {percent(entry['branch']):6.1f} "
            f"{entry['user'][0]:>4}/{entry['user'][1]:<4}"
        )
    lines.append(
        f"{'total':<34} {totals['line'][0]:>6}/{totals['line'][1]:<6} {percent(totals['line']):6.1f} "
        f"{totals['branch'][0]:>6}/{totals['branch'][1]:<6} {percent(totals['branch']):6.1f} "
        f"{totals['user'][0]:>4}/{totals['user'][1]:<4}"
    )
    for file_name, count in sorted(excluded.items()):
        reason = next(r for pattern, r in exclusions if fnmatch.fnmatch(file_name, pattern))
        lines.append(f"excluded {file_name} ({count} points): {reason}")
    report = "\n".join(run_lines + [""] + lines) + "\n"
    (args.build / "coverage.txt").write_text(report)
    print(report, end="")

    if not per_file:
        problems.append("no RTL coverage points found")
    for kind in ("line", "branch"):
        if percent(totals[kind]) < args.target:
            problems.append(f"{kind} coverage {percent(totals[kind]):.1f}% is under {args.target:.0f}%")
    if problems:
        print("\n".join(problems))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
