#!/usr/bin/env python3
"""Builds each testbench named in dv/**/tests.list once, runs its tests and prints one summary line."""
import argparse
import glob
import os
import subprocess
import sys
import time


def read_lists(root):
    tests = []
    for path in sorted(glob.glob(os.path.join(root, "dv", "**", "tests.list"), recursive=True)):
        bench = os.path.relpath(os.path.dirname(path), os.path.join(root, "dv"))
        with open(path, encoding="ascii") as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    name, *args = line.split()
                    tests.append((bench, name, args))
    return tests


def read_known(root):
    known = set()
    path = os.path.join(root, "dv", "known_failures.list")
    if os.path.exists(path):
        with open(path, encoding="ascii") as handle:
            for line in handle:
                line = line.split("#", 1)[0].strip()
                if line:
                    known.add(line)
    return known


def run_passed(returncode, text):
    """The pass rule of one run, shared with the coverage runner."""
    return (returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
            and "Assertion failed" not in text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--only", default="", help="run tests whose bench/name contains this")
    parser.add_argument("--exact", default="", help="run only the test named bench/name")
    parser.add_argument("--timeout", type=int, default=1200)
    options = parser.parse_args()
    root = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
    tests = [t for t in read_lists(root) if options.only in f"{t[0]}/{t[1]}"
             and (not options.exact or options.exact == f"{t[0]}/{t[1]}")]
    known = read_known(root)
    built = {}
    passed = failed = expected = 0
    for bench, name, args in tests:
        label = f"{bench}/{name}"
        if bench not in built:
            result = subprocess.run(["make", "-s", "--no-print-directory", f"BUILD={options.build}", f"{options.build}/{bench}/Vtb"],
                                    cwd=root, check=False)
            built[bench] = result.returncode == 0
        log = os.path.join(root, options.build, bench, f"{name}.log")
        ok = False
        start = time.time()
        if built[bench]:
            try:
                with open(log, "w", encoding="utf-8") as out:
                    run = subprocess.run([os.path.join(options.build, bench, "Vtb")] + args,
                                         cwd=root, stdout=out, stderr=subprocess.STDOUT,
                                         timeout=options.timeout, check=False)
                text = open(log, encoding="utf-8", errors="replace").read()
                ok = run_passed(run.returncode, text)
            except subprocess.TimeoutExpired:
                ok = False
        seconds = time.time() - start
        if ok:
            passed += 1
            print(f"PASS  {label}  ({seconds:.1f} s)")
        elif label in known:
            expected += 1
            print(f"KNOWN {label}  (listed in dv/known_failures.list, log {log})")
        else:
            failed += 1
            print(f"FAIL  {label}  (log {log})")
            if os.path.exists(log):
                with open(log, encoding="utf-8", errors="replace") as handle:
                    print("".join(handle.readlines()[-15:]))
    if not tests:
        print("no tests found")
        failed += 1
    if expected:
        print(f"{expected} known failures, listed in dv/known_failures.list")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
