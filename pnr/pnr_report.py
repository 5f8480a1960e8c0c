#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : sign-off figures of unit layouts
# =============================================================================

"""Print the sign-off figures of each layout run folder given.

Exit status 0 when every unit meets setup, hold, recovery and removal at
both corners with every net routed and no routing violation, 1 when one
misses, and 2 when a report, a section or a line cannot be read.
"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = {
    ("clk", "max"): "setup",
    ("clk", "min"): "hold",
    ("asynchronous", "max"): "recovery",
    ("asynchronous", "min"): "removal",
}

NUMBER = r"-?\d+(?:\.\d*)?(?:[eE][-+]?\d+)?"
TIMING_LINE = re.compile(
    rf"timing (\w+) (clk|asynchronous) (max|min) "
    rf"(?:none|wns ({NUMBER}) tns ({NUMBER}) failing (\d+))$")
AREA_LINE = re.compile(r"area core_um2 (\d+\.\d) cells_um2 (\d+\.\d) utilization_pct (\d+\.\d)$")
CELLS_LINE = re.compile(r"cells logic (\d+) macros (\d+) physical (\d+)$")
NETS_LINE = re.compile(r"nets need_routing (\d+) open (\d+)$")
WIRING_LINE = re.compile(r"wiring faults (\d+) listed (\d+)$")
OPEN_LINE = re.compile(r"open (\S+)$")
RESET_LINE = re.compile(r"reset (port|none)$")
PATH_LINE = re.compile(
    rf"path (\w+) (clk|asynchronous) (max|min) slack ({NUMBER}) from (\S+) to (\S+)$")
DRC_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
POWER_TOTAL = re.compile(r"Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+100\.0%")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_figures(path, unit):
    figures = {"timing": {}, "paths": [], "open": []}
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        match = PATH_LINE.match(line)
        if match:
            corner, group, delay, slack, start, end = match.groups()
            figures["paths"].append((corner, CHECKS[(group, delay)], float(slack), start, end))
            continue
        match = TIMING_LINE.match(line)
        if match:
            corner, group, delay, wns, tns, failing = match.groups()
            key = (corner, CHECKS[(group, delay)])
            figures["timing"][key] = None if wns is None else (float(wns), float(tns), int(failing))
            continue
        if line == "wiring unchecked":
            raise ReportError(f"{path}: the router's check of the wiring did not run")
        match = OPEN_LINE.match(line)
        if match:
            figures["open"].append(match[1])
            continue
        for name, pattern in (("area", AREA_LINE), ("cells", CELLS_LINE), ("nets", NETS_LINE),
                              ("wiring", WIRING_LINE), ("reset", RESET_LINE)):
            match = pattern.match(line)
            if match:
                figures[name] = match.groups()
                break
        else:
            raise ReportError(f"{path}:{number}: line not understood: {line}")

    for name in ("area", "cells", "nets", "wiring", "reset"):
        if name not in figures:
            raise ReportError(f"{path}: no {name} line")
    faults, listed = map(int, figures["wiring"])
    if faults != listed:
        raise ReportError(f"{path}: the wiring check counts {faults} faults and lists {listed}")
    if int(figures["nets"][1]) and not figures["open"]:
        raise ReportError(f"{path}: open nets counted but none named")
    for corner in CORNERS:
        for check in CHECKS.values():
            key = (corner, check)
            if key not in figures["timing"]:
                raise ReportError(f"{path}: no {check} line for corner {corner}")
            if figures["timing"][key] is None:
                if check in ("recovery", "removal") and figures["reset"][0] == "none":
                    continue
                raise ReportError(f"{path}: no {check} paths at corner {corner} in {unit}")
    return figures


def parse_power(path):
    text = read(path)
    start = text.find("finish report_power")
    if start < 0:
        raise ReportError(f"{path}: no power section")
    power = {}
    corner = None
    for line in text[start:].splitlines()[1:]:
        if line.startswith("=" * 10) and power:
            break
        match = re.match(r"Corner: (\w+)$", line.strip())
        if match:
            corner = match.group(1)
            continue
        match = POWER_TOTAL.match(line.strip())
        if match:
            if corner is None:
                raise ReportError(f"{path}: power total before any corner")
            try:
                power[corner] = float(match.group(4))
            except ValueError as error:
                raise ReportError(f"{path}: power total not understood: {line}") from error
    for corner in CORNERS:
        if corner not in power:
            raise ReportError(f"{path}: no power total for corner {corner}")
    return power


def parse_drc(log_path, report_path):
    counts = DRC_COUNT.findall(read(log_path))
    if not counts:
        raise ReportError(f"{log_path}: no count of routing violations")
    logged = int(counts[-1])
    listed = sum(1 for line in read(report_path).splitlines()
                 if line.startswith("violation type"))
    if listed != logged:
        raise ReportError(f"{report_path}: {listed} violations listed, the log counts {logged}")
    return logged


def unit_figures(run_dir):
    run_dir = Path(run_dir)
    reports = sorted(run_dir.glob("reports/asap7/*/base"))
    if len(reports) != 1:
        raise ReportError(f"{run_dir}: expected one report folder, found {len(reports)}")
    unit = reports[0].parent.name
    rc_file = run_dir / "rc.txt"
    rc = rc_file.read_text().strip() if rc_file.is_file() else "missing"
    if rc != "0":
        raise ReportError(f"{run_dir}: flow exit code {rc}")
    if not (run_dir / "results" / "asap7" / unit / "base" / "6_final.gds").is_file():
        raise ReportError(f"{run_dir}: no 6_final.gds")
    logs = run_dir / "logs" / "asap7" / unit / "base"
    figures = parse_figures(reports[0] / "6_figures.rpt", unit)
    figures["power"] = parse_power(reports[0] / "6_finish.rpt")
    figures["drc"] = parse_drc(logs / "5_2_route.log", reports[0] / "5_route_drc.rpt")
    figures["unit"] = unit
    return figures


def slack_text(value):
    return "-" if value is None else f"{value[0]:.1f}"


def misses(figures):
    """Every pass condition missed. Slacks are compared unrounded, so any
    negative slack misses."""
    found = []
    for (corner, check), value in sorted(figures["timing"].items()):
        if value is not None and value[0] < 0:
            found.append(f"{check} {corner} {value[0]:.4g} ps on {value[2]} endpoints")
    if figures["drc"]:
        found.append(f"{figures['drc']} routing violations")
    if int(figures["nets"][1]):
        found.append(f"{figures['nets'][1]} of {figures['nets'][0]} nets open "
                     f"({', '.join(figures['open'])})")
    return found


def array_figures(rows):
    """The whole array from its parts: the front end's layout holds both
    half engines as blocks, so its core is the array's, and the cells and
    power of two routed halves are added to its own."""
    parts = {figures["unit"]: figures for figures in rows}
    if "mont_half" not in parts or "mont_front" not in parts:
        return None
    half, front = parts["mont_half"], parts["mont_front"]
    cells = int(front["cells"][0]) + 2 * int(half["cells"][0])
    power = {corner: (front["power"][corner] + 2 * half["power"][corner]) * 1e3
             for corner in CORNERS}
    setup = min(value[0] for figures in (half, front) for (corner, check), value
                in figures["timing"].items() if check == "setup" and value)
    hold = min(value[0] for figures in (half, front) for (corner, check), value
               in figures["timing"].items() if check == "hold" and value)
    result = "miss" if half["misses"] or front["misses"] else "met"
    return (f"array = mont_front + 2 x mont_half: core_um2 {front['area'][0]}, cells {cells}, "
            f"worst setup {setup:.1f}, worst hold {hold:.1f}, "
            f"power_WC_mW {power['WC']:.2f}, power_BC_mW {power['BC']:.2f}, {result}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("runs", nargs="+", help="layout run folders, one a unit")
    args = parser.parse_args()

    rows = []
    status = 0
    for run in args.runs:
        try:
            rows.append(unit_figures(run))
        except ReportError as error:
            print(f"FAIL {run}: {error}")
            status = 2

    header = ["unit"]
    for corner in CORNERS:
        header += [f"setup_{corner}", f"tns_{corner}"]
    header += ["hold_WC", "hold_BC", "recovery", "removal", "core_um2", "util_pct",
               "cells", "macros", "drc", "nets", "open", "power_WC_mW", "power_BC_mW", "result"]
    table = [header]
    for figures in rows:
        timing = figures["timing"]
        row = [figures["unit"]]
        for corner in CORNERS:
            setup = timing[(corner, "setup")]
            row += [slack_text(setup), f"{setup[1]:.1f}"]
        row += [slack_text(timing[("WC", "hold")]), slack_text(timing[("BC", "hold")])]
        for check in ("recovery", "removal"):
            values = [timing[(corner, check)] for corner in CORNERS if timing[(corner, check)]]
            row.append(slack_text(min(values)) if values else "-")
        row += [figures["area"][0], figures["area"][2], figures["cells"][0], figures["cells"][1],
                str(figures["drc"]), figures["nets"][0], figures["nets"][1],
                f"{figures['power']['WC'] * 1e3:.2f}", f"{figures['power']['BC'] * 1e3:.2f}"]
        found = misses(figures)
        row.append("miss" if found else "met")
        if found:
            status = max(status, 1)
        figures["misses"] = found
        table.append(row)

    widths = [max(len(row[column]) for row in table) for column in range(len(header))]
    print("Layout at 2083 ps, slacks in ps (recovery and removal: worst corner)")
    for row in table:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    for figures in rows:
        for miss in figures["misses"]:
            print(f"MISS {figures['unit']}: {miss}")
        for corner, check, slack, start, end in figures["paths"]:
            print(f"  {figures['unit']} {check} {corner} {slack:.1f}  {start}  ->  {end}")
    array = array_figures(rows)
    if array:
        print(array)
    print({0: "PASS pnr", 1: "FAIL pnr: sign-off missed", 2: "FAIL pnr: reports not read"}[status])
    return status


if __name__ == "__main__":
    sys.exit(main())
