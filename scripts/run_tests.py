#!/usr/bin/env python3
"""Build each Verilator testbench once and run the tests of dv/*/tests.list in parallel."""
import argparse
import collections
import concurrent.futures
import contextlib
import filecmp
import glob
import heapq
import itertools
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2", "--verilate-jobs", "1",
    # One object per generated file, so a planted fault recompiles only the files it changes
    "--output-groups", "0",
    # Loops of more than four turns stay loops: the C++ of the router bench shrank from 74 to
    # 40 MB, it compiled in 40 % less time and ran its throughput test 10 % faster. Verilator
    # 5.052 keeps only the last turn's write when such a loop in an initial block, or in a task
    # or always block that waits, assigns parts of one packed variable with <=. The benches
    # build such a value in a local variable and assign it whole.
    "--unroll-count", "4",
]
# Every bench is built once with coverage and the cover points of the test plan, and make test,
# make coverage and the planted faults all use that build. The hierarchical torus builds are the
# exception: with coverage one took over 16 minutes on two cores without finishing.
COVERAGE = ["--coverage-line", "--coverage-user", "-f", "dv/cover/cover.f"]
# The model and the runtime are built at -O1, and code that runs once (Verilator's slow files
# and the long test processes below) at -O0. A folder's build.flags may ask for more (its
# -MAKEFLAGS come later and win). At -O1 the router bench ran router_throughput in 14 CPU s
# against 53 s at -O0, for 40 s more of compiling.
MAKE_FLAGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
DURATIONS = os.path.join(ROOT, "build", "sim", "durations.json")
# The durations of a two-core CI run, copied from build/sim/durations.json, so that a fresh clone
# also starts its longest work first
SEED_DURATIONS = os.path.join(ROOT, "dv", "durations.json")
# A known failure that hangs would hold its cores to the wall-clock limit. The slowest known
# failure that ends by itself takes under a minute.
XFAIL_LIMIT = 180
HIERARCHICAL = {}  # a lock per folder, so that one hierarchical build of it runs at a time
HIERARCHICAL_LOCK = threading.Lock()
# The cores this process may run on, which taskset and container limits lower below os.cpu_count
CORES = len(os.sched_getaffinity(0))


class Cores:
    """Hands out the machine's cores, the longest expected work first.

    A request names the fewest and the most cores it can use. The first waiter gets what is
    free up to its most, so a compile never waits for a core that it could do without.
    """

    def __init__(self, count):
        self.count = count
        self.free = count
        self.waiting = []
        self.order = itertools.count()
        self.condition = threading.Condition()

    @contextlib.contextmanager
    def take(self, fewest, most=None, priority=0.0):
        fewest = max(1, min(fewest, self.count))
        most = max(fewest, min(most or fewest, self.count))
        ticket = (-priority, next(self.order))
        granted = 0
        with self.condition:
            heapq.heappush(self.waiting, ticket)
            self.condition.wait_for(lambda: self.waiting[0] == ticket and self.free >= fewest)
            heapq.heappop(self.waiting)
            granted = min(most, self.free)
            self.free -= granted
            self.condition.notify_all()
        try:
            yield granted
        finally:
            with self.condition:
                self.free += granted
                self.condition.notify_all()


# TEST LISTS
def read_list(path, pattern, share=True):
    tests = []
    folder = os.path.relpath(os.path.dirname(path), ROOT)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 3:
                sys.exit(f"{path}:{number}: expected name, top and file list")
            name, top, filelist = fields[:3]
            if pattern and not re.search(pattern, name):
                continue
            bench = (folder, top, filelist)
            # A row may end its run after limit=SECONDS; the time-out is a failure.
            limits = [int(arg[6:]) for arg in fields[3:] if re.fullmatch(r"limit=\d+", arg)]
            tests.append(dict(name=name, bench=canonical(bench) if share else bench,
                              xfail="xfail" in fields[3:],
                              limit=limits[-1] if limits else None,
                              plusargs=[arg for arg in fields[3:]
                                        if arg != "xfail" and not re.fullmatch(r"limit=\d+", arg)]))
    return tests


