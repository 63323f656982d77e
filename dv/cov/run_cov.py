#!/usr/bin/env python3
"""Line, branch and cover-point coverage of rtl/ over the test list, in Verilator."""

import argparse
import concurrent.futures
import os
import re
import resource
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

COVER_FILES = {
    "tb": ["dv/cov/cov.f"],
    "tb_lq": ["dv/cov/lvl_lq_cov.sv"],
    "tb_sq": ["dv/cov/lvl_sq_cov.sv"],
    "tb_miss": ["dv/cov/lvl_miss_cov.sv"],
    "tb_ram_sp": [],
    "tb_ras": ["dv/cov/lvl_ras_cov.sv"],
    "tb_sq_ecc": ["dv/cov/lvl_sq_cov.sv"],
    "tb_dcache": [],
}

# One compile of the top-level testbench takes minutes, so only the builds
# below run under coverage. Tests of other sizes run only in the simulator.
# A row that repeats an earlier row of the list with another seed alone is
# also left out, because the simulator runs every seed and such a row adds
# long runs and little coverage.
COVER_PARAMS = {
    "tb": [("THREADS=1",), ("THREADS=2",), ("THREADS=4",)],
    "tb_lq": [()],
    "tb_sq": [()],
    "tb_miss": [()],
    "tb_ram_sp": [()],
    "tb_ras": [()],
    "tb_sq_ecc": [()],
    "tb_dcache": [()],
}

VERILATOR_OPTIONS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "--x-assign", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-Wno-TIMESCALEMOD", "-Wno-UNOPTFLAT",
    "--output-split", "20000", "--output-split-cfuncs", "2000",
    "-Wno-IMPURE",
]

# Verilator inlines a task of the top-level testbench at every call, and all of them end
# up in the one coroutine of its initial block. The test selectors and the helpers that
# many tests call are marked no_inline_task to keep that function small. Verilator then
# warns (IMPURE) that it cannot order the testbench variables these tasks write. They are
# written between clock edges, as by the inlined tasks, and the tests check the results,
# so the warning is turned off.
#
# GCC's optimizer takes many minutes on a function of that size and the tests spend little
# time in it, so a generated file past HUGE_FILE bytes is compiled at -O0 and the rest at -O1. The precompiled header
# is built at -O1, which GCC refuses at -O0, so those files include the header itself. Both
# settings are private, or make would also build the precompiled header at -O0.
OPT = "-O1"
HUGE_FILE = 4 << 20

WALL_LIMIT = 10  # times the processor limit
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
COVER_PROPERTY = re.compile(r"^\s*(c_\w+)\s*:\s*cover\s+property\b")


def build_key(test):
    return (test["top"], tuple(test["filelists"]), tuple(sorted(test["params"])))


def build_name(key):
    top, _, params = key
    words = [top] + [p.replace("=", "").replace("_ENTRIES", "").lower() for p in params]
    return "_".join(words)


def newest_source():
    newest = 0.0
    for folder in ("rtl", "dv"):
        for path, _, names in os.walk(os.path.join(ROOT, folder)):
            for name in names:
                if name.endswith((".v", ".vh", ".sv", ".svh", ".f", ".vlt")):
                    newest = max(newest, os.path.getmtime(os.path.join(path, name)))
    return newest


def verilate_command(key, folder):
    top, filelists, params = key
    cmd = ["verilator"] + VERILATOR_OPTIONS + ["--top-module", top, "-Mdir", folder, "-Irtl"]
    cmd += ["-G" + p for p in params]
    for filelist in filelists:
        cmd += ["-f", filelist]
    cmd.append("dv/cov/coverage.vlt")
    for extra in COVER_FILES[top]:
        cmd += ["-f", extra] if extra.endswith(".f") else [extra]
    return cmd


