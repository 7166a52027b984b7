#!/usr/bin/env python3
"""Synthesis table: cells, flops, area and worst setup slack per unit."""

import json
import re
import sys


def check_votes(netlist):
    """Count the flops of each voter module against three times its width."""
    votes = 0
    short = []
    name = None
    with open(netlist) as handle:
        for line in handle:
            match = re.match(r"module (\S*abx_feed_vote\S*)\s*\(", line)
            if match:
                name, width, flops = match.group(1), 1, 0
                continue
            if name is None:
                continue
            match = re.match(r"\s*output \[(\d+):0\] o_q;", line)
            if match:
                width = int(match.group(1)) + 1
            if re.match(r"\s*DFF\w*ASAP7\w* ", line):
                flops += 1
            if line.startswith("endmodule"):
                votes += 1
                if flops != 3 * width:
                    short.append((name, flops, width))
                name = None
    return votes, short


def main():
    out = sys.argv[1]
    lines = []
    with open(f"{out}/stat.json") as handle:
        modules = json.load(handle)["modules"]

    # Sum a module with everything below it
    totals = {}

    def total(name):
        if name in totals:
            return totals[name]
        stat = modules[name]
        cells = flops = macros = 0
        # Yosys gives area with the submodules included, cell counts without
        area = float(stat.get("area", 0.0))
        for cell_type, count in stat["num_cells_by_type"].items():
            sub = cell_type if cell_type in modules else "\\" + cell_type
            if sub in modules:
                sub_cells, sub_flops, sub_macros, sub_area = total(sub)
                cells += count * sub_cells
                flops += count * sub_flops
                macros += count * sub_macros
            else:
                cells += count
                if cell_type.lstrip("\\").startswith(("DFF", "ASYNC_DFF")):
                    flops += count
                if cell_type.lstrip("\\").startswith("fake"):
                    macros += count
        totals[name] = (cells, flops, macros, area)
        return totals[name]

    # Worst slack per unit from the timing run
    timing = {}
    with open(f"{out}/timing.txt") as handle:
        for line in handle:
            unit, slack, start, end, levels, failing = line.split()
            timing[unit] = (slack, start, end, levels, failing)

    # Units are the instances in the top module, named abx_x$abx_top.u_x
    lines.append(f"| {'unit':<8} | {'cells':>9} | {'flops':>8} | {'macros':>6} | {'area um2':>11} | {'worst slack ps':>14} |")
    lines.append(f"|{'-' * 10}|{'-' * 11}|{'-' * 10}|{'-' * 8}|{'-' * 13}|{'-' * 16}|")
    rows = []
    for name in modules:
        match = re.search(r"\$abx_top\.(\w+)$", name)
        if match:
            rows.append((match.group(1), total(name)))
    failed = False
    for unit, (cells, flops, macros, area) in sorted(rows):
        slack = timing.get(unit, ("-",))[0]
        lines.append(f"| {unit:<8} | {cells:>9} | {flops:>8} | {macros:>6} | {area:>11.1f} | {slack:>14} |")
    cells, flops, macros, area = total("\\abx_top")
    worst = min((float(t[0]) for t in timing.values() if t[0] != "none"), default=None)
    lines.append(f"| {'total':<8} | {cells:>9} | {flops:>8} | {macros:>6} | {area:>11.1f} | {worst:>14.1f} |")

    # Failing paths
    for unit, (slack, start, end, levels, failing) in sorted(timing.items()):
        if slack != "none" and float(slack) < 0:
            lines.append(f"failing: {unit} slack {slack} ps, {levels} levels, "
                         f"{failing} endpoints, {start} -> {end}")
            failed = True
    # Every voted register keeps its three copies
    votes, short = check_votes(f"{out}/abx_top.v")
    lines.append(f"voted registers: {votes} modules, {len(short)} without three copies")
    for name, flops, width in short:
        lines.append(f"merged copies: {name} has {flops} flops for a {width}-bit register")
        failed = True
    if votes == 0:
        lines.append("voted registers: none found in the netlist")
        failed = True

    with open(f"{out}/table.md", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
