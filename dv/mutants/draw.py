#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing.

Lines of design logic are drawn with shuf from a fixed random source. Each unit takes a
share of the rows in proportion to its lines of logic, and half the rows come from control
logic and half from datapath logic. Each drawn line takes the first operator of a fixed
list that applies to it. New rows are appended; rows already in the table are never redrawn.
"""
import argparse
import csv
import hashlib
import pathlib
import re
import subprocess

# unit, file prefix and the fastest tests that run the file, most specific prefix first
UNIT_FILES = [
    ("channelizer", "rtl/chz/cbm_chz_coef", "chz_ram chz_noise"),
    ("channelizer", "rtl/chz/cbm_chz_input", "chz_events chz_noise"),
    ("channelizer", "rtl/chz/cbm_chz_hist", "chz_events chz_noise"),
    ("channelizer", "rtl/chz/cbm_chz_round", "chz_saturation chz_noise"),
    ("channelizer", "rtl/chz/", "chz_noise chz_saturation chz_soft_reset"),
    ("front_end", "rtl/demod/cbm_seq", "front_seq front_seq_random"),
    ("front_end", "rtl/demod/cbm_sincos", "front_sfdr front_demod"),
    ("front_end", "rtl/demod/cbm_mixer", "front_demod rx_frames"),
    ("front_end", "rtl/demod/cbm_mf", "front_demod rx_frames"),
    ("equalizer", "rtl/demod/cbm_eq", "eq_unit_off eq_unit_access eq_unit_block eq_unit_zero eq_unit_saturation eq_unit_zero_input eq_unit_tap_range eq_unit_stale eq_unit_adapt_off eq_unit_hold eq_unit_false_start eq_unit_limit eq_unit_track_5m eq_unit_track_8 eq_unit_clean eq_unit_race eq_unit_track_2m5 eq_unit_track_1m25 eq_unit_settle"),
    ("loops", "rtl/demod/cbm_timing", "kill_timing_reset loops_acq_0 loops_farrow_exact"),
    ("loops", "rtl/demod/cbm_carrier", "loops_acq_0 loops_acq_3"),
    ("frame", "rtl/demod/cbm_framesync", "frame_sync_rules frame_chain"),
    ("frame", "rtl/time/cbm_toa", "frame_chain frame_chain_small"),
    ("frame", "rtl/time/cbm_epoch", "frame_epoch_queue frame_chain"),
    ("time", "rtl/time/cbm_nco", "nco_edges nco_random_2"),
    ("time", "rtl/time/cbm_edge", "nco_edges nco_random_2"),
    ("time", "rtl/time/cbm_dpll", "dpll_functions dpll_limits"),
    ("time", "rtl/time/cbm_refsel", "sys_switch sys_crc_bad"),
    ("transmitter", "rtl/tx/cbm_tx_frame", "tx_unit_disable tx_unit_soft_reset tx_unit_offset_zero tx_unit_rule"),
    ("transmitter", "rtl/tx/cbm_tx_shape", "tx_unit_disable tx_unit_soft_reset tx_unit_wave_5m_a25 tx_unit_rule"),
    ("transmitter", "rtl/tx/cbm_tx_interp", "tx_unit_disable tx_unit_soft_reset tx_unit_wave_5m_a25"),
    ("transmitter", "rtl/tx/cbm_tx_mix", "tx_unit_saturation tx_unit_disable tx_unit_soft_reset tx_unit_wave_5m_a25"),
    ("transmitter", "rtl/tx/", "tx_unit_disable tx_unit_saturation tx_unit_soft_reset tx_unit_wave_5m_a25"),
    ("registers", "rtl/regs/", "regs_unit_small regs_top"),
    ("top", "rtl/top/", "regs_top sys_outputs"),
    ("common", "rtl/common/cbm_fifo", "regs_unit_small regs_top"),
    ("common", "rtl/common/cbm_add_pipe", "loops_acq_0"),
    ("common", "rtl/common/cbm_mul_pipe", "frame_chain chz_noise"),
    ("common", "rtl/common/cbm_ram", "chz_ram frame_epoch_queue"),
    ("common", "rtl/common/cbm_rst_sync", "regs_top sys_resets"),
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
RESET_BRANCH = re.compile(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_n\w*\s*\)")
PROCEDURE = re.compile(r"^(always_ff|always_comb|always_latch|always|initial|final|function|task)\b")
CHECK_START = re.compile(r"^(`\w+|(\w+\s*:\s*)?(assert|assume|cover|restrict)\b)")
SKIP = re.compile(
    r"^\s*(//|`|localparam|parameter|typedef|import|module|endmodule|input|output|inout|logic|wire|"
    r"function|endfunction|task|endtask|begin|end\b|else\b|for\s*\(|genvar|\$|\)|unique|priority|case|"
    r"endcase|default\s*:)"
)
DEFAULT = re.compile(r"^([A-Za-z_]\w*)(\.\w+|\[[^\]]*\])*\s*=[^=]")
WIRE = re.compile(r"^\.\w+\s*\(\s*[\w.\[\]:']*\s*\)\s*,?$")
ASSIGNED = re.compile(r"(?<![<>!=])\b([A-Za-z_]\w*)(?:\.\w+|\[[^\]]*\])*\s*=(?!=)")


def unit_of(path):
    text = str(path)
    for unit, prefix, tests in UNIT_FILES:
        if text.startswith(prefix):
            return unit, tests
    return None


def words(text, word):
    return len(re.findall(rf"\b{word}\b", text))


def source_text(path, revision):
    if revision:
        return subprocess.run(["git", "show", f"{revision}:{path}"], capture_output=True, text=True,
                              check=True).stdout
    return path.read_text()


def logic_lines(path, revision=None):
    """Return (number, line) for every line of design logic in a file.

    Left out: comments and declarations, the asynchronous reset branch, generate
    conditions, checks (assertion macros, assert, assume and cover statements, properties
    and sequences), `ifndef SYNTHESIS blocks, and always_comb defaults that a later line of
    the same block assigns again.
    """
    lines = source_text(path, revision).splitlines()
    kept = []
    synthesis_off = []
    check_depth = 0
    in_property = False
    procedure_depth = 0
    in_procedure = False
    procedure_comb = False
    comb_lines = []
    reset_depth = 0
    in_assign = False

    for number, line in enumerate(lines, start=1):
        code = line.split("//", 1)[0].strip()

        # conditional compilation
        directive = re.match(r"^`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", code)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                synthesis_off.append(kind == "ifndef" and name == "SYNTHESIS")
            elif kind in ("else", "elsif") and synthesis_off:
                synthesis_off[-1] = False
            elif kind == "endif" and synthesis_off:
                synthesis_off.pop()
            continue
        if any(synthesis_off):
            continue

        # checks, with their continuation lines
        if re.match(r"^(property|sequence)\b", code):
            in_property = True
        if in_property:
            if re.match(r"^(endproperty|endsequence)\b", code):
                in_property = False
            continue
        if check_depth == 0 and CHECK_START.match(code):
            check_depth = max(code.count("(") - code.count(")"), 0) + 1
            if check_depth == 1 and (code.endswith(";") or code.endswith(")")):
                check_depth = 0
            continue
        if check_depth > 0:
            check_depth += code.count("(") - code.count(")")
            if check_depth <= 1 and (code.endswith(";") or code.endswith(")")):
                check_depth = 0
            continue

        # asynchronous reset branch
        if reset_depth > 0:
            for token in re.findall(r"\b(begin|end)\b", code):
                reset_depth += 1 if token == "begin" else -1
                if reset_depth == 0:
                    break
            continue
        if RESET_BRANCH.match(code):
            if code.endswith("begin"):
                reset_depth = 1
            continue

        # procedural context; outside it an if is a generate condition
        if not in_procedure and PROCEDURE.match(code):
            in_procedure = True
            procedure_comb = code.startswith("always_comb")
            procedure_depth = words(code, "begin") - words(code, "end")
            comb_lines = []
            if procedure_depth == 0 and code.endswith(";"):
                in_procedure = False
            continue
        if in_procedure:
            depth_before = procedure_depth
            procedure_depth += words(code, "begin") + words(code, "case") + words(code, "fork")
            procedure_depth -= words(code, "end") + words(code, "endcase") + words(code, "join")
            if procedure_comb:
                comb_lines.append((number, line, code, depth_before))
            elif code and not SKIP.match(line):
                kept.append((number, line))
            if procedure_depth <= 0:
                in_procedure = False
                if procedure_comb:
                    kept.extend(comb_logic(comb_lines))
            continue
        # continuous assignments and port connections that hold logic; generate conditions are left out
        if in_assign or code.startswith("assign") or code.startswith("."):
            if not WIRE.match(code):
                kept.append((number, line))
            in_assign = not code.endswith((";", ",", ")"))
    return kept


