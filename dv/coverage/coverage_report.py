#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : merge coverage data and check it
# =============================================================================

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REQUIRED_PERCENT = 90.0
KEY_SEPARATOR = "\x01"
VALUE_SEPARATOR = "\x02"


# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

def read_exclusions(path, problems):
    """Rows of file pattern, point type, source text pattern and reason."""
    rows = []
    if not path.is_file():
        problems.append(f"exclusion list {path.name} is missing")
        return rows
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = text.split(None, 3)
        if len(fields) < 4 or not fields[3].strip():
            problems.append(f"exclusion on line {number} has no reason")
            continue
        file_pattern, kind, source_pattern, reason = fields
        if kind not in ("line", "branch", "any", "region"):
            problems.append(f"exclusion on line {number} names point type '{kind}'")
            continue
        try:
            regex = re.compile(source_pattern)
        except re.error as error:
            problems.append(f"exclusion on line {number} does not parse: {error}")
            continue
        rows.append({"line": number, "file": file_pattern, "kind": kind, "regex": regex,
                     "reason": reason.strip(), "used": 0})
    return rows


def parse_key(key):
    fields = {}
    for part in key.split(KEY_SEPARATOR):
        if not part:
            continue
        name, separator, value = part.partition(VALUE_SEPARATOR)
        if not separator:
            raise ValueError(f"field without value: {part!r}")
        fields[name] = value
    return fields