def bench_flags(root, bench):
    """Extra Verilator arguments of the bench's folder, and its make variables and threads."""
    path = os.path.join(root, bench[0], "build.flags")
    flags = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                flags += shlex.split(line, comments=True)
    make = list(MAKE_FLAGS)
    threads = 1
    for index, flag in enumerate(flags[:-1]):
        if flag in ("-MAKEFLAGS", "--MAKEFLAGS"):
            make += shlex.split(flags[index + 1])
        if flag in ("--threads", "-threads"):
            threads = int(flags[index + 1])
    return flags, make, threads


def expand_filelist(path, seen=()):
    """The arguments of a file list with every nested -f list read in place, and the lists
    read."""
    if path in seen:
        sys.exit(f"{path}: file list includes itself")
    with open(os.path.join(ROOT, path)) as handle:
        words = shlex.split(handle.read(), comments=True)
    expanded = []
    lists = [path]
    index = 0
    while index < len(words):
        if words[index] == "-f" and index + 1 < len(words):
            nested, nested_lists = expand_filelist(words[index + 1], (*seen, path))
            expanded += nested
            lists += nested_lists
            index += 2
        else:
            expanded.append(words[index])
            index += 1
    return expanded, lists


CANONICAL = {}


def canonical(bench):
    """The bench that builds for every bench of the test lists with the same top, expanded file
    list and build flags, so that such benches share one build. Of those, the one whose file
    list the others include is taken, or else the first by folder and file list, whichever
    tests are chosen."""
    if not CANONICAL:
        benches = {bench}
        for path in glob.glob(os.path.join(ROOT, "dv", "*", "*.list")):
            benches.update(test["bench"] for test in read_list(path, "", share=False))
        groups = collections.defaultdict(list)
        for each in sorted(benches):
            expanded, lists = expand_filelist(each[2])
            groups[(each[1], tuple(expanded), tuple(bench_flags(ROOT, each)[0]))].append(
                (each, lists))
        for members in groups.values():
            shared = [each for each, _ in members
                      if all(each[2] in lists for _, lists in members)]
            for each, _ in members:
                CANONICAL[each] = (shared or [members[0][0]])[0]
    if bench not in CANONICAL:
        CANONICAL.clear()
        return canonical(bench)
    return CANONICAL[bench]


def bench_dir(root, bench):
    folder, top, filelist = bench
    name = f"{os.path.basename(folder)}__{top}__{os.path.basename(filelist).replace('.f', '')}"
    return os.path.join(root, "build", "sim", name)


# BUILD
def reuse_objects(base, obj):
    """Copy the baseline's objects whose C++ is unchanged, so make compiles only the rest.

    Every header must match, because a changed header can change any object.
    """
    def same(name):
        return (os.path.exists(os.path.join(base, name))
                and filecmp.cmp(os.path.join(base, name), os.path.join(obj, name), shallow=False))

    if not os.path.isdir(base) or not all(same(name) for name in os.listdir(obj)
                                          if name.endswith(".h")):
        return 0
    # Verilator output is dated back, so that the copies are newer and make keeps them.
    stamp = time.time() - 5
    for name in os.listdir(obj):
        os.utime(os.path.join(obj, name), (stamp - 5, stamp - 5))
    copied = 0
    for name in os.listdir(base):
        if name.endswith(".gch"):
            source, offset = name.split(".h.")[0] + ".h", 0
        elif name.endswith((".o", ".d")):
            source, offset = name[:-2] + ".cpp", 1
        else:
            continue
        # Objects of the Verilator runtime have no source here and depend on the flags only.
        if os.path.exists(os.path.join(obj, source)) and not same(source):
            continue
        shutil.copy2(os.path.join(base, name), os.path.join(obj, name))
        os.utime(os.path.join(obj, name), (stamp + offset, stamp + offset))
        copied += 1
    return copied