def start_builds(keys, build, jobs):
    """Start one make that verilates and compiles every build older than a source, so that all
    compiles share one pool of jobs. Returns the make process (or None) and binary by key; a
    build is ready once its binary and its marker file exist."""
    binaries, rules, goals = {}, [], []
    newest = newest_source()
    for key in keys:
        name = build_name(key)
        folder = os.path.join(build, "obj", name)
        binary = os.path.join(folder, "V" + key[0])
        binaries[key] = binary
        if os.path.exists(binary + ".done") and os.path.getmtime(binary + ".done") > newest:
            continue
        log = os.path.join(build, "obj", name + ".log")
        times = os.path.join(build, "obj", name + ".time")
        verilate = " ".join(shlex.quote(w) for w in verilate_command(key, folder))
        prefix = "V" + key[0]
        cache = "OBJCACHE = ccache\\n" if shutil.which("ccache") else ""
        # a rule per build: verilate, set the optimization of each file, compile the binary
        # with the huge files first, because they are the longest compiles
        rules.append(f"""{name}:
\t@rm -rf {folder} {times}; ( cd {ROOT} && /usr/bin/time -f 'verilate %e %U %S' -a -o {times} {verilate} ) > {log} 2>&1
\t@cd {folder} && {{ printf 'OPT_FAST = {OPT}\\nOPT_SLOW = -O0\\nOPT_GLOBAL = {OPT}\\n{cache}'; \\
\t  for f in $$(find . -maxdepth 1 -name '*.cpp' -size +{HUGE_FILE // 1024}k); do \\
\t  o=$$(basename $$f .cpp).o; echo "$$o: private OPT_FAST = -O0"; \\
\t  echo "$$o: private VK_PCH_I_FAST = -include {prefix}__pch.h"; \\
\t  echo "huge: $$o"; done; \\
\t  echo ".PHONY: huge"; echo "huge:"; }} > opt.mk
\t+@/usr/bin/time -f 'compile %e %U %S' -a -o {times} $(MAKE) -C {folder} -f {prefix}.mk -f opt.mk huge {prefix} >> {log} 2>&1
\t@touch {binary}.done
""")
        goals.append(name)
    if not goals:
        return None, binaries
    makefile = os.path.join(build, "obj", "builds.mk")
    with open(makefile, "w") as out:
        out.write(f".PHONY: all {' '.join(goals)}\nall: {' '.join(goals)}\n\n" + "\n".join(rules))
    return subprocess.Popen(["make", "-k", "-j", str(jobs), "-f", makefile], cwd=ROOT), binaries


def run_one(test, binary, build, timeout):
    name = test["name"]
    log_path = os.path.join(build, "run", name + ".log")
    data_path = os.path.join(build, "run", name + ".dat")
    # Verilator stops at the first failed assertion and then writes no coverage, so a
    # known failure would count nothing. The run goes on past 100 errors, and the
    # first error still fails the test.
    cmd = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data_path}",
           "+verilator+error+limit+100", f"+seed={test['seed']}"]
    for word in test["extra"]:
        if word.startswith("--random-init"):
            cmd.append("+verilator+rand+reset+2")
        elif not word.startswith("--"):
            cmd.append(word)
    # The limit is on processor time, which a loaded machine does not stretch. The wall-clock
    # limit only catches a run that stops using the processor.
    def limit():
        resource.setrlimit(resource.RLIMIT_CPU, (timeout, timeout + 5))

    start = time.time()
    with open(log_path, "w") as log:
        log.write(" ".join(cmd) + "\n")
        log.flush()
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, preexec_fn=limit)
        timer = threading.Timer(WALL_LIMIT * timeout, proc.kill)
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        code = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    if cpu >= timeout:
        return False, f"stopped after {timeout} processor seconds", time.time() - start, cpu
    if time.time() - start >= WALL_LIMIT * timeout:
        return False, f"stopped after {WALL_LIMIT * timeout} s", time.time() - start, cpu
    with open(log_path, errors="replace") as log:
        passed, reason, _ = run_tests.judge(test, code, log.read())
    if not passed:
        return False, reason, time.time() - start, cpu
    if not os.path.exists(data_path):
        return False, "no coverage data written", time.time() - start, cpu
    return True, "", time.time() - start, cpu


def read_points(path):
    """Coverage points of a Verilator data file as (fields, count)."""
    points = []
    with open(path, errors="replace") as handle:
        for text in handle:
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
            points.append((fields, int(match.group(2))))
    return points


def line_set(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def function_lines(path, name):
    """Lines from the header of a Verilog function to its endfunction."""
    first = None
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, 1):
            if first is None and re.match(rf"\s*function\b.*\b{name}\b", text):
                first = number
            elif first is not None and re.match(r"\s*endfunction\b", text):
                return set(range(first, number + 1))
    sys.exit(f"exclusions: no function {name} in {path}")


def read_exclusions(path):
    """Excluded lines by file; every line of the file names its reason. Lines are a number,
    a range or function:NAME, which stays right when the file's lines move."""
    excluded = {}
    for number, words in run_tests.read_table(path):
        if len(words) < 3:
            sys.exit(f"{path}:{number}: need file, lines and a reason")
        if words[1].startswith("function:"):
            lines = function_lines(words[0], words[1].split(":", 1)[1])
        else:
            low, _, high = words[1].partition("-")
            lines = set(range(int(low), int(high or low) + 1))
        excluded.setdefault(words[0], set()).update(lines)
    return excluded


