#!/usr/bin/env python3
"""Layout results check"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class Missing(Exception):
    """A report or a section of one that is not there"""


def read(path):
    if not path.is_file():
        raise Missing(f"{path} not found")
    return path.read_text(errors="replace")


def route_violations(log_dir):
    text = read(log_dir / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        raise Missing("no violation count in 5_2_route.log")
    return int(counts[-1])


def corner_report(report_dir):
    text = read(report_dir / "abx_pnr.rpt")
    timing = {}
    for corner, check, wns, tns in re.findall(
            r"^timing (\S+) (setup|hold) wns (\S+) tns (\S+)$", text, re.M):
        timing[(corner, check)] = (float(wns), float(tns))
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in timing:
                raise Missing(f"no {check} timing at {corner} in abx_pnr.rpt")
    nets = re.search(r"^nets signal (\d+) unrouted (\d+)$", text, re.M)
    if nets is None:
        raise Missing("no net count in abx_pnr.rpt")
    return timing, int(nets.group(1)), int(nets.group(2))


def port_bits(netlist):
    """Every port bit of the top module of a flat netlist"""
    bits = {"input": [], "output": []}
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?);", netlist, re.M):
        if msb:
            low, high = sorted((int(msb), int(lsb)))
            bits[direction] += [f"{name}[{i}]" for i in range(low, high + 1)]
        else:
            bits[direction].append(name)
    if not bits["input"] or not bits["output"]:
        raise Missing("no ports found in 6_final.v")
    return bits


def port_delays(result_dir):
    """Ports of each direction that lack a minimum or maximum delay"""
    bits = port_bits(read(result_dir / "6_final.v").split(");", 1)[1])
    sdc = read(result_dir / "6_final.sdc")
    found = {("input", "min"): set(), ("input", "max"): set(),
             ("output", "min"): set(), ("output", "max"): set()}
    for direction, kind, ports in re.findall(
            r"^set_(input|output)_delay .* -(min|max) .*\[get_ports \{(.*)\}\]$", sdc, re.M):
        found[(direction, kind)].update(ports.replace("\\", "").split())
    missing = 0
    for direction in ("input", "output"):
        for name in bits[direction]:
            if name == "i_clk":
                continue
            for kind in ("min", "max"):
                if name not in found[(direction, kind)]:
                    missing += 1
    return missing, len(bits["input"]) + len(bits["output"])


def run_figures(log_dir):
    """Wall time summed over the steps and the largest peak memory"""
    seconds = 0.0
    peak = 0
    steps = 0
    for log in sorted(log_dir.glob("[1-6]_*.log")):
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*"
                          r"Peak memory: (\d+)KB", log.read_text(errors="replace"))
        if match is None:
            continue
        hours, minutes, secs, memory = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        peak = max(peak, int(memory))
        steps += 1
    if steps == 0:
        raise Missing("no step times in the logs")
    return seconds, peak


def check_unit(work, unit):
    result_dir = work / "results/asap7/abx" / unit
    log_dir = work / "logs/asap7/abx" / unit
    report_dir = work / "reports/asap7/abx" / unit
    misses = []

    metrics = json.loads(read(log_dir / "6_report.json"))
    key = "finish__design__instance__count__stdcell"
    if key not in metrics:
        raise Missing(f"no {key} in 6_report.json")
    cells = int(metrics[key])
    macros = int(metrics.get("finish__design__instance__count__macros", 0))

    drc = route_violations(log_dir)
    if drc != 0:
        misses.append(f"{drc} router DRC violations")
    timing, signal, unrouted = corner_report(report_dir)
    if unrouted != 0:
        misses.append(f"{unrouted} of {signal} nets unrouted")
    for (corner, check), (wns, tns) in sorted(timing.items()):
        if wns < 0:
            misses.append(f"{check} slack {wns:.1f} ps at {corner}")
    missing, ports = port_delays(result_dir)
    if missing != 0:
        misses.append(f"{missing} missing port delays over {ports} port bits")
    unconstrained = read(report_dir / "abx_check_setup.rpt").strip()
    if unconstrained:
        misses.append("check_setup reports ports without delays")
    seconds, peak = run_figures(log_dir)

    row = [unit, f"{cells:,}", str(macros)]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            wns, tns = timing[(corner, check)]
            row.append(f"{wns:+.1f} / {tns:.1f}")
    row += [str(drc), str(unrouted), f"{seconds / 60:.0f} min", f"{peak / 1024 / 1024:.1f} GB"]
    return row, misses


def main():
    if len(sys.argv) < 3:
        print("usage: check.py WORK_DIR UNIT...", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    header = ["unit", "cells", "macros", "WC setup WNS / TNS (ps)", "WC hold",
              "BC setup", "BC hold", "DRC", "unrouted", "run time", "peak memory"]
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    failed = []
    for unit in sys.argv[2:]:
        try:
            row, misses = check_unit(work, unit)
        except (Missing, ValueError, json.JSONDecodeError) as error:
            print(f"| {unit} | not checked: {error} |")
            failed.append(unit)
            continue
        print("| " + " | ".join(row) + " |")
        for miss in misses:
            print(f"pnr-check: {unit}: {miss}")
        if misses:
            failed.append(unit)
    passed = len(sys.argv) - 2 - len(failed)
    print(f"pnr-check: {passed} units met every criterion, {len(failed)} did not"
          + (f" ({' '.join(failed)})" if failed else ""))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
