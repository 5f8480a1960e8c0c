#!/usr/bin/env python3
# =============================================================================
# synth_report.py : one summary of gatesyn runs
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

CLOCK_PS = 2083
PATHS_SHOWN = 10

FLOW_040 = re.compile(
    r"\[FLOW-040\] (?P<cells>\d+) cells, (?P<regs>\d+) of them registers, "
    r"area (?P<area>[\d.]+); the clock of (?P<clock>\d+) ps is "
    r"(?:met with (?P<spare>-?\d+) ps to spare|missed by (?P<miss>-?\d+) ps)")
# A keep attribute, alone or among others, with or without a value, and the
# declaration that it stands on: any data type, packed and unpacked ranges,
# and one or more names
ATTRIBUTE = re.compile(r"\(\*(?!\))(.*?)\*\)", re.S)
ATTRIBUTE_ITEM = re.compile(r"^(\w+)(?:\s*=\s*(.+))?$", re.S)
KEEP_DECL = re.compile(
    r"^\s*(?:var\s+)?(?:(?:\w+::)?\w+)(?:\s+(?:signed|unsigned))?\s*(?:\[[^\]]*\]\s*)*"
    r"(\w+(?:\s*\[[^\]]*\])*(?:\s*,\s*\w+(?:\s*\[[^\]]*\])*)*)\s*$", re.S)
KEEP_OFF = ("0", "1'b0", '"false"', "false")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
MODULE_DECL = re.compile(r"^\s*module\s+(\w+)", re.M)
STATE_CHECK_PORT = re.compile(r"\boutput\s+state_chk_t\b[^;,]*\bstate_chk_o\b")
CHECK_HEAD = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)")
END_LINE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
NEAR_PS = 100
CHECK_START = re.compile(r"^Startpoint ([^\s,]+)")
CHECK_CELL = re.compile(r"\S+/\S+ -> \S+ \((\S+)\)")
ESTIMATE_HEAD = re.compile(
    r"^Path from (\S+) to (\S+): starts at [-\d.]+, arrives at [-\d.]+, "
    r"is needed at [-\d.]+, slack (-?[\d.]+)")
ESTIMATE_CELL = re.compile(r"^\s+-?[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+(\S+) \((.*)\)$")


class Run:
    def __init__(self, folder):
        self.folder = folder
        self.name = folder.name
        netlists = sorted(folder.glob("*.v"))
        if len(netlists) == 1:
            self.top = netlists[0].stem
        else:
            self.top = "primrose_pka" if self.name == "primrose_pka" else "pri_" + self.name
        # A part of a unit names its top, file list and black boxes
        self.list_name = f"{self.top}.f"
        self.boxes = []
        setup = folder / "run.txt"
        if setup.is_file():
            for line in setup.read_text().splitlines():
                key, _, value = line.partition(" ")
                if key == "top" and value:
                    self.top = value
                elif key == "list" and value:
                    self.list_name = Path(value).name
                elif key == "boxes":
                    self.boxes = value.split()
        self.errors = []
        self.misses = []
        self.notes = []
        self.figures = {}
        self.check_paths = []
        self.estimate_paths = []
        self.keep = []
        self.warnings = {}

    def text(self, name):
        path = self.folder / name
        if not path.is_file():
            self.errors.append(f"{name} missing")
            return None
        return path.read_text(errors="replace")


# =============================================================================
# Parsers
# =============================================================================

