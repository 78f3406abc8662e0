#!/usr/bin/env python3
"""One-line RTL faults: draw rows into table.tsv, or run the rows of the units in CI.

draw: lines are drawn with shuf from a fixed random source, per unit, and each
gets the first operator of OPERATORS that applies. Existing rows are kept and
new rows are appended, so a later draw only adds rows. With --changed-since,
each unit gets --rows more rows, drawn only from the lines that differ from
that revision, and they name --test.

run: every row of a unit listed in units.txt is applied to a copy of the tree
and run against its test. A row is killed when the test fails (an assertion, a
mismatch or the testbench watchdog). A row whose copy does not build, or whose
line no longer holds the old text, is reported and must leave the table. A
row counts as killed only when its test ran and failed in the simulation.
With --test, run tries the rows against another test, so that each row can
name the shortest test that kills it.

A row whose proof column names a file in equivalence/ is proved equivalent
there instead of being run against its test: the copy holds the changed file
and, below build/gold, the file as it was, and the proof must pass. Every row
of equivalence/nonequivalent.tsv is run through its proof in the same way and
must come out not equivalent, so that a proof that cannot fail is found.
"""

import argparse
import concurrent.futures
import glob
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "table.tsv"
UNITS = HERE / "units.txt"
PROOFS = HERE / "equivalence"
NONEQUIVALENT = PROOFS / "nonequivalent.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver", "proof"]
PROOF_TIMEOUT = 1600

OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("!", ""),
    ("~", ""),
]

SKIP = re.compile(
    r"^\s*(//|logic\b|localparam\b|parameter\b|input\b|output\b|typedef\b|import\b|"
    r"module\b|endmodule\b|genvar\b|for\s*\(|assert\b|assume\b|cover\b|\$)"
)

# elaboration checks of the configuration, whose faults cannot elaborate
CONFIG_CHECK = re.compile(r"\bbegin\s*:\s*g_\w*check\b")


def read_units():
    units = {}
    for raw in UNITS.read_text().splitlines():
        line = raw.split("#", 1)[0].split()
        if line:
            name, kind, quota, test, in_ci = line[:5]
            units[name] = dict(kind=kind, quota=int(quota), test=test, in_ci=in_ci == "yes", globs=line[5:])
    return units


def read_table(path=TABLE):
    if not path.exists():
        return []
    lines = path.read_text().splitlines()
    fields = lines[0].split("\t")
    rows = []
    for raw in lines[1:]:
        values = raw.split("\t")
        rows.append(dict(zip(fields, values + [""] * (len(fields) - len(values)))))
    return rows