def comb_logic(block):
    """Lines of an always_comb block, without the defaults that later lines assign again."""
    kept = []
    for index, (number, line, code, depth) in enumerate(block):
        if not code or SKIP.match(line):
            continue
        default = DEFAULT.match(code)
        if depth == 1 and default:
            target = default.group(1)
            later = any(target in ASSIGNED.findall(other) for _, _, other, _ in block[index + 1:])
            if later:
                continue
        kept.append((number, line))
    return kept


def candidates(root, units, revision=None):
    rows = []
    sizes = {}
    for path in sorted((root / "rtl").rglob("*.sv")):
        relative = path.relative_to(root)
        owner = unit_of(relative)
        if owner is None or relative.name.endswith("_pkg.sv"):
            continue
        unit, tests = owner
        if units and unit not in units:
            continue
        for number, line in logic_lines(relative if revision else path, revision):
            sizes[unit] = sizes.get(unit, 0) + 1
            if mutate(line) is None:
                continue
            kind = "control" if CONTROL_HINTS.search(line.split("//", 1)[0]) else "datapath"
            rows.append((unit, tests, kind, str(relative), number, line))
    return rows, sizes


def mutate(line):
    code, _, comment = line.partition("//")
    for old, new in OPERATORS:
        if old == "!" and ("!=" in code or "!" not in code):
            continue
        if old in code:
            index = code.index(old)
            mutated = code[:index] + new + code[index + len(old):] + (("//" + comment) if comment else "")
            return mutated if mutated != line else None
    return None