def parse_log(run):
    rc_text = run.text("rc.txt")
    log = run.text("log.txt")
    runtime = run.text("runtime.txt")
    if rc_text is None or log is None:
        return False
    rc = rc_text.strip()
    if runtime is not None:
        run.figures["runtime_s"] = int(runtime.strip())
    if rc != "0":
        reason = "timed out" if rc == "124" else f"exit code {rc}"
        first_error = next((line for line in log.splitlines() if line.startswith("ERROR")), "")
        run.errors.append(f"synthesis failed ({reason}) {first_error}".strip())
        return False

    matches = [FLOW_040.search(line) for line in log.splitlines() if "[FLOW-040]" in line]
    if len(matches) != 1 or matches[0] is None:
        run.errors.append("result line (FLOW-040) missing or not understood")
        return False
    found = matches[0]
    run.figures["cells"] = int(found["cells"])
    run.figures["registers"] = int(found["regs"])
    run.figures["area"] = float(found["area"])
    clock = int(found["clock"])
    if clock != CLOCK_PS:
        run.errors.append(f"clock timed at {clock} ps, not {CLOCK_PS} ps")
    if found["spare"] is not None:
        run.figures["slack_ps"] = int(found["spare"])
    else:
        run.figures["slack_ps"] = -int(found["miss"])

    for line in log.splitlines():
        if "[SDC-" in line and line.startswith("Warning"):
            run.errors.append("constraint not applied: " + line.split("] ", 1)[-1])
        if "[FLOW-042]" in line:
            run.notes.append("clock missed by over 15 %, so the build aimed at a longer period")
        warning = re.match(r"Warning: \[([A-Z]+-\d+)\]", line)
        if warning:
            run.warnings[warning[1]] = run.warnings.get(warning[1], 0) + 1
        if "[PROOF-001]" in line:
            run.figures["self_check"] = line.split("self-check: ", 1)[-1].split(",")[0]
    return True


def parse_results(run):
    text = run.text("results.txt")
    if text is None:
        return
    fields = {}
    for line in text.splitlines():
        if line.startswith("#") or not line.strip():
            continue
        key, _, value = line.rpartition(" ")
        fields[key] = value
    try:
        run.figures["ideal_wns_ps"] = float(fields["worst slack"])
        run.figures["ideal_tns_ps"] = float(fields["total negative slack"])
    except (KeyError, ValueError):
        run.errors.append("results.txt not understood")


def parse_counts(run):
    text = run.text("counts.txt")
    if text is None:
        return
    counts = {}
    for line in text.splitlines():
        parts = line.split()
        if len(parts) != 2 or not parts[1].isdigit():
            run.errors.append(f"counts.txt line not understood: {line}")
            continue
        counts[parts[0]] = int(parts[1])
    for key in ("latches", "macros"):
        if key not in counts:
            run.errors.append(f"counts.txt lacks {key}")
            return
    run.figures.update(counts)
    if counts["latches"]:
        run.errors.append(f"{counts['latches']} latches in the netlist")


def parse_checks(run):
    text = run.text("failing_paths.txt")
    if text is None:
        return
    path = None
    for line in text.splitlines():
        head = CHECK_HEAD.match(line)
        if head:
            path = {"end": head[1], "slack": float(head[2]), "start": "?", "depth": 0}
            run.check_paths.append(path)
            continue
        if path is None:
            continue
        start = CHECK_START.match(line)
        if start:
            path["start"] = start[1]
        elif CHECK_CELL.search(line):
            path["depth"] += 1


def parse_estimate(run):
    text = run.text("estimate.txt")
    if text is None:
        return
    path = None
    for line in text.splitlines():
        head = ESTIMATE_HEAD.match(line)
        if head:
            path = {"start": head[1], "end": head[2], "slack": float(head[3]), "depth": 0}
            if path["slack"] < 0:
                run.estimate_paths.append(path)
            continue
        cell = ESTIMATE_CELL.match(line)
        if path is not None and cell and "what drives the port" not in cell[2]:
            path["depth"] += 1


def module_bodies(sources):
    """Text of every module of the sources, by name."""
    bodies = {}
    for source in sources:
        starts = list(MODULE_DECL.finditer(source))
        for index, match in enumerate(starts):
            end = starts[index + 1].start() if index + 1 < len(starts) else len(source)
            bodies[match[1]] = source[match.start():end]
    return bodies


