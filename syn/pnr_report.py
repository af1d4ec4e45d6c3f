#!/usr/bin/env python3
"""Reads the layout flow's logs and reports and checks the routed block against its targets."""
import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("slow", "fast")
CELL_KINDS = ("logic", "clock", "hold", "antenna", "tie")
ENDPOINT_GROUPS = ("macro", "output", "flop", "other")
WORST_SHOWN = 5
SDC_PATH = os.path.join(os.path.dirname(os.path.abspath(__file__)), "constraint.sdc")
STAGES = (
    ("2_1_floorplan", "floorplan"),
    ("3_3_place_gp", "global placement"),
    ("3_4_place_resized", "resizing"),
    ("4_1_cts", "clock tree"),
    ("5_1_grt", "global route"),
    ("6_report", "final"),
)


def elapsed_seconds(log_path):
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        found = re.findall(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)", handle.read())
    if not found:
        return None
    hours, minutes, seconds = found[-1]
    return int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)


def metric(metrics, suffix):
    for key, value in metrics.items():
        if key.endswith("__" + suffix):
            return value
    return None


def stage_table(logs):
    print(f"{'stage':<18} {'cells':>7} {'util':>6} {'setup ns':>9} {'hold ns':>9} {'time s':>8}")
    for stem, name in STAGES:
        json_path = os.path.join(logs, stem + ".json")
        log_path = os.path.join(logs, stem + ".log")
        if not os.path.exists(json_path):
            print(f"{name:<18} not reached")
            continue
        with open(json_path, encoding="utf-8") as handle:
            metrics = json.load(handle)
        cells = metric(metrics, "design__instance__count__stdcell")
        util = metric(metrics, "design__instance__utilization")
        setup = metric(metrics, "timing__setup__ws")
        hold = metric(metrics, "timing__hold__ws")
        seconds = elapsed_seconds(log_path) if os.path.exists(log_path) else None

        def show(value, form):
            return format(value, form) if isinstance(value, (int, float)) else "-"

        print(f"{name:<18} {show(cells, '>7d')} {show(util, '>6.3f')} {show(setup, '>9.3f')} "
              f"{show(hold, '>9.3f')} {show(seconds, '>8.0f')}")
    total = sum(filter(None, (elapsed_seconds(path) for path in glob.glob(os.path.join(logs, "*.log")))))
    print(f"{'all stages':<18} {'':>7} {'':>6} {'':>9} {'':>9} {total:>8.0f}")


def router_violations(logs, reports):
    log_path = os.path.join(logs, "5_2_route.log")
    if not os.path.exists(log_path):
        return None
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        counts = re.findall(r"Number of violations = (\d+)", handle.read())
    if not counts:
        return None
    violations = int(counts[-1])
    drc_path = os.path.join(reports, "5_route_drc.rpt")
    if os.path.exists(drc_path):
        with open(drc_path, encoding="utf-8", errors="replace") as handle:
            listed = len(re.findall(r"^\s*violation type", handle.read(), re.MULTILINE))
        violations = max(violations, listed)
    return violations


def antenna_violations(logs):
    """Nets that still break an antenna rule in the check after the router's last repair."""
    log_path = os.path.join(logs, "5_2_route.log")
    if not os.path.exists(log_path):
        return None
    with open(log_path, encoding="utf-8", errors="replace") as handle:
        counts = re.findall(r"\[INFO ANT-0002\] Found (\d+) net violations", handle.read())
    return int(counts[-1]) if counts else None


def read_layout_report(path, problems):
    """Figures, violating endpoints and ports without delays from the layout report."""
    figures, violations, ports = {}, [], []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            try:
                if not words:
                    continue
                if words[0] == "slack" and len(words) == 4:
                    figures[(words[1], words[2])] = float(words[3])
                elif words[0] == "insertion" and len(words) == 4:
                    figures[("insertion", words[1])] = (float(words[2]), float(words[3]))
                elif (words[0] in ("setup_violation", "hold_violation") and len(words) == 5
                      and words[1] in CORNERS and words[3] in ENDPOINT_GROUPS):
                    check = words[0].split("_")[0]
                    violations.append((check, words[1], float(words[2]), words[3], words[4]))
                elif words[0] == "slew" and len(words) == 6 and words[1] in CORNERS:
                    figures[("slew", words[1])] = (float(words[2]), float(words[3]), float(words[4]),
                                                   words[5])
                elif words[0] == "slew_violations" and len(words) == 3 and words[1] in CORNERS:
                    figures[("slew_violations", words[1])] = int(words[2])
                elif words[0] == "port_without_delay" and len(words) == 4:
                    ports.append(tuple(words[1:]))
                elif len(words) == 2:
                    figures[words[0]] = float(words[1])
                else:
                    raise ValueError
            except ValueError:
                problems.append(f"unparsed line in the layout report: {line.strip()}")
    return figures, violations, ports