def shares(sizes, count):
    """Split count over the units by their lines of logic, largest remainder first."""
    total = sum(sizes.values())
    exact = {unit: count * size / total for unit, size in sizes.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    rest = sorted(exact, key=lambda unit: (share[unit] - exact[unit], unit))
    for unit in rest[: count - sum(share.values())]:
        share[unit] += 1
    return share


def shuffled(items, seed):
    source_path = pathlib.Path("/tmp") / f"cbm_mutant_source_{hashlib.sha256(seed.encode()).hexdigest()[:16]}"
    source_path.write_bytes(hashlib.sha256(seed.encode()).digest() * 8192)
    listing = "\n".join(str(i) for i in range(len(items))) + "\n"
    order = subprocess.run(
        ["shuf", f"--random-source={source_path}"],
        input=listing.encode(),
        capture_output=True,
        check=True,
    ).stdout.decode().split()
    return [items[int(index)] for index in order]


def draw(items, count, seed, taken):
    picked = []
    for unit, tests, kind, path, number, line in shuffled(items, seed):
        if len(picked) == count:
            break
        if (path, number) in taken or (path, line.strip()) in taken:
            continue
        picked.append((unit, tests, kind, path, number, line, mutate(line)))
        taken.add((path, number))
    return picked


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--units", nargs="*", default=[], help="draw from these units only")
    parser.add_argument("--exclude", nargs="*", default=[], help="leave these units out")
    parser.add_argument("--sizes", action="store_true", help="print lines of logic per unit")
    parser.add_argument("--revision", help="draw from this commit rather than the working tree")
    args = parser.parse_args()

    root = pathlib.Path(".")
    items, sizes = candidates(root, args.units, args.revision)
    for unit in args.exclude:
        sizes.pop(unit, None)
    items = [item for item in items if item[0] in sizes]
    if args.sizes:
        for unit, size in sorted(sizes.items()):
            print(f"{unit:12s} {size:5d}")
        return

    table = pathlib.Path(args.table)
    existing = []
    if table.exists():
        with table.open() as handle:
            existing = list(csv.DictReader(handle))
    taken = {(row["file"], int(row["line"])) for row in existing}
    taken |= {(row["file"], row["old"]) for row in existing}

    # control and datapath alternate on odd shares so that the draw stays half and half
    share = shares(sizes, args.count)
    picked = []
    extra_control = True
    for unit in sorted(share):
        control = share[unit] // 2
        if share[unit] % 2:
            control += 1 if extra_control else 0
            extra_control = not extra_control
        for kind, wanted in (("control", control), ("datapath", share[unit] - control)):
            pool = [item for item in items if item[0] == unit and item[2] == kind]
            rows = draw(pool, wanted, f"{args.seed}-{unit}-{kind}", taken)
            if len(rows) < wanted:
                raise SystemExit(f"{unit}: only {len(rows)} {kind} lines for {wanted} rows")
            picked += rows

    fields = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
    last = max((int(row["id"][1:]) for row in existing), default=0)
    with table.open("a" if existing else "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        if not existing:
            writer.writeheader()
        for offset, (unit, tests, kind, path, number, line, new_line) in enumerate(picked, start=1):
            writer.writerow(
                {
                    "id": f"M{last + offset:02d}",
                    "unit": unit,
                    "kind": kind,
                    "file": path,
                    "line": number,
                    "old": line.strip(),
                    "new": new_line.strip(),
                    "test": tests,
                }
            )
    print(f"drew {len(picked)} rows into {table}")


if __name__ == "__main__":
    main()
