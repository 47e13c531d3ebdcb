#!/usr/bin/env python3
# =============================================================================
# bank_floorplan.py : macro blocks and core of one table bank
# =============================================================================
"""Print the macro map and the floorplan of bw_bank_pnr for one bank.

The bank is elaborated with slang in the macro build, and the report lines
of bw_bank_pnr and bw_sram_1rw give its rows, data width, columns, macro,
tiles and macro count. The trie walk loop bw_lpm_pnr_walk (--design) is
sized the same way from its own report line, which also gives the number of
equal RAM wrappers where the loop splits its array into one per tile group.
syn/macro_grid.tcl places the macros of each column slice of a wrapper as
one block, so every block holds one macro per tile. Each block
shape of whole rows and each number of blocks across the core are tried,
and the arrangement with the smallest half perimeter is kept, the squarer
one on a tie. The core is that arrangement plus at least 10 um, rounded up
to 10 um, and the die adds 10 um on every side.

With --make the script prints only the block width in macros, the core and
the die, for syn/config.mk. A bank kept in flops, a failed elaboration or
a missing macro LEF ends the script with exit code 1."""

import argparse
import os
import re
import subprocess
import sys

from sram_map import FLOP_LINE, MACRO_LINE, MACRO_NAMES

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
HARNESSES = {"bw_bank_pnr": "syn/bank/bw_bank_pnr.sv", "bw_lpm_pnr_walk": "syn/lpm/bw_lpm_pnr_walk.sv"}
BANK_LINE = re.compile(r"(\w+) bank (\d+) rows (\d+) data (\d+) cols (\d+)(?: wrappers (\d+))?$")
SIZE_LINE = re.compile(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)\s*;")

# lengths in nanometres, so that the search compares exact values
NM = 1000
CORE_MARGIN = 10 * NM
CORE_STEP = 10 * NM
DIE_MARGIN = 10 * NM


def fail(message):
    print(f"bank_floorplan: {message}", file=sys.stderr)
    sys.exit(1)


def nanometres(text):
    return round(float(text) * NM)


def count(number, noun):
    return f"{number} {noun}" if number == 1 else f"{number} {noun}s"


def microns(value):
    return f"{value / NM:.3f}".rstrip("0").rstrip(".")


# -----------------------------------------------------------------------------
# Macro map of the bank
# -----------------------------------------------------------------------------


def elaborate(config, design, params):
    cmd = ["slang", f"-DBW_CONFIG={config}", "-DBW_MACROS", "-DSYNTHESIS", "-DBW_SRAM_REPORT",
           "-f", "rtl/bw_top.f", HARNESSES[design], "-y", "dv/macros", "--libext", ".sv",
           "--top", design, "-G", f"CFG=bw_pkg::{config}"]
    for name, value in params:
        cmd += ["-G", f"{name}={value}"]
    where = f"{design} {' '.join(f'{n}={v}' for n, v in params)} at {config}"
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"slang failed on {where}:\n{result.stdout}{result.stderr}")
    found = {}
    for line in (result.stdout + result.stderr).splitlines():
        if "note:" not in line:
            continue
        for key in (f"{design} bank", "bw_sram_1rw bank"):
            if key in line:
                found.setdefault(key, []).append(line[line.index(key):].strip())
    if len(found.get(f"{design} bank", [])) != 1 or not found.get("bw_sram_1rw bank"):
        fail(f"{where}: expected one report line of the harness and at least one of the RAM")
    harness = BANK_LINE.match(found[f"{design} bank"][0])
    if harness is None:
        fail(f"unparsed report line: {found[f'{design} bank'][0]}")
    wrappers = []
    for ram in found["bw_sram_1rw bank"]:
        if FLOP_LINE.match(ram):
            fail(f"{where} stays in flops, so it has no macro to place")
        match = MACRO_LINE.match(ram)
        if match is None:
            fail(f"unparsed report line: {ram}")
        wrappers.append(tuple(map(int, match.groups()))[1:])
    if len(set(wrappers)) != 1:
        fail(f"{where}: RAM wrappers of different geometry")
    # slang reports the equal lines of several wrappers once, so the harness
    # names their number
    count_wrappers = int(harness.group(6) or 1)
    _, bits, cols, macro_rows, macro_bits, tiles, macros = wrappers[0]
    name = MACRO_NAMES.get((macro_rows, macro_bits))
    if name is None:
        fail(f"no macro of {macro_rows}x{macro_bits}")
    return {"bank": int(harness.group(2)), "rows": int(harness.group(3)),
            "data": int(harness.group(4)), "bits": bits, "cols": cols, "macro": name,
            "tiles": tiles, "macros": macros * count_wrappers, "wrappers": count_wrappers}


