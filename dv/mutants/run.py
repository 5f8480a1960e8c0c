#!/usr/bin/env python3
# =============================================================================
# run.py : runs the mutant table against the unit tests
# =============================================================================
"""Applies each row of the mutant table to its own copy of rtl/ and dv/ under
the build folder, builds the row's test target from that copy and runs it.
A row is killed only when the test prints a FAIL line (a check, a design
assertion it reports, or its cycle watchdog). A build error is "no build", a
wall-clock time-out is "timed out" and a run that ends without a verdict is
"no verdict"; none of them is a kill. Each test target is first run on an
unmodified copy, and the rows of a target that does not pass there are not
run."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
MAX_WAIVED = 2


# =============================================================================
# Table
# =============================================================================


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"mutant table line {number}: expected {len(COLUMNS)} fields")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_units(path):
    with open(path, encoding="utf-8") as listing:
        return {line.split("#")[0].strip() for line in listing if line.split("#")[0].strip()}


# =============================================================================
# Copy and mutation
# =============================================================================


def make_copy(root, copy):
    if os.path.exists(copy):
        shutil.rmtree(copy)
    os.makedirs(copy)
    # The register header in sw/ is compiled by the register test
    for folder in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(root, folder), os.path.join(copy, folder),
                        ignore=shutil.ignore_patterns("__pycache__"))


def git(root, *words):
    result = subprocess.run(["git", "-C", root] + list(words), capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def drawn_commit(root, table, row):
    """The commit that added the row to the table. A row that leaves keeps its
    fields on its "# left" line, so the search finds only the draw."""
    needle = "\t".join(row[column] for column in COLUMNS[:4]) + "\t"
    found = git(root, "log", "--reverse", "--format=%H", "-S", needle, "--",
                os.path.relpath(os.path.abspath(table), root))
    return found.split()[0] if found and found.split() else None


def follow_line(root, commit, path, number):
    """Follows line `number` of `path` in `commit` through the changes made
    since, to the working tree. Returns None when that line was changed or
    removed."""
    diff = git(root, "diff", "-U0", "--no-color", "--no-ext-diff", commit, "--", path)
    if diff is None:
        return None
    shift = 0
    for text in diff.splitlines():
        hunk = re.match(r"@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", text)
        if not hunk:
            continue
        old_start = int(hunk[1])
        old_count = 1 if hunk[2] is None else int(hunk[2])
        new_count = 1 if hunk[4] is None else int(hunk[4])
        # A hunk of no old lines inserts after old_start
        if old_count == 0:
            if old_start >= number:
                break
        elif number < old_start:
            break
        elif number < old_start + old_count:
            return None
        shift += new_count - old_count
    return number + shift


def locate_row(root, table, row):
    """The row's line in the working tree of root. Returns (line, problem).

    The row names the line it was drawn on. That line is followed from the
    commit that added the row to the table through every later change of the
    file, so a row is applied where it was drawn even when its old text now
    stands on several lines. A row that is not yet committed is not applied,
    because the table must be committed before its rows run."""
    path = os.path.join(root, row["file"])
    if not os.path.exists(path):
        return None, "file gone"
    listing = os.path.join(root, "rtl", row["unit"] + ".f")
    if os.path.exists(listing):
        with open(listing, encoding="utf-8") as entries:
            if row["file"] not in entries.read().split():
                return None, "line gone, its file is no longer in the unit's list"
    commit = drawn_commit(root, table, row)
    if commit is None:
        return None, "row not found in a commit of the table"
    # The first draw was made on RTL that was committed after the table. Its
    # rows start at the first later commit whose file holds the old text on
    # the row's line, or else on one line only.
    later = git(root, "log", "--reverse", "--format=%H", f"{commit}..HEAD", "--", row["file"])
    number = int(row["line"])
    origin = None
    single = None
    for candidate in [commit] + (later or "").split():
        drawn = git(root, "show", f"{candidate}:{row['file']}")
        if drawn is None:
            continue
        then = [text.strip() for text in drawn.split("\n")]
        if 0 < number <= len(then) and then[number - 1] == row["old"]:
            origin = candidate
            break
        if single is None and then.count(row["old"]) == 1:
            single = (candidate, then.index(row["old"]) + 1)
    if origin is None and single:
        origin, number = single
    if origin is None:
        return None, f"the old text never stood on one known line of {row['file']}"
    current = follow_line(root, origin, row["file"], number)
    if current is None:
        return None, "line gone"
    with open(path, encoding="utf-8") as source:
        lines = source.read().split("\n")
    if not (0 < current <= len(lines) and lines[current - 1].strip() == row["old"]):
        return None, "line gone"
    return current, None


def apply_row(root, table, copy, row):
    """Replaces the row's line in the copy. Returns (line used, problem)."""
    number, problem = locate_row(root, table, row)
    if problem:
        return None, problem
    path = os.path.join(copy, row["file"])
    with open(path, encoding="utf-8") as source:
        lines = source.read().split("\n")
    text = lines[number - 1]
    if text.strip() != row["old"]:
        return None, "the copy differs from the working tree"
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w", encoding="utf-8") as source:
        source.write("\n".join(lines))
    return number, None


