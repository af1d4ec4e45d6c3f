#!/usr/bin/env python3
"""Applies each row of dv/mutants/mutants.tsv to its own copy of the tree and runs the row's tests.

These are deliberate test bugs. A row is killed when one of its tests fails, by a check or by
the testbench's cycle watchdog. A build error or a wall-clock time-out is no kill. The run fails
on every row that is not killed, except a survivor waived in dv/mutants/waivers.tsv.
"""
import argparse
import concurrent.futures
import importlib.util
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
COPY_ITEMS = ["rtl", "dv", "sw", "mk", "formal", "Makefile", "verible.flags"]
MAX_WAIVERS = 2
COLUMNS = ["row", "unit", "kind", "line", "old", "new", "test", "result", "seconds"]


def load_runner():
    spec = importlib.util.spec_from_file_location("run_tests", os.path.join(ROOT, "dv", "run_tests.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


RUNNER = load_runner()


def load_rows(table):
    with open(table, encoding="ascii") as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip()]
    names = lines[0].split("\t")
    return [dict(zip(names, line.split("\t"))) for line in lines[1:]]


def load_waivers(path):
    waivers = {}
    if os.path.exists(path):
        with open(path, encoding="ascii") as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    mutant, _, reason = line.rstrip("\n").partition("\t")
                    waivers[mutant] = reason.strip()
    return waivers


def copy_tree(tree):
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in COPY_ITEMS:
        source = os.path.join(ROOT, item)
        target = os.path.join(tree, item)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source, target)


