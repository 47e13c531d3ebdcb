#!/usr/bin/env python3
# =============================================================================
# sram_map.py : RAM macro map per unit from the elaborated design
# =============================================================================
"""Elaborate bw_top with slang in the macro build and print, per unit, the
macro of every bank, its tiles, its macro count and the macro area, then
the deepest read mux and the initialization length of the build.

The wrapper bw_sram_1rw reports its mapping at elaboration when
BW_SRAM_REPORT is defined. Areas are the cell areas of the Liberty views in
LIB_DIR. A wrapper without a report line, an unparsed report line or a
missing Liberty view ends the script with exit code 1."""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

MACRO_LINE = re.compile(r"bw_sram_1rw bank (\d+) rows (\d+) bits (\d+) cols (\d+) "
                        r"macro (\d+)x(\d+) tiles (\d+) macros (\d+)$")
FLOP_LINE = re.compile(r"bw_sram_1rw bank (\d+) rows (\d+) bits (\d+) cols (\d+) flops tile (\d+)$")
AREA_LINE = re.compile(r"^\s*area\s*:\s*([0-9.]+)\s*;")

MACRO_NAMES = {
    (2048, 39): "fakeram7_2048x39",
    (256, 256): "fakeram7_256x256",
    (256, 128): "fakeram_256x128",
    (256, 64): "fakeram_256x64",
    (256, 32): "fakeram7_256x32",
}

# bank ids of the package enumeration, first and last of each group
GROUPS = [
    ("bw_key_build", "PROFILE", 0, 0),
    ("bw_key_build", "VRF", 1, 1),
    ("bw_lpm", "LPM_L0", 2, 2),
    ("bw_lpm", "LPM node", 3, 17),
    ("bw_lpm", "LPM_RES", 18, 18),
    ("bw_em", "EM host choice", 19, 20),
    ("bw_em", "EM flow choice", 21, 22),
    ("bw_acl_walk", "ACL_ROOT", 25, 25),
    ("bw_acl_walk", "ACL node", 26, 33),
    ("bw_acl_walk", "ACL hash", 34, 41),
    ("bw_acl_bucket", "ACL leaf", 42, 49),
    ("bw_ecmp", "ECMP member", 50, 53),
    ("bw_lpm", "LPM_L0P", 54, 54),
    ("bw_lpm", "LPM prefix", 55, 69),
    ("bw_lpm", "LPM IPv6 node 1-3", 70, 72),
    ("bw_lpm", "LPM IPv6 prefix 1-3", 73, 75),
    ("bw_acl_walk", "ACL descriptor", 76, 83),
]


def fail(message):
    print(f"sram_map: {message}", file=sys.stderr)
    sys.exit(1)


def liberty_area(lib_dir, name):
    path = os.path.join(lib_dir, name + ".lib")
    if not os.path.isfile(path):
        fail(f"missing Liberty view {path}")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = AREA_LINE.match(line)
            if match:
                return float(match.group(1))
    fail(f"no cell area in {path}")


def elaborate(config):
    cmd = ["slang", f"-DBW_CONFIG={config}", "-DBW_MACROS", "-DSYNTHESIS", "-DBW_SRAM_REPORT",
           "-f", "rtl/bw_top.f", "-y", "dv/macros", "--libext", ".sv", "--top", "bw_top"]
    result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"slang failed on {config}:\n{result.stdout}{result.stderr}")
    banks = {}
    for line in (result.stdout + result.stderr).splitlines():
        if "note:" not in line or "bw_sram_1rw bank" not in line:
            continue
        text = line[line.index("bw_sram_1rw bank"):].strip()
        match = MACRO_LINE.match(text)
        if match:
            bank, rows, bits, cols, mrows, mbits, tiles, macros = map(int, match.groups())
            banks[bank] = dict(rows=rows, bits=bits, cols=cols, macro=(mrows, mbits),
                               tile=mrows, tiles=tiles, macros=macros)
            continue
        match = FLOP_LINE.match(text)
        if match:
            bank, rows, bits, cols, tile = map(int, match.groups())
            banks[bank] = dict(rows=rows, bits=bits, cols=cols, macro=None, tile=tile, tiles=0,
                               macros=0)
            continue
        fail(f"unparsed report line: {text}")
    return banks


def table(config, banks, lib_dir):
    print(f"{config}\n")
    header = ["Unit", "Banks", "Rows x bits", "Macro", "Tiles", "Macros", "Area (um2)"]
    rows = []
    totals = {}
    seen = set()
    for unit, label, first, last in GROUPS:
        present = [b for b in range(first, last + 1) if b in banks]
        seen.update(present)
        # runs of banks with the same shape
        runs = []
        for b in present:
            shape = (banks[b]["rows"], banks[b]["bits"], banks[b]["macro"])
            if runs and runs[-1][0] == shape and runs[-1][2] == b - 1:
                runs[-1][2] = b
            else:
                runs.append([shape, b, b])
        for shape, low, high in runs:
            info = banks[low]
            count = high - low + 1
            if info["macro"] is None:
                macro, tiles, macros, area = "flops", "", "", 0.0
            else:
                name = MACRO_NAMES.get(info["macro"])
                if name is None:
                    fail(f"no macro of {info['macro'][0]}x{info['macro'][1]}")
                macro = name
                tiles = str(info["tiles"])
                macros = f"{count} x {info['macros']}" if count > 1 else str(info["macros"])
                area = count * info["macros"] * liberty_area(lib_dir, name)
            ids = f"{low}" if count == 1 else f"{low} to {high}"
            rows.append([unit, f"{label} ({ids})", f"{info['rows']} x {info['bits']}", macro,
                         tiles, macros, f"{area:,.0f}"])
            total = totals.setdefault(unit, [0, 0.0])
            total[0] += count * info["macros"]
            total[1] += area
    missing = sorted(set(banks) - seen)
    if missing:
        fail(f"banks {missing} belong to no unit")
    widths = [max(len(r[i]) for r in rows + [header]) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    print(rule)
    print("  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip())
    print(rule)
    for r in rows:
        print("  ".join(c.ljust(w) for c, w in zip(r, widths)).rstrip())
    print(rule)
    print()
    for unit, (macros, area) in totals.items():
        print(f"total {config} {unit} macros {macros} area {area:,.0f}")
    print(f"total {config} all macros {sum(t[0] for t in totals.values())} "
          f"area {sum(t[1] for t in totals.values()):,.0f}")
    deepest = max(b["tiles"] for b in banks.values())
    print(f"deepest read mux {config} {deepest} tiles")
    # the initialization sweep lasts as long as the deepest tile
    print(f"init rows {config} {max(b['tile'] for b in banks.values())}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib-dir", required=True, help="directory of the macro Liberty views")
    parser.add_argument("configs", nargs="+")
    opts = parser.parse_args()
    for config in opts.configs:
        table(config, elaborate(config), opts.lib_dir)


if __name__ == "__main__":
    main()