def write_compiler(copy, verilator, cflags):
    """A Verilator command for the copy that adds the mutant compile options
    after those of the unit fragment, so that the last optimisation level
    given to the C++ compiler is the campaign's own."""
    if not cflags:
        return verilator
    command = os.path.join(copy, "verilator-mutant")
    extra = " ".join(f"-CFLAGS {flag}" for flag in cflags.split())
    with open(command, "w", encoding="utf-8") as script:
        script.write(f"#!/bin/sh\nexec {verilator} \"$@\" {extra}\n")
    os.chmod(command, 0o755)
    return command


def write_wrapper(copy, verilator, vflags, cflags=""):
    """A make file that stands in for the top Makefile with ROOT at the copy.
    It reads the unit fragments and the campaign's own shorter test targets."""
    wrapper = os.path.join(copy, "mutant.mk")
    compiler = write_compiler(copy, verilator, cflags)
    with open(wrapper, "w", encoding="utf-8") as mk:
        mk.write(f"ROOT := {copy}\nBUILD := {copy}/build\nVERILATOR := {compiler}\n")
        mk.write(f"VFLAGS_COMMON := {vflags}\nJOBS := 2\nUNIT_TESTS :=\n")
        mk.write("include $(sort $(wildcard $(ROOT)/dv/unit/*/unit.mk))\n")
        mk.write("-include $(ROOT)/dv/mutants/targets.mk\n")
    return wrapper


# =============================================================================
# Build and run
# =============================================================================


def make_command(copy, wrapper, *words):
    """A make call that sees only the copy. ROOT and BUILD are given on the
    command line because a calling make passes its own in MAKEFLAGS."""
    return ["make", "--no-print-directory", "-f", wrapper, f"ROOT={copy}",
            f"BUILD={copy}/build"] + list(words)


def clean_environment():
    environment = dict(os.environ)
    # A copy's run must not add its counts to the coverage of the test run
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MAKEFILES",
                 "PRI_COVERAGE_DIR"):
        environment.pop(name, None)
    return environment


def prerequisites(copy, wrapper, target):
    """The files the test target needs, read from make's database."""
    run = subprocess.run(make_command(copy, wrapper, "-pq", target), capture_output=True,
                         text=True, env=clean_environment())
    for line in run.stdout.splitlines():
        if line.startswith(target + ":") and not line.startswith(target + "::"):
            return line[len(target) + 1:].split()
    return None


RUNNING = set()


def stop_running(signal_number, frame):
    # Exit at once: a normal exit would wait for the worker threads, which
    # would go on to start the remaining rows
    for group in list(RUNNING):
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signal_number)


def run_command(command, log, timeout, cwd=None):
    """Runs a command in its own process group, killed whole on a time-out."""
    started = time.monotonic()
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True, env=clean_environment(),
                               cwd=cwd)
    RUNNING.add(process.pid)
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        code = None
    finally:
        RUNNING.discard(process.pid)
    log.write(f"$ {' '.join(command)}\n{output}\n")
    return code, output, time.monotonic() - started


