#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

KEYS = (
    "period_ps",
    "estimate_worst_slack_ps",
    "worst_slack_ps",
    "total_negative_slack_ps",
    "failing_endpoints",
)


def read_file_list(path, sources):
    base = path.parent
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("+incdir+"):
            continue
        nested = re.match(r"^-[Ff]\s+(\S+)$", line)
        if nested:
            read_file_list(base / nested.group(1), sources)
        else:
            sources.append(base / line)


def skip_parens(text, pos):
    depth = 0
    while pos < len(text):
        if text[pos] == "(":
            depth += 1
        elif text[pos] == ")":
            depth -= 1
            if depth == 0:
                return pos + 1
        pos += 1
    return pos


def instance_map(sources):
    """Module name to {instance name: module name}, from the RTL text."""
    bodies = {}
    for source in sources:
        text = re.sub(r"//[^\n]*|/\*.*?\*/", "", source.read_text(), flags=re.S)
        for match in re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", text, flags=re.S):
            bodies[match.group(1)] = match.group(2)
    names = set(bodies)
    children = {}
    for module, body in bodies.items():
        found = {}
        for match in re.finditer(r"\b(\w+)\s*(#|\w+\s*\()", body):
            if match.group(1) not in names:
                continue
            pos = match.end(1)
            while body[pos].isspace():
                pos += 1
            if body[pos] == "#":
                pos = skip_parens(body, body.index("(", pos))
            instance = re.match(r"\s*(\w+)\s*\(", body[pos:])
            if instance:
                found[instance.group(1)] = match.group(1)
        children[module] = found
    return children


def module_of(pin, top, children):
    cell = pin.rsplit("/", 1)[0]
    module = top
    for part in cell.split("."):
        name = re.sub(r"\[.*$", "", part)
        if name in children.get(module, {}):
            module = children[module][name]
    return module


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--timing", required=True, type=pathlib.Path)
    parser.add_argument("--file-list", required=True, type=pathlib.Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--margin", type=float, default=0.0)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    args = parser.parse_args()

    if not args.timing.exists():
        print(f"missing timing summary {args.timing}")
        return 2
    figures = {}
    paths = []
    estimate_paths = []
    for line in args.timing.read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "path":
            paths.append((float(words[1]), words[2], words[3]))
        elif len(words) == 4 and words[0] == "estimate_path":
            estimate_paths.append((float(words[1]), words[2], words[3]))
        elif len(words) == 2 and words[0] in KEYS:
            figures[words[0]] = float(words[1])
        else:
            print(f"unparsed line in {args.timing}: {line}")
            return 2
    missing = [key for key in KEYS if key not in figures]
    if missing:
        print(f"{args.timing} lacks {', '.join(missing)}")
        return 2
    if int(figures["failing_endpoints"]) != len(paths):
        print(f"{args.timing} counts {int(figures['failing_endpoints'])} failing endpoints but lists {len(paths)}")
        return 2

    sources = []
    read_file_list(args.file_list, sources)
    children = instance_map(sources)

    paths.sort()
    estimate_paths.sort()
    lines = [
        f"period_ps {figures['period_ps']:.0f}",
        f"estimate_worst_slack_ps {figures['estimate_worst_slack_ps']:.1f}",
        f"unbuffered_worst_slack_ps {figures['worst_slack_ps']:.1f}",
        f"unbuffered_total_negative_slack_ps {figures['total_negative_slack_ps']:.1f}",
        f"unbuffered_failing_endpoints {len(paths)}",
        f"unbuffered_failing_endpoints_signoff {sum(1 for path in paths if path[0] < -args.margin)}",
        "",
        "latest paths by the layout estimate",
        f"{'slack_ps':>9}  {'start module':<18} {'end module':<18} end point",
    ]
    for slack, start, end in estimate_paths:
        lines.append(
            f"{slack:9.1f}  {module_of(start, args.top, children):<18} "
            f"{module_of(end, args.top, children):<18} {end.rsplit('/', 1)[0]}"
        )
    lines += [
        "",
        "failing endpoints with ideal clocks and unbuffered wires",
        f"{'slack_ps':>9}  {'start module':<18} {'end module':<18} end point",
    ]
    for slack, start, end in paths[: args.count]:
        lines.append(
            f"{slack:9.1f}  {module_of(start, args.top, children):<18} "
            f"{module_of(end, args.top, children):<18} {end.rsplit('/', 1)[0]}"
        )
    per_module = {}
    for slack, start, end in paths:
        module = module_of(end, args.top, children)
        count, signoff, worst = per_module.get(module, (0, 0, 0.0))
        per_module[module] = (count + 1, signoff + (slack < -args.margin), min(worst, slack))
    lines += ["", f"{'end module':<18} {'endpoints':>9} {'signoff':>9} {'worst_ps':>9}"]
    for module, (count, signoff, worst) in sorted(per_module.items(), key=lambda item: item[1][2]):
        lines.append(f"{module:<18} {count:9d} {signoff:9d} {worst:9.1f}")

    args.out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if figures["estimate_worst_slack_ps"] < 0:
        print(f"timing not met: worst slack {figures['estimate_worst_slack_ps']:.1f} ps by the layout estimate")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
