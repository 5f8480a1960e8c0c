#!/usr/bin/env python3
# =============================================================================
# run_test_bugs.py : runs a unit testbench against deliberate test bugs
# =============================================================================
"""Each row of a mutant table plants one deliberate bug in a copy of the RTL
under the build folder, rebuilds the unit testbench there and runs it. A
mutant counts as killed only when the testbench itself reports FAIL (a check,
an assertion or its cycle watchdog). A build error or a wall-clock time-out
is reported as such and is not a kill. The unmodified copy runs first and
must pass. The product RTL is never modified."""

import argparse
import os
import shutil
import subprocess
import sys
import time


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 5:
                sys.exit(f"{path}:{number}: expected 5 tab-separated fields")
            rows.append(dict(zip(("id", "file", "original", "replacement", "bug"), fields)))
    return rows


def plant(root, copy, unit, row):
    """Copies the RTL and the unit's bench, and applies the row unless it is
    None."""
    if os.path.exists(copy):
        shutil.rmtree(copy)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(copy, "rtl"))
    shutil.copytree(os.path.join(root, "dv", "unit", unit), os.path.join(copy, "dv", "unit", unit))
    # Run scripts of the unit benches read the known failures
    for name in ("known_failures.txt", "known_failures.sh"):
        shutil.copy(os.path.join(root, "dv", name), os.path.join(copy, "dv", name))
    if row is None:
        return None
    target = os.path.join(copy, row["file"])
    with open(target, encoding="utf-8") as source:
        text = source.read()
    count = text.count(row["original"])
    if count != 1:
        return f"original text found {count} times"
    with open(target, "w", encoding="utf-8") as source:
        source.write(text.replace(row["original"], row["replacement"]))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--vflags", default="")
    parser.add_argument("--make-args", default="")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    def run_copy(copy):
        """Builds and runs the unit test in a copy. Returns (verdict, detail)."""
        wrapper = os.path.join(copy, "mutant.mk")
        with open(wrapper, "w", encoding="utf-8") as mk:
            mk.write(f"ROOT := {copy}\nBUILD := {copy}/build\nVERILATOR := {args.verilator}\n")
            mk.write(f"VFLAGS_COMMON := {args.vflags}\nUNIT_TESTS :=\n")
            mk.write(f"include {copy}/dv/unit/{args.unit}/unit.mk\n")
        command = ["make", "--no-print-directory", "-f", wrapper, f"test-{args.unit}"]
        command += [word for word in args.make_args.split() if word]
        try:
            run = subprocess.run(command, capture_output=True, text=True, timeout=args.timeout)
            output = run.stdout + run.stderr
        except subprocess.TimeoutExpired:
            return "timed out", f"after {args.timeout} s"
        lines = output.splitlines()
        fail_lines = [line for line in lines if line.startswith("FAIL ")]
        pass_lines = [line for line in lines if line.startswith("PASS ")]
        stops = [line for line in lines if "Assertion failed" in line]
        errors = [line for line in lines if line.startswith("%Error") and "Assertion" not in line]
        if fail_lines:
            return "killed", fail_lines[0]
        if stops and run.returncode != 0:
            return "killed", stops[0]
        if pass_lines and run.returncode == 0:
            return "survived", ""
        if errors:
            return "build error", errors[0]
        return "no result", lines[-1] if lines else ""

    # The unmodified copy must pass first, or a failure of the copy itself
    # would count every bug killed
    started = time.time()
    copy = os.path.abspath(os.path.join(args.build, "mutants", "base"))
    plant(args.root, copy, args.unit, None)
    verdict, detail = run_copy(copy)
    print(f"base: {'pass' if verdict == 'survived' else verdict} ({time.time() - started:.0f} s)",
          flush=True)
    if verdict != "survived":
        print(f"FAIL mutants-{args.unit}: the unmodified copy does not pass ({verdict}) {detail[:150]}")
        return 1

    results = []
    for row in rows:
        copy = os.path.abspath(os.path.join(args.build, "mutants", row["id"]))
        problem = plant(args.root, copy, args.unit, row)
        if problem:
            results.append((row, "not planted", problem))
            continue
        started = time.time()
        verdict, detail = run_copy(copy)
        results.append((row, verdict, detail))
        print(f"{row['id']}: {verdict} ({time.time() - started:.0f} s)", flush=True)

    print(f"Deliberate test bugs for {args.unit} (planted in copies, never in the product)")
    for row, verdict, detail in results:
        print(f"  {row['id']:<4} {verdict:<12} {row['bug']}")
        if detail:
            print(f"       {detail[:150]}")
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    print(f"MEASURE mutants_killed_{args.unit} {killed}/{len(results)}")
    return 0 if killed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
