#!/usr/bin/env python3
"""Print one line of layout figures per block and fail on any miss."""

import hashlib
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
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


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


def read_rtl_record(path):
    """Give the commit of the layout and the recorded files that differ now."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    match = re.match(r"commit (\S+)$", lines[0]) if lines else None
    if not match or len(lines) < 2:
        raise ValueError(f"{path}: no commit or no file")
    changed = []
    for number, line in enumerate(lines[1:], 2):
        entry = re.match(r"([0-9a-f]{64})  (\S+)$", line)
        if not entry:
            raise ValueError(f"{path}:{number}: unparsed line: {line}")
        try:
            with open(os.path.join(ROOT, entry[2]), "rb") as handle:
                same = hashlib.sha256(handle.read()).hexdigest() == entry[1]
        except FileNotFoundError:
            same = False
        if not same:
            changed.append(entry[2])
    return match[1], changed


def main(folders):
    header = ["block", "size", "cells", "area um2"]
    header += [f"{check} {corner} ps" for corner in CORNERS for check in ("setup", "hold")]
    header += ["drc", "unrouted", "equivalence", "laid out at", "rtl", "result"]
    rows = [header]
    notes = []
    failed = 0
    for folder in folders:
        name = os.path.basename(os.path.normpath(folder))
        try:
            figures = read_figures(os.path.join(folder, "figures.txt"))
            equivalence = read_equivalence(os.path.join(folder, "eq", "result.txt"))
            commit, changed = read_rtl_record(os.path.join(folder, "rtl.sha256"))
        except (OSError, ValueError) as error:
            notes.append(f"{name}: missing or unreadable report: {error}")
            failed += 1
            continue
        slacks = [figures[f"{check} {corner}"] for corner in CORNERS for check in ("setup", "hold")]
        passed = (min(slacks) >= 0 and figures["drc"] == 0 and figures["unrouted"] == 0
                  and equivalence.startswith("equivalent") and not changed)
        if changed:
            notes.append(f"{name}: RTL changed since the layout: {', '.join(changed)}")
        failed += not passed
        row = [figures["block"], figures["size"], str(figures["cells"]), f"{figures['area']:.1f}"]
        row += [f"{slack:.1f}" for slack in slacks]
        row += [str(figures["drc"]), str(figures["unrouted"]), equivalence, commit]
        row.append("changed" if changed else "same")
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