def build_and_test(copy, target, args):
    """Returns (verdict, detail, build seconds, run seconds)."""
    cflags = dict(entry.split("=", 1) for entry in args.cflags_target).get(target, args.cflags)
    vflags = dict(entry.split("=", 1) for entry in args.vflags_target).get(target, args.vflags)
    wrapper = write_wrapper(copy, args.verilator, vflags, cflags)
    with open(os.path.join(copy, "run.log"), "w", encoding="utf-8") as log:
        needs = prerequisites(copy, wrapper, target)
        if needs is None:
            return "no target", f"{target} not defined by any unit fragment", 0.0, 0.0
        outside = [need for need in needs if not need.startswith(copy + os.sep)]
        if outside:
            return "no target", f"{target} needs files outside the copy: {outside[0]}", 0.0, 0.0
        build_seconds = 0.0
        if needs:
            code, output, build_seconds = run_command(
                make_command(copy, wrapper, *needs), log, args.build_timeout)
            if code is None:
                return "no build", f"build timed out after {args.build_timeout} s", \
                    build_seconds, 0.0
            if code != 0:
                errors = [line for line in output.splitlines() if "%Error" in line or
                          "error:" in line]
                return "no build", (errors or ["make failed"])[0][:200], build_seconds, 0.0
        code, output, run_seconds = run_command(
            make_command(copy, wrapper, target), log, args.run_timeout)
    fails = [line for line in output.splitlines() if line.startswith("FAIL ")]
    passes = [line for line in output.splitlines() if line.startswith("PASS ")]
    if fails:
        return "killed", fails[0][:200], build_seconds, run_seconds
    if code is None:
        return "timed out", f"after {args.run_timeout} s", build_seconds, run_seconds
    if code == 0 and passes:
        return "survived", f"{len(passes)} PASS lines", build_seconds, run_seconds
    # The testbenches run with assertions on, so a design assertion that stops
    # the run is a failed test
    stops = [line for line in output.splitlines() if "Assertion failed" in line]
    if stops and code != 0:
        return "killed", f"design assertion: {stops[0][:160]}", build_seconds, run_seconds
    tail = [line for line in output.splitlines() if line.strip()][-1:] or ["no output"]
    return "no verdict", f"exit {code}: {tail[0][:200]}", build_seconds, run_seconds


