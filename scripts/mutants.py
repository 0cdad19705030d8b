#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or run each against its test.

The faults are deliberate test bugs. Each is applied to a copy of the repository under
build/mutants/, never to the product. A survivor passes only with a waiver; one whose open
column names the missing test is reported as a known issue.
"""
import argparse
import collections
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import subprocess
import sys

import run_tests

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
UNITS = os.path.join(ROOT, "dv", "mutants", "units.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
HEADER = ("# Deliberate test bugs: each row is a one-line fault applied to a copy of the design,\n"
          "# never to the product, and the test that must catch it.\n")
FIELDS = ["id", "unit", "file", "line", "operator", "old", "new", "class", "test", "waiver", "open"]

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
    for unit, share, test, *files in units:
        share = int(share)
        held = collections.Counter(row["class"] for row in rows if row["unit"] == unit)
        wanted = {"control": (share + 1) // 2 - held["control"], "data": share // 2 - held["data"]}
        if sum(held.values()) >= share:
            continue
        pool = {"control": [], "data": []}
        for path in files:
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
                                 waiver="", open="", **{"class": kind}))
                next_id += 1
    write_table(rows)
    print(f"{len(rows)} mutants in {os.path.relpath(TABLE, ROOT)}")


def locate(row, lines):
    """Finds the row's old text where line numbers have moved; returns the line and a note."""
    recorded = int(row["line"])
    if 0 < recorded <= len(lines) and lines[recorded - 1].strip() == row["old"]:
        return recorded, ""
    matches = [number for number, line in enumerate(lines, 1) if line.strip() == row["old"]]
    if not matches:
        return None, "line gone"
    nearest = min(matches, key=lambda number: abs(number - recorded))
    if len(matches) > 1:
        return nearest, (f"line {recorded} moved, {len(matches)} matches, took the nearest "
                         f"at {nearest}")
    return nearest, f"line {recorded} moved to {nearest}"


def run_one(session, row, tests, baseline):
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().splitlines(keepends=True)
    number, note = locate(row, lines)
    if number is None:
        return "line gone", note
    row["line"] = str(number)
    index = number - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)

    test = tests.get(row["test"])
    if test is None:
        return "no such test", note
    priority = session.test_estimate(test)
    if session.binary(test["bench"], priority + session.build_estimate(test["bench"])) is None:
        return "baseline build failed", note
    binary, _, _ = run_tests.build(session.cores, copy, test["bench"],
                                   base=run_tests.bench_dir(ROOT, test["bench"]),
                                   priority=priority + session.build_estimate(test["bench"]))
    if binary is None:
        return "build failed", note

    # A fault counts as killed only where the unmodified design passes the same test.
    timeout = session.timeout
    if row["test"] in baseline:
        result = baseline[row["test"]].result()
        if not result["passed"]:
            return "baseline fails its test", note
        timeout = max(120, 5 * result["seconds"])
    elif row["test"] in session.durations:
        timeout = max(120, 5 * session.durations[row["test"]])
    result = run_tests.run_test(session.cores, copy, test, binary, timeout, priority)
    if result["timeout"]:
        return "wall-clock timeout", note
    return ("survived" if result["passed"] else "killed"), note


def run(ids, jobs, with_tests):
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
        baseline = run_tests.start(session, list(tests.values())) if with_tests else {}
        outcomes = [pool.submit(run_one, session, row, tests, baseline) for row in rows]
        if with_tests:
            tests_failed = run_tests.report(list(tests.values()), baseline, session)
        outcomes = [future.result() for future in outcomes]

    passed = failed = known = 0
    for row, (outcome, moved) in zip(rows, outcomes):
        note = f" ({moved})" if moved else ""
        if outcome == "killed":
            passed += 1
        elif outcome == "survived" and row.get("waiver"):
            passed += 1
            note += f" (waived: {row['waiver']})"
        elif outcome == "survived" and row.get("open"):
            known += 1
            note += f" (known issue: {row['open']})"
        else:
            failed += 1
        print(f"{row['id']} {row['unit']:10} {row['file']}:{row['line']} {outcome}{note}")

    # Moved lines are written back, so the table follows the design.
    if any(moved and outcome != "line gone" for outcome, moved in outcomes):
        write_table(table)
    print(f"{known} survivors listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and tests_failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("ids", nargs="*", help="rows to run, all when none are given")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--with-tests", action="store_true",
                        help="also run every test, on the same cores, as the baseline")
    args = parser.parse_args()
    return draw() if args.command == "draw" else run(args.ids, args.jobs, args.with_tests)


if __name__ == "__main__":
    sys.exit(main())