def apply(tree, row):
    """Writes the row's new text over its line, or returns False when the line is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return False
    with open(path, encoding="ascii") as handle:
        lines = handle.readlines()
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    with open(path, "w", encoding="ascii") as handle:
        handle.writelines(lines)
    return True


def run_row(row, tests, work, cores, timeout):
    """Builds the row's bench in a copy of the tree and runs its tests until one fails.

    A row without a mutation (the reference of a bench) runs every test, and its result is
    passed or failed.
    """
    start = time.time()
    tree = os.path.join(work, row["row"])
    copy_tree(tree)

    def done(result, test="", detail=""):
        if result in ("killed", "passed", "survived"):
            shutil.rmtree(tree, ignore_errors=True)
        return {"result": result, "test": test, "detail": detail, "seconds": time.time() - start}

    for name in row["test"].split("+"):
        if (row["bench"], name) not in tests:
            return done("no test", name, f"{row['bench']}/{name} is not in a tests.list")
    if "new" in row and not apply(tree, row):
        return done("line gone", detail=f"{row['file']}:{row['line']} no longer reads: {row['old']}")
    make = subprocess.run(["make", "--no-print-directory", f"JOBS={cores}", "BUILD=build",
                           f"build/{row['bench']}/Vtb"], cwd=tree, capture_output=True, text=True,
                          check=False)
    if make.returncode != 0:
        return done("no build", detail=(make.stdout + make.stderr)[-1500:])
    for name in row["test"].split("+"):
        log = os.path.join(tree, "build", row["bench"], f"{name}.log")
        try:
            with open(log, "w", encoding="utf-8") as out:
                run = subprocess.run([os.path.join("build", row["bench"], "Vtb")] + tests[(row["bench"], name)],
                                     cwd=tree, stdout=out, stderr=subprocess.STDOUT, timeout=timeout,
                                     check=False)
        except subprocess.TimeoutExpired:
            return done("timeout", name, f"wall-clock time-out after {timeout} s, log {log}")
        with open(log, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        if not RUNNER.run_passed(run.returncode, text):
            if "new" not in row:
                return done("failed", name, f"log {log}")
            return done("killed", name)
    return done("survived" if "new" in row else "passed", row["test"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units to run; empty runs all")
    parser.add_argument("--rows", default="", help="comma-separated rows to run; empty runs all")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=1200, help="wall-clock limit of one test in seconds")
    parser.add_argument("--table", default=TABLE, help="the block's table of mutants")
    parser.add_argument("--waivers", default=WAIVERS, help="the block's waivers")
    options = parser.parse_args()
    units = [unit for unit in options.units.split(",") if unit]
    picked = [row for row in options.rows.split(",") if row]
    rows = [row for row in load_rows(options.table) if (not units or row["unit"] in units)
            and (not picked or row["id"] in picked)]
    if not rows:
        print("no mutants selected")
        sys.exit(1)
    for row in rows:
        row["row"] = row["id"]
    waivers = load_waivers(options.waivers)
    tests = {(bench, name): args for bench, name, args in RUNNER.read_lists(ROOT)}
    os.makedirs(options.work, exist_ok=True)
    started = time.time()

    # One unmutated copy per bench runs every test that a row names, so a kill means the mutation
    references = []
    for bench in dict.fromkeys(row["bench"] for row in rows):
        names = dict.fromkeys(name for row in rows if row["bench"] == bench for name in row["test"].split("+"))
        references.append({"row": "reference-" + bench.replace("/", "-"), "bench": bench, "test": "+".join(names)})

    # Longest first, from the test runner's build and run times
    times = RUNNER.read_times(ROOT, "build")

    def estimate(row):
        return (times.get(f"build {row['bench']}", 60.0) +
                sum(times.get(f"{row['bench']}/{name}", 1.0) for name in row["test"].split("+")))

    jobs = references + rows
    cores = 1 if len(jobs) >= options.jobs else max(1, options.jobs // len(jobs))
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = {pool.submit(run_row, job, tests, options.work, cores, options.timeout): job["row"]
                   for job in sorted(jobs, key=estimate, reverse=True)}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    failures = 0
    for reference in references:
        outcome = results[reference["row"]]
        print(f"{reference['row']}  {outcome['result']}  {outcome['test']}  ({outcome['seconds']:.0f} s)")
        if outcome["result"] != "passed":
            failures += 1
            print("    " + outcome["detail"].replace("\n", "\n    "))
    broken = {reference["bench"] for reference in references if results[reference["row"]]["result"] != "passed"}

    table = [COLUMNS]
    for row in rows:
        outcome = results[row["id"]]
        result = outcome["result"]
        test = outcome["test"] if result == "killed" else row["test"]
        if row["bench"] in broken and result == "killed":
            result = "killed, unmutated test fails"
        table.append([row["id"], row["unit"], row["kind"], f"{row['file']}:{row['line']}", row["old"],
                      row["new"], test, result, f"{outcome['seconds']:.0f}"])
    with open(os.path.join(options.work, "results.tsv"), "w", encoding="ascii") as handle:
        handle.writelines("\t".join(line) + "\n" for line in table)

    widths = [max(len(line[index]) for line in table) for index in (0, 1, 2, 3)]
    print()
    for line in table:
        fixed = "  ".join(cell.ljust(width) for cell, width in zip(line, widths))
        print(f"{fixed}  {line[7]:<10}  {line[8]:>7}  {line[6]}")
        if line[0] != "row":
            print(f"      old  {line[4]}\n      new  {line[5]}")

    print()
    killed = waived = 0
    for row in rows:
        outcome = results[row["id"]]
        result = outcome["result"]
        if result == "killed" and row["bench"] not in broken:
            killed += 1
        elif result == "survived" and waivers.get(row["id"]):
            waived += 1
            print(f"{row['id']} survived, waived: {waivers[row['id']]}")
        else:
            failures += 1
            print(f"{row['id']} {result}" + (": " + outcome["detail"].replace("\n", "\n    ") if outcome["detail"] else ""))
    if len(waivers) > MAX_WAIVERS or any(not reason for reason in waivers.values()):
        failures += 1
        print(f"{os.path.relpath(options.waivers, ROOT)} holds {len(waivers)} waivers; at most {MAX_WAIVERS}, "
              "each with a reason")
    print(f"results in {os.path.join(options.work, 'results.tsv')}, {len(jobs)} runs on {options.jobs} jobs "
          f"in {time.time() - started:.0f} s")
    print(f"{killed} killed, {waived} waived, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
