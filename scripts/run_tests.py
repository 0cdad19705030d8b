#!/usr/bin/env python3
"""Build and run the Verilator testbenches named in dv/*/tests.list."""
import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.environ.get("SIM_BUILD", os.path.join(ROOT, "build", "sim"))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2", "-j", "4",
    # The testbenches' timing processes become single functions of 100,000 lines or more,
    # which gcc takes over half an hour to optimize, so the C++ is built without optimization.
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]


def read_lists(pattern):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "*", "tests.list"))):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.split("#", 1)[0].strip()
                if not line:
                    continue
                fields = line.split()
                if len(fields) < 3:
                    sys.exit(f"{path}:{number}: expected name, top and file list")
                name, top, filelist = fields[:3]
                rest = fields[3:]
                xfail = "xfail" in rest
                plusargs = [arg for arg in rest if arg != "xfail"]
                if pattern and not re.search(pattern, name):
                    continue
                tests.append(dict(name=name, top=top, filelist=filelist, xfail=xfail,
                                  plusargs=plusargs))
    return tests


def build(key):
    top, filelist = key
    obj = os.path.join(BUILD, f"{top}__{os.path.basename(filelist).replace('.f', '')}")
    os.makedirs(obj, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--top-module", top, "-f", filelist, "--Mdir", obj,
           "-o", "sim"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    with open(os.path.join(obj, "build.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    return key, result.returncode == 0, os.path.join(obj, "sim"), result.stderr[-3000:]


def run(test, binary, timeout):
    seed = 1
    for arg in test["plusargs"]:
        match = re.match(r"\+seed=(\d+)", arg)
        if match:
            seed = int(match.group(1))
    cmd = [binary, f"+verilator+seed+{seed}", "+verilator+rand+reset+2", *test["plusargs"]]
    log = os.path.join(BUILD, "logs", test["name"] + ".log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") + "\nWALL-CLOCK TIMEOUT\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(output)
    passed = (code == 0 and "TEST PASSED" in output and "%Error" not in output
              and "Assertion failed" not in output)
    return test, passed, log, output


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    tests = read_lists(args.tests)
    if not tests:
        print("no tests matched")
        print("0 passed, 1 failed")
        return 1

    keys = sorted({(test["top"], test["filelist"]) for test in tests})
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs // 2)) as pool:
        for key, ok, binary, log in pool.map(build, keys):
            binaries[key] = binary if ok else None
            if not ok:
                print(f"BUILD FAILED {key[0]} ({key[1]})\n{log}")

    passed = failed = xfailed = xpassed = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = []
        for test in tests:
            binary = binaries[(test["top"], test["filelist"])]
            if binary is None:
                futures.append(None)
            else:
                futures.append(pool.submit(run, test, binary, args.timeout))
        for test, future in zip(tests, futures):
            if future is None:
                ok, log = False, "build failed"
            else:
                _, ok, log, _ = future.result()
            if test["xfail"]:
                if ok:
                    xpassed += 1
                    print(f"XPASS {test['name']} (listed as a known failure; remove xfail)")
                    failed += 1
                else:
                    xfailed += 1
                    print(f"XFAIL {test['name']} (known issue) {log}")
                continue
            if ok:
                passed += 1
                print(f"PASS  {test['name']}")
            else:
                failed += 1
                print(f"FAIL  {test['name']} {log}")
    print(f"{xfailed} known failures (xfail), listed in the README")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
