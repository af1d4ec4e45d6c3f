#!/usr/bin/env python3
"""Line, branch and cover-point figures of merged Verilator coverage data, with the pass checks."""
import argparse
import os
import re
import sys

RTL_LISTS = ["rtl/ufd.f"]
# Cover checker and test plan of every RTL file list that coverage can judge
COVER_POINTS = {
    "rtl/ufd.f": ("rtl/sva/ufd_cover_checker.sv", "doc/test_plan.rst"),
}
EXCLUSIONS = "dv/coverage/exclusions.list"
THRESHOLD = 90.0

# Arms of a decision. Verilator files some if/else arms under line coverage, so the kind
# (the o key) decides, not the page.
DECISION_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class CoverageError(Exception):
    pass


def read_points(path):
    """Every point of a coverage.dat file as a dict of its keys plus its count."""
    points = []
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line")
            point = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                key, separator, value = field.partition("\x02")
                if not separator:
                    raise CoverageError(f"{path}:{number}: unparsed field {field!r}")
                point[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in point:
                    raise CoverageError(f"{path}:{number}: point without '{key}'")
            point["count"] = int(match.group(2))
            point["f"] = os.path.normpath(point["f"])
            point["l"] = int(point["l"])
            points.append(point)
    return points


def span_lines(point):
    lines = {point["l"]}
    for part in filter(None, point.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def rtl_files(root, rtl_lists):
    files = []
    for rtl_list in rtl_lists:
        with open(os.path.join(root, rtl_list), encoding="ascii") as handle:
            for word in handle.read().split():
                path = os.path.normpath(word)
                if not word.startswith(("-", "+", "//")) and path not in files:
                    files.append(path)
    return files


def read_exclusions(root):
    """Rows of the exclusion list: file | source text | kind | reason."""
    rows = []
    with open(os.path.join(root, EXCLUSIONS), encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            rows.append({"where": f"{EXCLUSIONS}:{number}", "fields": fields})
    return rows


def read_plan_points(root, plan):
    """Cover point names in the first column of the tables under the Cover points section."""
    names = []
    with open(os.path.join(root, plan), encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    inside = False
    for index, line in enumerate(lines):
        underline = lines[index + 1] if index + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"([=\-~^])\1*", underline) and len(underline) >= len(line):
            if line.strip() == "Cover points":
                inside = True
            elif underline[0] in "=-":
                inside = False
            continue
        match = re.match(r"``(c_[a-z0-9_]+)``\s", line)
        if inside and match:
            names.append(match.group(1))
    return names


def source_lines(root, path):
    with open(os.path.join(root, path), encoding="utf-8") as handle:
        return handle.read().splitlines()


def apply_exclusions(root, points, files, rtl_lists, checks):
    """Drops the excluded points and returns the excluded (file, line, kind) rows for the table."""
    excluded_rows = []
    dropped = set()
    for row in read_exclusions(root):
        fields = row["fields"]
        label = f"exclusion {row['where']}"
        if len(fields) != 4:
            checks.append((False, f"{label}: needs file | source text | arm | reason"))
            continue
        path, text, kind, reason = fields
        path = os.path.normpath(path)
        if len(reason.split()) < 4:
            checks.append((False, f"{label}: no reason given"))
            continue
        if path not in files:
            checks.append((False, f"{label}: {path} is not in {' or '.join(rtl_lists)}"))
            continue
        matches = [n for n, line in enumerate(source_lines(root, path), 1) if text in line]
        if len(matches) != 1:
            checks.append((False, f"{label}: '{text}' found on {len(matches)} lines of {path}"))
            continue
        line = matches[0]
        last = line
        if kind == "function":
            text_lines = source_lines(root, path)
            ends = [n for n in range(line, len(text_lines) + 1) if "endfunction" in text_lines[n - 1]]
            if not ends:
                checks.append((False, f"{label}: no endfunction after {path}:{line}"))
                continue
            last = ends[0]
        hits = [i for i, p in enumerate(points)
                if p["f"] == path and line <= p["l"] <= last
                and (kind in ("*", "function") or p["o"] == kind)]
        if not hits:
            checks.append((False, f"{label}: no {kind} point on {path}:{line}"))
            continue
        reached = sum(points[i]["count"] for i in hits)
        if reached:
            checks.append((False, f"{label}: {path}:{line} was reached {reached} times"))
            continue
        dropped.update(hits)
        where = f"{line}" if last == line else f"{line}-{last}"
        excluded_rows.append((path, where, kind, reason, len(hits)))
        checks.append((True, f"{label}: {path}:{where} {kind}"))
    return [p for i, p in enumerate(points) if i not in dropped], excluded_rows


def file_figures(points, files):
    """Per file: line hits, line total, branch hits, branch total, missed lines, missed arms."""
    figures = {}
    for path in files:
        line_hit = {}
        arms = {}
        for point in points:
            if point["f"] != path or point["t"] not in ("line", "branch"):
                continue
            for line in span_lines(point):
                line_hit[line] = line_hit.get(line, False) or point["count"] > 0
            if point["o"] in DECISION_ARMS:
                key = (point["l"], point.get("n", ""), point["o"])
                arms[key] = arms.get(key, 0) + point["count"]
        figures[path] = {
            "lines": (sum(line_hit.values()), len(line_hit)),
            "branches": (sum(1 for c in arms.values() if c > 0), len(arms)),
            "missed_lines": sorted(line for line, hit in line_hit.items() if not hit),
            "missed_arms": sorted((line, kind) for (line, _, kind), c in arms.items() if c == 0),
        }
    return figures


def ranges(numbers):
    text = []
    for number in numbers:
        if text and number == text[-1][1] + 1:
            text[-1][1] = number
        else:
            text.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in text)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(root, merged, results, uncovered_path, checks=None, rtl_lists=None):
    """Prints the tables and returns the checks as (passed, text) pairs."""
    checks = list(checks or [])
    rtl_lists = [os.path.normpath(path) for path in (rtl_lists or RTL_LISTS)]
    for result in results or []:
        label = f"run {result['bench']}/{result['name']}"
        if result["passed"]:
            checks.append((True, label))
        elif result.get("known"):
            print(f"KNOWN {label} (listed in dv/known_failures.list, not merged)")
        else:
            checks.append((False, f"{label} {result['note'] or 'failed'} (log {result['log']})"))

    if merged is None or not os.path.exists(merged):
        checks.append((False, "no merged coverage data"))
        print_checks(checks)
        return checks
    try:
        points = read_points(merged)
    except (CoverageError, UnicodeDecodeError) as error:
        checks.append((False, f"coverage data: {error}"))
        print_checks(checks)
        return checks

    try:
        files = rtl_files(root, rtl_lists)
    except OSError as error:
        checks.append((False, f"RTL file list: {error}"))
        print_checks(checks)
        return checks
    try:
        points, excluded = apply_exclusions(root, points, files, rtl_lists, checks)
    except OSError as error:
        checks.append((False, f"exclusions: {error}"))
        excluded = []
    figures = file_figures(points, files)

    # Per-file table
    print()
    print(f"{'RTL file':<30} {'lines':>16} {'branches':>16}")
    line_hit = line_total = arm_hit = arm_total = 0
    for path in files:
        lines = figures[path]["lines"]
        arms = figures[path]["branches"]
        if lines[1] == 0 and arms[1] == 0:
            code = [text.split("//", 1)[0] for text in source_lines(root, path)]
            if any(re.search(r"\balways(_ff|_comb|_latch)?\b", text) for text in code):
                checks.append((False, f"{path} has procedural code but no coverage points"))
            continue
        line_hit += lines[0]
        line_total += lines[1]
        arm_hit += arms[0]
        arm_total += arms[1]
        print(f"{path:<30} {lines[0]:>5}/{lines[1]:<5}{percent(*lines):5.1f}% "
              f"{arms[0]:>5}/{arms[1]:<5}{percent(*arms):5.1f}%")
    line_share = percent(line_hit, line_total)
    arm_share = percent(arm_hit, arm_total)
    print(f"{'total':<30} {line_hit:>5}/{line_total:<5}{line_share:5.1f}% "
          f"{arm_hit:>5}/{arm_total:<5}{arm_share:5.1f}%")
    checks.append((line_total > 0 and line_share >= THRESHOLD,
                   f"line coverage {line_share:.1f}% (at least {THRESHOLD:.0f}%)"))
    checks.append((arm_total > 0 and arm_share >= THRESHOLD,
                   f"branch coverage {arm_share:.1f}% (at least {THRESHOLD:.0f}%)"))

    if excluded:
        print("\nExcluded points")
        for path, line, kind, reason, count in excluded:
            print(f"  {path}:{line} {kind}, {count} point{'s' if count > 1 else ''}: {reason}")

    with open(uncovered_path, "w", encoding="utf-8") as out:
        for path in files:
            missed_lines = figures[path]["missed_lines"]
            missed_arms = figures[path]["missed_arms"]
            if not missed_lines and not missed_arms:
                continue
            text = source_lines(root, path)
            out.write(f"{path}\n  lines never reached: {ranges(missed_lines) or 'none'}\n")
            for line, kind in missed_arms:
                out.write(f"  arm {kind:<9} {line:>4}: {text[line - 1].strip()}\n")
    print(f"\nUncovered lines and arms are listed in {os.path.relpath(uncovered_path, root)}")

    # Cover points
    print("\nCover points")
    for rtl_list in rtl_lists:
        if rtl_list not in COVER_POINTS:
            checks.append((False, f"no cover checker and test plan given for {rtl_list}"))
            continue
        checker, plan = COVER_POINTS[rtl_list]
        counts = {}
        for point in points:
            if point["t"] == "user" and point["f"] == checker:
                counts[point["o"]] = counts.get(point["o"], 0) + point["count"]
        try:
            planned = read_plan_points(root, plan)
        except OSError as error:
            checks.append((False, f"test plan: {error}"))
            planned = []
        if not planned:
            checks.append((False, f"no cover points found in the Cover points section of {plan}"))
        for name in planned:
            hits = counts.get(name)
            print(f"  {name:<32} {'missing' if hits is None else hits:>10}")
            if hits is None:
                checks.append((False, f"cover point {name} is not in the coverage data"))
            else:
                checks.append((hits > 0, f"cover point {name} hit {hits} times"))
        for name in sorted(set(counts) - set(planned)):
            checks.append((False, f"cover point {name} of {checker} is not in {plan}"))

    print_checks(checks)
    return checks


def print_checks(checks):
    print("\nChecks (passing runs and cover points are left out)")
    for ok, text in checks:
        if not ok or not text.startswith(("run ", "cover point ")):
            print(f"{'PASS' if ok else 'FAIL'}  {text}")
    runs = [ok for ok, text in checks if text.startswith("run ")]
    print(f"runs: {sum(runs)} of {len(runs)} passed")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage.dat")
    parser.add_argument("--uncovered", default="uncovered.txt")
    parser.add_argument("--rtl-list", action="append", help="RTL file list to judge (default rtl/ufd.f)")
    options = parser.parse_args()
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    checks = report(root, os.path.abspath(options.data), [], os.path.abspath(options.uncovered),
                    rtl_lists=options.rtl_list)
    passed = sum(1 for ok, _ in checks if ok)
    print(f"{passed} passed, {len(checks) - passed} failed")
    sys.exit(1 if len(checks) != passed else 0)


if __name__ == "__main__":
    main()
