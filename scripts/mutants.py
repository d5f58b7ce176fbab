#!/usr/bin/env python3
"""Planted-fault runs"""

import argparse
import concurrent.futures
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

from run_tests import drop_objects, list_files, read_lists

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "test", "status"]
UNITS = ["dtlb", "itlb", "l1", "l2tlb", "wcache", "ptw", "axi_guard", "fence", "hub", "pwr",
         "pref", "perf"]
NOT_UNITS = {"zt_pkg.sv", "zt_slice.sv", "zt_cluster.sv", "zt_slice_rst.sv"}
MAX_WAIVERS = 2

# Statuses a row may carry. Only a proof named by its make target or a waiver with its reason
# excuses a survivor.
STATUS = re.compile(r"(drawn|killed|survived)$|equivalent: make \S.*|waived: \S.*")
EXCUSED = ("waived", "equivalent")
PROOF = re.compile(r"equivalent: make (\S+ ID=M\d+) exits 0")

HEADER = """\
# Deliberate test bugs (mutants). Each row plants one fault in one RTL line. scripts/mutants.py
# applies it to a copy of rtl/ under build/mutants/ and runs the named test, which must fail.
# The product RTL never carries these faults. Draws only append rows. A row leaves only when it
# does not build or its line is gone. Status is drawn, killed or survived (the last recorded run),
# equivalent: followed by the make target of the equivalence proof, which every run of a
# survivor repeats, or waived: followed by the reason (at most two rows). Any other survivor
# fails make mutants, and so does a row with any other status or a repeated proof that fails.
# A row whose text occurs more than once in its file must name the line that holds it, and a
# row whose text is unique is planted where the text now is.
# Only rows of the units listed on the enabled line run in make mutants.
# enabled:
"""

SKIP_LINE = re.compile(
    r"^\s*(//|module\b|endmodule\b|import\b|package\b|input\b|output\b|inout\b|typedef\b|"
    r"`|\$|assert\b|assume\b|cover\b|function\b|endfunction\b|parameter\b|localparam\b|"
    r"\)|\(|#\()")
DECLARATION = re.compile(r"^\s*(logic|wire|reg|bit|int|integer|genvar|\w+_t|\w+_e)\b[^=]*;")
RESET_TEST = re.compile(r"\bif\s*\(\s*!\s*\w*rst_n\w*\s*\)")
CONTROL_HINT = re.compile(r"\bif\b|\?|==|!=|&&|\|\||(?<![<=!])<(?![<=])|(?<![>=\-])>(?![>=])|"
                          r"\bstate\w*\s*=")

# Fixed operator list; each entry is a name and a function giving the mutated code or None
def replace_nth(code, pattern, replacement, choice):
    matches = list(re.finditer(pattern, code))
    if not matches:
        return None
    match = matches[choice % len(matches)]
    text = replacement(match) if callable(replacement) else replacement
    return code[:match.start()] + text + code[match.end():]


def op_eq_to_ne(code, choice):
    return replace_nth(code, r"(?<![=!<>])==(?!=)", "!=", choice)


def op_ne_to_eq(code, choice):
    return replace_nth(code, r"!=(?!=)", "==", choice)


def op_and_to_or(code, choice):
    return replace_nth(code, r"&&", "||", choice)


def op_or_to_and(code, choice):
    return replace_nth(code, r"\|\|", "&&", choice)


def op_lt_to_le(code, choice):
    return replace_nth(code, r"(?<![<=!])<(?![<=\-])", "<=", choice)


def op_gt_to_ge(code, choice):
    return replace_nth(code, r"(?<![>=\-])>(?![>=])", ">=", choice)


def op_constant_plus_one(code, choice):
    def bump(match):
        if match.group(4) is not None:
            return str(int(match.group(4)) + 1)
        width, base, digits = int(match.group(1)), match.group(2).lower(), match.group(3)
        radix = {"d": 10, "h": 16, "b": 2}[base]
        value = (int(digits.replace("_", ""), radix) + 1) % (1 << width)
        text = {"d": str(value), "h": format(value, "x"), "b": format(value, "b")}[base]
        return f"{match.group(1)}'{match.group(2)}{text}"
    sized = r"(?<![\w'$])(\d+)'([dDhHbB])([0-9a-fA-F_]+)\b"
    plain = r"(?<![\w'$])(\d+)\b(?!')"
    return replace_nth(code, sized + "|" + plain, bump, choice)


