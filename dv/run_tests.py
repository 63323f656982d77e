#!/usr/bin/env python3
"""Run the simulation tests of dv/tests/tests.list and report one line per test."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DEFAULT_FILELISTS = ["rtl/lvl_top.f", "dv/chk/chk.f", "dv/tb/tb.f"]
DEFAULT_TOP = "tb"


def read_table(path):
    """Lines without comments, split into words."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if line:
                rows.append((number, line.split()))
    return rows


def read_tests(path):
    tests = []
    names = set()
    for number, words in read_table(path):
        if len(words) < 5:
            sys.exit(f"{path}:{number}: need name, parameters, seed, file lists and top")
        name, params, seed, filelists, top = words[:5]
        if name in names:
            sys.exit(f"{path}:{number}: test {name} listed twice")
        names.add(name)
        tests.append({
            "name": name,
            "params": [] if params == "-" else params.split(","),
            "seed": int(seed),
            "filelists": DEFAULT_FILELISTS if filelists == "-" else filelists.split(","),
            "top": DEFAULT_TOP if top == "-" else top,
            "extra": words[5:],
        })
    return tests


def known_entry(kind, name):
    """Entry of the known issues for a test, a proof of formal/run_formal.py or a
    cover point of dv/cov/run_cov.py."""
    return {"test": "", "proof": "formal_", "cover": "cover_"}[kind] + name


def read_known(path):
    known = {}
    if os.path.exists(path):
        for _, words in read_table(path):
            known[words[0]] = " ".join(words[1:]) or "no reason given"
    return known


def build_key(test):
    """Rows with the same key run the same compiled design. A row with simulator options
    gets a build of its own, because an option such as a random start state can depend on
    the seed."""
    options = tuple(w for w in test["extra"] if w.startswith("--"))
    return (test["top"], tuple(test["filelists"]), tuple(sorted(test["params"])),
            options, test["name"] if options else "")


def build_name(key):
    top, filelists, params, _, own = key
    words = [top] + [p.replace("=", "").replace("_ENTRIES", "").lower() for p in params]
    if filelists != tuple(DEFAULT_FILELISTS):
        words.append(os.path.splitext(os.path.basename(filelists[-1]))[0])
    return "_".join(words + ([own] if own else []))


def command(test):
    cmd = [os.path.join(ROOT, "tools", "sim.sh")]
    for filelist in test["filelists"]:
        cmd += ["-f", filelist]
    cmd += ["--top", test["top"], "--seed", str(test["seed"])]
    if test.get("build_dir"):
        cmd += ["--build-dir", test["build_dir"]]
    for param in test["params"]:
        cmd += ["-G", param]
    for word in test["extra"]:
        if word.startswith("--"):
            option, _, value = word.partition("=")
            cmd += [option] + ([value] if value else [])
        else:
            cmd.append(word)
    cmd.append(f"+seed={test['seed']}")
    return cmd


def run(test, build, timeout):
    """Run one test; returns (passed, ran, reason, targets, processor seconds)."""
    log_path = os.path.join(build, test["name"] + ".log")
    missing = [f for f in test["filelists"] if not os.path.exists(os.path.join(ROOT, f))]
    if missing:
        return False, False, "missing file list " + " ".join(missing), [], 0.0
    start = time.time()
    cmd = command(test)
    with open(log_path, "w") as log:
        log.write(" ".join(cmd) + "\n")
        log.flush()
        try:
            proc = subprocess.Popen(cmd, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                    start_new_session=True)
        except OSError as error:
            return False, False, f"cannot run the simulator: {error}", [], 0.0
        # wait4 gives the processor time, which on a loaded machine says more than the wall time
        timer = threading.Timer(timeout, os.killpg, (proc.pid, signal.SIGKILL))
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        code = proc.returncode
        seconds = usage.ru_utime + usage.ru_stime
        if time.time() - start >= timeout:
            return False, True, f"timed out after {timeout} s", [], seconds
    with open(log_path, errors="replace") as log:
        text = log.read()
    passed, reason, targets = judge(test, code, text)
    # the shell's codes for a command it cannot find or start
    return passed, code not in (126, 127), reason, targets, seconds


