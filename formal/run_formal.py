#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import known_entry, read_known  # noqa: E402

# (sby file, task or None, bounded). A bounded run that passes has only
# checked its depth, so it counts as undecided like a time-out.
PROOFS = [
    ("sq_fwd", None, False),
    ("sq_drain", "g1", False),
    ("sq_drain", "g2", False),
    ("sq_drain", "g3", False),
    ("sq_drain", "g4", False),
    ("sq_drain", "g5", False),
    ("sq_drain", "g6", False),
    ("sq_drain", "g7", False),
    ("sq_drain", "g8", False),
    ("sq_drain", "cover", False),
    ("lq_alloc", "noloss", False),
    ("lq_alloc", "bound", False),
    ("miss", "mshr", False),
    ("miss", "cover", False),
    ("secded", "prove", False),
    ("secded", "cover", False),
]


def run(build, name, task, bounded):
    job = name if task is None else f"{name}_{task}"
    workdir = build / job
    cmd = ["sby", "-f", "-d", str(workdir), str(HERE / f"{name}.sby")]
    if task is not None:
        cmd.append(task)
    start = time.monotonic()
    with open(build / f"{job}.log", "w") as log:
        proc = subprocess.run(cmd, cwd=HERE, stdout=log, stderr=subprocess.STDOUT, check=False)
    seconds = time.monotonic() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if proc.returncode != 0 and status == "PASS":
        status = "ERROR"
    if bounded and status == "PASS":
        status = "BOUNDED"
    return job, status, seconds


def main():
    parser = argparse.ArgumentParser(
        description="Run the proofs in parallel; fail on any proof that does not pass and is not a known issue.")
    parser.add_argument("--build", required=True)
    parser.add_argument("-j", "--jobs", type=int, default=4)
    parser.add_argument("--filter", default="")
    parser.add_argument("--known", default=str(ROOT / "dv" / "tests" / "known_issues.txt"))
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    proofs = [p for p in PROOFS if args.filter in (p[0] if p[1] is None else f"{p[0]}_{p[1]}")]
    if not proofs:
        print("no proof matches the filter")
        print("0 passed, 1 failed")
        return 1

    known = read_known(args.known)
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, build, name, task, bounded) for name, task, bounded in proofs]
        for future in concurrent.futures.as_completed(futures):
            job, status, seconds = future.result()
            line = f"{job:20s} {status:8s} {seconds:7.1f} s"
            entry = known_entry("proof", job)
            if status == "PASS":
                passed += 1
                if entry in known:
                    line += " (listed as a known issue; the entry can go)"
            elif entry in known and status in ("TIMEOUT", "UNKNOWN", "BOUNDED"):
                # A listed entry excuses an undecided proof only, never a
                # counterexample or a run that failed to start.
                known_failed += 1
                line = f"KNOWN {line}: {known[entry]}"
            else:
                failed += 1
                line += f" (log {build / (job + '.log')})"
            print(line, flush=True)
    print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
