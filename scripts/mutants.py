#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or run each against its test.

The faults are deliberate test bugs. Each is applied to a copy of the repository under
build/mutants/, never to the product. A survivor passes only with a waiver; one whose open
column names the missing test is reported as a known issue.
"""
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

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


def draw():
    rows = read_table()
    drawn_units = {row["unit"] for row in rows}
    with open(UNITS) as handle:
        units = [line.split("\t") for line in handle.read().splitlines()
                 if line and not line.startswith("#")]
    next_id = len(rows) + 1
    for unit, share, test, *files in units:
        if unit in drawn_units:
            continue
        share = int(share)
        pool = {"control": [], "data": []}
        for path in files:
            with open(os.path.join(ROOT, path)) as handle:
                body = handle.read().split("// ASSERTIONS")[0].splitlines()
            for number, line in enumerate(body, 1):
                if candidate(line):
                    kind = "control" if CONTROL.search(line) else "data"
                    pool[kind].append(f"{path}:{number}")
        wanted = {"control": (share + 1) // 2, "data": share // 2}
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
    with open(TABLE, "w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} mutants in {os.path.relpath(TABLE, ROOT)}")


def run_one(row):
    copy = os.path.join(WORK, row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    result = subprocess.run([sys.executable, "scripts/run_tests.py", "--jobs", "2", "--tests",
                             f"^{row['test']}$"], cwd=copy, capture_output=True, text=True)
    output = result.stdout
    if "BUILD FAILED" in output:
        return row, "build failed"
    if "WALL-CLOCK TIMEOUT" in open(os.path.join(copy, "build", "sim", "logs",
                                                 row["test"] + ".log")).read():
        return row, "wall-clock timeout"
    if "no tests matched" in output:
        return row, "no such test"
    return row, "killed" if result.returncode != 0 else "survived"


def run():
    rows = read_table()
    if not rows:
        print("no mutants drawn")
        print("0 passed, 1 failed")
        return 1
    passed = failed = known = 0
    with concurrent.futures.ThreadPoolExecutor(4) as pool:
        for row, outcome in pool.map(run_one, rows):
            note = ""
            if outcome == "killed":
                passed += 1
            elif outcome == "survived" and row.get("waiver"):
                passed += 1
                note = f" (waived: {row['waiver']})"
            elif outcome == "survived" and row.get("open"):
                known += 1
                note = f" (known issue: {row['open']})"
            else:
                failed += 1
            print(f"{row['id']} {row['unit']:10} {row['file']}:{row['line']} {outcome}{note}")
    print(f"{known} survivors listed as known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit({"draw": draw, "run": run}[sys.argv[1]]())
