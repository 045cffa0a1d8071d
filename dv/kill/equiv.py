#!/usr/bin/env python3
"""Prove a faulted copy of one module equivalent to the original with eqy.

Both sides are read as for synthesis, flattened with their submodules as black boxes, and
cut down to the combinational fan-in of the target signals, up to the registers and the
ports. The targets must be every signal that the faulted line can reach before a register,
so that the rest of the module is the same on both sides.
"""
import argparse
import pathlib
import subprocess
import sys

FLOPS = ["$adff", "$aldff", "$dff", "$dffe", "$adffe", "$aldffe", "$sdff", "$sdffe", "$sdffce",
         "$dffsr", "$dffsre"]


def cone_script(root, top, targets, output):
    # q:<register> takes the register itself and the fan-in of its D input
    parts = [f"w:{name[2:]} %ci1 %ci1:+[D]" if name.startswith("q:") else f"w:{name}"
             for name in targets]
    wires = " ".join(parts) + " %u" * (len(parts) - 1)
    stops = "".join(f":-{cell}" for cell in FLOPS)
    flops = " ".join(f"t:{cell}" for cell in FLOPS) + " %u" * (len(FLOPS) - 1)
    return "\n".join([
        f"read_slang -DSYNTHESIS -F {root}/rtl/cbm_core.f -F {root}/rtl/cbm_models.f --top {top}",
        f"hierarchy -top {top}",
        "blackbox A:top %n",
        # the passes of prep without its check, which only reports and takes most of the time
        f"hierarchy -check -top {top}",
        "proc",
        "future",
        "opt_expr -keepdc",
        "opt_clean",
        "opt -noff -keepdc",
        "wreduce -keepdc",
        "opt_clean",
        "memory_collect",
        "opt -noff -keepdc -fast",
        "sort",
        "flatten",
        "opt_clean",
        f"select -set cone {wires} %ci*{stops}",
        f"select -set cone @cone {flops} %d " + " ".join(f"w:{name[2:]} %ci1 %u" for name in targets
                                                         if name.startswith("q:")),
        "submod -name cone @cone",
        "cd cone",
        # only the targets leave the cone, so that no internal net needs a matching name
        "delete -port o:*",
        "expose " + " ".join(f"w:{name.removeprefix('q:')}" for name in targets),
        "opt_clean",
        "cd ..",
        "hierarchy -top cone",
        f"write_rtlil {output}",
        "",
    ])


def ports(rtlil):
    names = set()
    for line in pathlib.Path(rtlil).read_text().splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[0] == "wire" and ("input" in fields or "output" in fields):
            names.add(fields[-1].lstrip("\\"))
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gold", required=True, help="tree with the original RTL")
    parser.add_argument("--gate", required=True, help="tree with the faulted RTL")
    parser.add_argument("--top", required=True, help="module that holds the faulted line")
    parser.add_argument("--targets", nargs="+", required=True)
    parser.add_argument("--work", required=True)
    args = parser.parse_args()

    work = pathlib.Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)

    # both sides cut to the cone
    jobs = []
    for side, root in (("gold", args.gold), ("gate", args.gate)):
        script = work / f"{side}.ys"
        script.write_text(cone_script(pathlib.Path(root).resolve(), args.top, args.targets,
                                      work / f"{side}.il"))
        log = open(work / f"{side}.log", "w")
        jobs.append(subprocess.Popen(["yosys", "-q", str(script)], stdout=log, stderr=log))
    if any(job.wait() != 0 for job in jobs):
        print(f"cone extraction failed, see {work}")
        return 1

    gold_ports = ports(work / "gold.il")
    if gold_ports != ports(work / "gate.il"):
        print("the cones have different ports")
        return 1
    missing = [name for name in args.targets if name.removeprefix("q:") not in gold_ports]
    if missing:
        print("targets not found in the cone: " + " ".join(missing))
        return 1

    # only the ports are matched, so each target is proved from the same inputs
    config = ["[gold]", f"read_rtlil {work}/gold.il", "hierarchy -top cone", "",
              "[gate]", f"read_rtlil {work}/gate.il", "hierarchy -top cone", "",
              "[match *]", "nodefault"]
    config += [f"gold-match {name}" for name in sorted(gold_ports)]
    config += ["", "[strategy sby]", "use sby", "depth 1", "engine smtbmc bitwuzla", ""]
    (work / "cone.eqy").write_text("\n".join(config))
    result = subprocess.run(["eqy", "-f", "-j", "2", "-d", str(work / "eqy"), str(work / "cone.eqy")],
                            capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and "DONE (PASS" in result.stdout
    print(("proved equivalent: " if proved else "not proved: ") + " ".join(args.targets))
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
