#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import fnmatch
import os
import pathlib
import re
import resource
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
from jobslots import Slots  # noqa: E402

VERILATE_FLAGS = [
    "--cc",
    "--exe",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
]


# a word -O<level> sets the C++ optimization of the run's model, and is not passed to Verilator
COMPILE_PREFIXES = ("+define+", "+incdir+", "-G", "-O")

# A generated file this large holds one huge function, the testbench's cases inlined into
# one coroutine or a model's set-up arithmetic, which takes the compiler up to 20 minutes at
# the default optimization. It runs the test sequence or the set-up rather than the design,
# so it is compiled at a lower level. The design's code comes in far smaller files.
LARGE_SOURCE_BYTES = 4_000_000
LARGE_SOURCE_OPT = "-O0"
RUNTIME_OPT = "-O3"

# Model code is compiled at -O1, because Verilator's default -Os took up to 2.6 times as long
# per file for runs of the same speed.
MODEL_OPT = "-O1"

WALL_FACTOR = 4


def execute(command, handle, environment=None, timeout=None):
    """Exit code and user plus system CPU seconds of a command and the children it waited for.

    A timeout is in CPU seconds, so that a run on a busy machine is not stopped for the time
    it waited for a core. A run that stops using CPU is ended after four times as many wall
    seconds."""
    limit = None
    if timeout is not None:

        def limit():
            resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout + 10))

    process = subprocess.Popen(
        command, stdout=handle, stderr=subprocess.STDOUT, env=environment, preexec_fn=limit
    )
    timer = None
    expired = threading.Event()
    if timeout is not None:

        def expire():
            expired.set()
            process.kill()

        timer = threading.Timer(WALL_FACTOR * timeout, expire)
        timer.start()
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    if timer is not None:
        timer.cancel()
    over_limit = timeout is not None and process.returncode in (-signal.SIGXCPU, -signal.SIGKILL)
    code = "time-out" if expired.is_set() or over_limit else process.returncode
    return code, usage.ru_utime + usage.ru_stime


def read_runs(path, build_dir):
    runs = []
    prepare = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("#")[0].strip()
        if not line:
            continue
        words = [word.replace("{build}", str(build_dir)) for word in shlex.split(line)]
        if words[0] == "prepare":
            if len(words) < 2:
                sys.exit(f"{path}:{number}: prepare needs a command")
            prepare.append(words[1:])
            continue
        if len(words) < 4:
            sys.exit(f"{path}:{number}: expected name, file list, top and seed")
        runs.append(
            {
                "name": words[0],
                "file_list": words[1],
                "top": words[2],
                "seed": int(words[3]),
                "options": tuple(word for word in words[4:] if word.startswith(COMPILE_PREFIXES)),
                "args": [word for word in words[4:] if not word.startswith(COMPILE_PREFIXES)],
            }
        )
    names = [case["name"] for case in runs]
    if len(set(names)) != len(names):
        sys.exit(f"{path}: run names must be unique")
    return runs, prepare


def read_exclusions(path):
    files = []
    covers = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        pattern, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: every exclusion needs a reason")
        if pattern.startswith("cover:"):
            covers[pattern[len("cover:") :]] = reason.strip()
        else:
            files.append((pattern, reason.strip()))
    return files, covers


def write_makefile(target, top, model_opt):
    """The model's makefile, with a lower optimization for its largest generated files."""
    large = sorted(
        path.stem for path in target.glob(f"V{top}*.cpp") if path.stat().st_size > LARGE_SOURCE_BYTES
    )
    # the library's assertion-control lookups run for every assertion at every clock, and
    # at the default -Os they are not inlined, so the library is built at -O3
    lines = [f"include V{top}.mk", f"OPT_FAST = {model_opt}", f"OPT_GLOBAL = {RUNTIME_OPT}", ""]
    for stem in large:
        # the precompiled header is built at the default level, so these read the plain one
        lines.append(f"{stem}.o: OPT_FAST = {LARGE_SOURCE_OPT}")
        lines.append(f"{stem}.o: VK_PCH_I_FAST = -include V{top}__pch.h")
    makefile = target / "coverage.mk"
    makefile.write_text("\n".join(lines) + "\n")
    return makefile, len(large)