def judge(test, code, text):
    """Pass or fail of one finished run from its exit code and log; returns (passed, reason, targets)."""
    targets = re.findall(r"^TARGET .*$", text, re.M)
    # an assertion failure names its assertion on the next line; Verilator puts the time first
    errors = [m.group(1) + (" " + m.group(2) if m.group(2) and "Assert" in m.group(1) else "")
              for m in re.finditer(r"^(?:\[\d+\] )?((?:ERROR|FATAL|%Error|%Fatal).*)$"
                                   r"(?:\n\s*Time:.*Scope: (\S+))?", text, re.M)]
    if code != 0 or errors:
        reason = errors[0] if errors else f"simulator exit code {code}"
        return False, reason[:200], targets
    if test["top"] == DEFAULT_TOP and "TEST PASSED" not in text:
        return False, "no TEST PASSED line", targets
    if any(t.endswith("FAIL") for t in targets):
        return False, "target missed", targets
    return True, "", targets


class Results:
    """Counts of finished tests, each judged against the known issues and printed on one line."""

    def __init__(self, known):
        self.known = known
        self.passed = self.failed = self.known_failed = 0

    def add(self, name, ok, reason, timing, log, ran=True):
        """A known issue excuses a test that ran and failed, never one that could not run."""
        entry = known_entry("test", name)
        if ok:
            self.passed += 1
            note = " (listed as a known issue; the entry can go)" if entry in self.known else ""
            print(f"PASS  {name} {timing}{note}", flush=True)
        elif entry in self.known and ran:
            self.known_failed += 1
            print(f"KNOWN {name} {timing}: {self.known[entry]} [{reason}]", flush=True)
        else:
            self.failed += 1
            print(f"FAIL  {name} {timing}: {reason} (log {log})", flush=True)

    def summary(self):
        print(f"{self.known_failed} known failures")
        print(f"{self.passed} passed, {self.failed} failed")
        return 1 if self.failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests", "tests.list"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--filter", default="", help="regular expression on test names")
    args = parser.parse_args()

    every = read_tests(args.list)
    tests = [t for t in every if re.search(args.filter, t["name"])]
    known = read_known(args.known)
    others = tuple(known_entry(kind, "") for kind in ("proof", "cover"))
    for name in sorted(set(known) - {known_entry("test", t["name"]) for t in every}):
        if name.startswith(others):
            continue
        print(f"known issue {name} names no test of the list; the entry can go")
    os.makedirs(args.build, exist_ok=True)
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1

    # BUILDS
    # Each run compiles its builds afresh in its own folder, so no build outlives a change
    # of the RTL or the testbench. The last row of each build in the list, usually its
    # shortest, runs first and compiles it. The other rows wait for it and then start in
    # the order of the list, so the longest start first.
    cache = os.path.join(args.build, "builds")
    shutil.rmtree(cache, ignore_errors=True)
    groups = {}
    for test in tests:
        groups.setdefault(build_key(test), []).append(test)
    followers = {}
    unfinished = {}
    for key, rows in groups.items():
        folder = os.path.join(cache, build_name(key))
        os.makedirs(folder)
        for test in rows:
            test["build_dir"] = folder
        followers[rows[-1]["name"]] = rows[:-1]
        unfinished[folder] = len(rows)

    results = Results(known)
    started = time.time()
    busy = 0.0
    jobs = max(1, args.jobs)
    order = {test["name"]: number for number, test in enumerate(tests)}
    ready = [rows[-1] for rows in groups.values()]
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        while ready or running:
            while ready and len(running) < jobs:
                test = ready.pop(0)
                running[pool.submit(run, test, args.build, args.timeout)] = test
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                test = running.pop(future)
                ready = sorted(ready + followers.get(test["name"], []),
                               key=lambda t: (t["name"] not in followers, order[t["name"]]))
                ok, ran, reason, targets, seconds = future.result()
                busy += seconds
                # a build takes a few hundred megabytes, so it goes once its last row has run
                unfinished[test["build_dir"]] -= 1
                if not unfinished[test["build_dir"]]:
                    shutil.rmtree(test["build_dir"], ignore_errors=True)
                for line in targets:
                    print("  " + line)
                results.add(test["name"], ok, reason, f"{seconds:.0f}s",
                            os.path.join(args.build, test["name"] + ".log"), ran)
    print(f"{len(tests)} tests of {len(groups)} builds in {time.time() - started:.0f} s on "
          f"{args.jobs} jobs, {busy:.0f} processor seconds")
    return results.summary()


if __name__ == "__main__":
    sys.exit(main())
