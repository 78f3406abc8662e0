#!/usr/bin/env python3

import argparse
import fnmatch
import sys
from collections import defaultdict
from pathlib import Path


def read_points(path):
    points = defaultdict(int)
    for raw in Path(path).read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        key, count = raw[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        kind = fields.get("t") or fields.get("page", "").split("/")[0].removeprefix("v_")
        point = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("n", ""), kind,
                 fields.get("o", ""))
        points[point] += int(count)
    return points


def function_lines(file, name):
    lines = Path(file).read_text().splitlines()
    for start, text in enumerate(lines):
        if text.lstrip().startswith("function") and f" {name}(" in text:
            for end in range(start, len(lines)):
                if lines[end].strip().startswith("endfunction"):
                    return set(range(start + 1, end + 2))
    sys.exit(f"no function {name} in {file}")


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: exclusion without a reason: {line}")
        pattern, _, where = fields[0].partition(":")
        if not where:
            lines = None
        elif where.isdigit():
            lines = {int(where)}
        else:
            lines = function_lines(pattern, where)
        rules.append((fields[0], pattern, lines, fields[1], number))
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--design", default="rtl/*")
    args = parser.parse_args()

    points = read_points(args.coverage)
    rules = read_exclusions(args.exclusions)
    used = set()

    def excluded(file, line):
        for _, pattern, lines, _, number in rules:
            if fnmatch.fnmatch(file, pattern) and (lines is None or line in lines):
                used.add(number)
                return True
        return False

    totals = defaultdict(lambda: [0, 0])
    missed = []
    for (file, line, column, kind, label), count in sorted(points.items()):
        if excluded(file, line):
            continue
        if kind in ("line", "branch") and fnmatch.fnmatch(file, args.design):
            group = kind
        elif kind == "user":
            group = "cover point"
        else:
            continue
        totals[group][1] += 1
        if count:
            totals[group][0] += 1
        else:
            missed.append(f"{group:11} {file}:{line}:{column} {label}")

    report = Path(args.coverage).with_name("missed.txt")
    report.write_text("".join(entry + "\n" for entry in missed))
    for text, _, _, _, number in rules:
        if number not in used:
            print(f"exclusion {text} matches nothing")

    ok = True
    for group, goal in (("line", args.goal), ("branch", args.goal), ("cover point", 100.0)):
        hit, total = totals[group]
        if total == 0:
            print(f"{group}: no points found")
            ok = False
            continue
        percent = 100.0 * hit / total
        verdict = "ok" if percent >= goal else "BELOW GOAL"
        print(f"{group}: {hit}/{total} = {percent:.1f}% (goal {goal:.0f}%) {verdict}")
        ok = ok and percent >= goal
    print(f"points never reached are listed in {report}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
