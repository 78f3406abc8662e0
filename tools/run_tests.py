#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import re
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


# a field seed=N among the plusargs of a test line sets the test's own start seed
def test_seed(test, default):
    seeds = [field for field in test[3:] if field.startswith("seed=")]
    if not seeds:
        return default, test[3:]
    if len(seeds) > 1 or not re.fullmatch(r"seed=\d+", seeds[0]):
        sys.exit(f"test {test[0]}: cannot parse its seed field: {' '.join(seeds)}")
    return int(seeds[0][len("seed="):]), [field for field in test[3:] if field not in seeds]


# <test name> ["<text of its TEST FAILED line>"] <reason>
KNOWN_LINE = re.compile(r'(\S+)\s+(?:"([^"]+)"\s+)?(\S.*)')


def read_known(path):
    known = {}
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = KNOWN_LINE.fullmatch(line)
        if not match or match[3].startswith('"'):
            sys.exit(f"{path}:{number}: cannot parse known failure line: {line}")
        known[match[1]] = (match[2], match[3])
    return known


def run_one(test, args):
    name, file_list, top = test[0], test[1], test[2]
    seed, plusargs = test_seed(test, args.seed)
    work = Path(args.out) / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    if not Path(file_list).is_file():
        log.write_text(f"file list {file_list} does not exist\n")
        return name, False, f"file list {file_list} missing", 0.0, None
    command = args.command.format(
        name=name,
        list=file_list,
        top=top,
        seed=seed,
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
            return name, False, f"timed out after {args.timeout} s", time.monotonic() - start, None
    elapsed = time.monotonic() - start
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    failures = [line for line in lines if line.startswith("TEST FAILED")]
    if code != 0:
        return name, False, f"exit code {code}", elapsed, failures
    if f"TEST PASSED {name}" not in lines:
        return name, False, f"no line 'TEST PASSED {name}'", elapsed, failures
    if failures:
        return name, False, "log holds TEST FAILED", elapsed, failures
    return name, True, "", elapsed, failures


# A known failure with a text must end on TEST FAILED lines that all hold it.
# A time-out or a missing file list gives no lines, so it fails.
def failed_as_known(text, failures):
    if text is None:
        return True
    return bool(failures) and all(text in line for line in failures)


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
    known = read_known(args.known)
    # a bad seed field stops the run before any test starts
    for test in tests:
        test_seed(test, args.seed)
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
            name, ok, reason, elapsed, failures = job.result()
            log = Path(args.out) / name / "run.log"
            if ok:
                passed.append(name)
                print(f"PASS  {name} ({elapsed:.1f} s)", flush=True)
                if name in known:
                    fixed.append(name)
            elif name in known and failed_as_known(known[name][0], failures):
                known_failed.append(name)
                print(f"KNOWN {name}: {reason} ({known[name][1]})", flush=True)
            elif name in known:
                failed.append(name)
                print(f"FAIL  {name}: {reason}, without a TEST FAILED line that holds "
                      f"\"{known[name][0]}\" as {args.known} expects, see {log}", flush=True)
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
