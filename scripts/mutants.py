#!/usr/bin/env python3
# The faults are deliberate test bugs, applied only to copies under build/mutants/.
import argparse
import collections
import concurrent.futures
import csv
import glob
import json
import os
import re
import shutil
import subprocess
import sys
import time

import run_tests

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants", "units.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
HEADER = "# Deliberate test bugs, never applied to the product\n"
FIELDS = ["id", "unit", "file", "line", "operator", "old", "new", "class", "test", "waiver"]

# Fixed operator list, tried in this order on a drawn line; the first that applies is used.
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>-])>(?![>=])", ">="),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"(?<=\w)\s\+\s(?=\w)", " - "),
    ("minus_to_plus", r"(?<=\w)\s-\s(?=\w)", " + "),
    ("drop_invert", r"~(?=[A-Za-z_(])", ""),
]
MAX_WAIVERS = 2
SECONDS = {}  # build and run time of each row, without the wait for cores
CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||\bvalid\b|\bready\b|grant|state|_n\b")


def candidate(line):
    text = line.strip()
    if not text or text.startswith("//") or text.startswith("`"):
        return False
    if re.match(r"(module|endmodule|import|parameter|localparam|input|output|typedef|"
                r"logic|function|endfunction|end\b|begin\b|a_|assert|assume|cover|for\b)", text):
        return False
    # Loop headers and reset branches give faults that every test finds at once.
    if "rst_n" in text:
        return False
    return any(re.search(pattern, text) for _, pattern, _ in OPERATORS)


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        code, _, comment = text.partition("//")
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1) + (("//" + comment) if comment else "")
    return None, None


