#!/usr/bin/env python3
# Coverage report from merged Verilator data

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
COVER_FILE = "dv/tb/abx_tb_cover.sv"
COVER_SCOPE = ".u_cover"


# Read the points of a Verilator coverage file
def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                sys.exit(f"coverage: FAIL unparsed line {number} of {path}: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


# Map a source path to its repository path, or None outside the tree
def repo_path(name, root):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(root))
        except ValueError:
            return None
    return str(path)


# Lines of each `ifdef, `ifndef or function block that a marker opens
def region_lines(source, marker):
    lines = set()
    depth = 0
    for number, text in enumerate(source.splitlines(), 1):
        stripped = text.strip()
        if depth == 0:
            if stripped.startswith(marker):
                depth = 1
                lines.add(number)
            continue
        lines.add(number)
        if marker.startswith("function"):
            if stripped.startswith("endfunction"):
                depth = 0
        elif stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            depth += 1
        elif stripped.startswith("`endif"):
            depth -= 1
    return lines


# Read the exclusions: file pattern | marker | reason
def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            parts = [part.strip() for part in line.split("|")]
            if len(parts) != 3 or not all(parts):
                sys.exit(f"coverage: FAIL exclusion line {number} needs a pattern, a marker and a reason")
            rules.append({"pattern": parts[0], "marker": parts[1], "reason": parts[2], "used": 0})
    return rules


# Source lines that each rule excludes in one file
def excluded_lines(file, root, rules, cache):
    if file in cache:
        return cache[file]
    result = {}
    text = (root / file).read_text(encoding="utf-8")
    lines = text.splitlines()
    for index, rule in enumerate(rules):
        if not fnmatch.fnmatch(file, rule["pattern"]):
            continue
        if rule["marker"].startswith(("`ifndef", "`ifdef", "function")):
            hit = region_lines(text, rule["marker"])
        else:
            hit = {n for n, line in enumerate(lines, 1) if rule["marker"] in line}
        for number in hit:
            result.setdefault(number, index)
    cache[file] = result
    return result


# Read the cover-point list: name and description
def read_cover_list(path):
    names = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            if not line.strip() or line.startswith("#"):
                continue
            name, _, text = line.strip().partition(" ")
            names[name] = text.strip()
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--root", default=".")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.list")
    parser.add_argument("--points", default="dv/cov/cover_points.list")
    parser.add_argument("--missed", help="write the missed RTL points here")
    args = parser.parse_args()
    root = Path(args.root).resolve()
    failures = []

    rules = read_exclusions(root / args.exclusions)
    wanted = read_cover_list(root / args.points)
    points = read_points(args.data)

    # Merge the instances of each RTL point, and collect the cover properties
    rtl = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        file = repo_path(fields.get("f", ""), root)
        kind = fields.get("t", "")
        if file is None:
            continue
        if kind == "user" and file == COVER_FILE and COVER_SCOPE in fields.get("h", ""):
            covers[fields.get("o", "")] += count
        elif kind in ("line", "branch") and file.startswith("rtl/"):
            key = (file, int(fields.get("l", "0")), fields.get("n", ""), kind, fields.get("o", ""))
            rtl[key] += count

    if not rtl:
        failures.append("no RTL coverage points in the data")

    # Apply the exclusions and count per unit
    cache = {}
    totals = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    excluded = 0
    for (file, line, column, kind, what), count in sorted(rtl.items()):
        rule = excluded_lines(file, root, rules, cache).get(line)
        if rule is not None:
            rules[rule]["used"] += 1
            excluded += 1
            continue
        unit = file.split("/")[1]
        slot = 0 if kind == "line" else 2
        for name in (unit, "total"):
            totals[name][slot + 1] += 1
            if count:
                totals[name][slot] += 1
        if not count:
            missed.append((file, line, kind, what))

    print(f"{'unit':<8} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    for name in sorted(totals, key=lambda n: (n == "total", n)):
        line_hit, line_all, branch_hit, branch_all = totals[name]
        line_pct = percent(line_hit, line_all)
        branch_pct = percent(branch_hit, branch_all)
        flag = "" if name == "total" or min(line_pct, branch_pct) >= TARGET else "  below 90 %"
        print(f"{name:<8} {line_hit:>7} of {line_all:<5} {line_pct:6.1f}% "
              f"{branch_hit:>7} of {branch_all:<5} {branch_pct:6.1f}%{flag}")
    print(f"excluded: {excluded} points")
    for rule in rules:
        print(f"  {rule['used']:5d} by {rule['pattern']} | {rule['marker']}")
        if rule["used"] == 0:
            failures.append(f"exclusion {rule['pattern']} | {rule['marker']} matches no point")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for file, line, kind, what in missed:
                source = (root / file).read_text(encoding="utf-8").splitlines()
                text = source[line - 1].strip() if line <= len(source) else ""
                handle.write(f"{file}:{line}\t{kind} {what}\t{text}\n")
        print(f"missed points listed in {args.missed}")

    line_hit, line_all, branch_hit, branch_all = totals["total"]
    line_pct = percent(line_hit, line_all)
    branch_pct = percent(branch_hit, branch_all)
    print(f"coverage: lines {line_pct:.1f} % ({line_hit} of {line_all}), "
          f"branches {branch_pct:.1f} % ({branch_hit} of {branch_all}), target {TARGET:.0f} %")
    if line_pct < TARGET:
        failures.append(f"lines {line_pct:.1f} % below {TARGET:.0f} %")
    if branch_pct < TARGET:
        failures.append(f"branches {branch_pct:.1f} % below {TARGET:.0f} %")

    # Report every listed cover point, and any that the list lacks
    not_hit = []
    for name, text in wanted.items():
        if name not in covers:
            print(f"  ABSENT {name}: {text}")
            not_hit.append(name)
        elif covers[name] == 0:
            print(f"  MISS   {name}: {text}")
            not_hit.append(name)
        else:
            print(f"  hit    {name} ({covers[name]})")
    for name in sorted(set(covers) - set(wanted)):
        failures.append(f"cover property {name} is not in the cover-point list")
    hit = len(wanted) - len(not_hit)
    print(f"coverage: cover points {hit} of {len(wanted)} hit")
    if not wanted:
        failures.append("the cover-point list is empty")
    if not_hit:
        failures.append(f"{len(not_hit)} cover points not hit: {' '.join(not_hit)}")

    for failure in failures:
        print(f"coverage: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