def summarize(points, excluded):
    """Per file: lines hit and total, branches hit and total. The counts of one point are
    summed over builds and instances first, so a point is hit when any build ran it. A line
    is hit when every block or branch arm that spans it has run, as verilator_coverage
    annotates it."""
    merged = {}
    for fields, count in points:
        path = fields.get("f", "")
        if not path.startswith("rtl/") or fields.get("t") not in ("line", "branch"):
            continue
        first = int(fields.get("l", "0"))
        if first in excluded.get(path, set()):
            continue
        key = (path, first, fields.get("n"), fields["t"], fields.get("o"), fields.get("S"))
        merged[key] = merged.get(key, 0) + count
    lines = {}
    per_file = {}
    for (path, first, _, kind, _, span), count in merged.items():
        for line in line_set(span, first) - excluded.get(path, set()):
            lines[(path, line)] = lines.get((path, line), True) and count > 0
        if kind == "branch":
            lh, lt, bh, bt = per_file.get(path, (0, 0, 0, 0))
            per_file[path] = (lh, lt, bh + (count > 0), bt + 1)
    for (path, _), hit in lines.items():
        lh, lt, bh, bt = per_file.get(path, (0, 0, 0, 0))
        per_file[path] = (lh + hit, lt + 1, bh, bt)
    return per_file


