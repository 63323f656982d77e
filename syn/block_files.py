#!/usr/bin/env python3
"""Print the files of a file list that hold a module and every module below it."""

import os
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\w+)", re.M)
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)


def main(filelist, top):
    root = os.path.dirname(os.path.dirname(os.path.abspath(filelist)))
    with open(filelist) as handle:
        names = [line.strip() for line in handle
                 if line.strip() and not line.startswith(("+", "#", "-"))]

    # MODULES AND THEIR BODIES
    owner = {}
    body = {}
    for name in names:
        path = os.path.join(root, name)
        with open(path) as handle:
            text = COMMENT.sub("", handle.read())
        for module in MODULE.findall(text):
            if module in owner:
                sys.exit(f"module {module} is declared in {owner[module]} and {path}")
            owner[module] = path
            body[module] = text
    if top not in owner:
        sys.exit(f"module {top} is in no file of {filelist}")

    # INSTANCES
    # A module name followed by a parameter list or an instance name and its
    # port list is an instance. A name missed here fails the synthesis that
    # reads the list, so a short list never passes unnoticed.
    instance = re.compile(r"\b(" + "|".join(sorted(owner, key=len, reverse=True))
                          + r")\s*(?:#\s*\(|\w+\s*(?:\[[^\]]*\]\s*)?\()")
    files = {owner[top]}
    pending = [top]
    seen = {top}
    while pending:
        for module in instance.findall(body[pending.pop()]):
            if module not in seen:
                seen.add(module)
                files.add(owner[module])
                pending.append(module)
    print(" ".join(path for path in (os.path.join(root, n) for n in names) if path in files))


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: block_files.py FILELIST TOP")
    main(sys.argv[1], sys.argv[2])
