#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing.

Lines are drawn with shuf from a fixed random source, half from control logic and half
from datapath logic, and each drawn line takes the first operator of a fixed list that
applies to it. New rows are appended; rows already in the table are never redrawn.
"""
import argparse
import csv
import hashlib
import pathlib
import re
import subprocess

# each unit's files and the tests that exercise them, most specific prefix first
UNIT_FILES = [
    ("rtl/chz/cbm_chz_coef", "channelizer", "chz_ram"),
    ("rtl/chz/cbm_chz_input", "channelizer", "chz_events chz_noise"),
    ("rtl/chz/", "channelizer", "chz_noise chz_soft_reset"),
    ("rtl/demod/cbm_seq", "front_end", "front_seq"),
    ("rtl/demod/cbm_sincos", "front_end", "front_sfdr"),
    ("rtl/demod/cbm_mixer", "front_end", "rx_frames"),
    ("rtl/demod/cbm_mf", "front_end", "rx_frames"),
    ("rtl/demod/cbm_timing", "loops", "loops_acq_0 loops_farrow_exact"),
    ("rtl/demod/cbm_carrier", "loops", "loops_acq_0"),
    ("rtl/demod/cbm_framesync", "frame", "frame_chain"),
    ("rtl/time/cbm_toa", "frame", "frame_chain"),
    ("rtl/time/cbm_epoch", "frame", "frame_chain frame_epoch_queue"),
    ("rtl/time/cbm_nco", "time", "nco_edges"),
    ("rtl/time/cbm_edge", "time", "nco_edges"),
    ("rtl/time/cbm_dpll", "time", "dpll_functions"),
    ("rtl/time/cbm_refsel", "time", "sys_switch"),
    ("rtl/regs/cbm_record", "registers", "regs_unit_small regs_top"),
    ("rtl/regs/", "registers", "regs_unit_small regs_top"),
]

# fixed operator list, tried in order
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (">>>", ">>"),
    (" + ", " - "),
    (" - ", " + "),
    ("'0", "'1"),
    ("!", ""),
    ("~", ""),
]

CONTROL_HINTS = re.compile(
    r"\b(if|case|else)\b|==|!=|&&|\|\||\bvalid|\benable|\bstate|\block|\bstrobe|\bready|\bcount|1'b[01]"
)
RESET_BRANCH = re.compile(r"if\s*\(\s*!\s*rst_n")
SKIP = re.compile(
    r"^\s*(//|`|assert|cover|assume|localparam|parameter|typedef|import|module|endmodule|input|output|logic|wire|"
    r"function|endfunction|task|endtask|begin|end\b|for\s*\(|genvar|\$)"
)


def unit_of(path):
    text = str(path)
    for prefix, unit, tests in UNIT_FILES:
        if text.startswith(prefix):
            return unit, tests
    return None


def candidates(root):
    rows = []
    for path in sorted((root / "rtl").rglob("*.sv")):
        relative = path.relative_to(root)
        owner = unit_of(relative)
        if owner is None or relative.name.endswith("_pkg.sv"):
            continue
        unit, tests = owner
        reset_depth = 0
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            stripped = line.strip()
            # reset values and generate conditions are left out: the first only sets state
            # that the next cycles overwrite, the second is fixed by parameters
            if reset_depth > 0:
                reset_depth += len(re.findall(r"\bbegin\b", stripped))
                reset_depth -= len(re.findall(r"\bend\b", stripped))
                continue
            if RESET_BRANCH.search(stripped):
                reset_depth = 1 if stripped.endswith("begin") else 0
                continue
            if not stripped or SKIP.match(stripped) or "CBM_" in stripped or "begin :" in stripped:
                continue
            if not any(old in line for old, _ in OPERATORS):
                continue
            kind = "control" if CONTROL_HINTS.search(line) else "datapath"
            rows.append((unit, tests, kind, str(relative), number, line))
    return rows


def mutate(line):
    code, _, comment = line.partition("//")
    for old, new in OPERATORS:
        if old == "!" and ("!=" in code or "!" not in code):
            continue
        if old in code:
            index = code.index(old)
            return code[:index] + new + code[index + len(old):] + (("//" + comment) if comment else "")
    return None


def draw(items, count, seed, taken):
    source_path = pathlib.Path("/tmp") / f"cbm_mutant_source_{seed}"
    source_path.write_bytes(hashlib.sha256(seed.encode()).digest() * 8192)
    listing = "\n".join(str(i) for i in range(len(items))) + "\n"
    order = subprocess.run(
        ["shuf", f"--random-source={source_path}"],
        input=listing.encode(),
        capture_output=True,
        check=True,
    ).stdout.decode().split()
    picked = []
    for index in order:
        unit, tests, kind, path, number, line = items[int(index)]
        if (path, number) in taken:
            continue
        new_line = mutate(line)
        if new_line is None or new_line == line:
            continue
        picked.append((unit, tests, kind, path, number, line, new_line))
        taken.add((path, number))
        if len(picked) == count:
            break
    return picked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="cimbalom-psk")
    args = parser.parse_args()

    root = pathlib.Path(".")
    table = pathlib.Path(args.table)
    existing = []
    if table.exists():
        with table.open() as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], int(row["line"])) for row in existing}
    needed = args.count - len(existing)
    if needed <= 0:
        print(f"{len(existing)} rows already drawn")
        return

    items = candidates(root)
    control = [item for item in items if item[2] == "control"]
    datapath = [item for item in items if item[2] == "datapath"]
    half = needed // 2
    picked = draw(control, needed - half, args.seed + "-control", taken)
    picked += draw(datapath, half, args.seed + "-datapath", taken)

    fields = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
    next_id = len(existing) + 1
    with table.open("a" if existing else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        if not existing:
            writer.writeheader()
        for unit, tests, kind, path, number, line, new_line in picked:
            writer.writerow(
                {
                    "id": f"M{next_id:02d}",
                    "unit": unit,
                    "kind": kind,
                    "file": path,
                    "line": number,
                    "old": line.strip(),
                    "new": new_line.strip(),
                    "test": tests,
                }
            )
            next_id += 1
    print(f"drew {len(picked)} rows into {table}")


if __name__ == "__main__":
    main()