def op_bit_invert(code, choice):
    flipped = replace_nth(code, r"1'b[01]",
                          lambda match: "1'b1" if match.group(0) == "1'b0" else "1'b0", choice)
    if flipped:
        return flipped
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth, index = 1, match.end()
    while index < len(code) and depth:
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        index += 1
    if depth:
        return None
    condition = code[match.end():index - 1]
    return code[:match.end()] + f"!({condition})" + code[index - 1:]


def op_drop_term(code, choice):
    term = r"!?~?[\w\.\[\]:']+"
    return replace_nth(code, r"\s*(?:&&|\|\|)\s*" + term, "", choice)


def op_swap_mux(code, choice):
    match = re.search(r"\?\s*([^?:;]+?)\s*:(?!:)\s*([^?:;]+?)\s*;", code)
    if not match or code.count("?") != 1:
        return None
    return code[:match.start()] + f"? {match.group(2)} : {match.group(1)};" + code[match.end():]


def op_plus_to_minus(code, choice):
    return replace_nth(code, r"(?<=\s)\+(?=\s)", "-", choice)


OPERATORS = [
    ("eq_to_ne", op_eq_to_ne),
    ("ne_to_eq", op_ne_to_eq),
    ("and_to_or", op_and_to_or),
    ("or_to_and", op_or_to_and),
    ("lt_to_le", op_lt_to_le),
    ("gt_to_ge", op_gt_to_ge),
    ("constant_plus_one", op_constant_plus_one),
    ("bit_invert", op_bit_invert),
    ("drop_term", op_drop_term),
    ("swap_mux", op_swap_mux),
    ("plus_to_minus", op_plus_to_minus),
]


