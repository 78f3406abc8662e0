#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import signal
import subprocess
import sys
import time
from pathlib import Path


def read_table(path, min_fields, what):
    rows = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) < min_fields:
            sys.exit(f"{path}:{number}: cannot parse {what} line: {raw.strip()}")
        rows.append(fields)
    return rows


def run_one(test, args):
    name, file_list, top, plusargs = test[0], test[1], test[2], test[3:]
    work = Path(args.out) / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    if not Path(file_list).is_file():
        log.write_text(f"file list {file_list} does not exist\n")
        return name, False, f"file list {file_list} missing", 0.0
    command = args.command.format(
        name=name,
        list=file_list,
        top=top,
        seed=args.seed,
        work=work,
        plusargs=" ".join(plusargs),
    )
    start = time.monotonic()
    with open(log, "w") as output:
        output.write(f"$ {command}\n")
        output.flush()
        process = subprocess.Popen(
            ["bash", "-c", command],
            stdout=output,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, False, f"timed out after {args.timeout} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    if code != 0:
        return name, False, f"exit code {code}", elapsed
    if f"TEST PASSED {name}" not in lines:
        return name, False, f"no line 'TEST PASSED {name}'", elapsed
    if any(line.startswith("TEST FAILED") for line in lines):
        return name, False, "log holds TEST FAILED", elapsed
    return name, True, "", elapsed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="dv/tests.txt")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--out", default="build/tests")
    parser.add_argument("--command", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", help="run this test alone")
    parser.add_argument("--first", nargs="*", default=[],
                        help="start these tests first, in this order; names not in the list are passed over")
    args = parser.parse_args()

    tests = read_table(args.tests, 3, "test")
    names = [test[0] for test in tests]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"{args.tests}: tests named twice: {' '.join(duplicates)}")
    known = {row[0]: " ".join(row[1:]) for row in read_table(args.known, 2, "known failure")}
    for name in sorted(set(known) - set(names)):
        print(f"WARNING: {args.known} lists {name}, which is not a test")
    if args.only:
        tests = [test for test in tests if test[0] == args.only]
        if not tests:
            sys.exit(f"no test named {args.only} in {args.tests}")

    rank = {name: index for index, name in enumerate(args.first)}
    tests.sort(key=lambda test: rank.get(test[0], len(rank)))

    passed, failed, known_failed, fixed = [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(run_one, test, args) for test in tests]
        for job in concurrent.futures.as_completed(jobs):
            name, ok, reason, elapsed = job.result()
            log = Path(args.out) / name / "run.log"
            if ok:
                passed.append(name)
                print(f"PASS  {name} ({elapsed:.1f} s)", flush=True)
                if name in known:
                    fixed.append(name)
            elif name in known:
                known_failed.append(name)
                print(f"KNOWN {name}: {reason} ({known[name]})", flush=True)
            else:
                failed.append(name)
                print(f"FAIL  {name}: {reason}, see {log}", flush=True)

    if fixed:
        print("!" * 72)
        for name in sorted(fixed):
            print(f"!! {name} passes but is listed in {args.known}: take it off the list")
        print("!" * 72)
    if failed:
        print(f"failed: {' '.join(sorted(failed))}")
    print(f"known failures: {len(known_failed)}" + (f" ({' '.join(sorted(known_failed))})" if known_failed else ""))
    if not passed and not known_failed:
        print("error: no test ran")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not (passed or known_failed) else 0


if __name__ == "__main__":
    sys.exit(main())
