#!/usr/bin/env python3
# =============================================================================
# report.py : synthesis and layout figures from the flow reports
# =============================================================================
"""Print the per-unit synthesis table, the layout figures of one flow run or
the placed timing of one LPM design or table bank.

Every report named below must exist and every line of the unit report must
parse. Anything missing or unreadable ends the script with exit code 1."""

import argparse
import os
import re
import sys

UNIT_LINE = re.compile(r"unit (\S+) cells (\d+) macros (\d+) area ([0-9.]+)$")
WNS_LINE = re.compile(r"unit (\S+) wns (-?[0-9.]+)$")
TNS_LINE = re.compile(r"unit (\S+) tns (-?[0-9.]+)$")
EMPTY_LINE = re.compile(r"unit (\S+) (no-cells|unconstrained)$")
END_LINE = re.compile(r"endpoint (\S+) (-?[0-9.]+) (\S+)$")
PATH_LINE = re.compile(r"path (\S+) (all|reg|to-macro|from-macro) (-?[0-9.]+) (\S+) (\S+)$")
NO_PATH_LINE = re.compile(r"path (\S+) (all|reg|to-macro|from-macro) none$")
PATH_KINDS = ("all", "reg", "to-macro", "from-macro")
TIME_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")
PERIOD_LINE = re.compile(r"^set clk_period\s+([0-9.]+)\s*$", re.M)
SDC_FILE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "bw_top.sdc")


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read(path):
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def clock_period():
    match = PERIOD_LINE.search(read(SDC_FILE))
    if not match:
        fail(f"{SDC_FILE}: no clk_period")
    return match.group(1)


def run_dirs(work, design):
    base = os.path.join("asap7", design, "base")
    return {kind: os.path.join(work, kind, base) for kind in ("reports", "logs", "results")}


# -----------------------------------------------------------------------------
# Unit report of unit_timing.tcl
# -----------------------------------------------------------------------------

ENDPOINT_SECTIONS = ("endpoints", "repaired-endpoints")
PATH_SECTIONS = ("paths", "repaired-paths")


def parse_units(path):
    """Cells per unit, and per section kind and corner the slack or path lines."""
    units = {}
    sections = {kind: {} for kind in ENDPOINT_SECTIONS + PATH_SECTIONS}
    section = None
    table = None
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        where = f"{path}:{number}"
        words = line.split()
        if line == "section cells":
            section = "cells"
        elif len(words) == 3 and words[0] == "section" and words[1] in sections:
            section = words[1]
            table = sections[section][words[2]] = {}
        elif len(words) == 2 and words[0] == "end" and words[1] == section:
            section = None
        elif section == "cells" and UNIT_LINE.match(line):
            name, cells, macros, area = UNIT_LINE.match(line).groups()
            units[name] = {"cells": int(cells), "macros": int(macros), "area": float(area)}
        elif section in ENDPOINT_SECTIONS and WNS_LINE.match(line):
            name, wns = WNS_LINE.match(line).groups()
            table[name] = {"wns": float(wns), "tns": None, "sum": 0.0, "failing": 0}
        elif section in ENDPOINT_SECTIONS and EMPTY_LINE.match(line):
            name, why = EMPTY_LINE.match(line).groups()
            table[name] = {"wns": None, "tns": 0.0, "sum": 0.0, "failing": 0, "why": why}
        elif section in ENDPOINT_SECTIONS and END_LINE.match(line):
            name, slack, _ = END_LINE.match(line).groups()
            entry = table.get(name)
            if entry is None or entry["tns"] is not None:
                fail(f"{where}: endpoint outside its unit's lines")
            entry["sum"] += float(slack)
            entry["failing"] += 1
        elif section in ENDPOINT_SECTIONS and TNS_LINE.match(line):
            name, tns = TNS_LINE.match(line).groups()
            entry = table.get(name)
            if entry is None or entry["wns"] is None:
                fail(f"{where}: total negative slack before the unit line")
            entry["tns"] = float(tns)
            # the endpoint lines are rounded to 0.1 ps
            if abs(entry["tns"] - entry["sum"]) > 0.05 * entry["failing"] + 0.1:
                fail(f"{where}: total negative slack {tns} is not the sum of the endpoints")
        elif section in PATH_SECTIONS and PATH_LINE.match(line):
            name, kind, slack, start, end = PATH_LINE.match(line).groups()
            table.setdefault(name, {})[kind] = {"slack": float(slack), "start": start, "end": end}
        elif section in PATH_SECTIONS and NO_PATH_LINE.match(line):
            name, kind = NO_PATH_LINE.match(line).groups()
            table.setdefault(name, {})[kind] = None
        else:
            fail(f"{where}: cannot parse '{line}'")
    if section is not None:
        fail(f"{path}: section '{section}' not closed")
    if not units:
        fail(f"{path}: no cells section")
    for kind in ENDPOINT_SECTIONS:
        for corner, entries in sections[kind].items():
            for name, entry in entries.items():
                if entry["tns"] is None:
                    fail(f"{path}: unit {name} has no total negative slack in {kind} {corner}")
    return units, sections


