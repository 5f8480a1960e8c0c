#!/usr/bin/env python3
# =============================================================================
# trace_diff.py : first difference of two port traces
# =============================================================================
"""Compares two port traces of the top-level harness (+trace=FILE).

Prints "same CYCLES CHANGES" and exits 0 when the traces are equal, or one
line giving the first cycle and port at which they differ, with the value on
each side, and exits 1. A trace that cannot be read, lacks its end line or
holds a line that does not parse also exits 1.
"""

import argparse
import sys


class TraceError(Exception):
    pass


def read_trace(path):
    """Yields the port names, then (cycle, {index: value}) per line, then
    ("end", cycle)."""
    try:
        handle = open(path, encoding="ascii")
    except OSError as error:
        raise TraceError(f"{path}: {error.strerror}") from error
    with handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            try:
                if fields[0] == "port":
                    yield ("port", int(fields[1]), fields[2])
                elif fields[0] == "end":
                    yield ("end", int(fields[1]))
                    return
                else:
                    changes = {}
                    for field in fields[1:]:
                        index, value = field.split("=")
                        changes[int(index)] = int(value, 16)
                    yield ("cycle", int(fields[0]), changes)
            except (IndexError, ValueError) as error:
                raise TraceError(f"{path}:{number}: line does not parse") from error
    raise TraceError(f"{path}: no end line, the run stopped without closing its trace")


def compare(base_path, work_path, labels):
    base_trace = read_trace(base_path)
    work_trace = read_trace(work_path)
    names = []
    state = [[], []]
    changes = 0

    def show(value):
        return f"{value:#x}" if value is not None else "none"

    while True:
        base = next(base_trace)
        work = next(work_trace)

        # Port lists
        if base[0] == "port" or work[0] == "port":
            if base != work:
                raise TraceError(
                    f"port lists differ: {labels[0]} {base[1:]}, {labels[1]} {work[1:]}")
            names.append(base[2])
            state[0].append(None)
            state[1].append(None)
            continue

        if base == work:
            if base[0] == "end":
                return f"same {base[1]} {changes}"
            for index, value in base[2].items():
                state[0][index] = value
                state[1][index] = value
            changes += len(base[2])
            continue

        # First difference
        if base[0] == "end" and work[0] == "end":
            return (f"cycle {min(base[1], work[1])}, run length: "
                    f"{labels[0]} ends at cycle {base[1]}, {labels[1]} at cycle {work[1]}")
        cycle = min(record[1] for record in (base, work))
        for side, record in enumerate((base, work)):
            if record[0] == "end" and record[1] <= cycle:
                other = (work, base)[side]
                index = min(other[2])
                return (f"cycle {other[1]}, port {names[index]}: {labels[side]} run ended at cycle "
                        f"{record[1]} with {show(state[side][index])}, "
                        f"{labels[1 - side]} {show(other[2][index])}")
        now = []
        for side, record in enumerate((base, work)):
            now.append(record[2] if record[0] == "cycle" and record[1] == cycle else {})
        for index in sorted(set(now[0]) | set(now[1])):
            values = [now[side].get(index, state[side][index]) for side in (0, 1)]
            if values[0] != values[1]:
                return (f"cycle {cycle}, port {names[index]}: {labels[0]} {show(values[0])}, "
                        f"{labels[1]} {show(values[1])}")
        raise TraceError(f"cycle {cycle}: traces differ in form but not in value")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("base")
    parser.add_argument("work")
    parser.add_argument("--labels", default="base,work", help="names of the two sides")
    args = parser.parse_args()
    labels = args.labels.split(",")
    try:
        result = compare(args.base, args.work, labels)
    except TraceError as error:
        print(f"trace unusable: {error}")
        return 1
    print(result)
    return 0 if result.startswith("same ") else 1


if __name__ == "__main__":
    sys.exit(main())