def write_table(rows):
    lines = ["\t".join(FIELDS)] + ["\t".join(row.get(field, "") for field in FIELDS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def changed_lines(name, revision):
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", name], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(patterns, revision=None):
    candidates = []
    for pattern in patterns:
        for name in sorted(glob.glob(str(ROOT / pattern))):
            in_checks = False
            wanted = changed_lines(name, revision) if revision else None
            for number, text in enumerate(Path(name).read_text().splitlines(), 1):
                if text.strip().startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                if in_checks:
                    if text.strip().startswith("`endif"):
                        in_checks = False
                    continue
                # the row holds the stripped line, so the operator is looked for there
                code = text.split("//", 1)[0].strip()
                if SKIP.match(code) or CONFIG_CHECK.search(code) or not pick_operator(code):
                    continue
                if wanted is not None and number not in wanted:
                    continue
                candidates.append(f"{Path(name).relative_to(ROOT)}:{number}")
    return candidates


def pick_operator(code):
    for old, new in OPERATORS:
        if old in code:
            return old, new
    return None


def draw(args):
    units = read_units()
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    # the id of a row that left the table is not given again
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    random_source = Path(args.work) / "random_source"
    random_source.parent.mkdir(parents=True, exist_ok=True)
    random_source.write_bytes(b"vauxite-tpc mutants\n" * 65536)
    for name, unit in units.items():
        if args.units and name not in args.units:
            continue
        have = sum(1 for row in rows if row["unit"] == name)
        quota = unit["quota"]
        test = unit["test"]
        if args.changed_since:
            quota = have + args.rows
            test = args.test or test
        if have >= quota:
            continue
        candidates = [c for c in candidate_lines(unit["globs"], args.changed_since)
                      if tuple(c.split(":")) not in taken]
        if not candidates and args.changed_since:
            print(f"draw: unit {name} has no changed candidate line")
            continue
        if not candidates:
            sys.exit(f"draw: unit {name} has no candidate line")
        shuffled = subprocess.run(
            ["shuf", f"--random-source={random_source}"],
            input="\n".join(candidates) + "\n",
            capture_output=True,
            text=True,
            check=True,
        ).stdout.split()
        for entry in shuffled[: quota - have]:
            file, line = entry.split(":")
            text = (ROOT / file).read_text().splitlines()[int(line) - 1].split("//", 1)[0].strip()
            operator, replacement = pick_operator(text)
            rows.append(
                dict(id=str(next_id), unit=name, kind=unit["kind"], file=file, line=line,
                     old=text, new=text.replace(operator, replacement, 1), test=test,
                     waiver="", proof="")
            )
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def make_copy(copy):
    if copy.exists():
        shutil.rmtree(copy)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = copy / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def apply_change(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    # the line is found by its text, nearest to where it was drawn, so that
    # edits above it do not lose it
    matches = [i for i, text in enumerate(lines) if text.split("//", 1)[0].strip() == row["old"].strip()]
    if not matches:
        return False
    if row["proof"]:
        gold = copy / "build" / "gold" / row["file"]
        gold.parent.mkdir(parents=True, exist_ok=True)
        gold.write_text("".join(lines))
    index = min(matches, key=lambda i: abs(i - (int(row["line"]) - 1)))
    lines[index] = lines[index].replace(row["old"].strip(), row["new"].strip(), 1)
    path.write_text("".join(lines))
    return True


def run_proof(copy, proof):
    work = copy / "build" / "proof"
    try:
        subprocess.run(["sby", "-f", "-d", str(work), proof], cwd=copy / PROOFS.relative_to(ROOT),
                       capture_output=True, text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "timeout"
    status = work / "status"
    words = status.read_text().split() if status.is_file() else []
    return words[0] if words else "no result"


def run_row(row, args):
    copy = Path(args.work).resolve() / f"m{row['id']}"
    make_copy(copy)
    (copy / "build").mkdir(parents=True, exist_ok=True)
    if not apply_change(copy, row):
        return row, "gone"
    if row["proof"]:
        status = run_proof(copy, row["proof"])
        return row, {"PASS": "proved equivalent", "FAIL": "not equivalent"}.get(status, f"proof {status}")
    # the copy reads the test inputs of the tree instead of writing its own
    for folder in ("vectors", "cases"):
        (copy / "build" / folder).symlink_to(ROOT / "build" / folder)
    test = args.test or row["test"]
    test_line = next((t for t in (copy / "dv/tests.txt").read_text().splitlines()
                      if t.split() and t.split()[0] == test), None)
    if test_line is None:
        return row, "no test"
    file_list, top = test_line.split()[1:3]
    # The copy is elaborated by slang, which takes about a second, where
    # Verilator's lint of the top-level testbench takes most of a minute.
    # The C++ of a testbench's list is left to the simulator.
    build = subprocess.run(["slang", "--quiet", "--exclude-ext", "cpp", "--top", top,
                            "-f", file_list], cwd=copy, capture_output=True, text=True)
    if build.returncode != 0:
        (copy / "build.log").write_text(build.stdout + build.stderr)
        return row, "does not build"
    result = subprocess.run(["make", "test-one", f"T={test}", "JOBS=1", "BUILD=build",
                             "VECTORS=", "KNOWN_FAILURES=/dev/null"],
                            cwd=copy, capture_output=True, text=True)
    (copy / "result.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0:
        return row, "survived"
    # a kill needs a failure of the running simulation: a mismatch, an
    # assertion or the watchdog, never a copy that does not elaborate or a
    # test that could not start
    log = copy / "build" / "test-one" / test / "run.log"
    text = log.read_text(errors="replace") if log.is_file() else ""
    if re.search(r"^(TEST FAILED|ERROR: )", text, re.M):
        return row, "killed"
    if re.search(r": error: ", text):
        return row, "does not build"
    return row, "did not run"


def run(args):
    units = read_units()
    rows = [row for row in read_table() if units.get(row["unit"], {}).get("in_ci")]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        sys.exit("mutants: no row of a unit in CI")
    # a test without its inputs fails for that reason alone, which is no kill
    for folder in ("vectors", "cases"):
        if not any((ROOT / "build" / folder).glob("*")):
            sys.exit(f"mutants: build/{folder} is empty, write the test inputs first (make vectors)")

    # the rows that must come out not equivalent, run as rows of their own
    checks = []
    if any(row["proof"] for row in rows):
        for number, check in enumerate(read_table(NONEQUIVALENT), 1):
            checks.append(dict(check, id=f"n{number}", unit="proof", test="", waiver=""))
    if any(row["proof"] for row in rows) and not checks:
        sys.exit(f"mutants: {NONEQUIVALENT.relative_to(ROOT)} holds no row")

    def timed(row):
        start = time.monotonic()
        row, result = run_row(row, args)
        return row, result, time.monotonic() - start

    # the proofs take longest, so they start first, then the rows of the slow tests
    rank = {name: index for index, name in enumerate(args.first)}

    def start_rank(row):
        return (not row["proof"], rank.get(args.test or row["test"], len(rank)))

    order = sorted(checks + rows, key=start_rank)
    outcome = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result, elapsed in pool.map(timed, order):
            outcome[row["id"]] = result
            what = row["proof"] if row["proof"] else args.test or row["test"]
            print(f"{row['id']:>3} {row['unit']:<12} {row['file']}:{row['line']} "
                  f"'{row['old'].strip()}' -> '{row['new'].strip()}' {what}: {result} "
                  f"({elapsed:.1f} s)", flush=True)
    killed = [row["id"] for row in rows if outcome[row["id"]] == "killed"]
    proved = [row["id"] for row in rows if outcome[row["id"]] == "proved equivalent"]
    waived = [row["id"] for row in rows if outcome[row["id"]] == "survived" and row["waiver"]]
    bad = [row["id"] for row in rows if row["id"] not in killed + proved + waived]
    refuted = [check["id"] for check in checks if outcome[check["id"]] == "not equivalent"]
    if checks:
        print(f"nonequivalent checks: {len(refuted)} not equivalent of {len(checks)}")
    print(f"mutants: {len(killed)} killed, {len(proved)} proved equivalent, {len(waived)} waived, "
          f"{len(bad)} not killed of {len(rows)}")
    print(f"{len(killed) + len(proved) + len(waived)} passed, {len(bad)} failed")
    return 1 if bad or len(waived) > 2 or len(refuted) < len(checks) else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run"])
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--changed-since", help="draw only lines changed since this revision")
    parser.add_argument("--rows", type=int, default=2, help="rows per unit with --changed-since")
    parser.add_argument("--test", help="test of the rows drawn with --changed-since, or the test that run "
                        "runs instead of the table's")
    parser.add_argument("--units", nargs="+", help="draw for these units only")
    parser.add_argument("--ids", nargs="+", help="run these rows only")
    parser.add_argument("--first", nargs="*", default=[],
                        help="tests whose rows start first, after the proofs, in this order")
    args = parser.parse_args()
    return draw(args) if args.action == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
