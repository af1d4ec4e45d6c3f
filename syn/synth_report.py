#!/usr/bin/env python3
"""Reads the flow's cell statistics and slow-corner timing and checks them against the limits."""
import argparse
import re
import sys

CELL_LIMIT = 35000
SRAM_BIT_LIMIT = 65536


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--stat", required=True)
    parser.add_argument("--timing", required=True)
    options = parser.parse_args()

    with open(options.stat, encoding="utf-8") as handle:
        stat = handle.read()
    top = stat.split("=== ufd_top ===", 1)
    if len(top) != 2:
        sys.exit("synthesis statistics have no ufd_top section")
    body = top[1]
    total = re.search(r"^\s*(\d+)\s+\S+\s+cells\s*$", body, re.MULTILINE)
    if not total:
        sys.exit("synthesis statistics have no cell count")
    macros = re.findall(r"^\s*(\d+)\s+\S+\s+RM_IHPSG13_1P_(\d+)x(\d+)_\S+\s*$", body, re.MULTILINE)
    macro_count = sum(int(count) for count, _, _ in macros)
    sram_bits = sum(int(count) * int(depth) * int(width) for count, depth, width in macros)
    cells = int(total.group(1)) - macro_count

    with open(options.timing, encoding="utf-8") as handle:
        timing = handle.read()
    setup = re.search(r"^worst slack max (-?[\d.]+)", timing, re.MULTILINE)
    hold = re.search(r"^worst slack min (-?[\d.]+)", timing, re.MULTILINE)
    if not setup or not hold:
        sys.exit("timing report has no worst slack lines")

    print(f"standard cells        {cells:>8}   limit {CELL_LIMIT}")
    print(f"SRAM macros           {macro_count:>8}")
    print(f"SRAM bits             {sram_bits:>8}   limit {SRAM_BIT_LIMIT}")
    print(f"setup slack (slow)    {float(setup.group(1)):>8.3f} ns at 64 MHz, ideal clock, no wires")
    print(f"hold slack (slow)     {float(hold.group(1)):>8.3f} ns before clock-tree synthesis")
    failed = cells >= CELL_LIMIT or sram_bits > SRAM_BIT_LIMIT or float(setup.group(1)) < 0
    print("synthesis limits " + ("MISSED" if failed else "met"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
