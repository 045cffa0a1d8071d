#!/usr/bin/env python3
import argparse
import json
import pathlib
import re
import sys

PLATFORM = "asap7"
TIMING_SECTIONS = ("setup WC", "hold WC", "setup BC", "hold BC")
SECTIONS = TIMING_SECTIONS + ("limits", "unrouted nets")
METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "area_um2": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
}
COLUMNS = (
    ("Unit", "unit"),
    ("Cells", "cells"),
    ("Hold buffers", "hold_buffers"),
    ("Area (um²)", "area_um2"),
    ("Utilization (%)", "utilization_percent"),
    ("Worst setup slack, WC (ps)", "setup_WC_ps"),
    ("Worst hold slack, BC (ps)", "hold_BC_ps"),
    ("DRC errors", "drc_errors"),
    ("Unrouted nets", "unrouted_nets"),
    ("Result", "result"),
    ("RTL", "rtl"),
    ("Make target", "target"),
)


class CheckError(Exception):
    pass


def flow_dirs(unit_dir):
    unit = unit_dir.name
    base = unit_dir / "flow"
    return {
        "reports": base / "reports" / PLATFORM / unit / "base",
        "logs": base / "logs" / PLATFORM / unit / "base",
        "results": base / "results" / PLATFORM / unit / "base",
    }


def read_sections(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        heading = re.match(r"^### (.+)$", line)
        if heading:
            name = heading.group(1).strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    for name in SECTIONS:
        if name not in sections:
            raise CheckError(f"section '{name}' missing from {path}")
    return sections


def worst_slack(name, lines):
    starts = sum(1 for line in lines if line.startswith("Startpoint:"))
    slacks = []
    for line in lines:
        match = re.match(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)\s*$", line)
        if match:
            slacks.append(float(match.group(1)))
        elif "slack" in line and "(" in line:
            raise CheckError(f"unparsed slack line in section '{name}': {line.strip()}")
    if not slacks:
        raise CheckError(f"no timed path in section '{name}'")
    if starts != len(slacks):
        raise CheckError(f"section '{name}' has {starts} paths but {len(slacks)} slacks")
    return min(slacks)


def limit_violations(lines):
    text = [line for line in lines if line.strip()]
    count = sum(1 for line in text if "(VIOLATED)" in line)
    if text and not count:
        raise CheckError("section 'limits' holds lines but no violation")
    return count


def unrouted_nets(lines):
    values = [re.match(r"^unrouted_nets (\d+)$", line.strip()) for line in lines if line.strip()]
    if len(values) != 1 or values[0] is None:
        raise CheckError("section 'unrouted nets' does not hold one count")
    return int(values[0].group(1))


def drc_errors(dirs):
    report = dirs["reports"] / "5_route_drc.rpt"
    if not report.is_file():
        raise CheckError(f"missing report {report}")
    listed = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type"))
    metrics = dirs["logs"] / "5_2_route.json"
    if not metrics.is_file():
        raise CheckError(f"missing router metrics {metrics}")
    counted = json.loads(metrics.read_text()).get("detailedroute__route__drc_errors")
    if counted is None:
        raise CheckError(f"no DRC count in {metrics}")
    if int(counted) != listed:
        raise CheckError(f"router counts {counted} DRC errors but its report lists {listed}")
    return listed


def hold_buffers(netlist):
    """Instances that the hold repair inserted, which it names hold1, hold2 and so on."""
    if not netlist.is_file():
        raise CheckError(f"missing result {netlist}")
    pattern = re.compile(r"^\s*\w+\s+hold\d+\s*\(")
    with netlist.open() as handle:
        return sum(1 for line in handle if pattern.match(line))


def check_unit(unit_dir):
    dirs = flow_dirs(unit_dir)
    result = {"unit": unit_dir.name}
    sections = read_sections(dirs["reports"] / "6_signoff.rpt")
    for name in TIMING_SECTIONS:
        result[name.replace(" ", "_") + "_ps"] = worst_slack(name, sections[name])
    result["limit_violations"] = limit_violations(sections["limits"])
    result["unrouted_nets"] = unrouted_nets(sections["unrouted nets"])
    result["drc_errors"] = drc_errors(dirs)

    report = dirs["logs"] / "6_report.json"
    if not report.is_file():
        raise CheckError(f"missing final metrics {report}")
    metrics = json.loads(report.read_text())
    for key, metric in METRICS.items():
        if metric not in metrics:
            raise CheckError(f"{metric} missing from {report}")
        result[key] = metrics[metric]
    result["utilization_percent"] = round(100.0 * float(result.pop("utilization")), 1)
    result["area_um2"] = round(float(result["area_um2"]))

    for name in ("6_final.v", "6_final.gds"):
        if not (dirs["results"] / name).is_file():
            raise CheckError(f"missing result {dirs['results'] / name}")
    result["hold_buffers"] = hold_buffers(dirs["results"] / "6_final.v")

    faults = []
    for name in TIMING_SECTIONS:
        slack = result[name.replace(" ", "_") + "_ps"]
        if slack < 0:
            faults.append(f"{name} slack {slack} ps")
    for key in ("limit_violations", "unrouted_nets", "drc_errors"):
        if result[key]:
            faults.append(f"{result[key]} {key.replace('_', ' ')}")
    return result, faults


def write_result(unit_dir, result, faults):
    lines = [f"{key} {value}" for key, value in result.items()]
    lines += [f"fault {fault}" for fault in faults]
    (unit_dir / "pnr_result.txt").write_text("\n".join(lines) + "\n")


def read_result(unit_dir):
    path = unit_dir / "pnr_result.txt"
    if not path.is_file():
        return None
    result = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key == "fault" and key in result:
            result[key] += f", {value}"
        else:
            result[key] = value
    return result


def table(unit_dirs):
    rows = []
    for unit_dir in unit_dirs:
        result = read_result(unit_dir)
        if result is None:
            result = {"unit": unit_dir.name, "result": "not run"}
        result["target"] = f"``pnr-{unit_dir.parent.name}-{unit_dir.name}``"
        commit = unit_dir / "rtl" / "commit.txt"
        result["rtl"] = commit.read_text().strip() if commit.is_file() else "working tree"
        for key in ("cells", "hold_buffers", "area_um2"):
            if key in result:
                result[key] = f"{int(result[key]):,}"
        if "fault" in result:
            result["result"] += f" ({result['fault']})"
        rows.append([result.get(key, "") for _, key in COLUMNS])
    print(".. list-table::\n   :header-rows: 1\n")
    for row in [[title for title, _ in COLUMNS]] + rows:
        print(f"   * - {row[0]}")
        for cell in row[1:]:
            print(f"     - {cell}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit_dirs", nargs="+", type=pathlib.Path)
    parser.add_argument("--table", action="store_true")
    args = parser.parse_args()
    if args.table:
        return table(args.unit_dirs)

    status = 0
    for unit_dir in args.unit_dirs:
        try:
            result, faults = check_unit(unit_dir)
        except (CheckError, ValueError, json.JSONDecodeError) as error:
            result = {"unit": unit_dir.name, "result": "fail"}
            faults = [str(error)]
        else:
            result["result"] = "fail" if faults else "pass"
        write_result(unit_dir, result, faults)
        for fault in faults:
            print(f"{unit_dir.name}: {fault}")
        print(f"{unit_dir.name}: {result['result']}")
        if faults:
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
