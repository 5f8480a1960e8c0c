#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : pri_mont testbench against deliberate test bugs
# =============================================================================
"""Plants each row of mutants.tsv alone in a copy of the RTL, builds the named
testbench binary from that copy and runs it. A row counts as killed only when
the testbench prints a FAIL line (a check, an assertion or its cycle
watchdog). A build error or a wall-clock time-out is reported and is not a
kill. The product RTL is never touched."""

import argparse
import os
import shutil
import subprocess
import sys

BINARIES = {
    "full": ("full/Vtb_mont", ["+products=1"]),
    "faults": ("full/Vtb_mont", ["+pri_mont_expect_fault"]),
    "small2": ("small2/Vtb_mont_small", []),
    "small4": ("small4/Vtb_mont_small", []),
}


def read_table(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 6:
                sys.exit(f"{path}:{number}: expected 6 tab-separated fields")
            rows.append(dict(zip(("id", "binary", "file", "original", "replacement", "bug"),
                                 fields)))
    return rows


def plant(root, copy, row):
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(copy, "rtl"))
    shutil.copytree(os.path.join(root, "dv", "unit", "pri_mont"),
                    os.path.join(copy, "dv", "unit", "pri_mont"))
    target = os.path.join(copy, row["file"])
    with open(target, encoding="utf-8") as source:
        text = source.read()
    count = text.count(row["original"])
    if count != 1:
        return f"original text found {count} times"
    with open(target, "w", encoding="utf-8") as source:
        source.write(text.replace(row["original"], row["replacement"]))
    return None


def run_row(args, row):
    copy = os.path.abspath(os.path.join(args.build, "mutants", row["id"]))
    problem = plant(args.root, copy, row)
    if problem:
        return "not planted", problem
    binary, extra = BINARIES[row["binary"]]
    build = os.path.join(copy, "build", "pri_mont")
    wrapper = os.path.join(copy, "mutant.mk")
    with open(wrapper, "w", encoding="utf-8") as makefile:
        makefile.write(f"ROOT := {copy}\nBUILD := {copy}/build\nVERILATOR := {args.verilator}\n")
        makefile.write(f"VFLAGS_COMMON := {args.vflags}\nUNIT_TESTS :=\n")
        makefile.write(f"include {copy}/dv/unit/pri_mont/unit.mk\n")
    made = subprocess.run(["make", "--no-print-directory", "-f", wrapper,
                           os.path.join(build, binary)], capture_output=True, text=True)
    if made.returncode != 0:
        return "build error", (made.stdout + made.stderr).strip().splitlines()[-1:]
    command = [os.path.join(build, binary), "+verilator+rand+reset+2",
               f"+verilator+seed+{args.seed}", f"+seed={args.seed}"] + extra
    try:
        run = subprocess.run(command, cwd=build, capture_output=True, text=True,
                             timeout=args.timeout)
    except subprocess.TimeoutExpired:
        return "timed out", f"after {args.timeout} s"
    lines = (run.stdout + run.stderr).splitlines()
    fails = [line for line in lines if line.startswith("FAIL ")]
    if fails:
        return "killed", fails[0]
    if any(line.startswith("PASS ") for line in lines):
        return "survived", ""
    return "no result", lines[-1] if lines else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("--vflags", default="")
    parser.add_argument("--seed", default="5")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="", help="comma-separated ids")
    args = parser.parse_args()

    rows = read_table(os.path.join(args.root, "dv", "unit", "pri_mont", "mutants.tsv"))
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    results = []
    for row in rows:
        verdict, detail = run_row(args, row)
        results.append((row, verdict, detail))
        print(f"{row['id']}: {verdict}", flush=True)

    print("Deliberate test bugs (planted in copies, never in the product)")
    for row, verdict, detail in results:
        print(f"  {row['id']:<3} {verdict:<12} {row['bug']}")
        if detail:
            print(f"      {str(detail)[:160]}")
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    print(f"MEASURE pri_mont deliberate bugs killed {killed}/{len(results)}")
    if killed == len(results):
        print("PASS test-pri_mont-mutants")
        return 0
    print(f"FAIL test-pri_mont-mutants: {len(results) - killed} not killed")
    return 1


if __name__ == "__main__":
    sys.exit(main())
