#!/usr/bin/env python3
"""Synthesis table: cells, flops, area, worst setup slack and reset slack per unit."""

import glob
import json
import math
import re
import sys


def is_number(text):
    """Tell whether a slack field holds a finite number."""
    try:
        return math.isfinite(float(text))
    except ValueError:
        return False


def check_votes(netlist):
    """Count the flops of each voter module against three times its width."""
    votes = 0
    short = []
    name = None
    with open(netlist) as handle:
        for line in handle:
            # Netlists from before the shared voter name its copies by unit
            match = re.match(r"module (\S*abx_(?:feed_|acc_)?vote\b\S*)\s*\(", line)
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
    # Modules of every synthesis part, and the part that holds each
    modules = {}
    part_of = {}
    for path in sorted(glob.glob(f"{out}/parts/*.stat.json")):
        with open(path) as handle:
            part_modules = json.load(handle)["modules"]
        for name in part_modules:
            part_of[name] = path
        modules.update(part_modules)

    # Sum a module with everything below it
    totals = {}

    def total(name):
        if name in totals:
            return totals[name]
        stat = modules[name]
        cells = flops = macros = 0
        # Yosys gives area with the submodules of the same part included, and
        # cell counts without
        area = float(stat.get("area", 0.0))
        for cell_type, count in stat["num_cells_by_type"].items():
            sub = cell_type if cell_type in modules else "\\" + cell_type
            if sub in modules:
                sub_cells, sub_flops, sub_macros, sub_area = total(sub)
                cells += count * sub_cells
                flops += count * sub_flops
                macros += count * sub_macros
                if part_of[sub] != part_of[name]:
                    area += count * sub_area
            else:
                cells += count
                if cell_type.lstrip("\\").startswith(("DFF", "ASYNC_DFF")):
                    flops += count
                if cell_type.lstrip("\\").startswith("fake"):
                    macros += count
        totals[name] = (cells, flops, macros, area)
        return totals[name]

    # Units and their modules, as the synthesis run named them, and the
    # repeated modules timed on their own (one copy each)
    units = []
    with open(f"{out}/units.txt") as handle:
        for line in handle:
            unit, module = line.split()
            units.append((unit, module))
    units.sort()
    units += [(module, module) for module in sys.argv[2:]]

    # Worst paths per unit from its own timing run
    timing = {}
    for unit, _ in units:
        try:
            with open(f"{out}/timing/{unit}.txt") as handle:
                fields = [line.split() for line in handle]
        except FileNotFoundError:
            continue
        record = {"path": [], "internal_path": [], "reset_path": [], "reset_hold_path": []}
        for field in fields:
            if field[0] in record:
                record[field[0]].append((float(field[1]), int(field[2]), field[3], field[4]))
            elif field[0] == "reset":
                record["reset"] = field[1:3]
            else:
                record[field[0]] = field[1]
        if "failing" in record and "internal" in record and record["path"]:
            timing[unit] = record

    # A unit or repeated module fails on a path between its own flops, RAM
    # macros and timing models. Its paths from and to ports carry the port
    # delays of the constraints, so they are shown, and the whole design
    # times them again from their own drivers and loads.
    lines.append(f"| {'unit':<14} | {'cells':>9} | {'flops':>8} | {'macros':>6} | {'area um2':>11} "
                 f"| {'register to register ps':>23} | {'levels':>6} | {'with port delays ps':>19} "
                 f"| {'endpoints under 0':>17} | {'reset setup ps':>14} | {'reset hold ps':>13} |")
    lines.append(f"|{'-' * 16}|{'-' * 11}|{'-' * 10}|{'-' * 8}|{'-' * 13}|{'-' * 25}|{'-' * 8}|{'-' * 21}"
                 f"|{'-' * 19}|{'-' * 16}|{'-' * 15}|")
    failed = False
    repeated = set(sys.argv[2:])
    reset_failures = []
    for unit, module in units:
        cells, flops, macros, area = total(module if module in modules else "\\" + module)
        if unit in timing:
            record = timing[unit]
            slack, failing = f"{record['path'][0][0]:.1f}", record["failing"]
            internal, levels = record["internal"], "-"
            if record["internal_path"]:
                levels = str(record["internal_path"][0][1])
        else:
            slack, levels, failing, internal = "not timed", "-", "-", "not timed"
            failed = True

        # Every unit times its reset input, and a repeated module without
        # a reset input shows none
        reset = timing.get(unit, {}).get("reset", [])
        if len(reset) != 2:
            reset = ["missing", "missing"]
        for kind, value in zip(("setup", "hold"), reset):
            if value == "none" and unit in repeated:
                continue
            if not is_number(value) or float(value) < 0:
                reset_failures.append(f"failing reset: {unit} {kind} slack {value}")
                failed = True
        lines.append(f"| {unit:<14} | {cells:>9} | {flops:>8} | {macros:>6} | {area:>11.1f} "
                     f"| {internal:>23} | {levels:>6} | {slack:>19} | {failing:>17} "
                     f"| {reset[0]:>14} | {reset[1]:>13} |")
    cells, flops, macros, area = total("\\abx_top")
    lines.append(f"| {'total':<14} | {cells:>9} | {flops:>8} | {macros:>6} | {area:>11.1f} "
                 f"| {'':>23} | {'':>6} | {'':>19} | {'':>17} | {'':>14} | {'':>13} |")

    # Failing paths inside units and repeated modules, then paths that miss
    # only with the port delays of the constraints
    for unit, record in sorted(timing.items()):
        for slack, levels, start, end in record["internal_path"]:
            if slack < 0:
                lines.append(f"failing: {unit} {slack:.1f} ps, {levels} levels, {start} -> {end}")
                failed = True
    for unit, record in sorted(timing.items()):
        for slack, levels, start, end in record["path"]:
            if slack < 0 and (slack, levels, start, end) not in record["internal_path"] and start != "i_rst_n":
                lines.append(f"under 0 with port delays: {unit} {slack:.1f} ps, {levels} levels, "
                             f"{start} -> {end}")

    # Reset paths that miss, which a registered reset in the RTL must mend
    lines += reset_failures
    for unit, record in sorted(timing.items()):
        for kind in ("reset_path", "reset_hold_path"):
            for slack, levels, start, end in record[kind]:
                if slack < 0:
                    lines.append(f"failing {kind.replace('_', ' ')}: {unit} {slack:.1f} ps, {levels} levels, "
                                 f"{start} -> {end}")

    # The buffered units timed together
    fields = []
    try:
        with open(f"{out}/timing/top.txt") as handle:
            fields = [line.split() for line in handle]
        paths = [(float(f[1]), int(f[2]), f[3], f[4]) for f in fields if f[0] == "path"]
        record = {f[0]: f[1] for f in fields if f[0] != "path"}
        slack, levels, start, end = paths[0]
        lines.append(f"whole design: worst slack {slack:.1f} ps, {levels} levels, {start} -> {end}, "
                     f"{record['failing']} failing endpoints, total negative slack {record['tns']} ps, "
                     f"worst hold slack {record['hold']} ps")
        for slack, levels, start, end in paths:
            if slack < 0:
                lines.append(f"failing in the whole design: {slack:.1f} ps, {levels} levels, {start} -> {end}")
                failed = True
    except (FileNotFoundError, IndexError, KeyError):
        lines.append("whole design: not timed")
        failed = True

    # The reset input of the whole design
    reset = next((f[1:3] for f in fields if f[0] == "reset"), None)
    if reset is None or len(reset) != 2:
        lines.append("whole design reset: not timed")
        failed = True
    else:
        lines.append(f"whole design reset: setup slack {reset[0]} ps, hold slack {reset[1]} ps")
        for kind, value in zip(("setup", "hold"), reset):
            if not is_number(value) or float(value) < 0:
                lines.append(f"failing reset: whole design {kind} slack {value}")
                failed = True
        for field in fields:
            if field[0] in ("reset_path", "reset_hold_path") and float(field[1]) < 0:
                lines.append(f"failing {field[0].replace('_', ' ')} in the whole design: {field[1]} ps, "
                             f"{field[2]} levels, {field[3]} -> {field[4]}")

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
