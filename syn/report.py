#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and layout figures from the flow reports
# =============================================================================
"""Print the per-unit synthesis table or the layout figures of one flow run.

Every report named below must exist and every line of the unit report must
parse. Anything missing or unreadable ends the script with exit code 1."""

import argparse
import os
import re
import sys

UNIT_LINE = re.compile(r"unit (\S+) cells (\d+) macros (\d+) area ([0-9.]+)$")
WNS_LINE = re.compile(r"unit (\S+) wns (-?[0-9.]+)$")
EMPTY_LINE = re.compile(r"unit (\S+) (no-cells|unconstrained)$")
END_LINE = re.compile(r"endpoint (\S+) (-?[0-9.]+) (\S+)$")


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def run_dirs(work, design):
    base = os.path.join("asap7", design, "base")
    return {kind: os.path.join(work, kind, base) for kind in ("reports", "logs", "results")}


# -----------------------------------------------------------------------------
# Unit report of unit_timing.tcl
# -----------------------------------------------------------------------------

def parse_units(path):
    units = {}
    corners = {}
    section = None
    corner = None
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        where = f"{path}:{number}"
        if line == "section cells":
            section = "cells"
        elif line.startswith("section endpoints "):
            section = "endpoints"
            corner = line.split()[2]
            corners[corner] = {}
        elif line in ("end cells", "end endpoints"):
            section = None
        elif section == "cells" and UNIT_LINE.match(line):
            name, cells, macros, area = UNIT_LINE.match(line).groups()
            units[name] = {"cells": int(cells), "macros": int(macros), "area": float(area)}
        elif section == "endpoints" and WNS_LINE.match(line):
            name, wns = WNS_LINE.match(line).groups()
            corners[corner][name] = {"wns": float(wns), "tns": 0.0, "failing": 0}
        elif section == "endpoints" and EMPTY_LINE.match(line):
            name, why = EMPTY_LINE.match(line).groups()
            corners[corner][name] = {"wns": None, "tns": 0.0, "failing": 0, "why": why}
        elif section == "endpoints" and END_LINE.match(line):
            name, slack, _ = END_LINE.match(line).groups()
            entry = corners[corner].get(name)
            if entry is None:
                fail(f"{where}: endpoint before the unit line")
            entry["tns"] += float(slack)
            entry["failing"] += 1
        else:
            fail(f"{where}: cannot parse '{line}'")
    if section is not None:
        fail(f"{path}: section '{section}' not closed")
    if not units or not corners:
        fail(f"{path}: no cells or endpoint section")
    return units, corners


PATH_START = re.compile(r"^Startpoint: (\S+)")
PATH_END = re.compile(r"^Endpoint: (\S+)")
PATH_SLACK = re.compile(r"^\s*(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)")


def parse_paths(path):
    paths = []
    current = {}
    for line in read(path).splitlines():
        if PATH_START.match(line):
            current = {"start": PATH_START.match(line).group(1)}
        elif PATH_END.match(line):
            current["end"] = PATH_END.match(line).group(1)
        elif PATH_SLACK.match(line):
            if "start" not in current or "end" not in current:
                fail(f"{path}: slack line outside a path")
            current["slack"] = float(PATH_SLACK.match(line).group(1))
            paths.append(current)
            current = {}
    if "No paths found" not in read(path) and not paths:
        fail(f"{path}: no path parsed")
    return paths


def signal_name(pin):
    """Register or port name without bit index, flop suffix or pin."""
    name = pin.rsplit("/", 1)[0]
    name = re.sub(r"\$_[A-Z0-9_]+_?$", "", name)
    name = re.sub(r"\[\d+\]", "", name)
    name = re.sub(r"_reg$", "", name)
    return name


def unit_figures(work, design, corner):
    """Figures of one synthesized design, or the reason they are missing."""
    dirs = run_dirs(os.path.join(work, design), design)
    stat = read(os.path.join(dirs["reports"], "synth_stat.txt"))
    match = re.search(r"Chip area for (?:top )?module '\\?[^']+':\s*([0-9.]+)", stat)
    if not match:
        fail(f"{design}: synth_stat.txt has no chip area line")
    report = os.path.join(dirs["reports"], "bw_units.rpt")
    units, corners = parse_units(report)
    if corner not in corners:
        fail(f"{report}: no endpoint section for corner {corner}")
    return units, corners[corner], dirs["reports"]