def shuf(lines, count, seed):
    source = os.path.join(WORK, f"seed_{seed}")
    os.makedirs(WORK, exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw():
    """Draws each unit's share that the table does not hold yet, on lines not used before."""
    rows = read_table()
    with open(UNITS) as handle:
        units = [line.split("\t") for line in handle.read().splitlines()
                 if line and not line.startswith("#")]
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    taken = {(row["file"], row["old"]) for row in rows}
    for unit, share, test, *_ in units:
        share = int(share)
        held = collections.Counter(row["class"] for row in rows if row["unit"] == unit)
        wanted = {"control": (share + 1) // 2 - held["control"], "data": share // 2 - held["data"]}
        if sum(held.values()) >= share:
            continue
        pool = {"control": [], "data": []}
        for path in unit_files(unit):
            with open(os.path.join(ROOT, path)) as handle:
                body = handle.read().split("// ASSERTIONS")[0].splitlines()
            for number, line in enumerate(body, 1):
                if candidate(line) and (path, line.strip()) not in taken:
                    kind = "control" if CONTROL.search(line) else "data"
                    pool[kind].append(f"{path}:{number}")
        wanted = {kind: max(0, count) for kind, count in wanted.items()}
        if len(pool["data"]) < wanted["data"]:
            wanted["control"] += wanted["data"] - len(pool["data"])
            wanted["data"] = len(pool["data"])
        for kind in ("control", "data"):
            for entry in shuf(pool[kind], wanted[kind], unit + kind):
                path, number = entry.rsplit(":", 1)
                with open(os.path.join(ROOT, path)) as handle:
                    old = handle.read().splitlines()[int(number) - 1]
                operator, new = mutate(old)
                rows.append(dict(id=f"M{next_id:02d}", unit=unit, file=path, line=number,
                                 operator=operator, old=old.strip(), new=new.strip(), test=test,
                                 waiver="", **{"class": kind}))
                next_id += 1
    write_table(rows)
    print(f"{len(rows)} mutants in {os.path.relpath(TABLE, ROOT)}")


def unit_files(unit, root=ROOT):
    """The unit's files in units.tsv, each a path or a glob, and a leading ! leaves one out."""
    def expand(patterns):
        return {os.path.relpath(path, root) for pattern in patterns
                for path in glob.glob(os.path.join(root, pattern))}

    with open(UNITS) as handle:
        for line in handle.read().splitlines():
            fields = line.split("\t")
            if line and not line.startswith("#") and fields[0] == unit:
                keep = expand(field for field in fields[3:] if not field.startswith("!"))
                drop = expand(field[1:] for field in fields[3:] if field.startswith("!"))
                return sorted(keep - drop)
    return []


def same_text(line, old):
    """Equal but for white space, which Verible may realign when a neighbour changes."""
    return line.split() == old.split()


def occurrences(row):
    """Lines of the row's old text in its file as of the last commits of the table where its
    line held that text, or None."""
    log = subprocess.run(["git", "log", "-n", "20", "--format=%H", "--", TABLE], cwd=ROOT,
                         capture_output=True, text=True)
    for commit in log.stdout.split():
        show = subprocess.run(["git", "show", f"{commit}:{row['file']}"], cwd=ROOT,
                              capture_output=True, text=True)
        lines = show.stdout.splitlines()
        numbers = [number for number, line in enumerate(lines, 1) if same_text(line, row["old"])]
        if show.returncode == 0 and int(row["line"]) in numbers:
            return numbers
    return None


def locate(row, root=ROOT):
    """Finds the row's old text, first in its own file and then in the other files of its
    unit, where a file was split. Returns the file, the line and a note of any move."""
    recorded = int(row["line"])
    own = os.path.join(root, row["file"])
    lines = open(own).read().splitlines() if os.path.exists(own) else []
    if 0 < recorded <= len(lines) and same_text(lines[recorded - 1], row["old"]):
        return row["file"], recorded, ""
    matches = [number for number, line in enumerate(lines, 1) if same_text(line, row["old"])]
    if len(matches) == 1:
        return row["file"], matches[0], f"line {recorded} moved to {matches[0]}"
    if matches:
        # Take the same occurrence as in the file where the table was last written, where it
        # has as many, or else the nearest.
        before = occurrences(row)
        if before and len(before) == len(matches):
            found = matches[before.index(recorded)]
        else:
            found = min(matches, key=lambda number: abs(number - recorded))
        return row["file"], found, (f"line {recorded} moved, {len(matches)} matches, "
                                    f"took {found}")

    # Split files: the text must stand exactly once in the rest of the unit.
    found = []
    for path in unit_files(row["unit"], root):
        if path == row["file"]:
            continue
        with open(os.path.join(root, path)) as handle:
            found += [(path, number) for number, line in enumerate(handle.read().splitlines(), 1)
                      if same_text(line, row["old"])]
    if len(found) == 1:
        path, number = found[0]
        return path, number, f"moved from {row['file']}:{recorded} to {path}:{number}"
    if found:
        places = ", ".join(f"{path}:{number}" for path, number in found)
        return None, None, f"ambiguous, the old text stands at {places}"
    return None, None, "line gone"


def apply(row, dest):
    """Copies the repository to dest with the row's fault applied; returns the file, line and
    note of locate, with a file of None where the old text was not found once."""
    shutil.rmtree(dest, ignore_errors=True)
    shutil.copytree(ROOT, dest, ignore=shutil.ignore_patterns("build", ".git"))
    path, number, note = locate(row, dest)
    if path is None:
        return path, number, note
    with open(os.path.join(dest, path)) as handle:
        lines = handle.read().splitlines(keepends=True)
    index = number - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(os.path.join(dest, path), "w") as handle:
        handle.writelines(lines)
    return path, number, note


def run_one(session, row, tests, baseline, names=None):
    """Applies the row to a copy and runs it against its test, or against each named test;
    returns the outcome of each test and the note of locate."""
    names = names or [row["test"]]
    copy = os.path.join(WORK, row["id"])
    path, number, note = apply(row, copy)
    if path is None:
        return {name: "line gone" if note == "line gone" else "ambiguous" for name in names}, note
    row["file"], row["line"] = path, str(number)

    binaries = {}
    outcomes = {}
    for name in names:
        test = tests.get(name)
        if test is None:
            outcomes[name] = "no such test"
            continue
        priority = session.test_estimate(test)
        bench = test["bench"]
        if session.binary(bench, priority + session.build_estimate(bench)) is None:
            outcomes[name] = "baseline build failed"
            continue
        if bench not in binaries:
            binaries[bench], _, busy = run_tests.build(
                session.cores, copy, bench, base=run_tests.bench_dir(ROOT, bench),
                priority=priority + session.build_estimate(bench))
            SECONDS[row["id"]] = SECONDS.get(row["id"], 0.0) + busy
        if binaries[bench] is None:
            outcomes[name] = "build failed"
            continue

        # A fault counts as killed only where the unmodified design passes the same test.
        timeout = session.timeout
        if name in baseline:
            result = baseline[name].result()
            if not result["passed"]:
                outcomes[name] = "baseline fails its test"
                continue
            timeout = max(120, 5 * result["seconds"])
        elif name in session.durations:
            timeout = max(120, 5 * session.durations[name])
        result = run_tests.run_test(session.cores, copy, test, binaries[bench], timeout, priority)
        SECONDS[row["id"]] = SECONDS.get(row["id"], 0.0) + result["seconds"]
        if result["timeout"]:
            outcomes[name] = "wall-clock timeout"
        else:
            outcomes[name] = "survived" if result["passed"] else "killed"
    return outcomes, note


def proof(row):
    """The proof file that the row's waiver names, where one exists."""
    for word in re.findall(r"[\w./-]+\.sby", row.get("waiver", "")):
        if os.path.exists(os.path.join(ROOT, word)):
            return word
    return None


def side(session, name, command):
    """Runs one command of .ci/run on the same cores as the tests. NAME:N asks for N cores. A
    command of known length starts in order of it among the builds and tests, and any other
    ahead of them. Its output goes to build/ci/NAME.log; returns its exit code and seconds."""
    name, _, count = name.partition(":")
    log = os.path.join(ROOT, "build", "ci", name + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    priority = session.durations.get("side " + name, float("inf"))
    with session.cores.take(int(count or 1), int(count or 1), priority) as granted:
        begin = time.time()
        with open(log, "w") as handle:
            result = subprocess.run(command, shell=True, cwd=ROOT, stdout=handle,
                                    stderr=subprocess.STDOUT, env=dict(os.environ, JOBS=str(granted)))
    return result.returncode, time.time() - begin


def run(ids, jobs, with_tests, also=()):
    table = read_table()
    rows = [row for row in table if not ids or row["id"] in ids]
    if not rows:
        print("no mutants drawn")
        print("0 passed, 1 failed")
        return 1
    tests = {test["name"]: test for test in run_tests.all_tests()}
    tests_failed = 0
    with concurrent.futures.ThreadPoolExecutor(2 * (len(tests) + len(rows)) + 8) as pool:
        # Without the tests, the benches of the last make test serve as the baseline.
        session = run_tests.Session(run_tests.Cores(jobs), pool, 900, keep_builds=not with_tests,
                                    xfail_limit=run_tests.XFAIL_LIMIT)
        sides = {name: pool.submit(side, session, name, command)
                 for name, command in (entry.split("=", 1) for entry in also)}
        baseline = run_tests.start(session, list(tests.values())) if with_tests else {}
        outcomes = [pool.submit(run_one, session, row, tests, baseline) for row in rows]
        if with_tests:
            tests_failed = run_tests.report(list(tests.values()), baseline, session)
        outcomes = [future.result() for future in outcomes]
        seconds = {}
        for name, future in sides.items():
            name = name.partition(":")[0]
            code, seconds["side " + name] = future.result()
            print(f"{name} exited with {code}, output in build/ci/{name}.log")
    if seconds and os.path.exists(run_tests.DURATIONS):
        with open(run_tests.DURATIONS) as handle:
            durations = json.load(handle)
        durations.update({name: round(value, 1) for name, value in seconds.items()})
        with open(run_tests.DURATIONS, "w") as handle:
            json.dump(durations, handle, indent=1, sort_keys=True)

    # A survivor passes where a proof in make formal shows it equivalent, or on one of at most
    # two waivers. Every other survivor fails.
    passed = failed = waived = 0
    for row, (results, moved) in zip(rows, outcomes):
        outcome = results[row["test"]]
        note = f" ({moved})" if moved else ""
        if outcome == "killed":
            passed += 1
        elif outcome == "survived" and proof(row):
            passed += 1
            note += f" (equivalent, proved by {proof(row)} in make formal)"
        elif outcome == "survived" and row.get("waiver"):
            waived += 1
            passed += waived <= MAX_WAIVERS
            failed += waived > MAX_WAIVERS
            note += f" (waived: {row['waiver']})"
        else:
            failed += 1
        print(f"{row['id']} {row['unit']:10} {row['file']}:{row['line']} {outcome}{note} "
              f"({SECONDS.get(row['id'], 0):.0f} s)")

    # Moved lines are written back, so the table follows the design.
    if any(moved and not moved.startswith(("line gone", "ambiguous")) for _, moved in outcomes):
        write_table(table)
    if waived > MAX_WAIVERS:
        print(f"{waived} survivors are waived, more than the {MAX_WAIVERS} allowed")
    # Wall seconds of each kind of work while it held its cores, to show where a run goes
    tests_seconds = sum(future.result()["seconds"] for future in baseline.values())
    print(f"work: builds {sum(session.build_seconds.values()):.0f} s, tests {tests_seconds:.0f} s, "
          f"lint, elab and proofs {sum(seconds.values()):.0f} s, "
          f"planted faults {sum(SECONDS.values()):.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and tests_failed == 0 else 1


def find(ident, pattern, jobs):
    """Runs one row against every test that matches, to find a test that kills it."""
    rows = [row for row in read_table() if row["id"] == ident]
    if not rows:
        sys.exit(f"no row {ident}")
    tests = {test["name"]: test for test in run_tests.all_tests(pattern)}
    with concurrent.futures.ThreadPoolExecutor(2 * len(tests) + 8) as pool:
        session = run_tests.Session(run_tests.Cores(jobs), pool, 900, keep_builds=True,
                                    xfail_limit=run_tests.XFAIL_LIMIT)
        results, moved = run_one(session, rows[0], tests, {}, sorted(tests))
    for name, outcome in results.items():
        print(f"{ident} {name} {outcome}")
    killers = [name for name, outcome in results.items() if outcome == "killed"]
    print(f"{ident} is killed by {', '.join(killers) if killers else 'no test that matched'}")
    return 0 if killers else 1


def refresh(drop_gone):
    """Finds every row in the current design without building, writes moves back, and with
    drop_gone takes rows whose line is gone out of the table."""
    table = read_table()
    kept = []
    gone = 0
    for row in table:
        path, number, note = locate(row)
        if path is None:
            gone += 1
            print(f"{row['id']} {row['unit']:10} {row['file']}:{row['line']} {note}"
                  + (", taken out of the table" if drop_gone and note == "line gone" else ""))
            if drop_gone and note == "line gone":
                continue
        elif note:
            print(f"{row['id']} {row['unit']:10} {note}")
            row["file"], row["line"] = path, str(number)
        kept.append(row)
    write_table(kept)
    print(f"{len(kept)} rows in {os.path.relpath(TABLE, ROOT)}, {gone} not found")
    return 0 if gone == 0 or drop_gone else 1


def apply_command(ident, dest):
    rows = [row for row in read_table() if row["id"] == ident]
    if not rows:
        sys.exit(f"no row {ident}")
    path, number, note = apply(rows[0], os.path.abspath(dest))
    if path is None:
        sys.exit(f"{ident}: {note}")
    print(f"{ident} applied to {os.path.join(dest, path)}:{number}" + (f" ({note})" if note else ""))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run", "locate", "find", "apply"],
                        help="draw rows, run them, find them in the design without building, "
                        "run one against several tests, or write a copy with one applied")
    parser.add_argument("ids", nargs="*", help="rows to run, all when none are given; for find "
                        "and apply one row, and for apply the folder of the copy after it")
    parser.add_argument("--jobs", type=int, default=run_tests.CORES)
    parser.add_argument("--with-tests", action="store_true",
                        help="also run every test, on the same cores, as the baseline")
    parser.add_argument("--tests", default="", help="with find, a regular expression on test names")
    parser.add_argument("--also", action="append", default=[], metavar="NAME[:CORES]=COMMAND",
                        help="with run, a command to run first on the same cores, with JOBS in "
                        "its environment")
    parser.add_argument("--drop-gone", action="store_true",
                        help="with locate, take rows whose line is gone out of the table")
    args = parser.parse_args()
    if args.command == "draw":
        return draw()
    if args.command == "locate":
        return refresh(args.drop_gone)
    if args.command == "find":
        return find(args.ids[0], args.tests, args.jobs)
    if args.command == "apply":
        return apply_command(args.ids[0], args.ids[1])
    return run(args.ids, args.jobs, args.with_tests, args.also)


if __name__ == "__main__":
    sys.exit(main())