def cover_points(points):
    """Every cover property of dv/cov/ with its count summed over builds and instances."""
    declared = {}
    for name in sorted(os.listdir(os.path.join(ROOT, "dv", "cov"))):
        if name.endswith(".sv"):
            with open(os.path.join(ROOT, "dv", "cov", name)) as handle:
                for number, text in enumerate(handle, 1):
                    match = COVER_PROPERTY.match(text)
                    if match:
                        declared[("dv/cov/" + name, number)] = match.group(1)
    # A point is found by its file and label, so a model built before the lines of its cover
    # file moved still counts; a point whose meaning changes gets a new label.
    by_label = {(key[0], label): key for key, label in declared.items()}
    if len(by_label) != len(declared):
        sys.exit("a cover label is used twice in one file of dv/cov/")
    counts = {key: 0 for key in declared}
    for fields, count in points:
        key = by_label.get((fields.get("f", ""), fields.get("o", "")))
        if fields.get("t") == "user" and key:
            counts[key] += count
    return declared, counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.list"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "cov", "exclusions.txt"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "cov"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=600, help="processor seconds per test")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    parser.add_argument("--builds", default="", help="regular expression on build names")
    parser.add_argument("--keep", action="store_true",
                        help="keep the data of earlier runs in the build folder and merge it with this run's")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    for folder in ("obj", "run"):
        os.makedirs(os.path.join(build, folder), exist_ok=True)
    if not args.keep:
        for old in os.listdir(os.path.join(build, "run")):
            os.remove(os.path.join(build, "run", old))

    known = run_tests.read_known(args.known)
    tests, skipped, reseeded = [], [], []
    runs = set()
    for test in run_tests.read_tests(args.list):
        if not re.search(args.filter, test["name"]):
            continue
        allowed = COVER_PARAMS.get(test["top"], [])
        if tuple(sorted(test["params"])) not in allowed or not re.search(args.builds, build_name(build_key(test))):
            skipped.append(test["name"])
        elif build_key(test) + tuple(test["extra"]) in runs:
            reseeded.append(test["name"])
        else:
            runs.add(build_key(test) + tuple(test["extra"]))
            tests.append(test)
    print(f"not run under coverage (no RTL, or a size without a coverage build): {' '.join(skipped) or 'none'}")
    print(f"not run under coverage (an earlier row differs only in its seed): {' '.join(reseeded) or 'none'}")
    if not tests:
        print("no test selected")
        return 1

    started = time.time()
    # top-level builds first, because they are the longest compiles, then the
    # order of the list, which starts with its longest tests
    keys = list(dict.fromkeys(build_key(t) for t in tests))
    keys.sort(key=lambda key: key[0] != "tb")
    make, binaries = start_builds(keys, build, args.jobs)
    waiting = {key: [t for t in tests if build_key(t) == key] for key in keys}
    results = run_tests.Results(known)
    run_cpu = 0.0
    compiled = None

    # Tests of a build start as soon as it is ready, while the other builds compile.
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        while waiting or futures:
            make_done = make is None or make.poll() is not None
            for key in list(waiting):
                if os.path.exists(binaries[key] + ".done"):
                    print(f"BUILD {build_name(key)} ready at {time.time() - started:.0f} s", flush=True)
                    for test in waiting.pop(key):
                        futures[pool.submit(run_one, test, binaries[key], build, args.timeout)] = test
                elif make_done:
                    print(f"FAIL  build {build_name(key)} (log {os.path.join(build, 'obj', build_name(key))}.log)")
                    results.failed += len(waiting.pop(key))
            if make_done and compiled is None:
                compiled = time.time()
            if not futures:
                time.sleep(5)
                continue
            done, _ = concurrent.futures.wait(list(futures), timeout=5,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                test = futures.pop(future)
                ok, reason, seconds, cpu = future.result()
                run_cpu += cpu
                results.add(test["name"], ok, reason, f"{seconds:.0f}s, {cpu:.0f} processor seconds",
                            os.path.join(build, "run", test["name"] + ".log"))

    data = sorted(os.path.join(build, "run", f) for f in os.listdir(os.path.join(build, "run"))
                  if f.endswith(".dat"))
    merged = os.path.join(build, "merged.dat")
    if not data or subprocess.call(["verilator_coverage", "--write", merged] + data, cwd=ROOT) != 0:
        print("no coverage data to merge")
        results.failed += 1
        return results.summary()
    annotate = os.path.join(build, "annotated")
    subprocess.call(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged], cwd=ROOT,
                    stdout=subprocess.DEVNULL)

    points = read_points(merged)
    per_file = summarize(points, read_exclusions(args.exclusions))
    report = os.path.join(build, "coverage.txt")
    with open(report, "w") as out:
        out.write(f"{'file':32} {'lines':>13} {'branches':>13}\n")
        for path in sorted(per_file):
            lh, lt, bh, bt = per_file[path]
            out.write(f"{path:32} {lh:6}/{lt:<6} {bh:6}/{bt:<6}\n")
    line_hit = sum(v[0] for v in per_file.values())
    line_total = sum(v[1] for v in per_file.values())
    branch_hit = sum(v[2] for v in per_file.values())
    branch_total = sum(v[3] for v in per_file.values())
    line_pct = 100.0 * line_hit / max(1, line_total)
    branch_pct = 100.0 * branch_hit / max(1, branch_total)

    declared, counts = cover_points(points)
    missed = [f"{declared[k]} ({k[0]}:{k[1]})" for k in sorted(declared) if counts[k] == 0]
    with open(report, "a") as out:
        out.write("\ncover point                           count\n")
        for key in sorted(declared):
            out.write(f"{declared[key]:36} {counts[key]:>8}\n")

    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(tests)} tests and {len(keys)} builds in {time.time() - started:.0f} s "
          f"(builds ready at {compiled - started:.0f} s) on {args.jobs} jobs; report {report}")
    print(f"processor seconds: {usage.ru_utime + usage.ru_stime - run_cpu:.0f} compiling and merging, "
          f"{run_cpu:.0f} running")
    print(f"TARGET line coverage of rtl/ {line_pct:.1f}% ({line_hit}/{line_total}), target {LINE_TARGET}% "
          f"{'PASS' if line_pct >= LINE_TARGET else 'FAIL'}")
    print(f"TARGET branch coverage of rtl/ {branch_pct:.1f}% ({branch_hit}/{branch_total}), target {BRANCH_TARGET}% "
          f"{'PASS' if branch_pct >= BRANCH_TARGET else 'FAIL'}")
    # A point that is never hit fails the run unless the known issues list it as
    # cover_<point> with its reason.
    missed_known = [name for name in missed if run_tests.known_entry("cover", name.split()[0]) in known]
    missed_new = [name for name in missed if name not in missed_known]
    print(f"TARGET cover points hit {len(declared) - len(missed)}/{len(declared)} "
          f"{'PASS' if not missed_new and declared else 'FAIL'}")
    for name in missed_new:
        print(f"  never hit: {name}")
    for name in missed_known:
        results.known_failed += 1
        print(f"KNOWN cover point {name} never hit: {known[run_tests.known_entry('cover', name.split()[0])]}")
    goals = [line_pct >= LINE_TARGET, branch_pct >= BRANCH_TARGET, not missed_new and bool(declared)]
    results.passed += sum(goals)
    results.failed += goals.count(False)
    return results.summary()


if __name__ == "__main__":
    sys.exit(main())
