#!/usr/bin/env python3
# =============================================================================
# prove.py : equivalence proofs of surviving mutants with eqy
# =============================================================================
"""Proves with eqy that a mutant row gives the same module as the product
RTL. The gold design is the row's module read from rtl/, the gate design is
the same module with the row applied to a copy. Only eqy's own PASS counts;
a failed, undecided or timed-out proof fails."""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402


def read_lines(path):
    """Rows named in the equivalence list, with the list's reason."""
    listed = {}
    with open(path, encoding="utf-8") as listing:
        for line in listing:
            text = line.split("#")[0].strip()
            if text:
                row_id, _, reason = text.partition(" ")
                listed[row_id] = reason.strip()
    return listed


def prove(root, build, row, depth, timeout):
    folder = os.path.join(build, "prove-" + row["id"])
    run.make_copy(root, folder)
    _, problem = run.apply_row(folder, row)
    if problem:
        return False, problem
    with open(os.path.join(root, row["file"]), encoding="utf-8") as source:
        module = re.search(r"^module\s+(\w+)", source.read(), re.M).group(1)
    with open(os.path.join(root, "rtl", row["unit"] + ".f"), encoding="utf-8") as listing:
        files = [entry for entry in listing.read().split() if entry.endswith(".sv")]

    def design(base):
        paths = " ".join(os.path.join(base, entry) for entry in files)
        return (f"read_slang -D PRI_NO_ASSERT -I {base}/rtl {paths} --top {module}\n"
                f"prep -top {module}\n")

    config = os.path.join(folder, row["id"] + ".eqy")
    with open(config, "w", encoding="utf-8") as eqy:
        eqy.write(f"[gold]\n{design(root)}\n[gate]\n{design(folder)}\n")
        eqy.write(f"[strategy sat]\nuse sat\ndepth {depth}\n")
    with open(os.path.join(folder, "eqy.log"), "w", encoding="utf-8") as log:
        code, output, _ = run.run_command(["eqy", "-f", config], log, timeout, cwd=folder)
    if code is None:
        return False, f"timed out after {timeout} s"
    lines = output.splitlines()
    passed = code == 0 and any("DONE (PASS" in line for line in lines)
    return passed, lines[-1] if lines else "no output"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--list", required=True, help="rows to prove, one id and reason a line")
    parser.add_argument("--build", required=True)
    parser.add_argument("--depth", type=int, default=5)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rows = {row["id"]: row for row in run.read_table(args.table)}
    listed = read_lines(args.list)
    if not listed:
        print("FAIL mutants-prove: no rows listed")
        return 1
    failed = 0
    for row_id in listed:
        if row_id not in rows:
            print(f"FAIL mutants-prove: {row_id} is not in the table")
            failed += 1
            continue
        passed, detail = prove(root, os.path.abspath(args.build), rows[row_id], args.depth,
                               args.timeout)
        print(f"{row_id} {'proved equivalent' if passed else 'not proved'}: {detail}")
        failed += not passed
    if failed:
        print(f"FAIL mutants-prove: {failed} of {len(listed)} not proved")
        return 1
    print(f"PASS mutants-prove: {len(listed)} proved equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