def global_objects(target, top):
    """The simulator library's objects that the model links, as its class list names them."""
    names = []
    listing = False
    for line in (target / f"V{top}_classes.mk").read_text().splitlines():
        if line.startswith("VM_GLOBAL_"):
            listing = True
        elif listing and line.strip().endswith("\\"):
            names.append(line.strip().rstrip("\\").strip() + ".o")
        else:
            listing = False
    return names


# Every model compiles the simulator's own library with the same flags (the -D of the top's
# class name is read by the harness alone), so each object is compiled once and copied into
# the later models' folders, newer than their makefiles so that make keeps it.
runtime_lock = threading.Lock()


def share_runtime(target, top, makefile, environment, build_dir, slots, priority, handle):
    """CPU seconds spent on the library's objects, or None if they failed to build."""
    cpu = 0.0
    shared = build_dir / "runtime"
    shared.mkdir(exist_ok=True)
    names = global_objects(target, top)
    with runtime_lock:
        missing = [name for name in names if not (shared / name).exists()]
        if missing:
            token = slots.acquire(priority)
            try:
                code, cpu = execute(["make", "-C", str(target), "-f", makefile.name, *missing], handle, environment)
            finally:
                slots.release(token)
            if code != 0:
                return None
            for name in missing:
                shutil.copy2(target / name, shared / name)
        for name in names:
            if name not in missing:
                shutil.copy(shared / name, target / name)
            os.utime(target / name)
    return cpu


def build(model, label, verilator, build_dir, slots, priority):
    file_list, top, options = model
    target = build_dir / f"obj_{label}"
    log = build_dir / f"build_{label}.log"
    main = pathlib.Path(__file__).with_name("coverage_main.cpp").resolve()
    verilator_options = [word for word in options if not word.startswith("-O")]
    model_opt = next((word for word in options if word.startswith("-O")), MODEL_OPT)
    command = [verilator, *VERILATE_FLAGS, *verilator_options, "-f", file_list, "--top-module", top, str(main)]
    command += ["-CFLAGS", f"-DTOP_CLASS=V{top}"]
    command += ["-Mdir", str(target), "-o", "sim"]
    started = time.monotonic()
    large = 0
    compile_cpu = 0.0
    with log.open("w") as handle:
        token = slots.acquire(priority)
        try:
            code, verilate_cpu = execute(command, handle)
        finally:
            slots.release(token)
        if code == 0:
            # make runs one job on this slot and takes the others from the shared tokens
            makefile, large = write_makefile(target, top, model_opt)
            environment = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}
            environment["MAKEFLAGS"] = slots.makeflags
            compile_cpu = share_runtime(target, top, makefile, environment, build_dir, slots, priority, handle) or 0.0
            token = slots.acquire(priority)
            try:
                code, cpu = execute(["make", "-C", str(target), "-f", makefile.name], handle, environment)
                compile_cpu += cpu
            finally:
                slots.release(token)
    seconds = time.monotonic() - started
    return model, code, target / "sim", log, seconds, large, (verilate_cpu, compile_cpu)


def run(case, binary, build_dir, timeout, slots, priority):
    data = build_dir / "data" / f"{case['name']}.dat"
    log = build_dir / "logs" / f"{case['name']}.log"
    data.unlink(missing_ok=True)
    command = [str(binary), f"+verilator+seed+{case['seed']}", f"+verilator+coverage+file+{data}"]
    command += case["args"]
    token = slots.acquire(priority)
    started = time.monotonic()
    try:
        with log.open("w") as handle:
            code, cpu = execute(command, handle, timeout=timeout)
    finally:
        slots.release(token)
    summary = re.findall(r"^(\d+) passed, (\d+) failed$", log.read_text(errors="replace"), re.M)
    return case["name"], code, data, summary[-1] if summary else None, time.monotonic() - started, cpu


def parse_points(path):
    """Coverage points keyed by file, type, comment, line, column and span, merged over instances."""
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
            int(fields.get("n", "0")),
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


