#!/usr/bin/env python3
"""Builds every testbench with coverage counters, runs all of its tests and reports coverage."""
import argparse
import concurrent.futures
import glob
import hashlib
import importlib.util
import json
import os
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
BUILD_SLOTS = 3

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import summarize  # noqa: E402


def load_runner():
    spec = importlib.util.spec_from_file_location("run_tests", os.path.join(ROOT, "dv", "run_tests.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


RUNNER = load_runner()


def list_sources(path, seen=None):
    """Source files named by a Verilator file list, following nested -f lists."""
    seen = set() if seen is None else seen
    sources = []
    with open(os.path.join(ROOT, path), encoding="ascii") as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f" and index + 1 < len(words):
            nested = os.path.normpath(words[index + 1])
            if nested not in seen:
                seen.add(nested)
                sources.append(nested)
                sources.extend(list_sources(nested, seen))
            index += 2
            continue
        if word in ("-y", "-v"):
            index += 2
            continue
        if not word.startswith(("-", "+")):
            sources.append(os.path.normpath(word))
        index += 1
    return sources


def extra_sources(bench, rtl_lists):
    """A cover checker binds to the top of its block, so it joins the benches that build the whole block."""
    sources = list_sources(os.path.join("dv", bench, "files.f"))
    extra = []
    for rtl_list in rtl_lists:
        checker = summarize.COVER_POINTS.get(rtl_list, ("", ""))[0]
        if checker and rtl_list in sources and checker not in sources:
            extra.append(checker)
    return extra


def source_digests():
    digests = {}
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        with open(path, "rb") as handle:
            digests[os.path.relpath(path, ROOT)] = hashlib.sha256(handle.read()).hexdigest()
    return digests


def build(options, bench, lock):
    """Builds one bench and returns its build time, or None when the build failed."""
    target = f"{options.build}/cov/{bench}/Vtb"
    command = ["make", "--no-print-directory", f"BUILD={options.build}", f"JOBS={options.jobs}",
               f"COV_SOURCES={' '.join(extra_sources(bench, options.rtl_lists))}", target]
    start = time.time()
    result = subprocess.run(command, cwd=ROOT, check=False, capture_output=True, text=True)
    seconds = time.time() - start
    with lock:
        state = "built" if result.returncode == 0 else "BUILD FAILED"
        print(f"{state}  {bench}  ({seconds:.0f} s)", flush=True)
        if result.returncode != 0:
            print(result.stdout[-3000:] + result.stderr[-3000:], flush=True)
    return seconds if result.returncode == 0 else None


def run(options, bench, name, args, lock):
    folder = os.path.join(ROOT, options.build, "cov", bench)
    log = os.path.join(folder, f"{name}.log")
    data = os.path.join(folder, f"{name}.dat")
    if os.path.exists(data):
        os.remove(data)
    start = time.time()
    note = ""
    try:
        with open(log, "w", encoding="utf-8") as out:
            result = subprocess.run([os.path.join(folder, "Vtb")] + args + [f"+verilator+coverage+file+{data}"],
                                    cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=options.timeout, check=False)
        with open(log, encoding="utf-8", errors="replace") as handle:
            text = handle.read()
        passed = RUNNER.run_passed(result.returncode, text)
        if passed and not os.path.exists(data):
            passed = False
            note = "no coverage data written"
    except subprocess.TimeoutExpired:
        passed = False
        note = f"timed out after {options.timeout} s"
    seconds = time.time() - start
    with lock:
        print(f"{'ran' if passed else 'FAILED'}  {bench}/{name}  ({seconds:.1f} s) {note}", flush=True)
    return {"bench": bench, "name": name, "passed": passed, "seconds": seconds, "log": log,
            "data": data, "note": note}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="", help="run tests whose bench/name contains this")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--rtl-list", action="append", dest="rtl_lists",
                        help="RTL file list whose files are judged (default rtl/ufd.f)")
    options = parser.parse_args()
    options.rtl_lists = [os.path.normpath(path) for path in options.rtl_lists or summarize.RTL_LISTS]

    # Only the benches that build a file of a judged list run here, counting no file that another
    # block's list shares (the graph package and the RAM wrapper); the others add nothing
    lists = [os.path.relpath(path, ROOT) for path in glob.glob(os.path.join(ROOT, "rtl", "*.f"))]
    judged_files = {path for rtl_list in options.rtl_lists for path in list_sources(rtl_list)}
    shared_files = {path for rtl_list in lists if rtl_list not in options.rtl_lists
                    for path in list_sources(rtl_list)}
    own_files = judged_files - shared_files
    judged = {bench for bench in {t[0] for t in RUNNER.read_lists(ROOT)}
              if own_files & set(list_sources(os.path.join("dv", bench, "files.f")))}
    tests = [t for t in RUNNER.read_lists(ROOT) if options.only in f"{t[0]}/{t[1]}" and t[0] in judged]
    known = RUNNER.read_known(ROOT)
    cov_dir = os.path.join(ROOT, options.build, "cov")
    os.makedirs(cov_dir, exist_ok=True)

    # The bench with the longest build and run of the previous pass goes first. A fresh build
    # folder takes the durations of the test runner instead, so the top-level bench starts early.
    timing_path = os.path.join(cov_dir, "durations.json")
    durations = RUNNER.read_times(ROOT, options.build)
    if os.path.exists(timing_path):
        with open(timing_path, encoding="utf-8") as handle:
            durations.update(json.load(handle))

    # A file that changes during the run would be merged and reported against the wrong lines
    digests = source_digests()
    lock = threading.Lock()
    benches = sorted(sorted({t[0] for t in tests}),
                     key=lambda bench: -(durations.get(f"build {bench}", 0.0) +
                                         max(durations.get(f"{b}/{name}", 1.0)
                                             for b, name, _ in tests if b == bench)))
    results = []
    started = time.time()
    with concurrent.futures.ThreadPoolExecutor(BUILD_SLOTS) as builders, \
            concurrent.futures.ThreadPoolExecutor(options.jobs) as runners:
        builds = {builders.submit(build, options, bench, lock): bench for bench in benches}
        pending = []
        for future in concurrent.futures.as_completed(builds):
            bench = builds[future]
            bench_tests = sorted((t for t in tests if t[0] == bench),
                                 key=lambda t: -durations.get(f"{t[0]}/{t[1]}", 1.0))
            if future.result() is not None:
                durations[f"build {bench}"] = future.result()
                pending += [runners.submit(run, options, b, n, a, lock) for b, n, a in bench_tests]
            else:
                results += [{"bench": b, "name": n, "passed": False, "seconds": 0.0, "log": "",
                             "data": "", "note": "testbench did not build"} for b, n, _ in bench_tests]
        results += [future.result() for future in pending]
    print(f"builds and runs took {time.time() - started:.0f} s", flush=True)

    durations.update({f"{r['bench']}/{r['name']}": r["seconds"] for r in results if r["passed"]})
    with open(timing_path, "w", encoding="utf-8") as handle:
        json.dump(durations, handle, indent=1, sort_keys=True)

    # Only passing runs count towards coverage
    for result in results:
        result["known"] = f"{result['bench']}/{result['name']}" in known
    merged = os.path.join(cov_dir, "merged.dat")
    data_files = sorted(r["data"] for r in results if r["passed"])
    tool_ok = True
    if os.path.exists(merged):
        os.remove(merged)
    if data_files:
        steps = [
            [options.verilator_coverage, "--write", merged] + data_files,
            [options.verilator_coverage, "--write-info", os.path.join(cov_dir, "merged.info"), merged],
            [options.verilator_coverage, "--annotate", os.path.join(cov_dir, "annotated"),
             "--annotate-min", "1", merged],
        ]
        for command in steps:
            step = subprocess.run(command, cwd=ROOT, check=False, capture_output=True, text=True)
            if step.returncode != 0:
                print(f"{' '.join(command[:2])} failed:\n{step.stdout[-2000:]}{step.stderr[-2000:]}")
                tool_ok = False
                break

    changed = sorted(path for path, digest in source_digests().items() if digests.get(path) != digest)
    stable = (not changed, "RTL unchanged during the run" +
              (f" ({', '.join(changed)} changed)" if changed else ""))
    checks = summarize.report(ROOT, merged if tool_ok and data_files else None, results,
                              os.path.join(cov_dir, "uncovered.txt"), [stable], options.rtl_lists)
    passed = sum(1 for ok, _ in checks if ok)
    failed = len(checks) - passed
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
