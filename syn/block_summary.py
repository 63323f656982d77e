#!/usr/bin/env python3
"""Print one line of layout figures per block and fail on any miss."""

import os
import re
import sys

CORNERS = ("WC", "BC")
LINE_FORMS = [
    (re.compile(r"block (\S+) (\S+)$"), lambda m: {"block": m[1], "size": m[2]}),
    (re.compile(r"cells (\d+)$"), lambda m: {"cells": int(m[1])}),
    (re.compile(r"area ([\d.]+)$"), lambda m: {"area": float(m[1])}),
    (re.compile(r"slack (setup|hold) (\S+) (-?[\d.]+)$"),
     lambda m: {f"{m[1]} {m[2]}": float(m[3])}),
    (re.compile(r"unrouted (\d+)$"), lambda m: {"unrouted": int(m[1])}),
    (re.compile(r"drc (\d+)$"), lambda m: {"drc": int(m[1])}),
]
EQ_RESULTS = ("equivalent", "equivalent-x", "different", "undecided", "failed")


def read_figures(path):
    figures = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            for form, take in LINE_FORMS:
                match = form.match(line)
                if match:
                    figures.update(take(match))
                    break
            else:
                raise ValueError(f"{path}:{number}: unparsed line: {line}")
    needed = ["block", "size", "cells", "area", "unrouted", "drc"]
    needed += [f"{check} {corner}" for check in ("setup", "hold") for corner in CORNERS]
    missing = [name for name in needed if name not in figures]
    if missing:
        raise ValueError(f"{path}: no figure for {', '.join(missing)}")
    return figures


def read_equivalence(path):
    with open(path) as handle:
        words = handle.read().split()
    if len(words) != 1 or words[0] not in EQ_RESULTS:
        raise ValueError(f"{path}: unparsed result: {' '.join(words)}")
    return words[0]


def main(folders):
    header = ["block", "size", "cells", "area um2"]
    header += [f"{check} {corner} ps" for corner in CORNERS for check in ("setup", "hold")]
    header += ["drc", "unrouted", "equivalence", "result"]
    rows = [header]
    notes = []
    failed = 0
    for folder in folders:
        name = os.path.basename(os.path.normpath(folder))
        try:
            figures = read_figures(os.path.join(folder, "figures.txt"))
            equivalence = read_equivalence(os.path.join(folder, "eq", "result.txt"))
        except (OSError, ValueError) as error:
            notes.append(f"{name}: missing or unreadable report: {error}")
            failed += 1
            continue
        slacks = [figures[f"{check} {corner}"] for corner in CORNERS for check in ("setup", "hold")]
        passed = (min(slacks) >= 0 and figures["drc"] == 0 and figures["unrouted"] == 0
                  and equivalence.startswith("equivalent"))
        failed += not passed
        row = [figures["block"], figures["size"], str(figures["cells"]), f"{figures['area']:.1f}"]
        row += [f"{slack:.1f}" for slack in slacks]
        row += [str(figures["drc"]), str(figures["unrouted"]), equivalence]
        row.append("pass" if passed else "FAIL")
        rows.append(row)
    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for note in notes:
        print(note)
    print(f"{len(folders) - failed} of {len(folders)} blocks pass")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: block_summary.py BLOCK_FOLDER...")
    sys.exit(main(sys.argv[1:]))