def synth_report(opts):
    corner = opts.corner
    print(f"Synthesis at {opts.config}, corner {corner}, clock {opts.period} ps")
    print()
    print(f"| {'Unit':<14} | {'Cells':>8} | {'Area um2':>10} | {'Macros':>6} "
          f"| {'WNS ps':>8} | {'TNS ps':>11} | {'Failing':>7} |")
    print(f"|{'-' * 16}|{'-' * 10}|{'-' * 12}|{'-' * 8}|{'-' * 10}|{'-' * 13}|{'-' * 9}|")
    missing = []
    results = []
    for design in opts.designs:
        dirs = run_dirs(os.path.join(opts.work, design), design)
        if not os.path.isfile(os.path.join(dirs["reports"], "bw_units.rpt")):
            missing.append(design)
            print(f"| {design:<14} | {'not run':>8} | {'':>10} | {'':>6} | {'':>8} | {'':>11} | {'':>7} |")
            continue
        units, timing, reports = unit_figures(opts.work, design, corner)
        for name, figures in units.items():
            entry = timing.get(name)
            if entry is None or entry["wns"] is None:
                fail(f"{design}: unit {name} has no slack")
            print(f"| {name:<14} | {figures['cells']:>8} | {figures['area']:>10.0f} "
                  f"| {figures['macros']:>6} | {entry['wns']:>8.0f} | {entry['tns']:>11.0f} "
                  f"| {entry['failing']:>7} |")
            results.append((name, entry, reports))

    print()
    for name, entry, reports in results:
        if entry["wns"] >= 0:
            continue
        paths = parse_paths(os.path.join(reports, f"bw_units.rpt.{name}.paths"))
        seen = set()
        print(f"{name}: worst distinct paths")
        for path in paths:
            key = (signal_name(path["start"]), signal_name(path["end"]))
            if key in seen:
                continue
            seen.add(key)
            print(f"  {path['slack']:>8.1f}  {path['start']}  ->  {path['end']}")
            if len(seen) == opts.paths:
                break
    if missing:
        fail(f"no synthesis report for {' '.join(missing)}")


# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

LAYOUT_KEYS = {
    "routed": re.compile(r"^routed_nets (\d+) of (\d+)$"),
    "setup": re.compile(r"^setup (\S+) wns (-?[0-9.]+) tns (-?[0-9.]+)$"),
    "hold": re.compile(r"^hold (\S+) wns (-?[0-9.]+) tns (-?[0-9.]+)$"),
    "area": re.compile(r"^design_area ([0-9.]+) core_area ([0-9.]+) utilization ([0-9.]+)$"),
    "cells": re.compile(r"^cells (\d+) macros (\d+)$"),
    "insertion": re.compile(r"^insertion (\S+) min ([0-9.]+) max ([0-9.]+)$"),
    "ports": re.compile(r"^port_delays (\d+) of (\d+)$"),
}


def layout_report(opts):
    dirs = run_dirs(opts.work, opts.design)
    figures = {"setup": {}, "hold": {}, "insertion": {}}
    path = os.path.join(dirs["reports"], "bw_layout.rpt")
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        for key, pattern in LAYOUT_KEYS.items():
            match = pattern.match(line)
            if match:
                if key in ("setup", "hold", "insertion"):
                    figures[key][match.group(1)] = (float(match.group(2)), float(match.group(3)))
                else:
                    figures[key] = match.groups()
                break
        else:
            fail(f"{path}:{number}: cannot parse '{line}'")
    for key in LAYOUT_KEYS:
        if key not in figures or not figures[key]:
            fail(f"{path}: no {key} line")

    drc_log = read(os.path.join(dirs["logs"], "5_2_route.log"))
    counts = re.findall(r"Number of violations = (\d+)", drc_log)
    if not counts:
        fail("5_2_route.log: no violation count")
    drc = int(counts[-1])

    routed, total = (int(x) for x in figures["routed"])
    constrained, ports = (int(x) for x in figures["ports"])
    area, core, utilization = (float(x) for x in figures["area"])
    print(f"Layout of {opts.design}, {opts.config}")
    print(f"  cells {figures['cells'][0]}, macros {figures['cells'][1]}")
    print(f"  routed nets {routed} of {total}, router DRC violations {drc}")
    print(f"  design area {area:.0f} um2, core area {core:.0f} um2, utilization {utilization:.1f} %")
    print(f"  ports with a minimum and a maximum delay {constrained} of {ports}")
    passed = routed == total and drc == 0 and constrained == ports
    for corner in opts.corners:
        if any(corner not in figures[key] for key in ("setup", "hold", "insertion")):
            fail(f"{path}: no setup, hold or insertion line for corner {corner}")
        setup = figures["setup"][corner]
        hold = figures["hold"][corner]
        print(f"  {corner}: setup WNS {setup[0]:.1f} ps TNS {setup[1]:.1f} ps, "
              f"hold WNS {hold[0]:.1f} ps TNS {hold[1]:.1f} ps")
        low, high = figures["insertion"][corner]
        print(f"  {corner}: clock insertion delay {low:.1f} to {high:.1f} ps")
        passed = passed and setup[0] >= 0 and hold[0] >= 0
    print(f"  result: {'pass' if passed else 'fail'}")
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stage", choices=("synth", "layout"))
    parser.add_argument("work", help="WORK_HOME of the flow run")
    parser.add_argument("--design", default="bw_top", help="layout: the design laid out")
    parser.add_argument("--designs", nargs="+", default=[], help="synth: the designs run")
    parser.add_argument("--config", default="BW_CFG_MAX")
    parser.add_argument("--corner", default="WC")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--period", default="2780")
    parser.add_argument("--paths", type=int, default=10)
    opts = parser.parse_args()
    if opts.stage == "synth":
        synth_report(opts)
    elif not layout_report(opts):
        sys.exit(2)


if __name__ == "__main__":
    main()