def design_modules(bodies, top, boxes):
    """Modules below the top, black boxes and what lies below them left out."""
    if not bodies:
        return set()
    names = re.compile(r"\b(" + "|".join(map(re.escape, bodies)) + r")\b\s*(?:#|\w+\s*\()")
    found = set()
    pending = [top]
    while pending:
        name = pending.pop()
        if name in found or name in boxes or name not in bodies:
            continue
        found.add(name)
        pending.extend(match[1] for match in names.finditer(bodies[name]))
    return found


def keep_names(body):
    """Names that the keep attributes of a module's text stand on, and the
    attributes that could not be read."""
    names = []
    unread = []
    for attribute in ATTRIBUTE.finditer(body):
        items = [ATTRIBUTE_ITEM.match(item.strip()) for item in attribute[1].split(",")]
        if not any(item and item[1] == "keep" for item in items):
            if re.search(r"\bkeep\b", attribute[1]):
                unread.append(" ".join(attribute[0].split()))
            continue
        if any(item and item[1] == "keep" and item[2] and item[2].strip() in KEEP_OFF for item in items):
            continue
        end = body.find(";", attribute.end())
        declaration = body[attribute.end():end] if end >= 0 else ""
        found = KEEP_DECL.match(declaration)
        if not found:
            unread.append(" ".join((attribute[0] + declaration).split())[:120])
            continue
        names += [re.match(r"\w+", name.strip())[0] for name in found[1].split(",")]
    return names, unread


def keep_registers(root, run):
    """(module, name) of every register that the run's sources mark keep,
    whether any of the sources drives a state check port, and the keep
    attributes that could not be read. Only modules of the run's design
    count."""
    list_file = root / "rtl" / run.list_name
    sources = []
    for line in list_file.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("+"):
            continue
        sources.append(COMMENT.sub(" ", (root / line).read_text()))
    bodies = module_bodies(sources)
    modules = design_modules(bodies, run.top, set(run.boxes))
    declared = []
    unread = []
    has_state_check = False
    for name in sorted(modules):
        body = bodies[name]
        has_state_check |= bool(STATE_CHECK_PORT.search(body))
        names, problems = keep_names(body)
        declared += [(name, register) for register in names]
        unread += [f"{name}: {problem}" for problem in problems]
    return declared, has_state_check, unread


def source_polarity(row):
    """The cell's D pin takes the value that the RTL writes."""
    pin, polarity = row[3], row[4]
    if pin.startswith("QN"):
        return polarity == "inverted"
    return polarity == "same"


def check_keep(root, run):
    record = run.text("registers.tsv")
    netlist = run.text(f"{run.top}.v")
    if record is None or netlist is None:
        return
    instances = set(re.findall(r"^\s*\w+\s+\\?(\S+)\s*\($", netlist, re.M))
    rows = []
    for line in record.splitlines():
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) < 6:
            run.errors.append(f"register record line not understood: {line}")
            continue
        rows.append(fields)

    constants = {}
    for row in rows:
        if row[1] == "removed" and row[5].startswith("constant"):
            first = row[0].split(".", 1)[0]
            instance = first if "." in row[0] and first.startswith("u_") else "(own)"
            constants[instance] = constants.get(instance, 0) + 1
    run.figures["constant_bits"] = constants

    # Names shared by several modules are checked together, over all instances
    declared, has_state_check, unread = keep_registers(root, run)
    for problem in unread:
        run.errors.append(f"keep attribute not understood: {problem}")
    if has_state_check and not declared:
        run.errors.append("a state check port is driven but no register is marked keep")
    modules_by_name = {}
    for module, name in declared:
        modules_by_name.setdefault(name, []).append(module)
    for name, modules in sorted(modules_by_name.items()):
        pattern = re.compile(r"(?:^|\.)" + re.escape(name) + r"(?:\[\d+\])*$")
        bits = [row for row in rows if pattern.search(row[0])]
        present = [row for row in bits
                   if row[1] == "kept" and source_polarity(row) and row[2] in instances]
        # The state register must not be joined into its complement copy
        joined = [row for row in rows
                  if row[1] in ("merged", "twin") and pattern.search(row[5].split(",")[0].strip())]
        ok = bool(bits) and len(present) == len(bits) and not joined
        label = f"{name} ({', '.join(sorted(set(modules)))})"
        run.keep.append((label, len(bits), len(present), ok))
        if not ok:
            lost = sorted({f"{row[1]}/{row[4]}" for row in bits if row not in present})
            run.errors.append(f"complement copy {label} lost: {len(present)} of {len(bits)} bits kept"
                              + (f" ({', '.join(lost)})" if lost else "")
                              + (f", {len(joined)} other bits joined into it" if joined else ""))