def parse_times(log_dir, logs):
    """Peak memory in MB and wall time in seconds over the named flow logs."""
    peak = 0
    wall = 0.0
    for log in logs:
        text = read(os.path.join(log_dir, log))
        matches = TIME_LINE.findall(text)
        if not matches:
            fail(f"{log_dir}/{log}: no elapsed time line")
        hours, minutes, seconds, memory = matches[-1]
        wall += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        peak = max(peak, int(memory) // 1024)
    return peak, wall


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


SYNTH_LOGS = ("1_1_yosys_canonicalize.log", "1_2_yosys.log", "1_synth.log")
TIMING_LOGS = ("bw_units_time.log",)


def unit_figures(work, design, corner):
    """Figures of one synthesized design. A missing part ends the script."""
    dirs = run_dirs(os.path.join(work, design), design)
    stat = read(os.path.join(dirs["reports"], "synth_stat.txt"))
    match = re.search(r"Chip area for (?:top )?module '\\?[^']+':\s*([0-9.]+)", stat)
    if not match:
        fail(f"{design}: synth_stat.txt has no chip area line")
    report = os.path.join(dirs["reports"], "bw_units.rpt")
    units, sections = parse_units(report)
    for kind, table in sections.items():
        if corner not in table:
            fail(f"{report}: no {kind} section for corner {corner}")
    for name, figures in units.items():
        if name == "top":
            continue
        for kind in ENDPOINT_SECTIONS:
            entry = sections[kind][corner].get(name)
            if entry is None or entry["wns"] is None:
                fail(f"{report}: unit {name} has no slack in {kind}")
        for section in PATH_SECTIONS:
            kinds = sections[section][corner].get(name, {})
            for kind in PATH_KINDS:
                if kind not in kinds:
                    fail(f"{report}: unit {name} has no '{kind}' line in {section}")
            if kinds["all"] is None:
                fail(f"{report}: unit {name} has no worst path in {section}")
            if figures["macros"] and (kinds["to-macro"] is None or kinds["from-macro"] is None):
                fail(f"{report}: unit {name} has macros but no macro path in {section}")
    return {
        "units": units,
        "timing": sections["endpoints"][corner],
        "paths": sections["paths"][corner],
        "repaired": sections["repaired-endpoints"][corner],
        "repaired_paths": sections["repaired-paths"][corner],
        "reports": dirs["reports"],
        "synth": parse_times(dirs["logs"], SYNTH_LOGS),
        "sta": parse_times(dirs["logs"], TIMING_LOGS),
    }


def minutes(seconds):
    return f"{seconds / 60:.1f}"


def synth_report(opts):
    corner = opts.corner
    columns = (("Unit", 14), ("Cells", 8), ("Area um2", 10), ("Macros", 6), ("WNS ps", 7),
               ("TNS ps", 9), ("Failing", 7), ("Rep WNS", 7), ("Rep TNS", 9),
               ("Synth MB", 8), ("Synth min", 9), ("STA MB", 6), ("STA min", 7))

    def row(values):
        cells = [f"{values[0]:<{columns[0][1]}}"]
        cells += [f"{value:>{width}}" for value, (_, width) in zip(values[1:], columns[1:])]
        return "| " + " | ".join(cells) + " |"

    print(f"Synthesis at {opts.config}, corner {corner}, clock {opts.period or clock_period()} ps")
    print()
    print(row([name for name, _ in columns]))
    print("|" + "|".join("-" * (width + 2) for _, width in columns) + "|")
    missing = []
    results = []
    for design in opts.designs:
        dirs = run_dirs(os.path.join(opts.work, design), design)
        if not os.path.isfile(os.path.join(dirs["reports"], "bw_units.rpt")):
            missing.append(design)
            print(row([design, "not run"] + [""] * (len(columns) - 2)))
            continue
        run = unit_figures(opts.work, design, corner)
        (synth_mb, synth_s), (sta_mb, sta_s) = run["synth"], run["sta"]
        for name, figures in run["units"].items():
            if name == "top":
                print(row([name, figures["cells"], f"{figures['area']:.0f}", figures["macros"]]
                          + [""] * (len(columns) - 4)))
                continue
            entry = run["timing"][name]
            repaired = run["repaired"][name]
            print(row([name, figures["cells"], f"{figures['area']:.0f}", figures["macros"],
                       f"{entry['wns']:.0f}", f"{entry['tns']:.0f}", entry["failing"],
                       f"{repaired['wns']:.0f}", f"{repaired['tns']:.0f}",
                       synth_mb, minutes(synth_s), sta_mb, minutes(sta_s)]))
            results.append((name, entry, repaired, run))

    for title, key in (("as synthesized", "paths"), ("after design repair", "repaired_paths")):
        print()
        print(f"Worst path of each kind at {corner} {title}, slack in ps")
        for name, _, _, run in results:
            print(f"{name}")
            for kind in PATH_KINDS:
                path = run[key][name][kind]
                if path is None:
                    print(f"  {kind:<10}  {'none':>8}")
                else:
                    print(f"  {kind:<10}  {path['slack']:>8.1f}  {path['start']}  ->  {path['end']}")

    for name, entry, repaired, run in results:
        for figures, suffix, title in ((entry, ".paths", "as synthesized"),
                                       (repaired, ".repaired.paths", "after design repair")):
            if figures["wns"] >= 0:
                continue
            paths = parse_paths(os.path.join(run["reports"], f"bw_units.rpt.{name}{suffix}"))
            seen = set()
            print()
            print(f"{name}: worst distinct paths {title}")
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
    "insertion": re.compile(r"^insertion (\S+) (?:min (-?[0-9.]+) max (-?[0-9.]+)|none)$"),
    "ports": re.compile(r"^port_delays (\d+) of (\d+)$"),
}