def unit_of(path):
    stem = Path(path).stem
    name = stem[3:] if stem.startswith("zt_") else stem
    for unit in sorted(UNITS, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return name


def split_comment(line):
    index = line.find("//")
    return (line, "") if index < 0 else (line[:index], line[index:])


def unit_files():
    return sorted(path for path in (REPO / "rtl").glob("zt_*.sv")
                  if path.name not in NOT_UNITS and unit_of(path) in UNITS)


# Table reading and writing
def set_table(path):
    global TABLE
    TABLE = path


def read_table():
    header, rows = [], []
    if not TABLE.exists():
        return HEADER.splitlines(keepends=True), rows
    for line in TABLE.read_text().splitlines(keepends=True):
        if line.startswith("#"):
            header.append(line)
            continue
        fields = line.rstrip("\n").split("\t")
        if fields == COLUMNS or not line.strip():
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: malformed row in {TABLE.relative_to(REPO)}: {line.strip()}")
        rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(header, rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.writelines(header)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def enabled_units(header):
    for line in header:
        match = re.match(r"#\s*enabled:(.*)", line)
        if match:
            return match.group(1).split()
    return []


# Drawing
def candidates(units=None):
    control, anywhere = [], []
    for path in unit_files():
        if units and unit_of(path) not in units:
            continue
        relative = str(path.relative_to(REPO))
        depth = 0
        in_block = False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            code, _ = split_comment(line)
            if re.match(r"\s*always_(ff|comb)\b", code):
                in_block, depth = True, 0
            statement = in_block or re.match(r"\s*assign\b", code)
            if in_block:
                depth += len(re.findall(r"\bbegin\b|\bcase[zx]?\b", code))
                depth -= len(re.findall(r"\bend\b|\bendcase\b", code))
            if (not code.strip() or "\t" in line or SKIP_LINE.match(code)
                    or DECLARATION.match(code) or RESET_TEST.search(code)):
                pass
            elif any(operator(code, 0) is not None for _, operator in OPERATORS):
                item = f"{relative}:{number}"
                anywhere.append(item)
                if statement and CONTROL_HINT.search(code):
                    control.append(item)
            if in_block and depth <= 0 and not re.match(r"\s*always_(ff|comb)\b.*\bbegin\b",
                                                        code):
                in_block = False
    return control, anywhere


def added_lines(revision):
    # Lines that the RTL gained since the revision, as file:number of the current tree
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], cwd=REPO, check=True,
                          capture_output=True, text=True).stdout
    added, file = set(), None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            file = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and file:
            match = re.search(r"\+(\d+)(?:,(\d+))?", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            added.update(f"{file}:{number}" for number in range(first, first + count))
    return added


def random_source(seed, folder):
    path = folder / f"random-{seed}.bin"
    with open(path, "wb") as handle:
        for counter in range(32768):
            handle.write(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return path


def shuf_pick(items, count, source, folder):
    if count <= 0 or not items:
        return []
    listing = folder / "candidates.txt"
    listing.write_text("\n".join(items) + "\n")
    done = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                          capture_output=True, text=True, check=True)
    return done.stdout.split()


def pick_operator(seed, item, code):
    digest = int(hashlib.sha256(f"{seed}:{item}".encode()).hexdigest(), 16)
    applicable = [(name, operator) for name, operator in OPERATORS
                  if operator(code, 0) is not None and operator(code, 0) != code]
    if not applicable:
        return None, None
    name, operator = applicable[digest % len(applicable)]
    return name, operator(code, digest // len(applicable))


def default_test(unit):
    owner = "dtlb" if unit == "l1" else unit
    listing = REPO / "dv" / "unit" / owner / "tests.list"
    if listing.exists():
        for line in listing.read_text().splitlines():
            fields = line.split("#", 1)[0].split()
            if len(fields) == 6 and fields[5] == "pass":
                return fields[0]
    return "-"


def draw(args):
    header, rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    units = [unit for unit in args.units.split(",") if unit]
    unknown = [unit for unit in units if unit not in UNITS]
    if unknown:
        sys.exit(f"mutants: unknown unit {unknown[0]}")
    control, anywhere = candidates(units)
    if args.since:
        added = added_lines(args.since)
        control = [item for item in control if item in added]
        anywhere = [item for item in anywhere if item in added]
    work = REPO / "build" / "mutants" / "draw"
    work.mkdir(parents=True, exist_ok=True)

    def fresh(items):
        kept = []
        for item in items:
            file, number = item.rsplit(":", 1)
            text = (REPO / file).read_text().splitlines()[int(number) - 1].strip()
            if (file, text) not in taken:
                kept.append(item)
        return kept

    control = fresh(control)
    half = (args.count + 1) // 2
    chosen = shuf_pick(control, half, random_source(f"{args.seed}:control", work), work)
    rest = [item for item in fresh(anywhere) if item not in chosen]
    chosen += shuf_pick(rest, args.count - len(chosen),
                        random_source(f"{args.seed}:anywhere", work), work)
    print(f"mutants: {len(control)} control lines and {len(anywhere)} lines in all"
          + (f" of {' '.join(units)}" if units else "")
          + f"; drawing {args.count} with seed {args.seed}")

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for item in chosen:
        file, number = item.rsplit(":", 1)
        line = (REPO / file).read_text().splitlines()[int(number) - 1]
        code, comment = split_comment(line)
        name, mutated = pick_operator(args.seed, item, code)
        if mutated is None:
            continue
        row = {"id": f"M{next_id:03d}", "file": file, "line": number, "old": line.strip(),
               "new": (mutated + comment).strip(), "test": default_test(unit_of(file)),
               "status": "drawn"}
        rows.append(row)
        next_id += 1
        print(f"  {row['id']} {file}:{number} {name}: {row['old']}  ->  {row['new']}")
    write_table(header, rows)
    print(f"mutants: {len(rows)} rows in {TABLE.relative_to(REPO)}")


# Running
def apply(row, rtl_copy):
    # Plant the fault and give its line number, or None with gone or ambiguous and the reason
    path = rtl_copy.parent / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    wanted = int(row["line"]) - 1
    places = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not places:
        return None, "gone", "the line is no longer in the file"
    # Take a moved line only when its text is unique, because a repeated text may be another line
    if wanted in places:
        index = wanted
    elif len(places) == 1:
        index = places[0]
    else:
        return None, "ambiguous", (f"line {row['line']} does not hold the row's text, which occurs "
                      f"{len(places)} times (lines "
                      + ", ".join(str(place + 1) for place in places) + ")")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1, "", ""


# Verilator configuration shared by every build of a run, see write_config
CONFIG = None


def config_args():
    return ["--config", str(CONFIG)] if CONFIG else []


def write_config(rows):
    """Keep every module that holds a row's line out of its parent, and every signal of it, so
    that a fault changes only the C++ of its own module and neither its class layout nor the
    headers that every file includes, and the compiler cache serves the rest of each build. The
    file is the same for every row, because a different split would change every file."""
    modules = set()
    for row in rows:
        path = REPO / row["file"]
        if path.is_file() and re.search(rf"^module {path.stem}\b", path.read_text(), re.M):
            modules.add(path.stem)
    path = REPO / "build" / "mutants" / "no_inline.vlt"
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("`verilator_config\n" + "".join(
        f'no_inline -module "{module}"\npublic_flat_rw -module "{module}" -var "*"\n'
        for module in sorted(modules)))
    return path


def processor_seconds(out):
    # Processor time of the builds and tests of one runner output folder
    total = 0.0
    for name, column in (("builds.tsv", 4), ("results.tsv", 5)):
        path = out / name
        if path.exists():
            for line in path.read_text().splitlines():
                fields = line.split("\t")
                if len(fields) > column:
                    total += float(fields[column])
    return total


def run_one(test, rtl, out, limit, jobs, root=REPO):
    command = [sys.executable, str(root / "scripts" / "run_tests.py"), "--exact", "--tests", test,
               "--rtl", str(rtl), "--out", str(out), "--jobs", str(jobs),
               "--test-timeout", str(limit), "--quick-build"] + config_args()
    subprocess.run(command, cwd=root, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    results = out / "results.tsv"
    if not results.exists():
        return "error", "the runner left no results"
    for line in results.read_text().splitlines():
        fields = line.split("\t")
        if fields[0] == test:
            return fields[2], fields[4] if len(fields) > 4 else ""
    return "error", f"test {test} not found"


def run_many(tests, rtl, out, limit, jobs):
    if out.exists():
        shutil.rmtree(out)
    command = [sys.executable, str(REPO / "scripts" / "run_tests.py"), "--exact", "--tests",
               ",".join(tests), "--rtl", str(rtl), "--out", str(out), "--jobs", str(jobs),
               "--test-timeout", str(limit), "--quick-build"] + config_args()
    subprocess.run(command, cwd=REPO, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    found = {test: ("error", "the runner left no result") for test in tests}
    results = out / "results.tsv"
    if results.exists():
        for line in results.read_text().splitlines():
            fields = line.split("\t")
            if fields[0] in found:
                found[fields[0]] = (fields[2], fields[4] if len(fields) > 4 else "")
    return found


def testbench_groups(tests):
    # Map each named test to its testbench build, which the tests of one testbench share
    errors = []
    listed = read_lists(list_files([REPO / "dv"], None), errors)
    return {test.name: (test.dir, test.top, ",".join(test.params) or "-")
            for test in listed if test.name in tests}


def run_row(row, limit, jobs):
    work = REPO / "build" / "mutants" / row["id"]
    if work.exists():
        shutil.rmtree(work)
    rtl_copy = work / "rtl"
    shutil.copytree(REPO / "rtl", rtl_copy)

    # Plant a fault of the testbench or reference model in a copy of dv/ and the runner, which
    # then builds from the copy
    root = REPO
    if not row["file"].startswith("rtl/"):
        root = work
        for folder in ("dv", "scripts"):
            shutil.copytree(REPO / folder, work / folder)
    planted, outcome, problem = apply(row, rtl_copy)
    if planted is None:
        shutil.rmtree(work, ignore_errors=True)
        return row, outcome, problem, None
    result, reason = run_one(row["test"], rtl_copy, work / "out", limit, jobs, root)
    row["cpu"] = processor_seconds(work / "out")
    # Keep the run and build logs and drop the copy and the simulator, because each row's build
    # is large and a build error names its build log
    for folder in ("rtl", "dv", "scripts"):
        shutil.rmtree(work / folder, ignore_errors=True)
    for build in (work / "out" / "obj").glob("*"):
        drop_objects(build, keep=("build.log",))
    outcome = {"fail": "killed", "pass": "survived", "build": "nobuild",
               "timeout": "timeout"}.get(result, "error")

    # Run a survivor's recorded proof again, because a later RTL change can undo it
    proof = PROOF.match(row["status"])
    if outcome == "survived" and proof:
        target = proof.group(1).split()
        print(f"{row['id']} survived its test, running make {' '.join(target)}", flush=True)
        done = subprocess.run(["make", "-s"] + target, cwd=REPO, capture_output=True, text=True)
        (work / "proof.log").write_text(done.stdout + done.stderr)
        if done.returncode != 0:
            outcome = "proof failed"
            reason = f"make {' '.join(target)} exits {done.returncode}, log in {work / 'proof.log'}"
    return row, outcome, reason, planted


def run(args):
    header, rows = read_table()
    enabled = enabled_units(header)
    waivers = [row for row in rows if row["status"].startswith("waived")]
    chosen = [row for row in rows if unit_of(row["file"]) in enabled]
    if args.ids:
        chosen = [row for row in rows if row["id"] in args.ids.split(",")]
    print(f"mutants: {len(rows)} rows, enabled units: {' '.join(enabled) or 'none'}, "
          f"{len(chosen)} to run", flush=True)
    errors = 0
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
        errors += 1

    # Check every row's status, because a survivor passes only when proved or waived
    for row in rows:
        if not STATUS.match(row["status"]):
            print(f"{row['id']} error: status '{row['status'].split(':')[0]}' is none of drawn, "
                  "killed, survived, 'equivalent: make <target>' or 'waived: <reason>'")
            errors += 1

    # Every named test must pass on the unchanged RTL first. Each testbench's baseline runs as
    # one task beside the rows, so that the rows of a testbench start once its own tests pass.
    counts = {}
    groups = testbench_groups(sorted({row["test"] for row in chosen}))
    for row in chosen:
        if row["test"] not in groups:
            problem = "no test named" if row["test"] == "-" else "test not in any tests.list"
            print(f"{row['id']} error: {problem}")
            counts["error"] = counts.get("error", 0) + 1
    # Take the baseline of each test from a finished run of the same tree where one is named,
    # so that the testbenches are not built again for it
    earlier = {}
    if args.baseline:
        path = Path(args.baseline)
        if not path.is_file():
            print(f"mutants: baseline {args.baseline} is missing")
            return 1
        for line in path.read_text().splitlines():
            fields = line.split("\t")
            if len(fields) >= 3:
                earlier[fields[0]] = (fields[2], fields[4] if len(fields) > 4 else "")
        print(f"mutants: baseline of {sum(test in earlier for test in groups)} tests taken from "
              f"{args.baseline}", flush=True)
    base_share = max(1, args.jobs // max(1, min(len(set(groups.values())), args.jobs)))
    row_share = max(1, args.jobs // max(1, min(len(chosen), args.jobs)))
    global CONFIG
    CONFIG = write_config(chosen)
    held = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        waiting = set()
        if earlier:
            found = {test: earlier[test] for test in groups if test in earlier}
            future = concurrent.futures.Future()
            future.set_result(found)
            waiting.add(future)
        for key in sorted(set(groups.values())):
            tests = sorted(test for test, bench in groups.items()
                           if bench == key and test not in earlier)
            if not tests:
                continue
            name = ".".join([Path(key[0]).name, key[1]] + ([key[2]] if key[2] != "-" else []))
            out = REPO / "build" / "mutants" / "baseline" / name
            waiting.add(pool.submit(run_many, tests, REPO / "rtl", out, args.test_timeout,
                                    base_share))
        while waiting:
            done, waiting = concurrent.futures.wait(
                waiting, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                value = future.result()
                if isinstance(value, dict):
                    for test, result in sorted(value.items()):
                        print(f"baseline {test}: {result[0]} {result[1]}", flush=True)
                    for row in chosen:
                        if row["test"] not in value:
                            continue
                        if value[row["test"]][0] == "pass":
                            # Run one row of each testbench first when no baseline build has
                            # filled the compiler cache, and its other rows once it is done
                            bench = groups[row["test"]]
                            if bench in held:
                                held[bench].append(row)
                                continue
                            if row["test"] in earlier:
                                held[bench] = []
                            waiting.add(pool.submit(run_row, row, args.test_timeout, row_share))
                        else:
                            print(f"{row['id']} error: test {row['test']} does not pass on "
                                  "the unchanged RTL")
                            counts["error"] = counts.get("error", 0) + 1
                    continue
                row, outcome, reason, planted = value
                for other in held.pop(groups.get(row["test"]), []):
                    waiting.add(pool.submit(run_row, other, args.test_timeout, row_share))
                waived = row["status"].startswith(EXCUSED) and bool(STATUS.match(row["status"]))
                if outcome == "survived" and waived:
                    outcome = f"survived ({row['status'].split(':')[0]})"
                counts[outcome] = counts.get(outcome, 0) + 1
                moved = planted is not None and planted != int(row["line"])
                print(f"{row['id']} {outcome}: {row['file']}:{row['line']} {row['test']}"
                      + (f" (planted at line {planted}, the row is behind it)" if moved else "")
                      + (f" ({reason})" if reason and outcome != "killed" else ""), flush=True)
                if args.record and not waived and outcome in ("killed", "survived"):
                    row["status"] = outcome
    if args.record:
        write_table(header, rows)

    bad = sum(count for outcome, count in counts.items()
              if outcome not in ("killed", "survived (waived)", "survived (equivalent)"))
    summary = ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items()))
    print(f"mutants: {summary or 'nothing run'}")
    print(f"mutants: processor time of the rows {sum(row.get('cpu', 0.0) for row in chosen):.0f} s")
    if counts.get("nobuild") or counts.get("gone"):
        print("mutants: rows that do not build or whose line is gone leave the table "
              "(scripts/mutants.py prune)")
    if counts.get("ambiguous"):
        print("mutants: rows whose text occurs more than once must name the line that holds it")
    return 1 if bad or errors else 0


def prune_check(row):
    work = REPO / "build" / "mutants" / row["id"]
    rtl_copy = work / "rtl"
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(REPO / "rtl", rtl_copy)
    planted, outcome, problem = apply(row, rtl_copy)
    if planted is None:
        return "line gone" if outcome == "gone" else f"kept, {problem}"
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", "zt_cluster", "-f", "rtl/zt_sim.f"]
    done = subprocess.run(command, cwd=work, capture_output=True)
    return "does not build" if done.returncode != 0 else None


def prune(args):
    header, rows = read_table()

    # Lint every row's copy in parallel, then keep the table order
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(prune_check, rows))
    kept = []
    for row, verdict in zip(rows, verdicts):
        if verdict and verdict.startswith("kept"):
            print(f"{row['id']} {verdict}")
            kept.append(row)
        elif verdict:
            print(f"{row['id']} removed: {verdict}")
        else:
            kept.append(row)
    write_table(header, kept)
    print(f"mutants: {len(kept)} of {len(rows)} rows kept")
    return 0


def copy(args):
    _, rows = read_table()
    found = [row for row in rows if row["id"] == args.id]
    if not found:
        sys.exit(f"mutants: no row {args.id} in {TABLE.relative_to(REPO)}")
    target = Path(args.folder) / "rtl"
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(REPO / "rtl", target)
    line, _, problem = apply(found[0], target)
    if line is None:
        sys.exit(f"mutants: {args.id} not applied to {found[0]['file']}: {problem}")
    print(f"mutants: {args.id} applied to {target}/{Path(found[0]['file']).name} line {line}")
    return 0


def main():
    parser = argparse.ArgumentParser(description="Draw and run planted faults")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="append rows drawn from the unit RTL")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", default="1")
    draw_parser.add_argument("--since", default="",
                             help="draw only from RTL lines added since this revision")
    draw_parser.add_argument("--units", default="",
                             help="comma-separated units to draw from, for a unit's first share")
    run_parser = commands.add_parser("run", help="run the rows of the enabled units")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--ids", default="", help="comma-separated row ids, enabled or not")
    run_parser.add_argument("--test-timeout", type=int, default=600)
    run_parser.add_argument("--baseline", default="",
                            help="results.tsv of a test run of the same tree, taken as the "
                                 "baseline of the tests it holds")
    run_parser.add_argument("--record", action="store_true",
                            help="write killed or survived into the status column")
    prune_parser = commands.add_parser("prune",
                                       help="remove rows that do not build or whose line is gone")
    prune_parser.add_argument("--jobs", type=int, default=4)
    copy_parser = commands.add_parser("copy", help="write a copy of rtl/ with one fault applied")
    copy_parser.add_argument("id")
    copy_parser.add_argument("folder", help="the copy goes to FOLDER/rtl")
    parser.add_argument("--table", default=str(TABLE),
                        help="table of rows, dv/mutants/model_mutants.tsv for the model's faults")
    args = parser.parse_args()
    set_table(Path(args.table).resolve())
    if args.command == "copy":
        return copy(args)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "run":
        return run(args)
    return prune(args)


if __name__ == "__main__":
    sys.exit(main())