# A test's own sequence, an initial block with its tasks inlined, becomes one coroutine of up to
# 130,000 lines (the torus bench's), which gcc took 780 CPU s to compile at -O2 against 53 s at
# -O0. The file that holds it is compiled without optimization, which cost the torus row
# torus_432_load_short about a tenth more run time.
LONG_PROCESS_LINES = 20000


def long_process_files(obj, top):
    """The generated files of the top model whose initial-block coroutine is longer than
    LONG_PROCESS_LINES."""
    found = []
    for name in sorted(os.listdir(obj)):
        if not (name.startswith(f"V{top}") and name.endswith(".cpp")):
            continue
        start = None
        longest = 0
        with open(os.path.join(obj, name)) as handle:
            for number, line in enumerate(handle):
                if line.startswith("VlCoroutine ") and "_eval_initial__" in line:
                    start = number
                elif line.startswith("}") and start is not None:
                    longest = max(longest, number - start)
                    start = None
        if longest > LONG_PROCESS_LINES:
            found.append(name)
    return found


def deoptimize_long_processes(obj, top):
    """Appends to the top model's makefile a rule that compiles each long test process at -O0,
    with the plain header in place of the precompiled one built for the other options."""
    names = long_process_files(obj, top)
    if names:
        with open(os.path.join(obj, f"V{top}.mk"), "a") as handle:
            for name in names:
                target = name[:-4] + ".o"
                handle.write(f"{target}: override OPT_FAST := -O0\n"
                             f"{target}: override VK_PCH_I_FAST := -include V{top}__pch.h\n")
    return names