# =============================================================================
# Campaign
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True, help="folder for the copies")
    parser.add_argument("--units-file", help="run only rows whose unit is listed here")
    parser.add_argument("--only", default="", help="comma-separated row ids")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--vflags", default="")
    parser.add_argument("--cflags", default="",
                        help="C++ options added last to every build of a copy, such as -O1")
    parser.add_argument("--cflags-target", action="append", default=[], metavar="TARGET=FLAGS",
                        help="C++ options for the copies of one test target instead")
    parser.add_argument("--vflags-target", action="append", default=[], metavar="TARGET=FLAGS",
                        help="Verilator options of one target's copies instead of --vflags")
    parser.add_argument("--equivalent", help="rows proved equivalent by make mutants-prove")
    parser.add_argument("--waived", help="surviving rows waived, each with its reason")
    parser.add_argument("--baseline-only", action="store_true",
                        help="run the test targets on unmodified copies and stop")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--run-timeout", type=int, default=1800)
    args = parser.parse_args()

    campaign_start = time.monotonic()
    signal.signal(signal.SIGTERM, stop_running)
    signal.signal(signal.SIGINT, stop_running)
    root = os.path.abspath(args.root)
    build = os.path.abspath(args.build)
    rows = read_table(args.table)
    if args.units_file:
        units = read_units(args.units_file)
        rows = [row for row in rows if row["unit"] in units]
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("FAIL mutants: no rows selected")
        return 1

    lock = threading.Lock()

    def report(text):
        with lock:
            print(text, flush=True)

    # Unmodified copies first: a target that fails there says nothing
    baseline = {}

    def run_baseline(target):
        copy = os.path.join(build, "base-" + target)
        make_copy(root, copy)
        verdict, detail, build_seconds, run_seconds = build_and_test(copy, target, args)
        shown = {"survived": "pass", "killed": "fail"}.get(verdict, verdict)
        report(f"baseline {target}: {shown} (build {build_seconds:.0f} s, "
               f"run {run_seconds:.0f} s) {detail}")
        return verdict, detail, build_seconds, run_seconds

    targets = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for target, result in zip(targets, pool.map(run_baseline, targets)):
            baseline[target] = result

    if args.baseline_only:
        passing = [target for target in targets if baseline[target][0] == "survived"]
        print(f"MEASURE mutants_baseline_passing {len(passing)}/{len(targets)}")
        return 0 if len(passing) == len(targets) else 1

    # Results are written as rows finish, so a stopped campaign keeps them
    summary = os.path.join(build, "results.tsv")
    with open(summary, "w", encoding="utf-8") as out:
        out.write("id\tunit\ttest\tclass\tverdict\tline\tbuild_s\trun_s\ttotal_s\tdetail\n")
        for target, (verdict, detail, build_seconds, run_seconds) in sorted(baseline.items()):
            out.write(f"base\t\t{target}\t\t{verdict}\t\t{build_seconds:.0f}\t"
                      f"{run_seconds:.0f}\t{build_seconds + run_seconds:.0f}\t{detail}\n")

    def record(result):
        row, verdict, detail, line, build_seconds, run_seconds, total = result
        with lock, open(summary, "a", encoding="utf-8") as out:
            out.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{row['class']}\t{verdict}\t"
                      f"{line or ''}\t{build_seconds:.0f}\t{run_seconds:.0f}\t{total:.0f}\t"
                      f"{detail}\n")
        return result

    def run_row(row):
        return record(run_one(row))

    def run_one(row):
        started = time.monotonic()
        base_verdict = baseline[row["test"]][0]
        if base_verdict != "survived":
            return row, "not run", f"{row['test']} does not pass unmodified", None, 0, 0, 0
        copy = os.path.join(build, row["id"])
        make_copy(root, copy)
        line, problem = apply_row(root, args.table, copy, row)
        if problem:
            return row, "not applied", problem, None, 0, 0, 0
        verdict, detail, build_seconds, run_seconds = build_and_test(copy, row["test"], args)
        total = time.monotonic() - started
        report(f"{row['id']} {row['unit']} {verdict} (build {build_seconds:.0f} s, "
               f"run {run_seconds:.0f} s) {detail}")
        if verdict != "no build":
            shutil.rmtree(os.path.join(copy, "build"), ignore_errors=True)
        return row, verdict, detail, line, build_seconds, run_seconds, total

    # Shortest test targets first, so a long target does not hold up the rest
    def cost(row):
        _, _, build_seconds, run_seconds = baseline[row["test"]]
        return build_seconds + run_seconds

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_row, sorted(rows, key=cost)))
    results.sort(key=lambda result: result[0]["id"])

    counts = {}
    for _, verdict, *_ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print("Deliberate test bugs, applied to copies only")
    for row, verdict, detail, _, build_seconds, run_seconds, _ in results:
        print(f"  {row['id']:<4} {row['unit']:<11} {row['test']:<24} {verdict:<12} "
              f"{build_seconds:4.0f} s {run_seconds:4.0f} s  {detail}")
    print(f"MEASURE mutants_wall_seconds {time.monotonic() - campaign_start:.0f}")
    print("MEASURE mutants " + ", ".join(f"{key} {value}" for key, value in sorted(counts.items())))
    killed = counts.get("killed", 0)
    proved = read_units(args.equivalent) if args.equivalent else set()
    proved = {entry.split()[0] for entry in proved}
    equivalent = sum(1 for row, verdict, *_ in results
                     if verdict == "survived" and row["id"] in proved)
    waivers = read_units(args.waived) if args.waived else set()
    waivers = {entry.split()[0] for entry in waivers} - proved
    waived = sum(1 for row, verdict, *_ in results
                 if verdict == "survived" and row["id"] in waivers)
    text = f"{killed} killed, {equivalent} proved equivalent, {waived} waived, of {len(results)}"
    if len(waivers) > MAX_WAIVED:
        print(f"FAIL mutants: {len(waivers)} rows waived, at most {MAX_WAIVED} may be")
        return 1
    if killed + equivalent + waived == len(results):
        print(f"PASS mutants: {text}")
        return 0
    print(f"FAIL mutants: {text}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