def parse_latest(run):
    log = run.text("log.txt")
    if log is None:
        return
    found = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]?\s", log)
    if found:
        run.figures["latest"] = (found[1], found[2])


def unit_of(pin):
    """The instance below the top that a pin lies in, or (own) for the top."""
    first = pin.split(".", 1)[0]
    return first if "." in pin and first.startswith("u_") else "(own)"


def parse_near_ends(run):
    """The worst endpoint of every unit that has one within NEAR_PS of the
    clock, by ideal clocks."""
    text = run.text("near_ends.txt")
    if text is None:
        return
    worst = {}
    for line in text.splitlines():
        if not line.startswith("Endpoint"):
            continue
        found = END_LINE.match(line)
        if not found:
            run.errors.append(f"near_ends.txt line not understood: {line}")
            continue
        unit = unit_of(found[1])
        slack = float(found[2])
        if unit not in worst or slack < worst[unit]["slack"]:
            worst[unit] = {"slack": slack, "start": found[3], "end": found[1]}
    run.figures["near_by_unit"] = worst


def parse_boxes(run):
    """The parameters of every black box instance, which the netlist no
    longer holds."""
    if not run.boxes:
        return
    text = run.text("boxes.txt")
    if text is None:
        return
    run.figures["boxes"] = [line for line in text.splitlines() if line.strip()]
    if not run.figures["boxes"]:
        run.errors.append("no black box instance in the netlist")


def count_failing_ends(run):
    text = run.text("failing_ends.txt")
    if text is not None:
        run.figures["failing_ends"] = sum(1 for line in text.splitlines() if line.startswith("Endpoint"))


# =============================================================================
# Summary
# =============================================================================

def format_value(value, digits=0):
    if value is None:
        return "-"
    if isinstance(value, float):
        return f"{value:.{digits}f}"
    return str(value)