def build(cores, root, bench, base=None, priority=0.0):
    """Verilate and compile one testbench under root; returns the binary or None, a log and
    the seconds spent building, not counting the wait for cores.

    With a baseline build, only the C++ that differs from it is compiled.
    """
    folder, top, filelist = bench
    obj = bench_dir(root, bench)
    shutil.rmtree(obj, ignore_errors=True)
    os.makedirs(obj)
    flags, make, _ = bench_flags(root, bench)
    jobs = max(2, cores.count // 2)
    coverage = [] if "--hierarchical" in flags else COVERAGE
    verilate = ["verilator", *VERILATOR_FLAGS, "-MAKEFLAGS", " ".join(MAKE_FLAGS), *flags,
                "--top-module", top,
                "-f", filelist, *coverage, "--Mdir", obj, "-o", "sim"]
    log = os.path.join(obj, "build.log")
    busy = 0.0
    with open(log, "w") as handle:
        # A hierarchical build verilates its blocks first, one at a time, and then compiles them
        # in parallel. Verilator's own --build runs that makefile with -j, where the rule that
        # verilates a block has two targets and can start twice at once, and the two runs then
        # write the same headers while they are compiled. The benches of one folder share their
        # blocks' C++, so they build one at a time, and a later one takes the block objects from
        # ccache where CI sets OBJCACHE.
        if "--hierarchical" in flags:
            hier = ["make", "-C", obj, "-f", f"V{top}_hier.mk", *make]
            with HIERARCHICAL_LOCK:
                folder_lock = HIERARCHICAL.setdefault((root, folder), threading.Lock())
            with folder_lock, cores.take(1, 2, priority):
                begin = time.time()
                result = subprocess.run(verilate, cwd=root, stdout=handle,
                                        stderr=subprocess.STDOUT)
                for step in (["-j", "1", "hier_verilation"], ["-j", str(jobs), "hier_build"]):
                    if result.returncode != 0:
                        break
                    if step[-1] == "hier_build":
                        handle.write(f"compiled at -O0: {deoptimize_long_processes(obj, top)}\n")
                    handle.flush()
                    result = subprocess.run(hier + step, cwd=root, stdout=handle,
                                            stderr=subprocess.STDOUT)
                busy += time.time() - begin
        else:
            with cores.take(1, 1, priority):
                begin = time.time()
                result = subprocess.run(verilate, cwd=root, stdout=handle,
                                        stderr=subprocess.STDOUT)
                busy += time.time() - begin
            if result.returncode == 0:
                handle.write(f"compiled at -O0: {deoptimize_long_processes(obj, top)}\n")
                if base:
                    handle.write(f"reused {reuse_objects(base, obj)} objects of {base}\n")
                    handle.flush()
                with cores.take(1, jobs, priority) as granted:
                    begin = time.time()
                    result = subprocess.run(["make", "-C", obj, "-f", f"V{top}.mk", "-j",
                                             str(granted), *make],
                                            cwd=root, stdout=handle, stderr=subprocess.STDOUT)
                    busy += time.time() - begin
    binary = os.path.join(obj, "sim")
    if result.returncode != 0 or not os.path.exists(binary):
        return None, log, busy
    return binary, log, busy


# RUN
def coverage_file(root, test):
    return os.path.join(root, "build", "sim", "cov", test["name"] + ".dat")


def run_test(cores, root, test, binary, timeout, priority=0.0):
    seed = 1
    for arg in test["plusargs"]:
        match = re.match(r"\+seed=(\d+)", arg)
        if match:
            seed = int(match.group(1))
    log = os.path.join(root, "build", "sim", "logs", test["name"] + ".log")
    data = coverage_file(root, test)
    os.makedirs(os.path.dirname(log), exist_ok=True)
    os.makedirs(os.path.dirname(data), exist_ok=True)
    if os.path.exists(data):
        os.remove(data)
    command = [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               f"+verilator+coverage+file+{data}", *test["plusargs"]]
    threads = bench_flags(root, test["bench"])[2]
    with cores.take(threads, threads, priority):
        begin = time.time()
        try:
            result = subprocess.run(command, cwd=root, capture_output=True, text=True,
                                    timeout=timeout)
            output = result.stdout + result.stderr
            code = result.returncode
        except subprocess.TimeoutExpired as error:
            output = (error.stdout or b"").decode(errors="replace") + "\nWALL-CLOCK TIMEOUT\n"
            code = -1
        seconds = time.time() - begin
    with open(log, "w") as handle:
        handle.write(output)
    passed = (code == 0 and "TEST PASSED" in output and "%Error" not in output
              and "Assertion failed" not in output)
    return dict(passed=passed, log=log, seconds=seconds, timeout="WALL-CLOCK TIMEOUT" in output)


class Session:
    """Builds each bench once and runs tests, all on one pool of threads and cores.

    Work is started in order of its expected length, taken from the last run where known.
    A build counts with the longest test waiting for it, so the longest chain starts first.
    """

    def __init__(self, cores, pool, timeout, keep_builds=False, xfail_limit=None):
        self.cores = cores
        self.pool = pool
        self.timeout = timeout
        self.xfail_limit = xfail_limit
        self.keep_builds = keep_builds
        self.builds = {}
        self.build_seconds = {}
        self.lock = threading.Lock()
        self.durations = {}
        for path in (SEED_DURATIONS, DURATIONS):
            if os.path.exists(path):
                with open(path) as handle:
                    self.durations.update(json.load(handle))

    # EXPECTED LENGTHS
    def build_estimate(self, bench):
        name = "build " + os.path.basename(bench_dir(ROOT, bench))
        if name in self.durations:
            return self.durations[name]
        return 180.0 if "--hierarchical" in bench_flags(ROOT, bench)[0] else 60.0

    def test_estimate(self, test):
        """Seconds of the last passing run, or the bench's build time as a guess of its size."""
        if test["name"] in self.durations:
            estimate = self.durations[test["name"]]
        else:
            estimate = self.build_seconds.get(test["bench"], self.build_estimate(test["bench"]))
        return min(estimate, self.test_timeout(test))

    def test_timeout(self, test):
        if test["limit"]:
            return min(self.timeout, test["limit"])
        if test["xfail"] and self.xfail_limit:
            return min(self.timeout, self.xfail_limit)
        return self.timeout

    # BUILDS AND TESTS
    def binary(self, bench, priority=0.0):
        """The bench's binary, or None when it does not build; waits for the build."""
        with self.lock:
            if bench not in self.builds:
                self.builds[bench] = self.pool.submit(self._build, bench, priority)
            future = self.builds[bench]
        return future.result()

    def _build(self, bench, priority):
        existing = os.path.join(bench_dir(ROOT, bench), "sim")
        if self.keep_builds and os.path.exists(existing):
            return existing
        binary, log, self.build_seconds[bench] = build(self.cores, ROOT, bench, priority=priority)
        if binary is None:
            with open(log) as handle:
                print(f"BUILD FAILED {bench[1]} ({bench[2]})\n{handle.read()[-3000:]}",
                      flush=True)
        return binary

    def test(self, test):
        return self.pool.submit(self._test, test)

    def _test(self, test):
        binary = self.binary(test["bench"])
        if binary is None:
            return dict(passed=False, log="build failed", seconds=0, timeout=False)
        return run_test(self.cores, ROOT, test, binary, self.test_timeout(test),
                        self.test_estimate(test))


def all_tests(pattern=""):
    return [test for path in sorted(glob.glob(os.path.join(ROOT, "dv", "*", "tests.list")))
            for test in read_list(path, pattern)]


def start(session, tests):
    """Queues the builds, the longest chain of build and test first, then the tests. The tests
    of a bench take their longest one, or their sum spread over all cores where that is longer,
    so that on few cores the benches with the most tests build first."""
    longest = collections.defaultdict(float)
    total = collections.defaultdict(float)
    for test in tests:
        estimate = session.test_estimate(test)
        longest[test["bench"]] = max(longest[test["bench"]], estimate)
        total[test["bench"]] += estimate
    chains = {bench: max(longest[bench], total[bench] / session.cores.count) for bench in longest}
    for bench in sorted(chains, key=lambda bench: -chains[bench] - session.build_estimate(bench)):
        with session.lock:
            if bench not in session.builds:
                session.builds[bench] = session.pool.submit(
                    session._build, bench, chains[bench] + session.build_estimate(bench))
    return {test["name"]: session.test(test) for test in tests}


def report(tests, futures, session):
    """Prints one line per test, the longest builds and the summary; returns the failure count."""
    durations = dict(session.durations)
    passed = failed = xfailed = 0
    for test in tests:
        result = futures[test["name"]].result()
        seconds = f"{result['seconds']:.0f} s"
        if result["timeout"]:
            seconds += ", stopped at its time limit"
        if result["passed"]:
            durations[test["name"]] = round(result["seconds"], 1)
        if test["xfail"]:
            if result["passed"]:
                failed += 1
                print(f"XPASS {test['name']} ({seconds}, listed as a known failure; remove xfail)")
            else:
                xfailed += 1
                print(f"XFAIL {test['name']} ({seconds}, known issue) {result['log']}")
        elif result["passed"]:
            passed += 1
            print(f"PASS  {test['name']} ({seconds})")
        else:
            failed += 1
            print(f"FAIL  {test['name']} ({seconds}) {result['log']}")
    builds = sorted(session.build_seconds.items(), key=lambda item: -item[1])
    for bench, seconds in builds:
        durations["build " + os.path.basename(bench_dir(ROOT, bench))] = round(seconds, 1)
    if builds:
        print("longest builds: " + ", ".join(f"{bench[1]} {bench[2]} {seconds:.0f} s"
                                              for bench, seconds in builds[:3]))
    # Durations order the next run and bound the planted-fault runs of a later make mutants.
    os.makedirs(os.path.dirname(DURATIONS), exist_ok=True)
    with open(DURATIONS, "w") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)
    print(f"{xfailed} known failures (xfail), listed in the README")
    print(f"{passed} passed, {failed} failed", flush=True)
    return failed


