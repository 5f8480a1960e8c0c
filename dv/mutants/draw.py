#!/usr/bin/env python3
# =============================================================================
# draw.py : draws the RTL mutant lines and picks their faults
# =============================================================================
"""Draws lines of RTL logic with shuf and writes one fault per line into the
mutant table. The draw is repeatable: shuf reads a byte stream made from a
seed name, so the same seed name and the same RTL give the same table. An
existing table is never rewritten, later draws only append rows."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run  # noqa: E402

# =============================================================================
# Units
# =============================================================================

UNITS = [
    "pri_csr", "pri_ring", "pri_dma", "pri_key", "pri_opmem",
    "pri_mont", "pri_malu", "pri_mexp", "pri_recode", "pri_guard", "pri_ecc",
]

# The sequencer has no bench of its own, so the compute-cluster test runs it.
# The ring, the array and the sequencer answer to the shorter targets of
# targets.mk.
TEST_TARGET = {unit: f"test-{unit}" for unit in UNITS}
TEST_TARGET["pri_ring"] = "test-pri_ring-mutant"
TEST_TARGET["pri_mexp"] = "test-pri_compute-mutant"
TEST_TARGET["pri_mont"] = "test-pri_mont-mutant"

OPERATORS = [
    "invert-condition", "and-or", "drop-or-term", "off-by-one", "swap-compare",
    "eq-ne", "plus-minus", "drop-negation", "stuck-at", "swap-state",
]

CONTROL_WORDS = {
    "state", "valid", "ready", "gnt", "grant", "req", "request", "ack", "done", "start",
    "busy", "last", "cancel", "abort", "halt", "idle", "enable", "enabled", "en", "active",
    "count", "cnt", "remain", "ptr", "head", "tail", "level", "beat", "beats", "index",
    "idx", "pending", "outstanding", "stall", "fire", "fired", "issue", "pop", "push",
    "full", "empty", "credit", "credits", "phase", "step", "pc", "hs", "sweep", "run",
    "running", "wait", "stop", "stopped", "sel", "select", "owner", "turn", "weight",
    "hit", "expired", "reserved", "inflight", "flight", "accept", "take", "go", "granted",
    "loaded",
}

KEYWORDS = {
    "if", "else", "assign", "return", "case", "unique", "priority", "begin", "end",
    "always_comb", "always_ff", "always", "for", "default", "endcase", "module",
}

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|"
    r"typedef|import|export|function|task|endfunction|endtask|input|output|inout|"
    r"package|endpackage|endmodule|`)\b|^[A-Za-z_]\w*_[te]\s")

# =============================================================================
# Lines of logic
# =============================================================================


def strip_comments(lines):
    """Returns the code part of every line, block comments removed."""
    code = []
    in_block = False
    for line in lines:
        text = ""
        rest = line
        while rest:
            if in_block:
                end = rest.find("*/")
                if end < 0:
                    rest = ""
                else:
                    in_block = False
                    rest = rest[end + 2:]
            else:
                start_block = rest.find("/*")
                start_line = rest.find("//")
                if start_line >= 0 and (start_block < 0 or start_line < start_block):
                    text += rest[:start_line]
                    rest = ""
                elif start_block >= 0:
                    text += rest[:start_block]
                    in_block = True
                    rest = rest[start_block + 2:]
                else:
                    text += rest
                    rest = ""
        code.append(text.rstrip())
    return code


def depth_change(text):
    return sum(text.count(c) for c in "([{") - sum(text.count(c) for c in ")]}")


def matching_close(text, open_index):
    depth = 0
    for index in range(open_index, len(text)):
        if text[index] in "([{":
            depth += 1
        elif text[index] in ")]}":
            depth -= 1
            if depth == 0:
                return index
    return -1


LHS = r"(\{[^}]*\}|[A-Za-z_]\w*(\s*\[[^\]]*\]|\.\w+)*)"


def statement_parts(code, continuation):
    """Returns (class hint, lhs, spans) for one line of code. Spans are the
    expression regions a fault may touch; no span means not a line of logic."""
    spans = []
    hint = None
    lhs = None
    pos = len(code) - len(code.lstrip())
    head = re.match(r"(end\s+)?(else\s+)?((unique|priority)\s+)?", code[pos:])
    pos += head.end()

    condition = re.match(r"(if|case)\s*\(", code[pos:])
    if condition:
        open_index = pos + condition.end() - 1
        close = matching_close(code, open_index)
        if close < 0:
            spans.append((open_index + 1, len(code)))
            return "control", None, spans
        spans.append((open_index + 1, close))
        hint = "control"
        pos = close + 1
        pos += len(code[pos:]) - len(code[pos:].lstrip())
        if condition.group(1) == "case":
            return hint, None, spans

    label = re.match(r"((?:[\w']+\s*,\s*)*[\w']+)\s*:(?!:)\s*", code[pos:])
    if label and label.group(1) not in KEYWORDS | {"begin"}:
        pos += label.end()

        # Case item whose statement is an if
        labelled = None if hint else re.match(r"if\s*\(", code[pos:])
        if labelled:
            open_index = pos + labelled.end() - 1
            close = matching_close(code, open_index)
            if close < 0:
                spans.append((open_index + 1, len(code)))
                return "control", None, spans
            spans.append((open_index + 1, close))
            hint = "control"
            pos = close + 1
            pos += len(code[pos:]) - len(code[pos:].lstrip())

    returned = re.match(r"return\s+(.*?);?\s*$", code[pos:])
    if returned:
        spans.append((pos + returned.start(1), pos + returned.end(1)))
        return hint or "data", "return", spans

    assignment = re.match(r"(assign\s+)?" + LHS + r"\s*(<=|=)(?!=)\s*", code[pos:])
    if assignment and assignment.group(2).split("[")[0].strip() not in KEYWORDS:
        lhs = assignment.group(2)
        start = pos + assignment.end()
        end = code.rfind(";")
        spans.append((start, end if end >= start else len(code)))
        return hint, lhs, spans

    if continuation and not spans:
        spans.append((pos, len(code)))
    return hint, lhs, spans


def classify(hint, lhs, inherited):
    if hint:
        return hint
    if lhs is None or lhs == "return":
        return inherited or "data"
    field = re.search(r"\.(\w+)\s*(\[[^\]]*\])?\s*$", lhs)
    name = field.group(1) if field else re.sub(r"\[[^\]]*\]", "", lhs)
    words = set(re.split(r"[^A-Za-z0-9]+|_", name.lower()))
    return "control" if words & CONTROL_WORDS else "data"


def logic_lines(path):
    """Yields (line number, code, spans, class) for each line of logic."""
    with open(path, encoding="utf-8") as source:
        raw = source.read().splitlines()
    code = strip_comments(raw)
    skip_depth = 0
    assert_block = 0
    skipping = None
    header = False
    opened = False
    depth = 0
    continuing = False
    inherited = None
    for number, text in enumerate(code, 1):
        stripped = text.strip()

        # Assertion-only blocks
        if re.match(r"`ifndef\s+PRI_NO_ASSERT\b", stripped):
            assert_block = 1
            continue
        if assert_block:
            if stripped.startswith("`if"):
                assert_block += 1
            elif stripped.startswith("`endif"):
                assert_block -= 1
            continue

        # Headers, instances, assertions and declarations
        if skipping:
            skip_depth += depth_change(stripped)
            opened = opened or "(" in stripped
            if skip_depth <= 0 and stripped.endswith(";") and (opened or not header):
                skipping = None
            continue
        starts_skip = (
            re.match(r"(module|package|typedef)\b", stripped)
            or re.match(r"`PRI_\w+\s*\(", stripped)
            or re.match(r"(assert|assume|cover)\b", stripped)
            or (re.match(r"[A-Za-z_]\w*\s+(#\s*\(|[A-Za-z_]\w*\s*\()", stripped)
                and stripped.split()[0] not in KEYWORDS))
        if starts_skip:
            skip_depth = depth_change(stripped)
            header = stripped.startswith("module")
            opened = "(" in stripped
            if not (skip_depth <= 0 and stripped.endswith(";") and (opened or not header)):
                skipping = stripped
            continue
        if not stripped or DECLARATION.match(stripped) or stripped.startswith("."):
            depth = 0
            continuing = False
            continue
        if re.match(r"for\s*\(", stripped):
            continue

        hint, lhs, spans = statement_parts(text, continuing)
        if not continuing:
            inherited = classify(hint, lhs, None)
        kind = classify(hint, lhs, inherited) if not continuing else (hint or inherited)
        if spans:
            yield number, raw[number - 1], text, spans, kind

        depth += depth_change(stripped)
        continuing = depth > 0 or bool(
            re.search(r"(&&|\|\||[|&^+\-?:=,{]|<=|>=|==|!=)$", stripped))
        if not continuing:
            depth = 0


# =============================================================================
# Fault operators
# =============================================================================


def in_spans(index, spans):
    return any(start <= index < end for start, end in spans)


def first_match(pattern, code, spans):
    for match in re.finditer(pattern, code):
        if in_spans(match.start(), spans):
            return match
    return None


def bracket_depth(code, index):
    return code[:index].count("[") - code[:index].count("]")


def operand_end(code, start, stops):
    depth = 0
    index = start
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return index
            depth -= 1
        elif depth == 0 and any(code.startswith(stop, index) for stop in stops):
            return index
        index += 1
    return index


def mutate(operator, code, spans, enums):
    """Returns the mutated code, or None if the operator does not apply."""
    if operator == "invert-condition":
        match = re.search(r"\bif\s*\(", code)
        if not match:
            return None
        close = matching_close(code, match.end() - 1)
        if close < 0:
            return None
        inner = code[match.end():close]
        return code[:match.end()] + "!(" + inner + ")" + code[close:]

    if operator == "and-or":
        match = first_match(r"&&|\|\|", code, spans)
        if not match:
            return None
        swapped = "||" if match.group() == "&&" else "&&"
        return code[:match.start()] + swapped + code[match.end():]

    if operator == "drop-or-term":
        match = first_match(r"\s*\|\|\s*", code, spans)
        stops = ("||", "?", ":", ";", ",")
        if not match:
            match = first_match(r"(?<=[\w)\]}'])\s+\|(?![|=])\s+", code, spans)
            stops = ("|", "&&", "?", ":", ";", ",")
        if not match:
            return None
        end = operand_end(code, match.end(), stops)
        if end == match.end():
            return None
        return code[:match.start()] + code[end:].rstrip() if end == len(code) else \
            code[:match.start()] + (" " if code[end] not in ");,]}" else "") + code[end:].lstrip()

    if operator == "off-by-one":
        for match in re.finditer(r"(\d+)'d(\d+)|(?<![\w'.$])(\d+)(?![\w'.])", code):
            if not in_spans(match.start(), spans):
                continue
            if match.group(1):
                width = int(match.group(1))
                value = int(match.group(2)) + 1
                if value >= 1 << width:
                    value = int(match.group(2)) - 1
                return code[:match.start()] + f"{width}'d{value}" + code[match.end():]
            if bracket_depth(code, match.start()) > 0:
                continue
            value = int(match.group(3)) + 1
            return code[:match.start()] + str(value) + code[match.end():]
        return None

    if operator == "swap-compare":
        match = first_match(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", code, spans)
        if not match:
            return None
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        return code[:match.start()] + swapped + code[match.end():]

    if operator == "eq-ne":
        match = first_match(r"(?<![=!<>])(==|!=)(?!=)", code, spans)
        if not match:
            return None
        swapped = "!=" if match.group() == "==" else "=="
        return code[:match.start()] + swapped + code[match.end():]

    if operator == "plus-minus":
        match = first_match(r"(?<=\s)[+\-](?=\s)", code, spans)
        if not match:
            return None
        swapped = "-" if match.group() == "+" else "+"
        return code[:match.start()] + swapped + code[match.end():]

    if operator == "drop-negation":
        match = first_match(r"!(?!=)|~", code, spans)
        if not match:
            return None
        return code[:match.start()] + code[match.end():]

    if operator == "stuck-at":
        start, end = spans[-1]
        if end >= len(code) or code[end] != ";":
            return None
        value = code[start:end].strip()
        if not value:
            return None
        stuck = "'1" if re.fullmatch(r"(\d*'[bdh]?0+|'0|0)", value) else "'0"
        return code[:start] + stuck + code[end:]

    if operator == "swap-state":
        for match in re.finditer(r"\b[A-Za-z_]\w*\b", code):
            if in_spans(match.start(), spans) and match.group() in enums:
                return code[:match.start()] + enums[match.group()] + code[match.end():]
        return None

    raise ValueError(operator)


def enum_successors(paths):
    """Maps every enum literal to the next literal of its own enum."""
    successors = {}
    for path in paths:
        with open(path, encoding="utf-8") as source:
            text = "\n".join(strip_comments(source.read().splitlines()))
        for body in re.findall(r"typedef\s+enum\b[^{]*\{([^}]*)\}", text):
            names = [item.split("=")[0].strip() for item in body.split(",") if item.strip()]
            for index, name in enumerate(names):
                if len(names) > 1:
                    successors[name] = names[(index + 1) % len(names)]
    return successors


# =============================================================================
# Repeatable shuf
# =============================================================================


def random_source(seed_name, directory):
    """Writes the byte stream for shuf --random-source, SHA-256 in counter mode."""
    path = os.path.join(directory, "random-" + hashlib.sha256(seed_name.encode()).hexdigest()[:16])
    with open(path, "wb") as stream:
        for counter in range(1 << 14):
            stream.write(hashlib.sha256(f"{seed_name}:{counter}".encode()).digest())
    return path


def shuf(items, seed_name, directory, count=None):
    command = ["shuf", "--random-source=" + random_source(seed_name, directory)]
    if count:
        command += ["-n", str(count)]
    run = subprocess.run(command, input="\n".join(items) + "\n", capture_output=True,
                         text=True, check=True)
    return run.stdout.splitlines()


# =============================================================================
# Table
# =============================================================================

HEADER = """\
# Deliberate test bugs: one-line RTL faults, each applied by run.py to a copy
# of the RTL under the build folder and never to the product. Drawn by draw.py,
# which only appends. Fields are tab-separated.
"""

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]


def unit_files(root):
    owners = {}
    for unit in UNITS:
        with open(os.path.join(root, "rtl", unit + ".f"), encoding="utf-8") as listing:
            for entry in listing.read().split():
                if entry.startswith("rtl/") and entry.endswith(".sv"):
                    owners.setdefault(entry, []).append(unit)
    # Files in several lists (the shared package and the RAM wrapper) have no
    # single test to answer for them and are left out of the draw
    return [(path, units[0]) for path, units in owners.items() if len(units) == 1]


def new_lines(root, commit, path):
    """Line numbers of the committed file that were added or changed after commit."""
    diff = subprocess.run(["git", "-C", root, "diff", "-U0", commit, "HEAD", "--", path],
                          check=True, capture_output=True, text=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(first, first + count))
    return lines


def read_table(path):
    """All rows, those that have left the table included. A row leaves as a
    comment line "# left<TAB>reason<TAB>row fields" and is never drawn again."""
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as table:
        for line in table:
            line = line.rstrip("\n")
            if line.startswith("# left\t"):
                line = line.split("\t", 2)[2]
            elif not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


# =============================================================================
# Rows that leave
# =============================================================================


def read_verdicts(path):
    verdicts = {}
    if path and os.path.exists(path):
        with open(path, encoding="utf-8") as results:
            for line in results:
                fields = line.rstrip("\n").split("\t")
                if len(fields) > 4 and fields[0].startswith("M"):
                    verdicts[fields[0]] = fields[4]
    return verdicts


def retire(root, table_path, results_path):
    """Turns the rows whose line is gone, or which did not build in the last
    run, into "# left" lines. Returns the ids that left."""
    verdicts = read_verdicts(results_path)
    with open(table_path, encoding="utf-8") as table:
        lines = table.read().splitlines()
    left = []
    for index, line in enumerate(lines):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id" or len(fields) != len(COLUMNS):
            continue
        row = dict(zip(COLUMNS, fields))
        reason = None
        _, problem = run.locate_row(root, table_path, row)
        if problem and problem.startswith("row not found"):
            sys.exit(f"{row['id']} is not committed: commit the table before a redraw")
        if problem:
            reason = "line gone"
        elif verdicts.get(row["id"]) == "no build":
            reason = "no build"
        if reason:
            lines[index] = f"# left\t{reason}\t{line}"
            left.append(f"{row['id']} ({reason})")
    with open(table_path, "w", encoding="utf-8") as table:
        table.write("\n".join(lines) + "\n")
    return left


def line_ranges(entries, files):
    """Maps each file named in --lines to its ranges of line numbers."""
    ranges = {}
    owned = {path for path, _ in files}
    for entry in entries:
        match = re.fullmatch(r"(\S+):(\d+)-(\d+)", entry)
        if not match or int(match.group(2)) > int(match.group(3)):
            sys.exit(f"--lines {entry}: expected FILE:FIRST-LAST")
        path = match.group(1)
        if path not in owned:
            sys.exit(f"--lines {entry}: {path} is not a file of a single unit")
        ranges.setdefault(path, []).append((int(match.group(2)), int(match.group(3))))
    return ranges


def active_counts(rows_path):
    counts = {"control": 0, "data": 0}
    draws = 0
    with open(rows_path, encoding="utf-8") as table:
        for line in table:
            if line.startswith("# draw "):
                draws += 1
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] != "id" and len(fields) == len(COLUMNS):
                counts[fields[4]] += 1
    return counts, draws


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--seed-name")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--refill", action="store_true",
                        help="retire rows whose line is gone or that did not build, then "
                        "draw as many rows as bring each class back to its count")
    parser.add_argument("--results", help="results.tsv of the last run, read by --refill")
    parser.add_argument("--units", default="",
                        help="comma-separated units whose files alone are drawn from")
    parser.add_argument("--new-since", default="",
                        help="commit: only lines added or changed after it are drawn")
    parser.add_argument("--lines", action="append", default=[], metavar="FILE:FIRST-LAST",
                        help="only these lines of a file are drawn, the option may repeat")
    parser.add_argument("--test", default="",
                        help="test target of the drawn rows instead of their unit's")
    parser.add_argument("--dry-run", action="store_true")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    if args.refill:
        table_path = os.path.join(root, args.table)
        if not args.dry_run:
            for entry in retire(root, table_path, args.results):
                print(f"left the table: {entry}")
        counts, draws = active_counts(table_path)
        args.control = max(0, args.control - counts["control"])
        args.data = max(0, args.data - counts["data"])
        args.seed_name = args.seed_name or f"primrose-mutants-draw-{draws + 1}"
        print(f"active rows: {counts['control']} control, {counts['data']} data; drawing "
              f"{args.control} control and {args.data} data with seed name {args.seed_name}")
        if args.control + args.data == 0:
            return 0
    if not args.seed_name:
        sys.exit("a seed name is needed")
    files = unit_files(root)
    if args.units:
        chosen = set(args.units.split(","))
        unknown = chosen - set(UNITS)
        if unknown:
            sys.exit(f"unknown units: {', '.join(sorted(unknown))}")
        files = [(path, unit) for path, unit in files if unit in chosen]
    ranges = line_ranges(args.lines, files) if args.lines else None
    if ranges is not None:
        files = [(path, unit) for path, unit in files if path in ranges]
    enums = enum_successors(sorted(
        os.path.join(root, "rtl", name) for name in os.listdir(os.path.join(root, "rtl"))
        if name.endswith(".sv")))

    digest = hashlib.sha256()
    pool = {}
    for path, unit in files:
        with open(os.path.join(root, path), "rb") as source:
            digest.update(path.encode() + b"\0" + source.read())
        fresh = new_lines(root, args.new_since, path) if args.new_since else None
        for number, raw, code, spans, kind in logic_lines(os.path.join(root, path)):
            if fresh is not None and number not in fresh:
                continue
            if ranges is not None and not any(first <= number <= last
                                              for first, last in ranges[path]):
                continue
            pool[f"{path}:{number}"] = (unit, path, number, raw, code, spans, kind)

    table_path = os.path.join(root, args.table)
    existing = read_table(table_path)
    taken = {(row["file"], row["old"]) for row in existing}
    wanted = {"control": args.control, "data": args.data}
    next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1

    rows = []
    with tempfile.TemporaryDirectory() as scratch:
        for key in shuf(sorted(pool), args.seed_name, scratch) if pool else []:
            unit, path, number, raw, code, spans, kind = pool[key]
            if wanted[kind] == 0 or (path, raw.strip()) in taken:
                continue
            applicable = [op for op in OPERATORS if mutate(op, code, spans, enums) not in
                          (None, code)]
            if not applicable:
                continue
            operator = shuf(applicable, f"{args.seed_name}:{key}", scratch, 1)[0]
            mutated = mutate(operator, code, spans, enums)
            comment = raw[len(code):] if raw.startswith(code) else ""
            rows.append({
                "id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number),
                "class": kind, "operator": operator, "old": raw.strip(),
                "new": (mutated + comment).strip(), "test": args.test or TEST_TARGET[unit],
            })
            next_id += 1
            wanted[kind] -= 1
            if not any(wanted.values()):
                break

    if any(wanted.values()):
        sys.exit(f"pool too small: still want {wanted}")
    print(f"pool {len(pool)} lines, "
          f"{sum(1 for item in pool.values() if item[6] == 'control')} control")
    lines = ["\t".join(row[column] for column in COLUMNS) for row in rows]
    if args.dry_run:
        print("\n".join(lines))
        return 0
    with open(table_path, "a", encoding="utf-8") as table:
        if not existing:
            table.write(HEADER)
            table.write("\t".join(COLUMNS) + "\n")
        scope = ""
        if args.units or args.new_since:
            scope = (f", units {args.units or 'all'}"
                     + (f", lines new since {args.new_since[:12]}" if args.new_since else ""))
        if args.lines:
            scope += f", lines {' '.join(args.lines)}"
        if args.test:
            scope += f", test {args.test}"
        table.write(f"# draw {args.seed_name}: {args.control} control, {args.data} data, "
                    f"pool {len(pool)} lines{scope}, RTL digest {digest.hexdigest()[:16]}\n")
        table.write("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
