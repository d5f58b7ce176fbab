#!/usr/bin/env python3
"""Test runner"""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wno-fatal",
    "--x-assign", "unique",
    "--x-initial", "unique",
    # Compile at -O1: the cluster testbench then builds about three times faster than at the
    # default -Os and runs as fast
    "-CFLAGS", "-O1",
    # Compile the many small cold files of the test classes together, because every compile
    # spends about a second loading the precompiled header. A unit testbench has fewer files
    # than groups and is compiled file by file.
    "--output-groups", "64",
]

# Line and branch points of the measured RTL and the testbench's covergroups, for make coverage
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]

# Unit testbenches whose tests run long enough that their builds keep -O1 with coverage points.
# The walker's tests took 72 s of the 123 s of all unit tests at -O1, and 421 s at -O0.
LONG_UNIT_TESTS = {"dv/unit/ptw"}

# Priority of the unit testbench builds below the cluster builds, which take longest
UNIT_NICE = 10

# Compiler cache shared by every build of the checkout, the planted-fault copies included
CCACHE_DIR = REPO / "build" / "ccache"

SHARED_PACKAGES = [
    ("zt_ref_pkg", "dv/model/zt_ref_pkg.sv"),
    ("zt_tb_pkg", "dv/tb/zt_tb_pkg.sv"),
]

ERROR_LINE = re.compile(r"%(Error|Fatal)\b|Assertion failed")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


class Test:
    def __init__(self, name, dir, top, params, plusargs, status, origin):
        self.name = name
        self.dir = dir
        self.top = top
        self.params = params
        self.plusargs = plusargs
        self.status = status
        self.origin = origin
        self.result = None
        self.reason = ""
        self.seconds = 0.0
        self.cpu = 0.0
        self.log = None

    @property
    def seed(self):
        for arg in self.plusargs:
            match = re.fullmatch(r"\+seed=(\d+)", arg)
            if match:
                return int(match.group(1))
        return 1


class Build:
    def __init__(self, dir, top, params):
        self.dir = dir
        self.top = top
        self.params = params
        self.ok = False
        self.reason = ""
        self.seconds = 0.0
        self.cpu = 0.0
        self.tests = []
        self.coverage = False
        self.quick = False
        self.configs = []

    @property
    def key(self):
        text = self.dir.strip("/").replace("/", "_") + "." + self.top
        if self.params:
            digest = hashlib.sha1(",".join(self.params).encode()).hexdigest()[:8]
            text += "." + digest
        return text


def build_cores(build):
    for item in build.params:
        name, _, value = item.partition("=")
        if name == "CORES" and value.isdigit():
            return int(value)
    return 4


def cluster_build(build):
    return build.dir.startswith("dv/tb")


class Jobserver:
    """Compile slots that the makes of several builds share, as a GNU make fifo jobserver"""

    def __init__(self, name, jobs, folder):
        self.jobs = max(1, jobs)
        self.path = folder / f"jobserver-{name}"
        self.path.unlink(missing_ok=True)
        os.mkfifo(self.path)
        # Hold the fifo open for the whole run, so that the slots outlive every make. Each make
        # runs one compile without a slot, so the fifo holds one slot fewer than the jobs.
        self.handle = os.open(self.path, os.O_RDWR)
        os.write(self.handle, b"+" * (self.jobs - 1))

    def environment(self):
        # Verilator runs make without -j when MAKEFLAGS names a jobserver, so make joins it
        return dict(os.environ, MAKEFLAGS=f" -j{self.jobs} --jobserver-auth=fifo:{self.path}")

    def close(self):
        os.close(self.handle)
        self.path.unlink(missing_ok=True)


def run_limited(command, handle, limit, env=None, nice=0):
    """Run a command and give its exit status and the processor time (user plus system) of the
    command and every process it waited for"""
    # Kill the whole process group at the limit, so that no compiler is left running
    if nice:
        command = ["nice", "-n", str(nice)] + command
    process = subprocess.Popen(command, cwd=REPO, stdout=handle, stderr=subprocess.STDOUT,
                               start_new_session=True, env=env)
    deadline = time.monotonic() + limit
    pause = 0.05
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            raise subprocess.TimeoutExpired(command, limit)
        time.sleep(pause)
        pause = min(0.5, pause * 2)


