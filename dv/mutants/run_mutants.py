#!/usr/bin/env python3
"""Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs its test.

A mutant is killed when its test fails, by a check or by the cycle watchdog. A build error
or a wall-clock time-out is no kill and fails the run, as does a survivor that is not
listed with its reason in dv/mutants/waivers.tsv.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
COPY_ITEMS = ["rtl", "dv", "sw", "mk", "formal", "Makefile", "verible.flags"]


def load_rows():
    with open(TABLE, encoding="ascii") as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()]
    names = lines[0].split("\t")
    return [dict(zip(names, line.split("\t"))) for line in lines[1:]]


def load_waivers():
    waivers = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS, encoding="ascii") as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    mutant, reason = line.rstrip("\n").split("\t", 1)
                    waivers[mutant] = reason
    return waivers


def run_one(row, work, timeout):
    tree = os.path.join(work, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in COPY_ITEMS:
        source = os.path.join(ROOT, item)
        target = os.path.join(tree, item)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            shutil.copy(source, target)
    path = os.path.join(tree, row["file"])
    with open(path, encoding="ascii") as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return row["id"], "line-gone", "the drawn line no longer matches"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w", encoding="ascii") as handle:
        handle.writelines(lines)
    build = os.path.join(tree, "build")
    make = subprocess.run(["make", "--no-print-directory", "JOBS=2", "BUILD=build",
                           f"build/{row['bench']}/Vtb"], cwd=tree, capture_output=True,
                          text=True, check=False)
    if make.returncode != 0:
        return row["id"], "no-build", make.stdout[-400:] + make.stderr[-400:]
    for name in row["test"].split("+"):
        try:
            test = subprocess.run([sys.executable, "dv/run_tests.py", "--build", "build", "--exact",
                                   f"{row['bench']}/{name}"], cwd=tree, capture_output=True,
                                  text=True, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return row["id"], "timeout", f"wall-clock time-out in {name}"
        if "0 passed, 0 failed" in test.stdout or "no tests found" in test.stdout:
            return row["id"], "no-test", f"{row['bench']}/{name} is not in a tests.list"
        if test.returncode != 0:
            shutil.rmtree(build, ignore_errors=True)
            return row["id"], "killed", name
    shutil.rmtree(build, ignore_errors=True)
    return row["id"], "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units to run; empty runs all")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    options = parser.parse_args()
    units = [unit for unit in options.units.split(",") if unit]
    rows = [row for row in load_rows() if not units or row["unit"] in units]
    waivers = load_waivers()
    if not rows:
        print("no mutants selected")
        sys.exit(1)
    os.makedirs(options.work, exist_ok=True)
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, row, options.work, options.timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            mutant, verdict, detail = future.result()
            results[mutant] = (verdict, detail)
    bad = 0
    for row in rows:
        verdict, detail = results[row["id"]]
        note = ""
        if verdict == "survived" and row["id"] in waivers:
            note = f" (waived: {waivers[row['id']]})"
        elif verdict != "killed":
            bad += 1
        caught = f" by {detail}" if verdict == "killed" else ""
        print(f"{row['id']}  {row['unit']:22s} {verdict:9s} {row['bench']}{caught}{note}")
        if detail and verdict != "killed":
            print("    " + detail.replace("\n", "\n    ")[-600:])
    killed = sum(1 for verdict, _ in results.values() if verdict == "killed")
    print(f"{killed} passed, {bad} failed")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