def layout_report(opts):
    dirs = run_dirs(opts.work, opts.design)
    figures = {"setup": {}, "hold": {}, "insertion": {}}
    path = os.path.join(dirs["reports"], opts.report)
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        for key, pattern in LAYOUT_KEYS.items():
            match = pattern.match(line)
            if match:
                if key in ("setup", "hold", "insertion"):
                    figures[key][match.group(1)] = tuple(
                        None if value is None else float(value) for value in match.groups()[1:])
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
    if opts.report != "bw_layout.rpt":
        print(f"  timed from {opts.report}")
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
        # STA gives a slack of about 1e30 when no path is checked
        figure = [f"{kind} WNS {value[0]:.1f} ps TNS {value[1]:.1f} ps" if value[0] < 1e20
                  else f"{kind}: no path checked" for kind, value in (("setup", setup), ("hold", hold))]
        print(f"  {corner}: {figure[0]}, {figure[1]}")
        low, high = figures["insertion"][corner]
        if low is None:
            print(f"  {corner}: no clock sinks")
        else:
            print(f"  {corner}: clock insertion delay {low:.1f} to {high:.1f} ps")
        # a design with clock sinks has hold paths, and every design setup paths
        checked = setup[0] < 1e20 and (hold[0] < 1e20 or figures["insertion"][corner][0] is None)
        passed = passed and checked and setup[0] >= 0 and hold[0] >= 0
    print(f"  result: {'pass' if passed else 'fail'}")
    return passed


# -----------------------------------------------------------------------------
# Placed timing of syn/placed_timing.tcl
# -----------------------------------------------------------------------------