def build_models_and_runs(args, runs, models, labels, slots, results, build_lines, problems, cpu_seconds):
    # a thread for every build and run, each of which waits for its slot
    order = {case["name"]: index for index, case in enumerate(runs)}
    first = {model: min(order[case["name"]] for case in runs if key(case) == model) for model in models}
    workers = len(models) + len(runs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        pending = {
            pool.submit(build, model, labels[model], args.verilator, args.build, slots, first[model]): ("build", model)
            for model in models
        }
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = pending.pop(future)
                if kind == "run":
                    results.append(future.result())
                    continue
                model, code, binary, log, seconds, large, cpu = future.result()
                cpu_seconds.append(sum(cpu))
                lowered = f", {large} large file{'s' if large > 1 else ''} at {LARGE_SOURCE_OPT}" if large else ""
                build_lines.append(
                    f"build {labels[model]}: exit {code}, {seconds:.0f} s, "
                    f"verilate {cpu[0]:.1f} CPU s, compile {cpu[1]:.1f} CPU s{lowered}"
                )
                if code != 0:
                    problems.append(f"build of {labels[model]} failed, see {log}")
                    continue
                for case in runs:
                    if key(case) == model:
                        submitted = pool.submit(run, case, binary, args.build, args.timeout, slots, order[case["name"]])
                        pending[submitted] = ("run", case)
    return not problems


def key(case):
    return case["file_list"], case["top"], case["options"]


def build_and_run(args, runs, prepare, problems):
    for command in prepare:
        if subprocess.run(command).returncode != 0:
            problems.append(f"prepare step failed: {shlex.join(command)}")
            return None, None

    # builds in the order of their first run, each build's runs as soon as it is ready
    models = list(dict.fromkeys(key(case) for case in runs))
    labels = {}
    for model in models:
        label = model[1]
        while label in labels.values():
            label += "_" + str(len(labels))
        labels[model] = label

    # builds and runs take their slots from the calling make's jobserver where there is one
    slots = Slots(args.jobs, (args.build / "jobserver").resolve())

    results = []
    build_lines = []
    cpu_seconds = []
    try:
        finished = build_models_and_runs(args, runs, models, labels, slots, results, build_lines, problems, cpu_seconds)
    finally:
        slots.close()
    if not finished:
        return None, build_lines

    # a run whose checks fail still counts, because the test target judges it; one that
    # stops without its summary line or its data does not
    order = {case["name"]: index for index, case in enumerate(runs)}
    data_files = []
    run_lines = list(build_lines)
    for name, code, data, summary, seconds, cpu in sorted(results, key=lambda result: order[result[0]]):
        cpu_seconds.append(cpu)
        verdict = f"{summary[0]} passed, {summary[1]} failed" if summary else "no summary line"
        run_lines.append(f"run {name}: exit {code}, {verdict}, {seconds:.0f} s, {cpu:.1f} CPU s")
        if summary is None or code == "time-out":
            problems.append(f"run {name} ended without its result (exit {code})")
        if data.exists():
            data_files.append(str(data))
        else:
            problems.append(f"run {name} wrote no coverage data")
    run_lines.append(f"builds and runs used {sum(cpu_seconds):.0f} CPU s")

    return data_files, run_lines


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", required=True, type=pathlib.Path, nargs="+")
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--build", required=True, type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="CPU seconds of each run")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--only", nargs="+", help="build and run these runs alone; the target is not judged")
    parser.add_argument("--report-only", action="store_true", help="merge the data of the last runs")
    args = parser.parse_args()

    runs = []
    prepare = []
    for path in args.runs:
        more_runs, more_prepare = read_runs(path, args.build)
        runs += more_runs
        prepare += [command for command in more_prepare if command not in prepare]
    names = [case["name"] for case in runs]
    if len(set(names)) != len(names):
        sys.exit("run names must be unique across the run lists")
    file_exclusions, cover_exclusions = read_exclusions(args.exclusions)
    if args.only:
        unknown = set(args.only) - {case["name"] for case in runs}
        if unknown:
            sys.exit(f"no such runs: {' '.join(sorted(unknown))}")
        runs = [case for case in runs if case["name"] in args.only]
    for sub in ("data", "logs"):
        (args.build / sub).mkdir(parents=True, exist_ok=True)

    problems = []
    started = time.monotonic()
    if args.report_only:
        data_files = sorted(str(path) for path in (args.build / "data").glob("*.dat"))
        run_lines = [f"report of {len(data_files)} earlier runs"]
    else:
        data_files, run_lines = build_and_run(args, runs, prepare, problems)
        if data_files is None:
            print("\n".join((run_lines or []) + problems))
            return 1
        run_lines.append(f"builds and runs took {time.monotonic() - started:.0f} s")

    merged = args.build / "merged.dat"
    merge = subprocess.run([args.merge_tool, "--write", str(merged), *data_files])
    if merge.returncode != 0 or not merged.exists():
        print("\n".join(run_lines + problems))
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
    covers = collections.defaultdict(int)
    excluded = collections.Counter()

    def excluded_file(name):
        return next((reason for pattern, reason in file_exclusions if fnmatch.fnmatch(name, pattern)), None)

    def tally(file_name, kind, count):
        name = rtl_name(file_name)
        if name is None:
            return
        if excluded_file(name):
            excluded[name] += 1
            return
        per_file[name][kind][1] += 1
        if count > 0:
            per_file[name][kind][0] += 1

    for file_name, counts in parse_lines(args.build / "merged.info").items():
        for count in counts.values():
            tally(file_name, "line", count)
    user_points = collections.defaultdict(int)
    for (file_name, kind, comment, line, column, _span), count in parse_points(merged).items():
        if kind == "branch":
            tally(file_name, kind, count)
        elif kind == "user":
            name = rtl_name(file_name)
            if name is not None and not excluded_file(name):
                user_points[(name, comment)] = max(user_points[(name, comment)], count)
    for (name, comment), count in user_points.items():
        tally(name, "user", count)
        covers[f"{name}:{comment}"] = count

    # one row per unit, then the totals
    totals = {"line": [0, 0], "branch": [0, 0], "user": [0, 0]}
    lines = [f"{'unit':<34} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'covers':>9}"]
    for file_name in sorted(per_file):
        entry = per_file[file_name]
        for kind in totals:
            totals[kind][0] += entry[kind][0]
            totals[kind][1] += entry[kind][1]
        under = [kind for kind in ("line", "branch") if percent(entry[kind]) < args.target]
        lines.append(
            f"{file_name:<34} {entry['line'][0]:>6}/{entry['line'][1]:<6} {percent(entry['line']):6.1f} "
            f"{entry['branch'][0]:>6}/{entry['branch'][1]:<6} {percent(entry['branch']):6.1f} "
            f"{entry['user'][0]:>4}/{entry['user'][1]:<4}" + (f"  under {args.target:.0f}%" if under else "")
        )
        for kind in under:
            label = "branches" if kind == "branch" else "lines"
            problems.append(f"{file_name}: {label} at {percent(entry[kind]):.1f}% are under {args.target:.0f}%")
    lines.append(
        f"{'total':<34} {totals['line'][0]:>6}/{totals['line'][1]:<6} {percent(totals['line']):6.1f} "
        f"{totals['branch'][0]:>6}/{totals['branch'][1]:<6} {percent(totals['branch']):6.1f} "
        f"{totals['user'][0]:>4}/{totals['user'][1]:<4}"
    )
    for file_name, count in sorted(excluded.items()):
        lines.append(f"excluded {file_name} ({count} points): {excluded_file(file_name)}")

    # cover points, missed ones only with a listed reason
    lines.append("")
    for point in sorted(covers):
        count = covers[point]
        if count > 0:
            lines.append(f"cover {point}: hit {count}")
            if point in cover_exclusions:
                problems.append(f"cover {point} is hit but still listed as an exclusion")
        elif point in cover_exclusions:
            lines.append(f"cover {point}: missed, excluded: {cover_exclusions[point]}")
        else:
            lines.append(f"cover {point}: missed")
            problems.append(f"cover {point} is missed and not listed with a reason")
    if not args.only:
        for point in sorted(set(cover_exclusions) - set(covers)):
            problems.append(f"exclusion names cover {point}, which is not in the RTL")

    report = "\n".join(run_lines + [""] + lines) + "\n"
    (args.build / "coverage.txt").write_text(report)
    print(report, end="")

    if not per_file:
        problems.append("no RTL coverage points found")
    if args.only:
        print(f"{len(problems)} findings; a partial run is not judged")
        return 1
    if problems:
        print("\n".join(problems))
        return 1
    print(f"coverage: every unit at {args.target:.0f}% or more of lines and branches, every cover point hit or listed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
