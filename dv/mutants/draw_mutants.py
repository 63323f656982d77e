#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutation table.

Lines are drawn once with shuf from a fixed random source, per unit, and each
drawn line gets the first fault from the operator list that applies to it.
Rows are only ever appended: a line already in the table is never drawn again.
These are deliberate test bugs, applied to a copy of the RTL by run_mutants.py.
"""
import argparse
import os
import re
import hashlib
import subprocess
import sys
import tempfile

# unit: (files, share of the 30 rows)
UNITS = {
    "alloc": (["rtl/lvl_alloc.v", "rtl/lvl_share_ctrl.v"], 2),
    "pipes": (["rtl/lvl_ld_pipe.v", "rtl/lvl_ld_pipe_access.v", "rtl/lvl_ld_pipe_ls3.v",
               "rtl/lvl_ld_pipe_ls3_status.v", "rtl/lvl_ld_decode.v", "rtl/lvl_st_pipe.v", "rtl/lvl_misalign.v"], 4),
    "core_if": (["rtl/lvl_core_if.v"], 1),
    "dtlb": (["rtl/lvl_dtlb.v", "rtl/lvl_dtlb_match.v", "rtl/lvl_dtlb_mq.v"], 3),
    "lq": (["rtl/lvl_lq.v", "rtl/lvl_lq_entry.v", "rtl/lvl_lq_age.v", "rtl/lvl_lq_pick.v",
           "rtl/lvl_lq_requests.v"], 4),
    "sq": (["rtl/lvl_sq.v", "rtl/lvl_sq_ptr.v", "rtl/lvl_sq_report.v", "rtl/lvl_sq_fwd.v",
            "rtl/lvl_sq_pick.v", "rtl/lvl_sq_drain.v", "rtl/lvl_sq_group.v",
            "rtl/lvl_sq_lookup.v", "rtl/lvl_sq_read.v"], 4),
    "mdp": (["rtl/lvl_mdp.v"], 1),
    "dcache": (["rtl/lvl_dcache.v", "rtl/lvl_dcache_state.v", "rtl/lvl_bank_arb.v", "rtl/lvl_dcache_data.v",
                "rtl/lvl_dcache_tags.v", "rtl/lvl_secded.v"], 3),
    "miss": (["rtl/lvl_miss.v", "rtl/lvl_miss_mshr.v", "rtl/lvl_miss_cam.v", "rtl/lvl_miss_pipe.v",
              "rtl/lvl_miss_victim.v", "rtl/lvl_miss_fill.v", "rtl/lvl_miss_wb.v", "rtl/lvl_miss_probe.v",
              "rtl/lvl_miss_chan.v", "rtl/lvl_miss_event.v"], 5),
    "amo": (["rtl/lvl_amo.v", "rtl/lvl_amo_alu.v"], 2),
    "csr": (["rtl/lvl_csr.v"], 1),
    "pf": (["rtl/lvl_pf.v", "rtl/lvl_pf_queue.v"], 2),
    "ras": (["rtl/lvl_ras.v", "rtl/lvl_ras_queue.v", "rtl/lvl_ras_history.v", "rtl/lvl_ras_event.v"], 2),
}

# (name, pattern, replacement), tried in order
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=\w|\)) \+ (?=\w|\()", " - "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
]

CONTROL_WORDS = re.compile(r"\bif\b|\bcase\b|valid|ready|state|ptr|head|tail|wait|full|empty|gnt|req|kill|flush|squash|lock|hit|miss", re.I)
SKIP = re.compile(r"^\s*(//|`|input|output|wire|reg|localparam|parameter|module|endmodule|integer|genvar|end|begin|else\s*$|\)|\(|assert|cover|/\*|\*|for\s*\()")


def changed_lines(path, since):
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path],
                          capture_output=True, text=True, check=True).stdout
    if not diff and subprocess.run(["git", "ls-files", "--error-unmatch", path],
                                   capture_output=True).returncode != 0:
        with open(path) as handle:
            return set(range(1, sum(1 for _ in handle) + 1))
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        lines.update(range(start, start + count))
    return lines


def candidates(path):
    out = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body = text.split("//")[0].rstrip()
            if not body or SKIP.match(body):
                continue
            if "=" not in body and "if" not in body and "?" not in body:
                continue
            for name, pattern, replacement in OPERATORS:
                if re.search(pattern, body):
                    out.append((number, text.rstrip("\n"), name, pattern, replacement))
                    break
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default="laval-lsu-mutants")
    parser.add_argument("--unit", action="append", default=[],
                        help="draw only for this unit (repeat); with --count, a top-up for rows whose line is gone")
    parser.add_argument("--count", type=int, default=0, help="rows per unit named by --unit")
    parser.add_argument("--kind", choices=["control", "data"],
                        help="with --count, draw lines of this kind only, to replace a row of that kind")
    parser.add_argument("--since", help="draw only lines added or changed after this commit")
    args = parser.parse_args()
    # shuf reads its randomness from a fixed byte stream, so the draw repeats
    source = tempfile.NamedTemporaryFile(delete=False)
    for block in range(4096):
        source.write(hashlib.sha256(f"{args.seed}:{block}".encode()).digest())
    source.close()
    args.seed_file = source.name
    taken = set()
    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                rows.append(fields)
                taken.add((fields[2], fields[3]))
    next_id = max([int(r[0][1:]) for r in rows] + [0]) + 1
    added = []
    for unit, (files, share) in UNITS.items():
        if args.unit:
            if unit not in args.unit:
                continue
            share = args.count or share
        pool = []
        for path in files:
            if os.path.exists(path):
                fresh = changed_lines(path, args.since) if args.since else None
                pool += [(path,) + c for c in candidates(path)
                         if (path, str(c[0])) not in taken and (fresh is None or c[0] in fresh)]
        if not pool:
            print(f"unit {unit}: no RTL yet, no rows drawn", file=sys.stderr)
            continue
        control = [c for c in pool if CONTROL_WORDS.search(c[2])]
        data = [c for c in pool if not CONTROL_WORDS.search(c[2])]
        want_control = (share + 1) // 2
        if args.unit and args.kind:
            want_control = share if args.kind == "control" else 0
        picks = []
        for group, count in ((control, want_control), (data, share - want_control)):
            if not group:
                continue
            listing = "\n".join(str(i) for i in range(len(group))) + "\n"
            drawn = subprocess.run(["shuf", "-n", str(count), "--random-source=" + args.seed_file],
                                   input=listing, capture_output=True, text=True, check=True).stdout.split()
            picks += [group[int(i)] for i in drawn]
        for path, number, text, name, pattern, replacement in picks:
            new_text = re.sub(pattern, replacement, text, count=1)
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            added.append([f"M{next_id:02d}", unit, path, str(number), kind, name,
                          text.strip(), new_text.strip(), "TBD", "not run"])
            next_id += 1
    with open(args.table, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the RTL.\n")
            handle.write("# id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\tstatus\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added")


if __name__ == "__main__":
    main()
