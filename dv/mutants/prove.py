#!/usr/bin/env python3
# =============================================================================
# prove.py : equivalence proofs of surviving mutants with eqy
# =============================================================================
"""Proves that a mutant row gives the same module as the product RTL. The
gold design is the row's module read from rtl/, the gate design is the same
module with the row applied to a copy.

eqy is tried first. It proves the two equal from any matched state, which a
row that changes a reset value can never pass. Such a row is then proved by a
miter of the two modules that starts in the reset state, with every register
without a reset at zero in both, and whose outputs must agree in every cycle
(SymbiYosys, abc pdr, unbounded). The instances inside the module are cut
out of both sides: their inputs become outputs of the module, and so are
compared, and their outputs become inputs shared by the two sides. Equal
inputs to an instance give equal outputs, so the cut keeps the proof sound
while it removes the key slots and other arrays from it.

Only a PASS of one of the two proofs counts. A failed, undecided or timed-out
proof fails."""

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


def prove(root, table, build, row, depth, eqy_timeout, timeout):
    folder = os.path.join(build, "prove-" + row["id"])
    run.make_copy(root, folder)
    _, problem = run.apply_row(root, table, folder, row)
    if problem:
        return False, problem
    with open(os.path.join(root, row["file"]), encoding="utf-8") as source:
        module = re.search(r"^module\s+(\w+)", source.read(), re.M).group(1)
    with open(os.path.join(root, "rtl", row["unit"] + ".f"), encoding="utf-8") as listing:
        files = [entry for entry in listing.read().split() if entry.endswith(".sv")]

    def paths(base):
        return " ".join(os.path.join(base, entry) for entry in files)

    def design(base):
        return (f"read_slang -D PRI_NO_ASSERT -I {base}/rtl {paths(base)} --top {module}\n"
                f"prep -top {module}\n")

    config = os.path.join(folder, row["id"] + ".eqy")
    with open(config, "w", encoding="utf-8") as eqy:
        eqy.write(f"[gold]\n{design(root)}\n[gate]\n{design(folder)}\n")
        eqy.write(f"[strategy sat]\nuse sat\ndepth {depth}\n")
    eqy_result = "not run"
    if eqy_timeout > 0:
        with open(os.path.join(folder, "eqy.log"), "w", encoding="utf-8") as log:
            code, output, _ = run.run_command(["eqy", "-f", config], log, eqy_timeout,
                                              cwd=folder)
        lines = output.splitlines()
        if code == 0 and any("DONE (PASS" in line for line in lines):
            return True, "eqy: " + lines[-1]
        eqy_result = f"timed out after {eqy_timeout} s" if code is None else \
            (lines[-1] if lines else "no output")

    # Miter from reset
    with open(os.path.join(root, row["file"]), encoding="utf-8") as source:
        children = sorted(set(re.findall(r"^\s*(pri_\w+)\s+(?:#\s*\(|\w+\s*\()", source.read(),
                                         re.M)))
    blackboxes = "".join(f" --blackboxed-module {child}" for child in children)
    cut = "".join(f"expose -evert {module}/t:{child}\n" for child in children)

    def read(base, name):
        return (f"read_slang -D PRI_NO_ASSERT -I {base}/rtl {paths(base)} --top {module}"
                f"{blackboxes}\nhierarchy -top {module}\nproc\n{cut}"
                f"hierarchy -top {module}\nmemory_map\nopt_clean\n"
                f"rename {module} {name}\ndesign -stash {name}\n")

    config = os.path.join(folder, row["id"] + ".sby")
    with open(config, "w", encoding="utf-8") as sby:
        sby.write("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n")
        sby.write(read(root, "gold") + read(folder, "gate"))
        sby.write("design -copy-from gold -as gold gold\n"
                  "design -copy-from gate -as gate gate\n"
                  "miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter\n"
                  "hierarchy -top miter\n"
                  "setundef -init -zero\n"
                  "sim -clock in_clk_i -resetn in_rst_ni -rstlen 1 -n 1 -w miter\n"
                  "setundef -init -zero\n")
    with open(os.path.join(folder, "sby.log"), "w", encoding="utf-8") as log:
        code, output, _ = run.run_command(["sby", "-f", config], log, timeout, cwd=folder)
    if code is None:
        return False, f"eqy: {eqy_result}; reset miter: timed out after {timeout} s"
    lines = output.splitlines()
    passed = code == 0 and any("DONE (PASS" in line for line in lines)
    done = [line for line in lines if "DONE (" in line] or lines[-1:] or ["no output"]
    return passed, f"eqy: {eqy_result}; reset miter: {done[-1].split('] ')[-1]}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--list", required=True, help="rows to prove, one id and reason a line")
    parser.add_argument("--build", required=True)
    parser.add_argument("--depth", type=int, default=5)
    parser.add_argument("--eqy-timeout", type=int, default=300, help="0 skips eqy")
    parser.add_argument("--only", default="", help="comma-separated row ids of the list")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    rows = {row["id"]: row for row in run.read_table(args.table)}
    listed = read_lines(args.list)
    if args.only:
        listed = {row_id: reason for row_id, reason in listed.items()
                  if row_id in args.only.split(",")}
    if not listed:
        print("FAIL mutants-prove: no rows listed")
        return 1
    failed = 0
    for row_id in listed:
        if row_id not in rows:
            print(f"FAIL mutants-prove: {row_id} is not in the table")
            failed += 1
            continue
        passed, detail = prove(root, args.table, os.path.abspath(args.build), rows[row_id], args.depth,
                               args.eqy_timeout, args.timeout)
        print(f"{row_id} {'proved equivalent' if passed else 'not proved'}: {detail}")
        failed += not passed
    if failed:
        print(f"FAIL mutants-prove: {failed} of {len(listed)} not proved")
        return 1
    print(f"PASS mutants-prove: {len(listed)} proved equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