# COVERAGE
COVERAGE_DIR = os.path.join(ROOT, "build", "coverage")
EXCLUSIONS = os.path.join(ROOT, "dv", "cover", "exclusions.txt")
COVERAGE_TARGET = 90.0


def read_points(path):
    """The points of a verilator_coverage data file as (fields, count)."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions():
    """Exclusions as {(file, line): (kinds, reason)}. A row names a line by its text, so that it
    follows the line when the file changes, and a row that matches no line is an error."""
    rows = {}
    errors = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.rstrip("\n").split("\t") if field.strip()]
            if len(fields) != 4 or not set(fields[1].split(",")) <= {"line", "branch"}:
                errors.append(f"{EXCLUSIONS}:{number}: expected file, kinds, line text and reason")
                continue
            path, kinds, text, reason = fields
            source = os.path.join(ROOT, path)
            found = False
            if os.path.exists(source):
                with open(source) as rtl:
                    for index, code in enumerate(rtl, 1):
                        if code.strip() == text:
                            rows[(path, index)] = (kinds.split(","), reason)
                            found = True
            if not found:
                errors.append(f"{EXCLUSIONS}:{number}: no line '{text}' in {path}")
    return rows, errors


def excluded(rows, kind, path, line):
    return kind in rows.get((path, line), ((), ""))[0]


def line_numbers(spec):
    for part in spec.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            yield from range(int(first), int(last or first) + 1)


def check_coverage(tests, results):
    """Merges the data of the passing tests, prints the RTL's line and branch figures and the
    cover points, and returns the number of failed checks."""
    failures = 0
    inputs = []
    for test in tests:
        if (test["xfail"] or not results[test["name"]]["passed"]
                or "--hierarchical" in bench_flags(ROOT, test["bench"])[0]):
            continue
        data = coverage_file(ROOT, test)
        if os.path.exists(data):
            inputs.append(data)
        else:
            print(f"COVERAGE FAIL no data from {test['name']}")
            failures += 1
    if not inputs:
        print("COVERAGE FAIL no data")
        return failures + 1
    os.makedirs(COVERAGE_DIR, exist_ok=True)
    merged = os.path.join(COVERAGE_DIR, "merged.dat")
    result = subprocess.run(["verilator_coverage", "--write", merged, *inputs], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print(f"COVERAGE FAIL verilator_coverage\n{result.stdout}{result.stderr}")
        return failures + 1
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(COVERAGE_DIR, "merged.info"),
                    merged], cwd=ROOT, capture_output=True)

    # Lines and branches of the RTL, each counted once over all instances and benches
    exclusions, errors = read_exclusions()
    for error in errors:
        print(f"COVERAGE FAIL {error}")
    failures += len(errors)
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    used = set()
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        kind = fields.get("t")
        if path.startswith("dv/cover/") and kind in ("user", "covergroup"):
            # A point counts once over the parameter sets of its module (Verilator names each
            # set module__<suffix>), as the test plan lists it once
            module = fields.get("page", "").split("/", 1)[-1].split("__", 1)[0]
            # The hierarchy below the bound instance names the point in every instance
            name = re.sub(r"^.*?\.u_cover_\w+\.", "", fields.get("h", ""))
            covers[f"{module}.{name}"] += count
            used.add(module)
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        for number in line_numbers(fields.get("S", "")):
            if not excluded(exclusions, "line", path, number):
                lines[(path, number)] += count
        if kind == "branch":
            number = int(fields["l"])
            if not excluded(exclusions, "branch", path, number):
                branches[(path, number, fields.get("n"), fields.get("o"))] += count

    with open(os.path.join(COVERAGE_DIR, "missed.txt"), "w") as handle:
        for key in sorted(key for key in lines if not lines[key]):
            handle.write(f"line {key[0]}:{key[1]}\n")
        for key in sorted(key for key in branches if not branches[key]):
            handle.write(f"branch {key[0]}:{key[1]} column {key[2]} {key[3]}\n")
    for name, table in (("lines", lines), ("branches", branches)):
        hit = sum(1 for count in table.values() if count)
        percent = 100.0 * hit / len(table) if table else 0.0
        verdict = "PASS" if percent >= COVERAGE_TARGET else "FAIL"
        failures += verdict == "FAIL"
        print(f"COVERAGE {verdict} RTL {name} {percent:.1f} % ({hit} of {len(table)}, "
              f"target {COVERAGE_TARGET:.0f} %)")

    # Cover points of the test plan, each hit at least once
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "cover", "*.sv"))):
        with open(path) as handle:
            for module in re.findall(r"^module\s+(\w+)", handle.read(), re.M):
                if module not in used:
                    print(f"COVERAGE FAIL {module} was bound into no bench that ran")
                    failures += 1
    missed = sorted(name for name, count in covers.items() if not count)
    verdict = "FAIL" if missed or not covers else "PASS"
    failures += not covers
    print(f"COVERAGE {verdict} cover points: {len(covers) - len(missed)} of {len(covers)} hit")
    for name in missed:
        print(f"COVERAGE FAIL cover point not hit: {name}")
    failures += len(missed)
    print(f"COVERAGE merged {len(inputs)} runs into {os.path.relpath(merged, ROOT)}, "
          f"missed lines and branches in {os.path.relpath(COVERAGE_DIR, ROOT)}/missed.txt")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--list", help="one list file instead of dv/*/tests.list")
    parser.add_argument("--jobs", type=int, default=CORES)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--xfail-limit", type=int, default=XFAIL_LIMIT,
                        help="seconds after which a row marked xfail is stopped")
    parser.add_argument("--coverage", action="store_true",
                        help="merge the tests' coverage and check it against the targets")
    parser.add_argument("--merge-only", action="store_true",
                        help="with --coverage, take the data of the last run instead of running")
    args = parser.parse_args()

    if args.list:
        tests = read_list(os.path.abspath(args.list), args.tests)
    else:
        tests = all_tests(args.tests)
    if not tests:
        print("no tests matched")
        print("0 passed, 1 failed")
        return 1

    if args.coverage and not args.merge_only:
        skipped = [test for test in tests
                   if "--hierarchical" in bench_flags(ROOT, test["bench"])[0]]
        tests = [test for test in tests if test not in skipped]
        if skipped:
            print(f"COVERAGE {len(skipped)} rows of hierarchical benches not run, "
                  "because those benches are built without coverage")

    begin = time.time()
    if args.merge_only:
        # A test counts as passed where its log of the last run says so
        results = {}
        for test in tests:
            log = os.path.join(ROOT, "build", "sim", "logs", test["name"] + ".log")
            text = open(log, errors="replace").read() if os.path.exists(log) else ""
            results[test["name"]] = dict(passed="TEST PASSED" in text and "%Error" not in text
                                         and "Assertion failed" not in text)
        failed = 0
        for test in tests:
            if not test["xfail"] and not results[test["name"]]["passed"]:
                print(f"COVERAGE FAIL {test['name']} did not pass in the last run")
                failed += 1
    else:
        with concurrent.futures.ThreadPoolExecutor(2 * len(tests) + 8) as pool:
            session = Session(Cores(args.jobs), pool, args.timeout, xfail_limit=args.xfail_limit)
            futures = start(session, tests)
            failed = report(tests, futures, session)
            results = {name: future.result() for name, future in futures.items()}
    if args.coverage:
        failed += check_coverage(tests, results)
        print(f"{failed} coverage and test checks failed")
    print(f"{time.time() - begin:.0f} s on {args.jobs} cores")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
