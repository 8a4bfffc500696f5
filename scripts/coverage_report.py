#!/usr/bin/env python3
"""Merge the coverage data of a test run and check it against the sign-off figures."""

import argparse
import pathlib
import re
import subprocess
import sys
from collections import defaultdict

LIMIT = 90.0


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def read_data(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if line.startswith("#") or not line.strip():
                continue
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                raise SystemExit(f"error: unparsed line in {path}: {line.strip()[:80]}")
            points.append((parse_key(match.group(1)), int(match.group(2))))
    return points


def line_set(text):
    lines = set()
    for part in text.split(","):
        part = part.strip()
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    rows = []
    with open(path, encoding="utf-8") as table:
        for number, line in enumerate(table, 1):
            if number == 1 or not line.strip():
                continue
            cells = line.rstrip("\n").split("\t")
            if len(cells) != 4 or cells[2] not in ("line", "branch", "all") or not cells[3].strip():
                raise SystemExit(f"error: {path}:{number}: expected file, lines, kind and reason")
            rows.append({"file": cells[0], "lines": line_set(cells[1]), "kind": cells[2],
                         "where": f"{path}:{number}", "used": False})
    return rows


def excluded(rows, file, line, kind):
    for row in rows:
        if row["file"] == file and line in row["lines"] and row["kind"] in (kind, "all"):
            row["used"] = True
            return True
    return False


def unit_of(file):
    parts = file.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--without-rtl", default="")
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    without_rtl = set(args.without_rtl.split())
    problems = []
    report = []

    # data of every passing test
    files = []
    for test in args.tests:
        result_file = build / test / "run.result"
        if not result_file.exists():
            problems.append(f"{test}: not run, so its coverage is missing")
            continue
        result = result_file.read_text().strip()
        data = sorted((build / test).glob("coverage_*.dat"))
        if result != "PASS":
            report.append(f"not counted: {test} failed")
            continue
        if test in without_rtl:
            continue
        if not data:
            problems.append(f"{test}: passed but wrote no coverage data")
            continue
        files.extend(data)
    if not files:
        problems.append("no coverage data at all")
        finish(out, report, problems)

    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    points = read_data(merged)

    # lines and branches of rtl/, merged over instances, parameters and runs
    exclusions = read_exclusions(args.exclusions)
    lines = defaultdict(bool)
    branches = defaultdict(bool)
    covers = defaultdict(int)
    for fields, count in points:
        file = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user":
            covers[fields.get("o", "")] += count
            continue
        if not file.startswith("rtl/") or file.startswith("rtl/macros/"):
            continue
        if kind == "line":
            for line in line_set(fields.get("S", fields.get("l", ""))):
                if not excluded(exclusions, file, line, "line"):
                    lines[(file, line)] |= count > 0
            if fields.get("o") == "case":
                line = int(fields["l"])
                if not excluded(exclusions, file, line, "branch"):
                    branches[(file, line, fields.get("n"), "case")] |= count > 0
        elif kind == "branch":
            line = int(fields["l"])
            if not excluded(exclusions, file, line, "branch"):
                branches[(file, line, fields.get("n"), fields.get("o"))] |= count > 0

    for row in exclusions:
        if not row["used"]:
            problems.append(f"{row['where']}: exclusion matches no coverage point")

    # per unit
    units = defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), hit in lines.items():
        units[unit_of(file)][0] += hit
        units[unit_of(file)][1] += 1
    for (file, *_), hit in branches.items():
        units[unit_of(file)][2] += hit
        units[unit_of(file)][3] += 1
    report.append(f"{'unit':<12} {'lines':>18} {'branches':>18}")
    for unit in sorted(units):
        line_hit, line_total, branch_hit, branch_total = units[unit]
        report.append(f"{unit:<12} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):5.1f} %"
                      f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):5.1f} %")
    line_hit = sum(hit for hit in lines.values())
    branch_hit = sum(hit for hit in branches.values())
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))
    report.append(f"{'rtl':<12} {line_hit:>6}/{len(lines):<6} {line_pct:5.1f} %"
                  f" {branch_hit:>6}/{len(branches):<6} {branch_pct:5.1f} %")
    if line_pct < LIMIT:
        problems.append(f"line coverage {line_pct:.1f} % is below {LIMIT:.0f} %")
    if branch_pct < LIMIT:
        problems.append(f"branch coverage {branch_pct:.1f} % is below {LIMIT:.0f} %")

    # cover points of the test plan
    plan = re.findall(r"^\s*\* - ``(c_\w+)``", pathlib.Path(args.plan).read_text(), re.MULTILINE)
    if not plan:
        problems.append(f"{args.plan} lists no cover points")
    for name in plan:
        if name not in covers:
            problems.append(f"cover point {name} is not in the data")
        elif covers[name] == 0:
            problems.append(f"cover point {name} is never hit")
        else:
            report.append(f"cover {name}: {covers[name]}")

    with open(out / "missed.txt", "w", encoding="utf-8") as missed:
        for (file, line), hit in sorted(lines.items()):
            if not hit:
                missed.write(f"line {file}:{line}\n")
        for (file, line, column, kind), hit in sorted(branches.items(), key=str):
            if not hit:
                missed.write(f"branch {file}:{line} {kind} column {column}\n")

    finish(out, report, problems)


def finish(out, report, problems):
    report += [f"FAIL {problem}" for problem in problems]
    report.append("coverage: " + ("FAIL" if problems else "PASS"))
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