PLACED_KINDS = ("all", "reg", "addr", "ce", "we", "wdata", "rdata", "result")
# Kinds of the access stages, each present when the design has its registers:
# into the address stage copies, out of the read stage registers and out of
# the SECDED correction stage.
STAGE_KINDS = {"stage-in": "addr", "read-out": "read", "ecc-out": "ecc"}
PLACED_STEPS = ("1_1_yosys_canonicalize", "1_2_yosys", "1_synth", "2_1_floorplan",
                "2_2_floorplan_macro", "2_3_floorplan_tapcell", "2_4_floorplan_pdn",
                "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp", "3_4_place_resized")
PLACED_TITLES = {"placed": "placed and buffered", "repaired": "after timing repair"}
DIE_LINE = re.compile(r"die ([0-9.]+) ([0-9.]+)$")
CELLS_LINE = re.compile(r"cells (\d+) area ([0-9.]+) macros (\d+)$")
KIND_LINE = re.compile(r"path (\S+) (-?[0-9.]+) (\S+) (\S+)$")
KIND_NONE_LINE = re.compile(r"path (\S+) none$")
SLACK_LINE = re.compile(r"wns (-?[0-9.]+) tns (-?[0-9.]+)$")
REPAIR_LINE = re.compile(r"repair seconds ([0-9.]+) args (.*)$")
STAGE_LINE = re.compile(r"stage registers addr (\d+) read (\d+) ecc (\d+)$")


def parse_placed(path):
    """Die, stage registers, and per section its cells, worst paths, slack and
    repair line."""
    die = None
    stages = {kind: 0 for kind in STAGE_KINDS.values()}
    sections = {}
    section = None
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        where = f"{path}:{number}"
        words = line.split()
        if section is None and DIE_LINE.match(line):
            die = tuple(float(x) for x in DIE_LINE.match(line).groups())
        elif section is None and STAGE_LINE.match(line):
            stages = dict(zip(("addr", "read", "ecc"),
                              (int(x) for x in STAGE_LINE.match(line).groups())))
        elif section is None and len(words) == 2 and words[0] == "section":
            if words[1] not in PLACED_TITLES or words[1] in sections:
                fail(f"{where}: unexpected section '{words[1]}'")
            section = words[1]
            sections[section] = {"paths": {}}
        elif section is not None and line == f"end {section}":
            section = None
        elif section is not None and CELLS_LINE.match(line):
            cells, area, macros = CELLS_LINE.match(line).groups()
            sections[section]["cells"] = (int(cells), float(area), int(macros))
        elif section is not None and KIND_LINE.match(line):
            kind, slack, start, end = KIND_LINE.match(line).groups()
            sections[section]["paths"][kind] = {"slack": float(slack), "start": start, "end": end}
        elif section is not None and KIND_NONE_LINE.match(line):
            sections[section]["paths"][KIND_NONE_LINE.match(line).group(1)] = None
        elif section is not None and SLACK_LINE.match(line):
            sections[section]["slack"] = tuple(float(x) for x in SLACK_LINE.match(line).groups())
        elif section == "repaired" and REPAIR_LINE.match(line):
            seconds, args = REPAIR_LINE.match(line).groups()
            sections[section]["repair"] = (float(seconds), args)
        else:
            fail(f"{where}: cannot parse '{line}'")
    if section is not None:
        fail(f"{path}: section '{section}' not closed")
    if die is None:
        fail(f"{path}: no die line")
    return die, stages, sections


def check_placed_section(path, name, figures, optional, stages):
    for key in ("cells", "slack"):
        if key not in figures:
            fail(f"{path}: no {key} line in section {name}")
    if name == "repaired" and "repair" not in figures:
        fail(f"{path}: no repair line in section {name}")
    macros = figures["cells"][2]
    if macros == 0:
        fail(f"{path}: no macro in section {name}")
    for kind in PLACED_KINDS:
        if kind not in figures["paths"]:
            fail(f"{path}: no '{kind}' path in section {name}")
        if figures["paths"][kind] is None and kind not in optional:
            fail(f"{path}: no worst path of kind '{kind}' in section {name}")
    for kind, registers in STAGE_KINDS.items():
        if stages[registers] and figures["paths"].get(kind) is None:
            fail(f"{path}: {stages[registers]} {registers} stage registers but no '{kind}' path "
                 f"in section {name}")
    unknown = set(figures["paths"]) - set(PLACED_KINDS) - set(STAGE_KINDS)
    if unknown:
        fail(f"{path}: unknown path kinds {' '.join(sorted(unknown))} in section {name}")