def macro_size(lef_dir, name):
    path = os.path.join(lef_dir, name + ".lef")
    if not os.path.isfile(path):
        fail(f"missing macro LEF {path}")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = SIZE_LINE.match(line)
            if match:
                return nanometres(match.group(1)), nanometres(match.group(2))
    fail(f"no SIZE in {path}")


# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------


def floorplan(geometry, width, height, channel, gap, halo):
    pitch_x = width + channel
    pitch_y = height + 2 * halo
    tiles = geometry["tiles"]
    slices = geometry["macros"] // tiles
    best = None
    for per_row in range(1, tiles + 1):
        block_rows = -(-tiles // per_row)
        if per_row > 1 and -(-tiles // (per_row - 1)) == block_rows:
            continue
        block_x = per_row * pitch_x
        block_y = block_rows * pitch_y
        for across in range(1, slices + 1):
            bands = -(-slices // across)
            if across > 1 and -(-slices // (across - 1)) == bands:
                continue
            span_x = across * block_x + (across - 1) * gap
            span_y = bands * block_y + (bands - 1) * gap
            key = (span_x + span_y, max(span_x, span_y))
            if best is None or key < best[0]:
                best = (key, per_row, block_rows, across, bands, span_x, span_y)
    _, per_row, block_rows, across, bands, span_x, span_y = best
    core_x = -(-(span_x + CORE_MARGIN) // CORE_STEP) * CORE_STEP
    core_y = -(-(span_y + CORE_MARGIN) // CORE_STEP) * CORE_STEP
    core = (DIE_MARGIN, DIE_MARGIN, DIE_MARGIN + core_x, DIE_MARGIN + core_y)
    die = (0, 0, core[2] + DIE_MARGIN, core[3] + DIE_MARGIN)
    return {"slices": slices, "per_row": per_row, "block_rows": block_rows, "across": across,
            "bands": bands, "span": (span_x, span_y), "core": core, "die": die}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--config", required=True, help="build, for example BW_CFG_MAX")
    parser.add_argument("--design", default="bw_bank_pnr", choices=sorted(HARNESSES))
    parser.add_argument("--bank", type=int, help="bw_bank_pnr: index of bw_pkg::bw_bank_e")
    parser.add_argument("--param", action="append", default=[],
                        help="further top-level parameter NAME=VALUE, repeatable")
    parser.add_argument("--lef-dir", required=True, help="folder of the macro LEF files")
    parser.add_argument("--channel", required=True, type=float, help="um left of every macro")
    parser.add_argument("--gap", required=True, type=float, help="um between blocks")
    parser.add_argument("--halo", required=True, type=float, help="um above and below every macro")
    parser.add_argument("--make", action="store_true", help="print the values for syn/config.mk")
    opts = parser.parse_args()

    params = []
    for text in opts.param:
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*=[0-9]+", text):
            fail(f"parameter {text} is not NAME=VALUE")
        params.append(tuple(text.split("=")))
    if opts.design == "bw_bank_pnr":
        if opts.bank is None:
            fail("bw_bank_pnr needs --bank")
        params.insert(0, ("BANK", str(opts.bank)))
    geometry = elaborate(opts.config, opts.design, params)
    width, height = macro_size(opts.lef_dir, geometry["macro"])
    plan = floorplan(geometry, width, height, nanometres(opts.channel), nanometres(opts.gap),
                     nanometres(opts.halo))
    if opts.make:
        print(" ".join([str(plan["per_row"])] + [microns(v) for v in plan["core"] + plan["die"]]))
        return

    g = geometry
    print(f"{opts.design} {' '.join(f'{n}={v}' for n, v in params)}, bank {g['bank']} "
          f"at {opts.config}")
    print(f"  {g['rows']} rows of {g['data']} data bits in {count(g['cols'], 'column')}, "
          f"{g['bits']} bits with check bits")
    print(f"  {g['macro']} ({microns(width)} by {microns(height)} um), "
          f"{count(g['tiles'], 'tile')} in each of {count(g['wrappers'], 'wrapper')}, "
          f"{count(g['macros'], 'macro')}")
    print(f"  {count(plan['slices'], 'slice')}, {plan['across']} by {plan['bands']} blocks of "
          f"{plan['per_row']} by {plan['block_rows']} macros, "
          f"{microns(plan['span'][0])} by {microns(plan['span'][1])} um")
    print(f"  core {' '.join(microns(v) for v in plan['core'])}")
    print(f"  die {' '.join(microns(v) for v in plan['die'])}")


if __name__ == "__main__":
    main()
