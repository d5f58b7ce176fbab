#!/usr/bin/env python3
"""Merge the coverage of every test run and check it"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_tests  # noqa: E402

REPO = run_tests.REPO
EXCLUSIONS = REPO / "dv" / "coverage_exclusions.tsv"
KNOWN_MISSES = REPO / "dv" / "coverage_known_misses.tsv"
COVER_POINTS = REPO / "dv" / "tb" / "zt_tb_cov.svh"
TARGET = 90.0

# RTL measured: rtl/ and rtl/lib/, without the bound checkers and the macro models
MEASURED = re.compile(r"^rtl/(lib/)?[^/]+\.sv$")

# Arms of an if, a case and a ?: operator
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


def say(text):
    print(text, flush=True)


def parse_key(key):
    # Fields are separated by \x01, and each name is separated from its value by \x02
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            raise ValueError(f"field without a value: {item!r}")
        fields[name] = value
    return fields


def line_numbers(spec):
    numbers = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT_LINE.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line {text[:80]!r}")
            try:
                fields = parse_key(match.group(1))
            except ValueError as error:
                raise ValueError(f"{path}:{number}: {error}") from None
            points.append((fields, int(match.group(2))))
    return points


# Give the place and the tab-separated fields of each row, without blank and comment lines
def read_tab_rows(path, errors):
    if not path.is_file():
        errors.append(f"{path.relative_to(REPO)} is missing")
        return []
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if text and not text.startswith("#"):
            rows.append((f"{path.relative_to(REPO)}:{number}", text.split("\t")))
    return rows


def read_exclusions(errors):
    rows = []
    for where, fields in read_tab_rows(EXCLUSIONS, errors):
        if len(fields) != 4 or fields[2] not in ("line", "branch") or not fields[3].strip():
            errors.append(f"{where}: expected file, line, line or branch, and a reason")
            continue
        path, line, kind, reason = fields
        if not re.fullmatch(r"\d+(-\d+)?", line):
            errors.append(f"{where}: bad line number {line}")
            continue
        rows.append({"file": path, "lines": line_numbers(line), "kind": kind,
                     "reason": reason, "where": where, "used": False})
    return rows


def read_known_misses(errors):
    known = {}
    for where, fields in read_tab_rows(KNOWN_MISSES, errors):
        if len(fields) != 2 or not fields[1].strip():
            errors.append(f"{where}: expected a bin and a reason")
            continue
        known[fields[0]] = fields[1]
    return known


def excluded(rows, path, line, kind):
    for row in rows:
        if row["file"] == path and line in row["lines"] and row["kind"] == kind:
            row["used"] = True
            return True
    return False


def expected_groups():
    text = COVER_POINTS.read_text()
    return re.findall(r"^\s*covergroup\s+(\w+)\s*;", text, re.MULTILINE)


def main():
    parser = argparse.ArgumentParser(description="Merge and check line, branch and bin coverage")
    parser.add_argument("--tests", default=str(REPO / "build" / "tests"),
                        help="output folder of the test run")
    parser.add_argument("--out", default=str(REPO / "build" / "coverage"))
    parser.add_argument("--results", action="append",
                        help="results.tsv of a test run into the same folder (repeatable)")
    parser.add_argument("--allow-partial", action="store_true",
                        help="accept a run of some of the listed tests (the check still fails)")
    args = parser.parse_args()
    tests_dir = Path(args.tests).resolve()
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    (out / "summary.txt").unlink(missing_ok=True)
    errors = []

    # Find the data of every listed test
    list_errors = []
    listed = run_tests.read_lists(run_tests.list_files([REPO / "dv"], None), list_errors)
    errors += [f"tests.list: {error}" for error in list_errors]
    results = {}
    for results_file in [Path(path) for path in args.results or [tests_dir / "results.tsv"]]:
        if not results_file.is_file():
            say(f"coverage: {results_file} is missing, run make test first")
            return 1
        for text in results_file.read_text().splitlines():
            fields = text.split("\t")
            if len(fields) < 3:
                errors.append(f"{results_file.name}: unparsed line {text[:80]!r}")
                continue
            results[fields[0]] = fields[2]
    data = []
    missing = []
    for test in listed:
        if test.name not in results:
            missing.append(f"{test.name} (not run)")
            continue
        path = tests_dir / "run" / test.name / "coverage.dat"
        if path.is_file():
            data.append(path)
        elif results[test.name] == "pass":
            missing.append(f"{test.name} (passed but wrote no coverage.dat)")
        else:
            say(f"coverage: {test.name} {results[test.name]} and wrote no data")
    for item in missing:
        say(f"coverage: no data from {item}")
    if missing and not args.allow_partial:
        errors.append(f"{len(missing)} tests left no coverage data")
    if not data:
        say("coverage: no coverage data found")
        return 1

    # Merge with the simulator's own tool, which also writes an lcov file
    tool = shutil.which("verilator_coverage")
    if not tool:
        say("coverage: verilator_coverage is not installed")
        return 1
    merged = out / "merged.dat"
    info = out / "coverage.info"
    merged.unlink(missing_ok=True)
    command = [tool, "--write", str(merged), "--write-info", str(info)] + [str(p) for p in data]
    status = subprocess.run(command, cwd=REPO, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    if status.returncode != 0 or not merged.is_file():
        say(status.stdout[-2000:])
        say(f"coverage: verilator_coverage failed with status {status.returncode}")
        return 1
    say(f"coverage: merged {len(data)} runs into {merged.relative_to(REPO)}")

    try:
        points = read_points(merged)
    except ValueError as error:
        say(f"coverage: {error}")
        return 1

    # Gather lines and branch arms of the measured RTL across instances and builds
    exclusions = read_exclusions(errors)
    lines = {}
    arms = {}
    bins = {}
    for fields, count in points:
        kind = fields.get("t", "")
        if kind == "covergroup":
            page = fields.get("page", "")
            name = fields.get("h", "")
            if "__vlAnonCG_" in page and name.startswith("__vlAnonCG_"):
                name = name[len("__vlAnonCG_"):]
                bins[name] = bins.get(name, 0) + count
            continue
        path = fields.get("f", "")
        if kind not in ("line", "branch") or not MEASURED.match(path):
            continue
        for line in line_numbers(fields.get("S", "")):
            lines[(path, line)] = lines.get((path, line), 0) + count
        if fields.get("o") in BRANCH_KINDS:
            key = (path, int(fields.get("l", "0")), int(fields.get("n", "0")), fields["o"])
            arms[key] = arms.get(key, 0) + count

    for key in [key for key in lines if excluded(exclusions, key[0], key[1], "line")]:
        del lines[key]
    for key in [key for key in arms if excluded(exclusions, key[0], key[1], "branch")]:
        del arms[key]
    for row in exclusions:
        if not row["used"]:
            errors.append(f"{row['where']}: exclusion matches no {row['kind']} point")

    # Figures per file and in total
    files = sorted({key[0] for key in lines} | {key[0] for key in arms})
    table = []
    for path in files:
        file_lines = [count for key, count in lines.items() if key[0] == path]
        file_arms = [count for key, count in arms.items() if key[0] == path]
        table.append((path, sum(c > 0 for c in file_lines), len(file_lines),
                      sum(c > 0 for c in file_arms), len(file_arms)))
    line_hit = sum(row[1] for row in table)
    line_all = sum(row[2] for row in table)
    arm_hit = sum(row[3] for row in table)
    arm_all = sum(row[4] for row in table)

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    report = [f"{'file':36s} {'lines':>15s} {'branches':>15s}"]
    for path, lh, la, ah, aa in sorted(table, key=lambda row: percent(row[3], row[4])):
        report.append(f"{path:36s} {lh:6d}/{la:<6d}{percent(lh, la):5.1f}% "
                      f"{ah:6d}/{aa:<6d}{percent(ah, aa):5.1f}%")
    report.append(f"{'total':36s} {line_hit:6d}/{line_all:<6d}{percent(line_hit, line_all):5.1f}% "
                  f"{arm_hit:6d}/{arm_all:<6d}{percent(arm_hit, arm_all):5.1f}%")

    # Uncovered lines and arms, for the reader who adds tests
    report.append("")
    report.append("Lines never run")
    for path, line in sorted(key for key, count in lines.items() if count == 0):
        report.append(f"  {path}:{line}")
    report.append("Branch arms never taken")
    for path, line, column, kind in sorted(key for key, count in arms.items() if count == 0):
        report.append(f"  {path}:{line}:{column} {kind}")

    # Cover points of the test plan
    report.append("")
    report.append("Cover points")
    groups = expected_groups()
    seen_groups = {name.split(".")[0] for name in bins}
    for group in groups:
        if group not in seen_groups:
            errors.append(f"covergroup {group} has no bins in the data")
    known = read_known_misses(errors)
    for name in sorted(known):
        if name not in bins:
            errors.append(f"known miss {name} is not a bin in the data")
        elif bins[name]:
            say(f"coverage: known miss now hit: {name}")
    unhit_all = sorted(name for name, count in bins.items() if count == 0)
    unhit = [name for name in unhit_all if name not in known]
    for name, count in sorted(bins.items()):
        report.append(f"  {'hit' if count else 'MISS':4s} {count:10d} {name}")
    (out / "report.txt").write_text("\n".join(report) + "\n")
    for text in report[: len(table) + 2]:
        say(text)
    for name in unhit_all:
        say(f"coverage: bin not hit{' (known)' if name in known else ''}: {name}")

    line_pct = percent(line_hit, line_all)
    arm_pct = percent(arm_hit, arm_all)
    bins_hit = len(bins) - len(unhit_all)
    summary = (f"lines {line_pct:.1f}% ({line_hit}/{line_all}), branches {arm_pct:.1f}% "
               f"({arm_hit}/{arm_all}), bins {bins_hit}/{len(bins)}, {len(data)} runs")
    (out / "summary.txt").write_text(summary + "\n")
    say(f"coverage: {summary}, report in {(out / 'report.txt').relative_to(REPO)}")

    if line_all == 0 or arm_all == 0:
        errors.append("no line or branch points of the RTL in the data")
    if line_pct < TARGET:
        errors.append(f"line coverage {line_pct:.1f}% is below {TARGET:.0f}%")
    if arm_pct < TARGET:
        errors.append(f"branch coverage {arm_pct:.1f}% is below {TARGET:.0f}%")
    if unhit:
        errors.append(f"{len(unhit)} of {len(bins)} cover bins not hit and not listed as known")
    for error in errors:
        say(f"coverage: FAIL {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