def summary(runs):
    lines = []
    lines.append(f"Synthesis at the ASAP7 slow corner, clock {CLOCK_PS} ps")
    lines.append("")
    lines.append("slack_ps: by the estimate of the layout (the pass mark)")
    lines.append("ideal_ps, tns_ps: the netlist timed with ideal clocks and wide nets not yet buffered")
    lines.append("")
    header = ("run", "slack_ps", "ideal_ps", "tns_ps", "cells", "registers", "latches",
              "macros", "area_um2", "wall_s", "keep_copies", "result")
    table = [header]
    for run in runs:
        figures = run.figures
        kept = sum(1 for item in run.keep if item[3])
        table.append((
            run.name,
            format_value(figures.get("slack_ps")),
            format_value(figures.get("ideal_wns_ps"), 1),
            format_value(figures.get("ideal_tns_ps"), 1),
            format_value(figures.get("cells")),
            format_value(figures.get("registers")),
            format_value(figures.get("latches")),
            format_value(figures.get("macros")),
            format_value(figures.get("area"), 1),
            format_value(figures.get("runtime_s")),
            f"{kept}/{len(run.keep)}",
            "FAIL" if run.errors else "miss" if run.misses else "ok",
        ))
    widths = [max(len(row[i]) for row in table) for i in range(len(header))]
    for row in table:
        lines.append("  ".join(cell.ljust(widths[i]) if i == 0 else cell.rjust(widths[i])
                               for i, cell in enumerate(row)))

    for run in runs:
        lines.append("")
        lines.append(f"== {run.name}")
        for miss in run.misses:
            lines.append(f"  miss: {miss}")
        for error in run.errors:
            lines.append(f"  error: {error}")
        for note in run.notes:
            lines.append(f"  note: {note}")
        if run.warnings:
            lines.append("  warnings: " + ", ".join(f"{code} x{count}"
                                                  for code, count in sorted(run.warnings.items())))
        for box in run.figures.get("boxes", []):
            lines.append(f"  black box instance: {box}")
        if "self_check" in run.figures:
            lines.append(f"  self-check of the steps: {run.figures['self_check']}")
        constants = run.figures.get("constant_bits")
        if constants:
            lines.append(f"  register bits found constant: {sum(constants.values())}"
                         + ("" if list(constants) == ["(own)"] else " (" + ", ".join(
                             f"{name} {count}" for name, count in
                             sorted(constants.items(), key=lambda item: -item[1])) + ")"))
        if "latest" in run.figures:
            lines.append(f"  latest path: {run.figures['latest'][0]}  ->  {run.figures['latest'][1]}")
        for label, bits, present, ok in run.keep:
            lines.append(f"  keep {label}: {present}/{bits} bits kept with the source polarity"
                         f"{'' if ok else '  LOST'}")
        paths = sorted(run.estimate_paths, key=lambda path: path["slack"])
        if paths:
            lines.append("  failing paths by the estimate of the layout (slack ps, depth, start, end):")
            for path in paths[:PATHS_SHOWN]:
                lines.append(f"    {path['slack']:9.1f} {path['depth']:4d}  {path['start']}  ->  {path['end']}")
        near = run.figures.get("near_by_unit")
        if near:
            lines.append(f"  worst endpoint of each unit within {NEAR_PS} ps, ideal clocks (slack ps, start, end):")
            for unit, path in sorted(near.items(), key=lambda item: item[1]["slack"]):
                lines.append(f"    {path['slack']:9.1f}  {unit:<12}  {path['start']}  ->  {path['end']}")
        paths = sorted(run.check_paths, key=lambda path: path["slack"])
        if paths:
            lines.append(f"  endpoints below zero with ideal clocks and unbuffered nets: "
                         f"{run.figures.get('failing_ends', len(paths))}, the worst (slack ps, depth, start, end):")
            for path in paths[:PATHS_SHOWN]:
                lines.append(f"    {path['slack']:9.1f} {path['depth']:4d}  {path['start']}  ->  {path['end']}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True, type=Path)
    parser.add_argument("--summary", type=Path)
    parser.add_argument("runs", nargs="+", type=Path)
    args = parser.parse_args()

    runs = []
    for folder in args.runs:
        run = Run(folder)
        if parse_log(run):
            parse_results(run)
            parse_counts(run)
            parse_checks(run)
            parse_estimate(run)
            parse_latest(run)
            parse_near_ends(run)
            count_failing_ends(run)
            parse_boxes(run)
            check_keep(args.root, run)
            if run.figures.get("slack_ps", 0) < 0:
                run.errors.append(f"clock missed by {-run.figures['slack_ps']} ps")
            # The requirement is the clock with ideal clocks on every endpoint
            ideal = run.figures.get("ideal_wns_ps")
            if ideal is not None and ideal < 0:
                run.misses.append(f"worst slack with ideal clocks {ideal:.1f} ps, "
                                  f"the requirement is {CLOCK_PS} ps on every endpoint")
        runs.append(run)

    text = summary(runs)
    sys.stdout.write(text)
    if args.summary:
        args.summary.write_text(text)

    failed = [run.name for run in runs if run.errors]
    missed = [run.name for run in runs if run.misses and not run.errors]
    if failed:
        print(f"FAIL synth: {', '.join(failed)}"
              + (f"; ideal-clock requirement also missed in {', '.join(missed)}" if missed else ""))
        return 1
    if missed:
        print(f"FAIL synth: ideal-clock requirement missed in {', '.join(missed)} "
              f"(the layout estimate is met)")
        return 1
    print("PASS synth")
    return 0


if __name__ == "__main__":
    sys.exit(main())
