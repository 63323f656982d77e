#!/usr/bin/env python3
"""Run the rows of the mutation table against their tests.

Each row is a deliberate test bug. It is applied to a copy of rtl/ in the
build folder, never to the product, and its test is run on that copy. A row
counts as killed only when the mutated design builds and its test fails. A
build error or a wall-clock time-out is not a kill. The test must pass on the
unmutated design first, or the row cannot be judged and the run fails. A row
whose status says it is equivalent names its proof instead of a test, and the
proof is run through make mutant-equiv.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402


def read_rows(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "unit", "file", "line", "kind", "operator", "old", "new",
                                  "test", "status"], fields)))
    return rows


def make_tree(folder, row):
    """A copy of rtl/ with the row's line replaced; dv/ and tools/ are links."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    for name in ("dv", "tools"):
        os.symlink(os.path.join(ROOT, name), os.path.join(folder, name))
    if row is None:
        return True, ""
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return False, "line gone"
    target = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    lines[target] = lines[target].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True, ""


def run_in(folder, test, build, timeout):
    """Returns (built, passed, reason)."""
    cmd = run_tests.command(test)
    cmd[0] = os.path.join(folder, "tools", "sim.sh")
    elab = subprocess.run(cmd + ["--elab-only"], cwd=folder, capture_output=True, text=True,
                          timeout=timeout)
    if elab.returncode != 0:
        return False, False, "does not build"
    os.makedirs(build, exist_ok=True)
    log_path = os.path.join(build, test["name"] + ".log")
    try:
        with open(log_path, "w") as log:
            code = subprocess.run(cmd, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return True, False, "wall-clock time-out"
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed, _, _ = run_tests.judge(test, code, text)
    return True, passed, "" if passed else "test failed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--units", default="", help="comma-separated units whose rows run")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)

    units = set(u for u in args.units.split(",") if u)
    every = read_rows(args.table)
    rows = [r for r in every if not units or r["unit"] in units]
    skipped = [r["id"] for r in every if r not in rows]
    print(f"rows of other units, not run: {' '.join(skipped) or 'none'}")
    proved = [r for r in rows if r["status"].startswith("equivalent")]
    rows = [r for r in rows if not r["status"].startswith("equivalent")]
    tests = {t["name"]: t for t in run_tests.read_tests(os.path.join(ROOT, "dv", "tests", "tests.list"))}
    missing = sorted(set(r["test"] for r in rows) - set(tests))
    if missing:
        print("tests not in the test list: " + " ".join(missing))
        return 1

    base = os.path.join(args.build, "base")
    make_tree(base, None)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {name: pool.submit(run_in, base, tests[name], os.path.join(base, "log"), args.timeout)
                for name in sorted(set(r["test"] for r in rows))}
        for name, job in jobs.items():
            built, passed, reason = job.result()
            if not passed:
                print(f"BASE  {name}: {reason} without a mutant, so its rows cannot be judged")
                bad += 1
    if bad:
        print(f"0 killed, {len(rows)} not judged")
        return 1

    def one(row):
        folder = os.path.join(args.build, row["id"])
        ok, reason = make_tree(folder, row)
        if not ok:
            return row, False, False, reason
        built, passed, reason = run_in(folder, tests[row["test"]], os.path.join(folder, "log"),
                                       args.timeout)
        return row, built, passed, reason

    def prove(row):
        cmd = ["make", "--no-print-directory", "-C", ROOT, "mutant-equiv", "ROW=" + row["id"],
               "MUTANT_TABLE=" + os.path.abspath(args.table), "EQUIV_BUILD=" + os.path.join(args.build, "equiv")]
        done = subprocess.run(cmd, capture_output=True, text=True)
        return row, done.returncode == 0, (done.stdout + done.stderr).strip().splitlines()

    killed = survived = broken = equivalent = waived_count = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, ok, lines in pool.map(prove, proved):
            summary = lines[-1] if lines else "no output"
            if ok:
                equivalent += 1
                print(f"PROVED   {row['id']} {row['unit']}: {summary}")
            else:
                broken += 1
                print(f"NOT PROVED {row['id']} {row['unit']}: {summary}")
        for row, built, passed, reason in pool.map(one, rows):
            waived = row["status"].startswith("waived")
            if built and not passed and reason == "test failed":
                killed += 1
                print(f"KILLED   {row['id']} {row['unit']} by {row['test']}")
            elif built and passed:
                if waived:
                    waived_count += 1
                    print(f"WAIVED   {row['id']} {row['unit']}: {row['status']}")
                else:
                    survived += 1
                    print(f"SURVIVED {row['id']} {row['unit']} {row['file']}:{row['line']} ({row['test']})")
            else:
                broken += 1
                print(f"NOT RUN  {row['id']} {row['unit']}: {reason}")
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, {waived_count} waived, "
          f"{survived} survived, {broken} not run or not proved")
    return 0 if survived == 0 and broken == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