def clock_io_latency(sdc_path):
    """Source latency bounds of clk_io in the SDC, by min and max."""
    bounds = {}
    with open(sdc_path, encoding="utf-8") as handle:
        for line in handle:
            found = re.match(r"\s*set_clock_latency\s+(.*)\[get_clocks\s+\{?clk_io\}?\]\s*$", line)
            if not found:
                continue
            words = found.group(1).split()
            values = [word for word in words if not word.startswith("-")]
            if "-source" not in words or len(values) != 1:
                continue
            try:
                value = float(values[0])
            except ValueError:
                continue
            extremes = [extreme for extreme in ("min", "max") if "-" + extreme in words]
            for extreme in extremes or ("min", "max"):
                bounds[extreme] = value
    return bounds


def show_violations(violations, limit):
    for check in ("setup", "hold"):
        listed = sorted((v for v in violations if v[0] == check), key=lambda v: v[2])
        if not listed:
            continue
        print(f"{check} violations, at most {limit:.0f} endpoints listed per corner")
        print(f"  {'corner':<8}{'group':<8}{'endpoints':>10}{'worst ns':>10}")
        for corner in CORNERS:
            for group in ENDPOINT_GROUPS:
                slacks = [v[2] for v in listed if v[1] == corner and v[3] == group]
                if slacks:
                    print(f"  {corner:<8}{group:<8}{len(slacks):>10}{slacks[0]:>10.3f}")
        for _, corner, slack, group, endpoint in listed[:WORST_SHOWN]:
            print(f"  {slack:>8.3f} ns  {corner:<6}{group:<8}{endpoint}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flow", required=True, help="work folder of the layout flow")
    parser.add_argument("--design", default="ihp-sg13g2/ufd/base")
    parser.add_argument("--sdc", default=SDC_PATH, help="constraints that bound the latency of clk_io")
    options = parser.parse_args()
    logs = os.path.join(options.flow, "logs", options.design)
    reports = os.path.join(options.flow, "reports", options.design)
    if not os.path.isdir(logs):
        sys.exit(f"no flow logs in {logs}")

    stage_table(logs)
    print()

    problems = []
    figures, violating, ports = {}, [], []
    layout_path = os.path.join(reports, "6_layout.rpt")
    if os.path.exists(layout_path):
        figures, violating, ports = read_layout_report(layout_path, problems)
    else:
        problems.append("no final layout report (the flow did not finish)")

    def need(key, label):
        if key not in figures:
            problems.append(f"{label} not found")
            return None
        return figures[key]

    # Cells by kind. The cell limit applies to the synthesized netlist, and the layout adds clock,
    # hold, antenna and tie cells to it, so here the count is shown and not checked.
    cells = need("cells", "standard cell count")
    kinds = {kind: need("cells_" + kind, f"count of {kind} cells") for kind in CELL_KINDS}
    cell_area = need("cell_area", "standard cell area")
    macro_area = need("macro_area", "macro area")
    core_area = need("core_area", "core area")
    unrouted = need("unrouted", "unrouted net count")
    if cells is not None:
        print(f"standard cells        {cells:>10.0f}")
    if cells is not None and None not in kinds.values():
        for kind, count in kinds.items():
            print(f"  {kind:<20}{count:>10.0f}")
        if sum(kinds.values()) != cells:
            problems.append("the cell kinds do not add up to the standard cell count")
    if core_area is not None and core_area <= (macro_area or 0):
        problems.append(f"core area of {core_area:.0f} um2 leaves no room around the macros")
    elif None not in (cell_area, macro_area, core_area):
        print(f"cell area             {cell_area:>10.0f} um2")
        print(f"macro area            {macro_area:>10.0f} um2")
        print(f"core area             {core_area:>10.0f} um2")
        print(f"utilisation           {(cell_area + macro_area) / core_area:>10.3f}"
              f"   cells alone {cell_area / (core_area - macro_area):.3f} of the area around the macros")

    # Slack and violating endpoints
    negative = False
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = need((corner, check), f"{check} slack at the {corner} corner")
            if slack is not None:
                label = f"{check} slack ({corner})"
                print(f"{label:<22}{slack:>10.3f} ns")
                if slack < 0:
                    negative = True
                    problems.append(f"negative {check} slack at the {corner} corner")
                    if not any(v[0] == check and v[1] == corner for v in violating):
                        problems.append(f"no {check} violations listed for the {corner} corner")
    limit = need("violation_limit", "violation list limit")
    if negative and limit is not None:
        show_violations(violating, limit)

    # Max transition, from the libraries and the SDC
    for corner in CORNERS:
        worst = need(("slew", corner), f"worst slew at the {corner} corner")
        count = need(("slew_violations", corner), f"max transition violation count at the {corner} corner")
        if worst is not None:
            slew, slew_limit, slack, pin = worst
            label = f"slew slack ({corner})"
            print(f"{label:<22}{slack:>10.3f} ns   slew {slew:.3f} ns, limit {slew_limit:.3f} ns at {pin}")
        if count is not None:
            label = f"slew violations ({corner})"
            print(f"{label:<22}{count:>10d}")
            if count:
                problems.append(f"{count} max transition violations at the {corner} corner")
        if worst is not None and count is not None and (worst[2] < 0) != (count > 0):
            problems.append(f"the worst slew slack at the {corner} corner does not match the "
                            f"{count} violations listed")

    # Clock insertion against the latency bounds of clk_io
    bounds = clock_io_latency(options.sdc) if os.path.exists(options.sdc) else {}
    if len(bounds) != 2:
        problems.append(f"source latency -min and -max of clk_io not found in {options.sdc}")
    for corner in CORNERS:
        insertion = need(("insertion", corner), f"clock insertion delay at the {corner} corner")
        if insertion is not None:
            label = f"clock insertion ({corner})"
            print(f"{label:<22}{insertion[0]:>10.3f} to {insertion[1]:.3f} ns")
            if len(bounds) == 2 and (insertion[0] < bounds["min"] or insertion[1] > bounds["max"]):
                problems.append(f"clock insertion at the {corner} corner outside the clk_io latency "
                                f"of {bounds['min']:.3f} to {bounds['max']:.3f} ns")

    # Constraint coverage
    unconstrained = need("unconstrained_endpoints", "unconstrained endpoint count")
    without_delays = need("ports_without_delays", "count of ports without both delays")
    if unconstrained is not None:
        print(f"unconstrained endpoints {unconstrained:>8.0f}")
        if unconstrained:
            problems.append(f"{unconstrained:.0f} unconstrained endpoints")
    if without_delays is not None:
        print(f"ports without delays  {without_delays:>10.0f}")
        for direction, port, missing in ports[:WORST_SHOWN]:
            print(f"  {direction} {port} has no {missing.replace(',', ' or ')} delay")
        if without_delays:
            problems.append(f"{without_delays:.0f} ports without both a minimum and a maximum delay")
        if without_delays != len(ports):
            problems.append("the ports without delays do not match their count")

    # Routing
    violations = router_violations(logs, reports)
    if violations is None:
        problems.append("router violation count not found")
    else:
        print(f"router DRC violations {violations:>10d}")
        if violations:
            problems.append(f"{violations} router DRC violations")
    antennas = antenna_violations(logs)
    if antennas is None:
        problems.append("antenna check not found")
    else:
        print(f"antenna net violations {antennas:>9d}")
        if antennas:
            problems.append(f"{antennas} nets break an antenna rule")
    if unrouted is not None:
        print(f"unrouted nets         {unrouted:>10.0f}")
        if unrouted:
            problems.append(f"{unrouted:.0f} unrouted nets")

    for problem in problems:
        print("FAIL: " + problem)
    print("layout targets " + ("MISSED" if problems else "met"))
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