def read_points(path, root, problems):
    """Coverage points of one data file, as (fields, count) pairs."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = pattern.match(text)
        if not match:
            problems.append(f"{path.name} line {number} does not parse")
            continue
        try:
            fields = parse_key(match.group(1))
        except ValueError as error:
            problems.append(f"{path.name} line {number}: {error}")
            continue
        name = fields.get("f", "")
        if name.startswith(root + "/"):
            name = name[len(root) + 1:]
        fields["f"] = name
        points.append((fields, int(match.group(2))))
    return points


def line_ranges(text):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def region_lines(source, regex):
    """Lines from each conditional-compilation opener that matches up to its endif."""
    lines = set()
    depth = 0
    for number, text in enumerate(source, 1):
        stripped = text.strip()
        if depth:
            lines.add(number)
            if re.match(r"`(ifdef|ifndef)\b", stripped):
                depth += 1
            elif re.match(r"`endif\b", stripped):
                depth -= 1
        elif regex.search(text):
            lines.add(number)
            depth = 1
    return lines


def design_files(root):
    """RTL files of the shipped design, from its file list."""
    files = []
    for text in (root / "rtl" / "primrose_pka.f").read_text().splitlines():
        text = text.strip()
        if text.startswith("rtl/") and text.endswith(".sv"):
            files.append(text)
    return files


def plan_tables(path):
    """List tables of the test plan, each a title and rows of cells."""
    tables = []
    table = None
    for text in path.read_text().splitlines():
        heading = re.match(r"^\.\. list-table::\s*(.*)$", text)
        if heading:
            table = {"title": heading.group(1).strip(), "rows": []}
            tables.append(table)
            continue
        if table is None:
            continue
        row = re.match(r"^\s*\* - (.*)$", text)
        cell = re.match(r"^\s+- (.*)$", text)
        if row:
            table["rows"].append([row.group(1).strip()])
        elif cell and table["rows"]:
            table["rows"][-1].append(cell.group(1).strip())
        elif text.strip() and not text.startswith(" "):
            table = None
        elif text.strip() and table["rows"] and not text.strip().startswith(":"):
            table["rows"][-1][-1] += " " + text.strip()
    return tables


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

def check_runs(build, results, tests, problems):
    """Every test target of the last test run passed and left data."""
    for test in tests:
        result_file = results / f"{test}.result"
        result = result_file.read_text().strip() if result_file.is_file() else "missing"
        if result != "pass":
            problems.append(f"run {test} did not pass ({result}, log test-logs/{test}.log)")
        if not list((build / "data" / test).glob("*.dat")):
            problems.append(f"run {test} left no coverage data file")


def top_results(logs, top_tests):
    """Outcome of each top-level test of the last test run."""
    results = {}
    for name in top_tests:
        log = logs / f"{name}.log"
        status = logs / f"{name}.status"
        if not log.is_file() or not status.is_file():
            results[name] = "not run"
        elif status.read_text().strip() == "0" and f"PASS top-{name}\n" in log.read_text():
            results[name] = "pass"
        else:
            results[name] = "fail"
    return results


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True, help="coverage folder, data below it")
    parser.add_argument("--results", required=True, help="verdicts of the test run")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--test-plan", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--top-logs", required=True)
    parser.add_argument("--top-tests", default="")
    parser.add_argument("--long", action="append", default=[],
                        help="TARGET:TESTS, top-level tests that a target outside CI runs")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    build = Path(args.build).resolve()
    tests = args.tests.split()
    problems = []

    # Runs and merge
    check_runs(build, Path(args.results), tests, problems)
    data_files = sorted(path for test in tests for path in (build / "data" / test).glob("*.dat"))
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    if data_files:
        subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in data_files],
                       check=True)
        subprocess.run(["verilator_coverage", "--annotate-min", "1", "--annotate",
                        str(build / "annotated"), str(merged)], check=True, cwd=root,
                       stdout=subprocess.DEVNULL)
    if not merged.is_file():
        problems.append("no merged coverage data")
        points = []
    else:
        points = read_points(merged, str(root), problems)

    # Points of the RTL, summed over instances and builds
    exclusions = read_exclusions(Path(args.exclusions), problems)
    sources = {}
    counts = defaultdict(int)
    spans = {}
    user_points = defaultdict(int)
    for fields, count in points:
        name = fields["f"]
        if not name.startswith("rtl/"):
            continue
        kind = fields.get("t", "")
        if kind not in ("line", "branch"):
            user_points[(name, fields.get("o", "?"))] += count
            continue
        key = (name, int(fields.get("l", 0)), int(fields.get("n", 0)), kind, fields.get("o", ""))
        counts[key] += count
        spans[key] = line_ranges(fields.get("S", ""))
        if name not in sources:
            path = root / name
            sources[name] = path.read_text().splitlines() if path.is_file() else []

    excluded = {}
    regions = {}
    for key in counts:
        name, line, _, kind, _ = key
        text = sources[name][line - 1] if 0 < line <= len(sources[name]) else ""
        for row in exclusions:
            if not fnmatch.fnmatch(name, row["file"]):
                continue
            if row["kind"] == "region":
                if (name, row["line"]) not in regions:
                    regions[(name, row["line"])] = region_lines(sources[name], row["regex"])
                matched = line in regions[(name, row["line"])]
            else:
                matched = row["kind"] in (kind, "any") and row["regex"].search(text)
            if matched:
                excluded[key] = row
                row["used"] += 1
                break
    for row in exclusions:
        if not row["used"]:
            problems.append(f"exclusion on line {row['line']} matches no point")

    # Per file: branches, and lines whose every point was reached
    branches = defaultdict(lambda: [0, 0])
    line_hits = defaultdict(dict)
    excluded_count = defaultdict(int)
    for key, count in counts.items():
        name, _, _, kind, _ = key
        if key in excluded:
            excluded_count[name] += 1
            continue
        if kind == "branch":
            branches[name][0] += count > 0
            branches[name][1] += 1
        for line in spans[key]:
            line_hits[name][line] = line_hits[name].get(line, True) and count > 0

    files = sorted(set(design_files(root)) | set(counts_file for counts_file, *_ in counts))
    print(f"{'Module':<24} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6} {'Excluded':>8}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    low = []
    packages = []
    for name in files:
        module = Path(name).stem
        lines_hit = sum(line_hits[name].values())
        lines_all = len(line_hits[name])
        branch_hit, branch_all = branches[name]
        source = (root / name).read_text() if (root / name).is_file() else ""
        source = re.sub(r"//.*", "", source)
        # Package files are never counted. The simulator counts no point in
        # the functions of a package, except in a build that keeps them apart
        # (the array proof harness, built with public signals), which would
        # count one harness's calls only.
        if re.search(r"^\s*package\b", source, re.M) and \
                not re.search(r"^\s*module\b", source, re.M):
            packages.append(module)
            continue
        if not lines_all and not branch_all and not excluded_count[name]:
            # Continuous assignments alone carry no point
            if re.search(r"\balways|\?|\bif\b|\bcase\b", source):
                problems.append(f"{name} was not measured by any run")
            continue
        total_lines[0] += lines_hit
        total_lines[1] += lines_all
        total_branches[0] += branch_hit
        total_branches[1] += branch_all
        line_percent = percent(lines_hit, lines_all) if lines_all else 100.0
        branch_percent = percent(branch_hit, branch_all) if branch_all else 100.0
        mark = ""
        if line_percent < REQUIRED_PERCENT or branch_percent < REQUIRED_PERCENT:
            low.append(module)
            mark = " <"
        print(f"{module:<24} {lines_hit:>6}/{lines_all:<6} {line_percent:6.1f} "
              f"{branch_hit:>6}/{branch_all:<6} {branch_percent:6.1f} {excluded_count[name]:>8}{mark}")
    line_total = percent(*total_lines)
    branch_total = percent(*total_branches)
    print(f"{'total':<24} {total_lines[0]:>6}/{total_lines[1]:<6} {line_total:6.1f} "
          f"{total_branches[0]:>6}/{total_branches[1]:<6} {branch_total:6.1f} "
          f"{sum(excluded_count.values()):>8}")
    if packages:
        print(f"packages, not counted: {' '.join(packages)}")
    print(f"MEASURE coverage_lines_percent {line_total:.1f}")
    print(f"MEASURE coverage_branches_percent {branch_total:.1f}")
    if line_total < REQUIRED_PERCENT:
        problems.append(f"line coverage {line_total:.1f}% is below {REQUIRED_PERCENT:.0f}%")
    if branch_total < REQUIRED_PERCENT:
        problems.append(f"branch coverage {branch_total:.1f}% is below {REQUIRED_PERCENT:.0f}%")
    if low:
        problems.append(f"modules below {REQUIRED_PERCENT:.0f}%: {' '.join(low)}")

    # Assertion cover properties
    if user_points:
        print("\nCover properties")
        for (name, label), count in sorted(user_points.items()):
            print(f"  {'hit ' if count else 'MISS'} {Path(name).stem}: {label} ({count})")

    # Cover points of the test plan
    results = top_results(Path(args.top_logs), args.top_tests.split())
    long_target = {}
    for entry in args.long:
        target, _, names = entry.partition(":")
        for name in names.split():
            long_target.setdefault(name.split("/")[0], target)
    long_cases = 0
    print("\nTest plan cases")
    for table in plan_tables(Path(args.test_plan)):
        header, *rows = table["rows"] or [[]]
        column = header.index("Test") if "Test" in header else None
        for row in rows:
            case = row[0]
            if column is None:
                print(f"  MISS {case}: not built")
                problems.append(f"test plan case '{case}' is not built")
                continue
            names = [name.strip() for name in row[column].split(",") if name.strip()]
            in_ci = [name for name in names if name in results]
            outcome = {name: results[name] for name in in_ci}
            hit = any(value == "pass" for value in outcome.values())
            detail = ", ".join(f"{name} {value}" for name, value in outcome.items())
            # A case with no test in the CI share is left to the long target
            # that runs its tests, and is listed as such, not as hit
            if not in_ci:
                targets = sorted({long_target[name] for name in names if name in long_target})
                if targets:
                    print(f"  long {case}: {', '.join(names)} in make {', '.join(targets)}")
                    long_cases += 1
                    continue
                detail = ", ".join(f"{name} run by no target" for name in names)
            print(f"  {'hit ' if hit else 'MISS'} {case}: {detail}")
            if not hit:
                problems.append(f"test plan case '{case}' was not hit")

    # One verdict line, so that the known-failures list can name the figures
    print()
    for problem in problems:
        print(f"  problem: {problem}")
    figures = f"lines {line_total:.1f}%, branches {branch_total:.1f}%"
    if long_cases:
        figures += f", {long_cases} test plan cases left to targets outside CI"
    if problems:
        print(f"FAIL coverage: {len(problems)} problems, {figures}")
        return 1
    print(f"PASS coverage: {figures}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