def split_field(field):
    return [] if field == "-" else [item for item in field.split(",") if item]


def list_files(search_roots, lists):
    if lists:
        return [Path(item).resolve() for item in lists]
    return [path for root in search_roots for path in sorted(Path(root).rglob("tests.list"))]


def read_lists(files, errors):
    tests = []
    for path in files:
        if not path.is_file():
            errors.append(f"test list {os.path.relpath(path, REPO)} does not exist")
            continue
        origin = os.path.relpath(path, REPO)
        for number, line in enumerate(path.read_text().splitlines(), 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            where = f"{origin}:{number}"
            if len(fields) != 6:
                errors.append(f"{where}: expected 6 fields, found {len(fields)}")
                continue
            name, dir, top, params, plusargs, status = fields
            if status not in ("pass", "known"):
                errors.append(f"{where}: status must be pass or known, not {status}")
                continue
            param_list = split_field(params)
            bad = [item for item in param_list if not re.fullmatch(r"\w+=\S+", item)]
            if bad:
                errors.append(f"{where}: malformed parameter {bad[0]}")
                continue
            plusarg_list = split_field(plusargs)
            bad = [item for item in plusarg_list if not item.startswith("+")]
            if bad:
                errors.append(f"{where}: plusarg {bad[0]} does not start with +")
                continue
            if not (REPO / dir).is_dir():
                errors.append(f"{where}: test directory {dir} does not exist")
                continue
            tests.append(Test(name, dir.rstrip("/"), top, param_list, plusarg_list,
                              status, where))
    seen = {}
    for test in tests:
        if test.name in seen:
            errors.append(f"{test.origin}: test name {test.name} also used at {seen[test.name]}")
        seen[test.name] = test.origin
    return tests


def select(tests, patterns, exact):
    if not patterns:
        return tests
    chosen = []
    for test in tests:
        for pattern in patterns:
            if exact:
                hit = test.name == pattern
            elif any(char in pattern for char in "*?["):
                hit = fnmatch.fnmatchcase(test.name, pattern)
            else:
                hit = pattern in test.name
            if hit:
                chosen.append(test)
                break
    return chosen


def read_file_list(path):
    files = []
    for line in path.read_text().splitlines():
        text = re.split(r"#|//", line, maxsplit=1)[0].strip()
        if text:
            files.append(text)
    return files


def mentions(paths, word):
    pattern = re.compile(r"\b" + word + r"\b")
    for path in paths:
        full = REPO / path
        if full.suffix in (".sv", ".svh", ".v") and full.is_file():
            if pattern.search(full.read_text(errors="replace")):
                return True
    return False


def test_sources(dir, top):
    folder = REPO / dir
    listed = [path for path in (folder / f"{top}.f", folder / "files.f") if path.is_file()]
    if listed:
        # Drop RTL entries, because the runner names the RTL itself
        own = [item for item in read_file_list(listed[0])
               if not item.startswith(("-", "+", "rtl/"))]
    else:
        names = sorted(path.name for path in folder.glob("*.sv"))
        packages = [name for name in names if name.endswith("_pkg.sv")]
        others = [name for name in names if not name.endswith("_pkg.sv")]
        extra = sorted(path.name for path in folder.glob("*.c")) + \
            sorted(path.name for path in folder.glob("*.cpp"))
        own = [f"{dir}/{name}" for name in packages + others + extra]

    # Pull in the shared model and testbench packages when any source names them
    needed = []
    changed = True
    while changed:
        changed = False
        for package, path in SHARED_PACKAGES:
            if path not in own and path not in needed and mentions(own + needed, package):
                needed.append(path)
                changed = True
    ordered = [path for _, path in SHARED_PACKAGES if path in needed]
    return ordered + own


def build_command(build, rtl, obj_dir, jobs):
    rtl_rel = os.path.relpath(rtl, REPO)
    flags = list(VERILATOR_FLAGS)
    if build.coverage:
        # Compile cold code at -O0, because the simulator registers every coverage point in one
        # cold function that takes the compiler half an hour at -O1 in the cluster build. A unit
        # testbench runs few cycles, so its fast code is compiled at -O0 too.
        index = flags.index("-CFLAGS")
        del flags[index:index + 2]
        fast = "-O1" if cluster_build(build) or build.dir in LONG_UNIT_TESTS else "-O0"
        flags += COVERAGE_FLAGS + ["-MAKEFLAGS", f"OPT_FAST={fast}", "-MAKEFLAGS",
                                   "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-O1"]
    elif build.quick:
        # Compile everything at -O0 for a build that runs one short test, such as a planted
        # fault's, because its compile costs far more than the run. Without the data-flow
        # optimization a change inside one module keeps the names of the other modules'
        # temporaries, so that their C++ stays the same. Without precompiled headers the
        # compiler cache serves every unchanged file, where a new header missed it for some.
        index = flags.index("-CFLAGS")
        del flags[index:index + 2]
        flags += ["-fno-dfg", "-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0",
                  "-MAKEFLAGS", "OPT_GLOBAL=-O0", "-MAKEFLAGS", "VK_PCH_I_FAST=",
                  "-MAKEFLAGS", "VK_PCH_I_SLOW="]
    flags += build.configs
    # Compile through ccache when it is installed, because most builds share the simulator's
    # runtime and a planted fault changes only a few files of its testbench
    if shutil.which("ccache"):
        flags += ["-MAKEFLAGS", "OBJCACHE=ccache"]
    command = ["verilator"] + flags + ["--verilate-jobs", str(jobs)]
    command += ["--top-module", build.top, "-Mdir", str(obj_dir), "-o", "sim"]
    command += [f"-G{item}" for item in build.params]
    for include in (build.dir, "dv/model", "dv/tb"):
        if (REPO / include).is_dir():
            command.append(f"+incdir+{include}")
    # Name the packages ahead of everything, because a package found through -y is read after
    # the module that first imports it
    command.append(f"{rtl_rel}/zt_pkg.sv")
    command += sorted(f"{rtl_rel}/{path.name}" for path in Path(rtl).glob("*_pkg.sv")
                      if path.name != "zt_pkg.sv")
    for folder in ("", "/lib", "/macros"):
        command += ["-y", f"{rtl_rel}{folder}"]
    command += sorted(os.path.relpath(path, REPO) for path in Path(rtl, "assert").glob("*.sv"))
    command += test_sources(build.dir, build.top)
    return command


def drop_objects(obj_dir, keep=("sim", "build.log")):
    """Remove everything but the files named in keep, by default the linked simulator and the
    build log, because a cluster build leaves over a gigabyte of generated C++ and objects and a
    full run holds dozens of builds; the compiler cache keeps the objects that a rebuild needs"""
    for path in obj_dir.iterdir():
        if path.name in keep:
            continue
        if path.is_dir() and not path.is_symlink():
            shutil.rmtree(path, ignore_errors=True)
        else:
            path.unlink(missing_ok=True)


def run_build(build, rtl, out, jobserver, limit, keep_objects=False, nice=0):
    obj_dir = out / "obj" / build.key
    obj_dir.mkdir(parents=True, exist_ok=True)
    log = obj_dir / "build.log"
    start = time.monotonic()
    try:
        command = build_command(build, rtl, obj_dir, jobserver.jobs)
        with open(log, "w") as handle:
            handle.write(" ".join(command) + "\n")
            handle.flush()
            status, build.cpu = run_limited(command, handle, limit, jobserver.environment(), nice)
        build.ok = status == 0 and (obj_dir / "sim").is_file()
        if not build.ok:
            build.reason = f"build error, see {os.path.relpath(log, REPO)}"
        elif not keep_objects:
            drop_objects(obj_dir)
    except subprocess.TimeoutExpired:
        build.reason = f"build took over {limit} s"
    except OSError as error:
        build.reason = f"build could not start: {error}"
    build.seconds = time.monotonic() - start
    state = "ok" if build.ok else "FAILED"
    say(f"build {build.dir} {build.top} {','.join(build.params) or '-'}: {state} "
        f"({build.seconds:.0f} s, processor {build.cpu:.0f} s)")
    return build


def run_test(test, build, out, limit):
    run_dir = out / "run" / test.name
    run_dir.mkdir(parents=True, exist_ok=True)
    test.log = run_dir / "run.log"
    if not build.ok:
        test.result = "build"
        test.reason = build.reason
        return test
    command = [str(out / "obj" / build.key / "sim"), "+verilator+rand+reset+2",
               f"+verilator+seed+{test.seed}"] + test.plusargs
    # Remove the points of an earlier run, so that a run that writes none leaves none
    coverage = run_dir / "coverage.dat"
    coverage.unlink(missing_ok=True)
    if build.coverage:
        command.append(f"+verilator+coverage+file+{os.path.relpath(coverage, REPO)}")
    start = time.monotonic()
    try:
        with open(test.log, "w") as handle:
            handle.write(" ".join(command) + "\n")
            handle.flush()
            status, test.cpu = run_limited(command, handle, limit)
        test.seconds = time.monotonic() - start
        lines = test.log.read_text(errors="replace").splitlines()[1:]
        errors = [line for line in lines if ERROR_LINE.search(line)]
        passed = any(line.startswith("PASS") for line in lines)
        if status != 0:
            test.result = "fail"
            test.reason = f"exit {status}" + (f": {errors[0].strip()}" if errors else "")
        elif errors:
            test.result = "fail"
            test.reason = errors[0].strip()
        elif not passed:
            test.result = "fail"
            test.reason = "no PASS line"
        else:
            test.result = "pass"
    except subprocess.TimeoutExpired:
        test.seconds = time.monotonic() - start
        test.result = "timeout"
        test.reason = f"over {limit} s of wall-clock time"
    except OSError as error:
        test.result = "fail"
        test.reason = f"could not start: {error}"
    return test


def report(test, counter, total):
    ok = test.result == "pass"
    if test.status == "pass":
        label = "PASS" if ok else "FAIL"
    else:
        label = "KNOWN-NOW-PASSING" if ok else "KNOWN-FAIL"
    line = f"[{counter:3d}/{total}] {label:17s} {test.name} (seed {test.seed}, {test.seconds:.1f} s)"
    if not ok:
        line += f": {test.reason} [{os.path.relpath(test.log, REPO)}]"
    say(line)


def main():
    parser = argparse.ArgumentParser(description="Build and run the tests listed under dv/")
    parser.add_argument("--tests", default="", help="name patterns, comma or space separated")
    parser.add_argument("--exact", action="store_true", help="patterns are whole test names")
    parser.add_argument("--rtl", default=str(REPO / "rtl"), help="RTL folder to compile")
    parser.add_argument("--out", default=str(REPO / "build" / "tests"), help="output folder")
    parser.add_argument("--search", action="append", help="folder searched for tests.list")
    parser.add_argument("--list", action="append",
                        help="test list read instead of searching for tests.list")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and covergroup points and keep each "
                             "run's coverage.dat")
    parser.add_argument("--quick-build", action="store_true",
                        help="compile every build at -O0, for runs of one short test each")
    parser.add_argument("--config", action="append",
                        help="Verilator configuration file added to every build (repeatable)")
    parser.add_argument("--keep-objects", action="store_true",
                        help="keep the generated C++ and objects of each build")
    parser.add_argument("--test-timeout", type=int,
                        default=int(os.environ.get("TEST_TIMEOUT", "300")))
    parser.add_argument("--build-timeout", type=int,
                        default=int(os.environ.get("BUILD_TIMEOUT", "3600")))
    args = parser.parse_args()

    start = time.monotonic()
    out = Path(args.out).resolve()
    rtl = Path(args.rtl).resolve()
    out.mkdir(parents=True, exist_ok=True)
    summary = out / "summary.txt"
    summary.unlink(missing_ok=True)
    roots = [Path(root).resolve() for root in (args.search or [str(REPO / "dv")])]
    if not os.environ.get("CCACHE_DIR"):
        os.environ["CCACHE_DIR"] = str(CCACHE_DIR)
    os.environ.setdefault("CCACHE_MAXSIZE", "4G")
    # Let ccache take the simulator's precompiled headers and the headers that Verilator has
    # just written, which it otherwise compiles again in every build
    os.environ.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,"
                          "include_file_ctime")

    # Read every list and pick the tests
    errors = []
    tests = read_lists(list_files(roots, args.list), errors)
    for error in errors:
        say(f"tests.list error: {error}")
    patterns = [item for item in re.split(r"[,\s]+", args.tests) if item]
    tests = select(tests, patterns, args.exact)
    if not tests:
        say("no tests found" + (f" matching {args.tests}" if patterns else ""))

    # Group tests by build
    builds = {}
    for test in tests:
        key = (test.dir, test.top, tuple(test.params))
        if key not in builds:
            builds[key] = Build(test.dir, test.top, list(test.params))
            builds[key].coverage = args.coverage
            builds[key].quick = args.quick_build
            builds[key].configs = [str(Path(item).resolve()) for item in args.config or []]
        builds[key].tests.append(test)
    say(f"{len(tests)} tests in {len(builds)} builds, {args.jobs} jobs")
    if shutil.which("ccache"):
        say(f"compiler cache: ccache in {os.path.relpath(os.environ['CCACHE_DIR'], REPO)}")
    else:
        say("compiler cache: none, ccache is not installed")

    # Build in parallel, then run each build's tests as soon as it is ready
    # Start every cluster testbench build at once, because the design is flattened into each
    # and they take longest, and start the unit testbench builds beside them at a lower
    # priority. Each of the two kinds shares --jobs compile slots, so the cluster builds keep
    # most of the processor and the unit builds take what the cluster builds leave.
    cluster = [build for build in builds.values() if cluster_build(build)]
    unit = [build for build in builds.values() if not cluster_build(build)]
    cluster.sort(key=lambda build: -build_cores(build))
    slots = {"cluster": Jobserver("cluster", args.jobs, out),
             "unit": Jobserver("unit", args.jobs, out)}
    counter = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(cluster))) as cluster_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=min(4, args.jobs)) as unit_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as test_pool:
        waiting = {cluster_pool.submit(run_build, build, rtl, out, slots["cluster"],
                                       args.build_timeout, args.keep_objects)
                   for build in cluster}
        waiting |= {unit_pool.submit(run_build, build, rtl, out, slots["unit"],
                                     args.build_timeout, args.keep_objects, UNIT_NICE)
                    for build in unit}

        # Hand out tests as workers free up, those of the cluster builds with the most cores
        # first, so that the tests of the build that finishes last do not wait behind the many
        # tests of a build that finished earlier
        ready = []
        queued = 0
        running = 0
        while waiting:
            done, waiting = concurrent.futures.wait(
                waiting, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                value = future.result()
                if isinstance(value, Build):
                    rank = (not cluster_build(value), -build_cores(value))
                    for test in value.tests:
                        ready.append((rank, queued, test, value))
                        queued += 1
                else:
                    running -= 1
                    counter += 1
                    report(value, counter, len(tests))
            ready.sort(key=lambda item: item[:2])
            while ready and running < args.jobs:
                _, _, test, build = ready.pop(0)
                waiting.add(test_pool.submit(run_test, test, build, out, args.test_timeout))
                running += 1

    for jobserver in slots.values():
        jobserver.close()

    # Write the results for other scripts
    with open(out / "results.tsv", "w") as handle:
        for test in tests:
            handle.write("\t".join([test.name, test.status, test.result or "none",
                                    f"{test.seconds:.1f}", test.reason, f"{test.cpu:.1f}"])
                         + "\n")
    with open(out / "builds.tsv", "w") as handle:
        for build in builds.values():
            handle.write("\t".join([build.key, "ok" if build.ok else "fail",
                                    "coverage" if build.coverage else "plain",
                                    f"{build.seconds:.0f}", f"{build.cpu:.0f}"]) + "\n")

    required = [test for test in tests if test.status == "pass"]
    known = [test for test in tests if test.status == "known"]
    passed = sum(test.result == "pass" for test in required)
    failed = len(required) - passed + len(errors) + (0 if tests else 1)
    say(f"known issues: {sum(test.result != 'pass' for test in known)} still failing, "
        f"{sum(test.result == 'pass' for test in known)} now passing")
    build_cpu = sum(build.cpu for build in builds.values())
    test_cpu = sum(test.cpu for test in tests)
    say(f"processor time {build_cpu + test_cpu:.0f} s: builds {build_cpu:.0f} s, "
        f"tests {test_cpu:.0f} s")
    (out / "processor.txt").write_text(f"{build_cpu + test_cpu:.0f}\n")
    say(f"wall-clock time {time.monotonic() - start:.0f} s")
    summary.write_text(f"{passed} {failed}\n")
    say(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
