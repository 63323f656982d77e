#!/usr/bin/env python3
"""Record the RTL files of a block with the SHA-256 that synthesis read."""

import json
import os
import re
import subprocess
import sys

MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)


def main(findings, run_record, root, out):
    root = os.path.realpath(root)

    # MODULES IN USE
    # The reference run elaborates the block from the same flow variables as
    # its synthesis, and its findings name every module of the hierarchy
    # (macros included) and every file read.
    modules = set()
    read = []
    with open(findings) as handle:
        for line in handle:
            kind, _, rest = line.rstrip("\n").partition(" ")
            if kind == "module":
                modules.add(rest)
            elif kind == "file":
                read.append(os.path.realpath(rest))
    if not modules:
        sys.exit(f"{findings}: no module in use")
    text = {}
    for path in read:
        if path.startswith(root + os.sep):
            with open(path) as handle:
                text[path] = handle.read()

    owners = {}
    for path, body in text.items():
        for name in MODULE.findall(body):
            owners.setdefault(name, []).append(path)
    files = set()
    for name in sorted(modules):
        paths = owners.get(name, [])
        if len(paths) != 1:
            sys.exit(f"module {name} is declared in {len(paths)} files of the repository")
        files.add(paths[0])

    # INCLUDES
    by_name = {os.path.basename(path): path for path in text}
    pending = sorted(files)
    while pending:
        for name in INCLUDE.findall(text[pending.pop()]):
            path = by_name.get(os.path.basename(name))
            if path is None:
                sys.exit(f"include {name} is not among the files read")
            if path not in files:
                files.add(path)
                pending.append(path)

    # SUMS AS READ BY SYNTHESIS
    # The run record lists at most 64 inputs, so a design with more files
    # fails here rather than be recorded from a second read.
    with open(run_record) as handle:
        record = json.load(handle)
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        sys.exit(f"{run_record}: synthesis did not pass")
    sums = {os.path.realpath(entry["path"]): entry["sha256"]
            for entry in record["inputs"] if os.path.isabs(entry.get("path", ""))
            and "sha256" in entry}
    missing = [path for path in files if path not in sums]
    if missing:
        sys.exit(f"{run_record}: no sum for {', '.join(sorted(missing))}")

    names = sorted(os.path.relpath(path, root) for path in files)
    commit = subprocess.run(["git", "-C", root, "rev-parse", "--short", "HEAD"],
                            check=True, capture_output=True, text=True).stdout.strip()
    edited = subprocess.run(["git", "-C", root, "status", "--porcelain", "--"] + names,
                            check=True, capture_output=True, text=True).stdout.strip()
    with open(out, "w") as handle:
        handle.write(f"commit {commit}{'+edits' if edited else ''}\n")
        for name in names:
            handle.write(f"{sums[os.path.join(root, name)]}  {name}\n")


if __name__ == "__main__":
    if len(sys.argv) != 5:
        sys.exit("usage: block_rtl.py FINDINGS RUN_RECORD ROOT OUT")
    main(*sys.argv[1:])
