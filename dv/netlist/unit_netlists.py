#!/usr/bin/env python3
# =============================================================================
# unit_netlists.py : laid-out netlists placed into the bw_top RTL
# =============================================================================
"""Prepare the netlists of make netlist-reset-units.

Each entry names a layout of make pnr, either a design (bw_ecmp) or a
design and an index (bw_lpm_pnr_node:4). A design with a file of its own in
rtl/bw_top.f replaces that module everywhere. A wrapper of syn/sub/
replaces the instances that it was laid out for, and only those.

A glue design (bw_update_pnr_glue) takes the place of its unit's own
logic. The unit is then rebuilt by unit_parts.py from the glue netlist and
the other entries of the same unit, with its instances that have no entry
left RTL, and the rebuilt unit replaces the unit's module. A glue inside a
unit (bw_em_pnr_flow_glue) rebuilds that unit in the same way.

The flow writes a wrapper's netlist under the wrapper's module name, so two
instances of one wrapper give two modules of the same name. Every module of
an indexed netlist is therefore renamed after its run (bw_lpm_pnr_node
becomes bw_lpm_pnr_node_4) in a copy of the netlist.

Written to the output folder:
  files.f          rtl/bw_top.f less the files of replaced modules
  read.ys          read_verilog -lib of every netlist, before read_slang
  substitute.ys    the wrapper instances retyped to their netlists
  netlists.f       the netlist files for the simulator
"""

import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

# -----------------------------------------------------------------------------
# Wrapper instances in bw_top
# -----------------------------------------------------------------------------

# Per wrapper: the parent module, the unit instance that holds it, the
# instance name inside the unit ({} takes the index, {0} and {1} the values
# of an index of two parameters) and the number of instances that one
# netlist stands for.
WRAPPERS = {
    "bw_hdr_parse_pnr_step": ("bw_hdr_parse", "u_hdr_parse", "g_step[{}].u_step", 1),
    "bw_lpm_pnr_node": ("bw_lpm", "u_lpm", "g_walk[{1}].u_walk.g_stage[{0}].u_stage", 1),
    "bw_lpm_pnr_l0_bank": ("bw_lpm", "u_lpm", "u_l0_bank", 1),
    "bw_lpm_pnr_result_bank": ("bw_lpm", "u_lpm", "u_res_bank", 1),
    "bw_em_pnr_host": ("bw_em", "u_em", "u_host", 1),
    "bw_em_pnr_flow_choice": ("bw_em_table", "u_em.u_flow", "u_choice{}", 1),
    "bw_em_pnr_flow_stash": ("bw_em_table", "u_em.u_flow", "u_stash", 1),
    "bw_em_pnr_flow_match": ("bw_em_table", "u_em.u_flow", "u_match_*", 3),
    "bw_acl_walk_pnr_level": ("bw_acl_walk", "u_acl_walk", "g_level[{}].u_level", 1),
    "bw_acl_bucket_pnr_bank": ("bw_acl_bucket", "u_acl_bucket", "g_bank[{}].u_bank", 1),
    "bw_acl_bucket_pnr_match": ("bw_acl_bucket", "u_acl_bucket", "g_slot[*].u_match", 8),
}

MODULE = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", re.M)


def fail(message):
    print(f"unit_netlists: {message}", file=sys.stderr)
    sys.exit(1)


def pattern(name):
    """A Yosys name pattern that matches name exactly, brackets included."""
    return re.sub(r"[\[\]]", "?", name)


# -----------------------------------------------------------------------------
# Netlist copies
# -----------------------------------------------------------------------------


def renamed(text, design, run):
    """The netlist with its top module named run and every other module
    prefixed with run, so that two instances of one wrapper can be loaded."""
    names = {}
    for found in MODULE.findall(text):
        if found == design:
            names[found] = run
        elif found.startswith("\\"):
            names[found] = f"\\{run}__{found[1:]}"
        else:
            names[found] = f"{run}__{found}"
    if design not in names:
        fail(f"{run}: the netlist defines no module {design}")
    for old, new in names.items():
        if old.startswith("\\"):
            text = re.sub(re.escape(old) + r"(?=\s)", lambda _: new, text)
        else:
            text = re.sub(rf"(?<![\w$\\]){re.escape(old)}(?![\w$])", new, text)
    return text


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--work", required=True, help="the layout folder of make pnr")
    parser.add_argument("--netlist", required=True, help="netlist file name (1_2_yosys.v, 6_final.v)")
    parser.add_argument("--flist", default=os.path.join(ROOT, "rtl", "bw_top.f"))
    parser.add_argument("--macro-libs", nargs="*", default=[], help="Liberty files of the RAM macros")
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("entries", nargs="+", help="design or design:index")
    opts = parser.parse_args()

    with open(opts.flist) as handle:
        flist = handle.read().splitlines()
    os.makedirs(opts.out, exist_ok=True)

    dropped = set()
    read = []
    substitute = []
    netlists = []

    # A unit whose glue design is named is rebuilt from all of its entries
    import unit_parts

    cuts = unit_parts.cut_modules()
    units = {entry: unit_parts.unit_of(entry.partition(":")[0], cuts) for entry in opts.entries}
    rebuilt = {units[entry] for entry in opts.entries if entry in cuts}
    for unit in sorted(rebuilt):
        entries = [entry for entry in opts.entries if units[entry] == unit]
        _, files, simulated = unit_parts.assemble(opts.work, opts.netlist, opts.flist, opts.macro_libs,
                                                     os.path.join(opts.out, unit), entries)
        dropped.update(files)
        read.append(f"read_verilog -lib {simulated[0]}")
        netlists.extend(simulated)
    remaining = [entry for entry in opts.entries if units[entry] not in rebuilt]

    for entry in remaining:
        design, _, index = entry.partition(":")
        run = f"{design}_{index}" if index else design
        files = [line for line in flist if line.endswith(f"/{design}.sv")]
        if design in WRAPPERS:
            parent, unit, instance, count = WRAPPERS[design]
            if ("{" in instance) != bool(index):
                fail(f"{entry}: {design} {'needs an' if '{' in instance else 'takes no'} index")
        elif index:
            fail(f"{entry}: {design} has no index parameter")
        elif not files:
            fail(f"{design} has no instance in bw_top to replace")
        path = os.path.join(opts.work, run, "results", "asap7", run, "base", opts.netlist)
        if not os.path.isfile(path):
            fail(f"no netlist {path}, run make pnr")

        # Whole module, its RTL file left out
        if design not in WRAPPERS:
            dropped.update(files)
            read.append(f"read_verilog -lib {path}")
            netlists.append(path)
            continue

        # Wrapper instances retyped to the renamed netlist
        with open(path) as handle:
            text = handle.read()
        copy = os.path.join(opts.out, f"{run}.v")
        with open(copy, "w") as handle:
            handle.write(renamed(text, design, run))
        cells = pattern(f"{parent}$bw_top.{unit}") + "/" + pattern(instance.format(*index.split("_")))
        read.append(f"read_verilog -lib {copy}")
        substitute.append(f"select -assert-count {count} {cells}")
        substitute.append(f"chtype -set {run} {cells}")
        netlists.append(copy)

    with open(os.path.join(opts.out, "files.f"), "w") as handle:
        handle.writelines(line + "\n" for line in flist if line not in dropped)
    for name, lines in (("read.ys", read), ("substitute.ys", substitute), ("netlists.f", netlists)):
        with open(os.path.join(opts.out, name), "w") as handle:
            handle.writelines(line + "\n" for line in lines)
    return 0


if __name__ == "__main__":
    sys.exit(main())
