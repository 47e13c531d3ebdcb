#!/usr/bin/env python3
# =============================================================================
# bank_floorplan.py : macro blocks and core of one table bank
# =============================================================================
"""Print the macro map and the floorplan of bw_bank_pnr for one bank.

The bank is elaborated with slang in the macro build, and the report lines
of bw_bank_pnr and bw_sram_1rw give its rows, data width, columns, macro,
tiles and macro count. syn/macro_grid.tcl places the macros of each column
slice as one block, so every block holds one macro per tile. Each block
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
HARNESS = "syn/bank/bw_bank_pnr.sv"
BANK_LINE = re.compile(r"bw_bank_pnr bank (\d+) rows (\d+) data (\d+) cols (\d+)$")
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


def elaborate(config, bank):
    cmd = ["slang", f"-DBW_CONFIG={config}", "-DBW_MACROS", "-DSYNTHESIS", "-DBW_SRAM_REPORT",
           "-f", "rtl/bw_top.f", HARNESS, "-y", "dv/macros", "--libext", ".sv",
           "--top", "bw_bank_pnr", "-G", f"CFG=bw_pkg::{config}", "-G", f"BANK={bank}"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"slang failed on bank {bank} at {config}:\n{result.stdout}{result.stderr}")
    found = {}
    for line in (result.stdout + result.stderr).splitlines():
        if "note:" not in line:
            continue
        for key in ("bw_bank_pnr bank", "bw_sram_1rw bank"):
            if key in line:
                found.setdefault(key, []).append(line[line.index(key):].strip())
    if len(found.get("bw_bank_pnr bank", [])) != 1 or len(found.get("bw_sram_1rw bank", [])) != 1:
        fail(f"bank {bank} at {config}: expected one report line of the harness and of the RAM")
    harness = BANK_LINE.match(found["bw_bank_pnr bank"][0])
    if harness is None:
        fail(f"unparsed report line: {found['bw_bank_pnr bank'][0]}")
    ram = found["bw_sram_1rw bank"][0]
    if FLOP_LINE.match(ram):
        fail(f"bank {bank} stays in flops at {config}, so it has no macro to place")
    match = MACRO_LINE.match(ram)
    if match is None:
        fail(f"unparsed report line: {ram}")
    _, rows, bits, cols, macro_rows, macro_bits, tiles, macros = map(int, match.groups())
    name = MACRO_NAMES.get((macro_rows, macro_bits))
    if name is None:
        fail(f"no macro of {macro_rows}x{macro_bits}")
    return {"bank": bank, "rows": rows, "data": int(harness.group(3)), "bits": bits, "cols": cols,
            "macro": name, "tiles": tiles, "macros": macros}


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
    parser.add_argument("--bank", required=True, type=int, help="index of bw_pkg::bw_bank_e")
    parser.add_argument("--lef-dir", required=True, help="folder of the macro LEF files")
    parser.add_argument("--channel", required=True, type=float, help="um left of every macro")
    parser.add_argument("--gap", required=True, type=float, help="um between blocks")
    parser.add_argument("--halo", required=True, type=float, help="um above and below every macro")
    parser.add_argument("--make", action="store_true", help="print the values for syn/config.mk")
    opts = parser.parse_args()

    geometry = elaborate(opts.config, opts.bank)
    width, height = macro_size(opts.lef_dir, geometry["macro"])
    plan = floorplan(geometry, width, height, nanometres(opts.channel), nanometres(opts.gap),
                     nanometres(opts.halo))
    if opts.make:
        print(" ".join([str(plan["per_row"])] + [microns(v) for v in plan["core"] + plan["die"]]))
        return

    g = geometry
    print(f"Bank {g['bank']} at {opts.config}")
    print(f"  {g['rows']} rows of {g['data']} data bits in {count(g['cols'], 'column')}, "
          f"{g['bits']} bits with check bits")
    print(f"  {g['macro']} ({microns(width)} by {microns(height)} um), "
          f"{count(g['tiles'], 'tile')}, {count(g['macros'], 'macro')}")
    print(f"  {count(plan['slices'], 'slice')}, {plan['across']} by {plan['bands']} blocks of "
          f"{plan['per_row']} by {plan['block_rows']} macros, "
          f"{microns(plan['span'][0])} by {microns(plan['span'][1])} um")
    print(f"  core {' '.join(microns(v) for v in plan['core'])}")
    print(f"  die {' '.join(microns(v) for v in plan['die'])}")


if __name__ == "__main__":
    main()
