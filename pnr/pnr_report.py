#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : sign-off figures of unit layouts
# =============================================================================

"""Print the sign-off figures of each layout run folder given.

Exit status 0 when every unit meets setup, hold, recovery and removal at
both corners with every net routed, no routing violation and the constraints
of synthesis, 1 when one misses, and 2 when a report, a section or a line
cannot be read or a block of the whole layout has no run.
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


# =============================================================================
# Constraints
# =============================================================================

SDC_SET = re.compile(r"^set (\w+) (.+)$")
SDC_EXPR = re.compile(r"^\[expr \{(.+)\}\]$")
ARITHMETIC = re.compile(r"^[\d.\s+*/()-]+$")
TIMED_COMMANDS = {"current_design", "create_clock", "set_clock_uncertainty", "set_propagated_clock",
                  "set_input_delay", "set_output_delay", "set_load", "set_driving_cell"}
TOLERANCE = 1e-3


def sdc_value(text, variables, path):
    """A number, a variable or a plain expression of the constraints."""
    text = text.strip()
    found = SDC_EXPR.match(text)
    if found:
        text = found[1]
    text = re.sub(r"\$(\w+)", lambda name: str(variables.get(name[1], "?")), text)
    if not ARITHMETIC.match(text):
        raise ReportError(f"{path}: value not understood: {text}")
    return float(eval(text, {"__builtins__": {}}))


def expected_constraints(path):
    """Clock, uncertainty, port delays, load and driver that the constraints
    of synthesis give, read from their commands."""
    variables = {}
    found = {}
    patterns = {
        "clock": re.compile(r"^create_clock -name (\w+) -period (\S+) \[get_ports (\w+)\]$"),
        "uncertainty": re.compile(r"^set_clock_uncertainty (\S+) \[get_clocks (\w+)\]$"),
        "input max": re.compile(r"^set_input_delay\s+-max (\S+)\s+-clock (\w+) .*\$data_inputs$"),
        "input min": re.compile(r"^set_input_delay\s+-min (\S+)\s+-clock (\w+) .*\$data_inputs$"),
        "output max": re.compile(r"^set_output_delay -max (\S+)\s+-clock (\w+) .*\[all_outputs\]$"),
        "output min": re.compile(r"^set_output_delay -min (\S+)\s+-clock (\w+) .*\[all_outputs\]$"),
        "reset max": re.compile(r"^set_input_delay -max (\S+) -clock (\w+) .*\$reset_port$"),
        "reset min": re.compile(r"^set_input_delay -min (\S+) -clock (\w+) .*\$reset_port$"),
        "load": re.compile(r"^set_load (\S+) \[all_outputs\]$"),
        "driver": re.compile(r"^set_driving_cell -lib_cell (\S+) -pin (\S+) \$data_inputs$"),
    }
    for line in read(path).splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        setting = SDC_SET.match(line)
        if setting and not setting[2].startswith("[get_") and not setting[2].startswith("[lsearch") \
                and not setting[2].startswith("[list") and setting[2] not in ("{}",):
            try:
                variables[setting[1]] = sdc_value(setting[2], variables, path)
            except ReportError:
                pass
            continue
        for name, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                if name in found:
                    raise ReportError(f"{path}: two commands for the {name}")
                found[name] = match.groups()
    missing = [name for name in patterns if name not in found]
    if missing:
        raise ReportError(f"{path}: no command found for the {', '.join(missing)}")
    clock_name, period, clock_port = found["clock"]
    expected = {
        "clock": clock_name,
        "clock port": clock_port,
        "period": sdc_value(period, variables, path),
        "uncertainty": sdc_value(found["uncertainty"][0], variables, path),
        "load": sdc_value(found["load"][0], variables, path),
        "driver": found["driver"],
    }
    for name in ("input max", "input min", "output max", "output min", "reset max", "reset min"):
        value, clock = found[name]
        if clock != clock_name:
            raise ReportError(f"{path}: the {name} delay counts from clock {clock}")
        expected[name] = sdc_value(value, variables, path)
    return expected


def sdc_target(line, command):
    found = re.search(r"\[get_(?:ports|clocks) (?:\{([^}]+)\}|(\w+))\]$", line)
    if found:
        return found[1] or found[2]
    found = re.search(r" (\w+)$", line)
    if not found or command != "set_clock_uncertainty":
        raise ReportError(f"{command} without a target: {line}")
    return found[1]


def timed_constraints(path):
    """The constraints as the final timing held them, by port."""
    timed = {"clocks": [], "uncertainty": {}, "propagated": set(), "delays": {}, "load": {},
             "driver": {}, "references": set(), "other": []}
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        command = line.split()[0]
        if command not in TIMED_COMMANDS:
            timed["other"].append(line)
            continue
        try:
            if command == "create_clock":
                found = re.match(r"^create_clock -name (\S+) -period (\S+)(?: -waveform \{[^}]*\})? "
                                 r"\[get_ports \{(\S+)\}\]$", line)
                if not found:
                    raise ReportError(f"{path}:{number}: clock not understood: {line}")
                timed["clocks"].append((found[1], float(found[2]), found[3]))
            elif command == "set_clock_uncertainty":
                found = re.match(r"^set_clock_uncertainty(?: -(setup|hold))? (\S+) ", line)
                if not found:
                    raise ReportError(f"{path}:{number}: uncertainty not understood: {line}")
                clock = sdc_target(line, command)
                for check in ([found[1]] if found[1] else ["setup", "hold"]):
                    timed["uncertainty"][(clock, check)] = float(found[2])
            elif command == "set_propagated_clock":
                timed["propagated"].add(sdc_target(line, command))
            elif command in ("set_input_delay", "set_output_delay"):
                value = float(line.split()[1])
                words = line.split()
                if "-clock_fall" in words or "-network_latency_included" in words \
                        or "-source_latency_included" in words:
                    raise ReportError(f"{path}:{number}: delay option not in the constraints: {line}")
                clock = re.search(r"-clock \[get_clocks \{(\S+)\}\]", line)
                reference = re.search(r"-reference_pin \[get_pins \{([^}]+)\}\]", line)
                port = sdc_target(line, command)
                delays = [word[1:] for word in words if word in ("-min", "-max")] or ["min", "max"]
                edges = [word[1:] for word in words if word in ("-rise", "-fall")] or ["rise", "fall"]
                if reference:
                    timed["references"].add(reference[1])
                for delay in delays:
                    for edge in edges:
                        timed["delays"].setdefault(port, {})[(delay, edge)] = (
                            value, clock[1] if clock else None, bool(reference))
            elif command == "set_load":
                found = re.match(r"^set_load -pin_load (\S+) ", line)
                if not found:
                    raise ReportError(f"{path}:{number}: load not understood: {line}")
                timed["load"][sdc_target(line, command)] = float(found[1])
            elif command == "set_driving_cell":
                cell = re.search(r"-lib_cell (\S+)", line)
                pin = re.search(r"-pin \{?(\w+)\}?", line)
                if not cell or not pin:
                    raise ReportError(f"{path}:{number}: driver not understood: {line}")
                timed["driver"][sdc_target(line, command)] = (cell[1], pin[1])
        except ValueError as error:
            raise ReportError(f"{path}:{number}: value not understood: {line}") from error
    return timed


def read_ports(path):
    ports = {}
    for number, line in enumerate(read(path).splitlines(), 1):
        found = re.match(r"^(input|output|inout) (\S+)$", line.strip())
        if not found:
            raise ReportError(f"{path}:{number}: port line not understood: {line}")
        ports[found[2]] = found[1]
    if not ports:
        raise ReportError(f"{path}: no ports")
    return ports


def constraint_misses(expected, timed, ports):
    """Every way in which the timed constraints differ from the expected."""
    found = []
    clock = expected["clock"]
    if [(name, port) for name, _, port in timed["clocks"]] != [(clock, expected["clock port"])]:
        found.append(f"clocks {timed['clocks']}, the constraints give {clock} on {expected['clock port']}")
    for name, period, _ in timed["clocks"]:
        if name == clock and abs(period - expected["period"]) > TOLERANCE:
            found.append(f"clock period {period} ps, the constraints give {expected['period']} ps")
    for check in ("setup", "hold"):
        value = timed["uncertainty"].get((clock, check))
        if value is None or abs(value - expected["uncertainty"]) > TOLERANCE:
            found.append(f"{check} uncertainty {value} ps, the constraints give {expected['uncertainty']} ps")
    if clock not in timed["propagated"]:
        found.append(f"clock {clock} timed as ideal")
    for line in timed["other"]:
        found.append(f"command not in the constraints of synthesis: {line}")
    if len(timed["references"]) > 1:
        found.append(f"port delays from {len(timed['references'])} reference pins")

    wrong = {}
    for port, direction in sorted(ports.items()):
        if port == expected["clock port"]:
            continue
        if direction == "inout":
            wrong.setdefault("inout port", []).append(port)
            continue
        kind = "reset" if port == "rst_ni" else direction
        delays = timed["delays"].get(port)
        if not delays:
            wrong.setdefault("unconstrained", []).append(port)
            continue
        for delay in ("max", "min"):
            for edge in ("rise", "fall"):
                value = delays.get((delay, edge))
                want = expected[f"{kind} {delay}"]
                if value is None:
                    wrong.setdefault(f"no {delay} {edge} delay", []).append(port)
                elif abs(value[0] - want) > TOLERANCE:
                    wrong.setdefault(f"{delay} delay not {want:g} ps", []).append(f"{port} {value[0]:g}")
                elif value[1] != clock:
                    wrong.setdefault(f"delay not from clock {clock}", []).append(port)
                elif not value[2]:
                    wrong.setdefault("delay not from the reference flip-flop", []).append(port)
        if direction == "output":
            load = timed["load"].get(port)
            if load is None or abs(load - expected["load"]) > TOLERANCE:
                wrong.setdefault(f"load not {expected['load']:g} fF", []).append(port)
        elif timed["driver"].get(port) != expected["driver"]:
            wrong.setdefault(f"driver not {expected['driver'][0]}", []).append(port)
    for port in timed["delays"]:
        if port not in ports:
            wrong.setdefault("delay on a port the layout does not have", []).append(port)
    for problem, names in sorted(wrong.items()):
        names = list(dict.fromkeys(names))
        shown = ", ".join(names[:5]) + (f" and {len(names) - 5} more" if len(names) > 5 else "")
        found.append(f"{problem}: {len(names)} port{'s' if len(names) > 1 else ''} ({shown})")
    return found


def unit_figures(run_dir, expected):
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
    figures["constraints"] = constraint_misses(expected, timed_constraints(reports[0] / "6_timed.sdc"),
                                               read_ports(reports[0] / "6_ports.rpt"))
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
    found += [f"constraints: {item}" for item in figures["constraints"]]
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
    parser.add_argument("--sdc", type=Path, help="constraints that every layout must be timed with",
                        default=Path(__file__).resolve().parent.parent / "syn" / "primrose_pka.sdc")
    parser.add_argument("--expect", action="append", default=[],
                        help="a block of the whole layout, which must have a run")
    parser.add_argument("--subset", action="store_true", help="the runs are a part of the layout")
    args = parser.parse_args()

    rows = []
    status = 0
    try:
        expected = expected_constraints(args.sdc)
    except ReportError as error:
        print(f"FAIL constraints: {error}")
        expected = None
        status = 2
    for run in args.runs:
        if expected is None:
            break
        try:
            rows.append(unit_figures(run, expected))
        except ReportError as error:
            print(f"FAIL {run}: {error}")
            status = 2

    # The whole layout needs a report of every block
    if not args.subset:
        if not args.expect:
            print("FAIL pnr: the blocks of the whole layout are not named")
            status = 2
        named = {Path(run).name for run in args.runs}
        for block in args.expect:
            if block not in named:
                print(f"FAIL pnr: block {block} has no layout run")
                status = 2
        for figures in rows:
            if args.expect and figures["unit"] not in args.expect:
                print(f"FAIL pnr: {figures['unit']} is no block of the layout")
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
    period = f"{expected['period']:g} ps" if expected else "an unread clock"
    print(f"Layout at {period}, slacks in ps (recovery and removal: worst corner)")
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
    units = " ".join(figures["unit"] for figures in rows)
    if args.subset:
        print({0: f"PASS pnr subset ({units}), not the whole layout",
               1: f"FAIL pnr subset ({units}): sign-off missed",
               2: "FAIL pnr subset: reports not read"}[status])
    else:
        print({0: "PASS pnr", 1: "FAIL pnr: sign-off missed", 2: "FAIL pnr: reports not read"}[status])
    return status


if __name__ == "__main__":
    sys.exit(main())
