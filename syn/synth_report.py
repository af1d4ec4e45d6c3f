#!/usr/bin/env python3
"""Reads the flow's cell statistics and slow-corner timing and checks them against the limits."""
import argparse
import re
import sys

# Limits per block, from the requirements of each
LIMITS = {"ufd_top": (35000, 65536), "ufd_rdo_top": (25000, 49152)}

CELLS_LINE = re.compile(r"^\s*(\d+)\s+\S+\s+cells\s*$", re.MULTILINE)
MACRO_LINE = re.compile(r"^\s*(\d+)\s+\S+\s+RM_IHPSG13_1P_(\d+)x(\d+)_\S+\s*$", re.MULTILINE)
FLOP_LINE = re.compile(r"^\s*(\d+)\s+\S+\s+sg13g2_(?:dfrbp|dfrbpq|sdfbbp|dlhq|dllrq)\S*\s*$", re.MULTILINE)
SECTION = re.compile(r"^=== (.+?) ===\s*$", re.MULTILINE)
TYPE_LINE = re.compile(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$")
PATH_KINDS = ("flop to flop", "input to register", "register to output")
PORT_PATH = re.compile(r"^port path from (\S+) to (\S+) slack (-?\d+\.\d+)$")
PORT_PATHS_SHOWN = 10


def sections(stat):
    """Splits the statistics into (name, body) pairs in file order."""
    marks = list(SECTION.finditer(stat))
    for index, mark in enumerate(marks):
        end = marks[index + 1].start() if index + 1 < len(marks) else len(stat)
        yield mark.group(1), stat[mark.end():end]


def count(pattern, body):
    return sum(int(match.group(1)) for match in pattern.finditer(body))


def whole_design(stat, top):
    """Returns the body that counts every cell of the design, flat or hierarchical."""
    found = dict(sections(stat))
    if "design hierarchy" in found:
        return "design hierarchy", found["design hierarchy"]
    if top in found:
        return top, found[top]
    sys.exit(f"synthesis statistics have neither a {top} nor a design hierarchy section")


def check_cell_types(source, body, total):
    """Stops unless the cell lines below the total parse and add up to it."""
    type_lines = body[total.end():].lstrip("\n").split("\n\n", 1)[0].splitlines()
    type_sum = 0
    for line in type_lines:
        match = TYPE_LINE.match(line)
        if not match:
            sys.exit(f"unparsed cell line in the {source} section: {line.strip()}")
        if match.group(2) == "submodules":
            break
        if match.group(2).startswith("RM_") and not MACRO_LINE.match(line):
            sys.exit(f"unparsed macro line in the {source} section: {line.strip()}")
        type_sum += int(match.group(1))
    if type_sum != int(total.group(1)):
        sys.exit(f"cell lines of the {source} section add up to {type_sum}, "
                 f"not the {total.group(1)} cells it states")


def unit_table(stat, top):
    """Per-module local cells and flip-flops of a hierarchical run."""
    rows = []
    for name, body in sections(stat):
        if name in ("design hierarchy", top):
            continue
        total = CELLS_LINE.search(body)
        if not total:
            sys.exit(f"module {name} has no cell count")
        macros = count(MACRO_LINE, body)
        rows.append((name.split("$", 1)[-1], int(total.group(1)) - macros, count(FLOP_LINE, body)))
    return rows


def port_paths(timing):
    """Input-to-output paths listed by timing.tcl, checked against the counts it states."""
    listed = []
    for line in timing.splitlines():
        if line.startswith("port path "):
            match = PORT_PATH.match(line)
            if not match:
                sys.exit(f"unparsed port path line in the timing report: {line}")
            listed.append((match.group(1), match.group(2), float(match.group(3))))
    counts = re.findall(r"^port paths from inputs to outputs (\d+)$", timing, re.MULTILINE)
    reached = re.findall(r"^outputs reached from inputs (\d+)$", timing, re.MULTILINE)
    if len(counts) != 1 or len(reached) != 1:
        sys.exit("timing report has no single count of paths from inputs to outputs")
    if int(counts[0]) != len(listed):
        sys.exit(f"timing report lists {len(listed)} paths from inputs to outputs "
                 f"but counts {counts[0]}")
    if len({output for _, output, _ in listed}) != int(reached[0]):
        sys.exit(f"timing report lists paths to other outputs than the {reached[0]} it found reached")
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--top", default="ufd_top", choices=sorted(LIMITS))
    parser.add_argument("--clocks", default="64 MHz", help="clock frequencies, for the report")
    parser.add_argument("--judge-hierarchical", action="store_true",
                        help="judge the limits on a hierarchical run, for a block synthesized that way")
    options = parser.parse_args()
    cell_limit, sram_bit_limit = LIMITS[options.top]

    with open(options.stat, encoding="utf-8") as handle:
        stat = handle.read()
    source, body = whole_design(stat, options.top)
    total = CELLS_LINE.search(body)
    if not total:
        sys.exit(f"synthesis statistics have no cell count in the {source} section")
    check_cell_types(source, body, total)
    macros = [(int(n), int(d), int(w)) for n, d, w in MACRO_LINE.findall(body)]
    macro_count = sum(n for n, _, _ in macros)
    sram_bits = sum(n * d * w for n, d, w in macros)
    cells = int(total.group(1)) - macro_count
    flops = count(FLOP_LINE, body)
    if cells <= 0 or macro_count <= 0 or sram_bits <= 0 or flops <= 0:
        sys.exit(f"implausible figures from the {source} section: {cells} cells, "
                 f"{macro_count} macros, {sram_bits} SRAM bits, {flops} flip-flops")

    with open(options.timing, encoding="utf-8") as handle:
        timing = handle.read()
    errors = re.findall(r"^Error.*$", timing, re.MULTILINE)
    if errors:
        sys.exit("timing report has errors:\n" + "\n".join(errors))
    setup = re.search(r"^worst slack max (-?[\d.]+)$", timing, re.MULTILINE)
    hold = re.search(r"^worst slack min (-?[\d.]+)$", timing, re.MULTILINE)
    if not setup or not hold:
        sys.exit("timing report has no worst slack lines")
    checked = re.search(r"^ports checked (\d+) inputs (\d+) outputs$", timing, re.MULTILINE)
    missing = re.search(r"^ports without min and max delay (\d+)$", timing, re.MULTILINE)
    unconstrained = re.search(r"^unconstrained endpoints (\d+)$", timing, re.MULTILINE)
    if not checked or not missing or not unconstrained:
        sys.exit("timing report has no port delay or unconstrained endpoint counts")
    if int(checked.group(1)) == 0 or int(checked.group(2)) == 0:
        sys.exit("timing report checked no input or no output ports")
    slack_by_kind = {}
    for kind in PATH_KINDS:
        found = re.search(rf"^setup slack {kind} (-?\d+\.\d+)$", timing, re.MULTILINE)
        if not found:
            sys.exit(f"timing report has no {kind} setup slack")
        slack_by_kind[kind] = float(found.group(1))
    through_logic = port_paths(timing)
    missing_ports = int(missing.group(1))
    unconstrained_endpoints = int(unconstrained.group(1))

    if source == "design hierarchy":
        print(f"{'module instance':<48} {'cells':>7} {'flops':>6}")
        for name, unit_cells, unit_flops in unit_table(stat, options.top):
            print(f"{name:<48} {unit_cells:>7} {unit_flops:>6}")
    print(f"standard cells        {cells:>8}   limit {cell_limit}   ({source} section)")
    print(f"flip-flops            {flops:>8}")
    print(f"SRAM macros           {macro_count:>8}")
    print(f"SRAM bits             {sram_bits:>8}   limit {sram_bit_limit}")
    print(f"setup slack (slow)    {float(setup.group(1)):>8.3f} ns at {options.clocks}, ideal clock, no wires")
    print(f"hold slack (slow)     {float(hold.group(1)):>8.3f} ns before clock-tree synthesis")
    for kind, slack in slack_by_kind.items():
        print(f"  {kind:<20}{slack:>8.3f} ns")
    print(f"ports checked         {checked.group(1):>8} inputs, {checked.group(2)} outputs")
    print(f"input-to-output paths {len(through_logic):>8}   limit 0")
    for start, end, slack in through_logic[:PORT_PATHS_SHOWN]:
        print(f"  {start} to {end}, setup slack {slack:.3f} ns")
    print(f"ports lacking min/max {missing_ports:>8}   limit 0")
    print(f"unconstrained ends    {unconstrained_endpoints:>8}   limit 0")
    if source == "design hierarchy" and not options.judge_hierarchical:
        print("synthesis limits not judged on a hierarchical run")
        if through_logic:
            print("input-to-output paths MISSED")
        sys.exit(1 if through_logic else 0)
    failed = (through_logic or cells >= cell_limit or sram_bits >= sram_bit_limit or float(setup.group(1)) < 0
              or missing_ports != 0 or unconstrained_endpoints != 0)
    print("synthesis limits " + ("MISSED" if failed else "met"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