def placed_report(opts):
    dirs = run_dirs(opts.work, opts.design)
    path = os.path.join(dirs["reports"], "bw_placed.rpt")
    die, stages, sections = parse_placed(path)
    expected = ["placed", "repaired"] if opts.repair else ["placed"]
    if sorted(sections) != sorted(expected):
        fail(f"{path}: sections {' '.join(sections) or 'none'}, expected {' '.join(expected)}")
    optional = set(opts.optional_kinds)
    for name in expected:
        check_placed_section(path, name, sections[name], optional, stages)
        full = ["to-macro", "from-macro"]
        full += [kind for kind, registers in STAGE_KINDS.items() if stages[registers]]
        for kind in full:
            parsed = parse_paths(f"{path}.{name}.{kind}")
            if not parsed:
                fail(f"{path}.{name}.{kind}: no path")
    if min(die) <= 0:
        fail(f"{path}: die {die[0]} x {die[1]} um, the design is not placed")
    steps = [(step, parse_times(dirs["logs"], (step + ".log",)))
             for step in PLACED_STEPS + ("bw_placed_time",)]

    print(f"Placed timing of {opts.title or opts.design}, {opts.config}, slack in ps")
    print(f"  die {die[0]:.1f} x {die[1]:.1f} um")
    if any(stages.values()):
        print(f"  stage registers: address {stages['addr']}, read {stages['read']}, "
              f"correction {stages['ecc']}")
    for name in expected:
        figures = sections[name]
        cells, area, macros = figures["cells"]
        wns, tns = figures["slack"]
        print()
        print(f"  {PLACED_TITLES[name]}")
        if name == "repaired":
            seconds, args = figures["repair"]
            print(f"  repair_timing -setup {args}: {minutes(seconds)} min")
        print(f"  cells {cells} ({area:.0f} um2), macros {macros}")
        print(f"  WNS {wns:.1f} TNS {tns:.1f}")
        for kind in PLACED_KINDS:
            entry = figures["paths"][kind]
            if entry is None:
                print(f"  {kind:<7} {'none':>9}")
            else:
                print(f"  {kind:<7} {entry['slack']:>9.1f}  {entry['start']}  ->  {entry['end']}")
        for kind in STAGE_KINDS:
            entry = figures["paths"].get(kind)
            if entry is not None:
                print(f"  {kind:<8} {entry['slack']:>8.1f}  {entry['start']}  ->  {entry['end']}")

    print()
    print(f"  {'Step':<24} {'Wall min':>8} {'Peak MB':>8}")
    total_wall = 0.0
    total_peak = 0
    for step, (peak, wall) in steps:
        total_wall += wall
        total_peak = max(total_peak, peak)
        print(f"  {step:<24} {minutes(wall):>8} {peak:>8}")
    print(f"  {'total':<24} {minutes(total_wall):>8} {total_peak:>8}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("stage", choices=("synth", "layout", "placed"))
    parser.add_argument("work", help="WORK_HOME of the flow run")
    parser.add_argument("--design", default="bw_top", help="layout: the design laid out")
    parser.add_argument("--designs", nargs="+", default=[], help="synth: the designs run")
    parser.add_argument("--config", default="BW_CFG_MAX")
    parser.add_argument("--report", default="bw_layout.rpt",
                        help="layout: the report of syn/layout_report.tcl to read")
    parser.add_argument("--corner", default="WC")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--period", default=None, help="synth: the clock period, that of syn/bw_top.sdc if not given")
    parser.add_argument("--paths", type=int, default=10)
    parser.add_argument("--repair", action="store_true",
                        help="placed: the report must hold the timing repair section")
    parser.add_argument("--optional-kinds", nargs="*", default=[],
                        help="placed: path kinds that the design may lack")
    parser.add_argument("--title", default=None,
                        help="placed: name of the run in the title, the design if not given")
    opts = parser.parse_args()
    if opts.stage == "synth":
        synth_report(opts)
    elif opts.stage == "placed":
        placed_report(opts)
    elif not layout_report(opts):
        sys.exit(2)


if __name__ == "__main__":
    main()
