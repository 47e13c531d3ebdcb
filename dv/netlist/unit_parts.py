#!/usr/bin/env python3
# =============================================================================
# unit_parts.py : a unit rebuilt from the netlists of its layout designs
# =============================================================================
"""Prepare the unit of make netlist-parts.

The entries are layouts of one unit laid out in parts (PNR_SUBMODULES), for
example bw_update_pnr_glue bw_update_cmd bw_update_exec bw_update_axi,
bw_hdr_parse_pnr_glue bw_hdr_entry bw_hdr_result, or bw_hdr_parse_pnr_step:6
alone. A part without a wrapper in syn/sub/ (bw_update_cmd, bw_hdr_entry) is
known by its glue's BW_CUT_MODULES in syn/config.mk, and its one instance is
found by module name. Yosys elaborates the unit's glue wrapper at
BW_CFG_MIN with the modules of BW_CUT_MODULES kept whole, as syn/cut.tcl
does, and retypes the cut instances that were laid out to their netlists.
The others stay RTL, elaborated by Yosys.

Without the glue netlist the unit's own logic stays RTL as well, and the
elaborated unit is written out as it is. With it, the unit is written anew
from the elaboration's connections: the glue netlist and the cut instances,
each port bit of the glue joined to the unit port or instance pin that
syn/cut.tcl named it after. A pin or unit output without a glue port is
wired to what drives it in the RTL, which is how the cut left the nets that
pass through the glue. A glue port that names no pin, a pin that the RTL
drives from glue logic but the glue netlist does not, and a netlist port
that differs from the RTL in name or width stop the check.

A table with a glue of its own inside a unit (NESTED, the EM flow table) is
rebuilt the same way from its glue wrapper, as a module named after its
glue (bw_em_pnr_flow), and that module then takes the place of the table's
instance in the unit, like a laid-out part.

Written to the output folder:
  unit.ys      the Yosys script
  unit.v       the unit and its RTL submodules
  files.f      rtl/bw_top.f less the replaced files, with unit.v and the netlists
  <table>/     the same files for each rebuilt table
"""

import argparse
import json
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from unit_netlists import WRAPPERS, pattern, renamed  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CONFIG = "BW_CFG_MIN"
UNIT_INSTANCE = "u_unit"

# Glue designs of a table inside a unit, with the glue of the unit and the
# table's instance there, which the table's glue wrapper names alike
NESTED = {
    "bw_em_pnr_flow_glue": ("bw_em_pnr_glue", "u_flow"),
}

# Parts laid out under their own module name that a unit holds more than
# once, the same logic in every instance, with the number of instances that
# one netlist stands for. Every other such part has one instance.
REPEATED = {
    "bw_acl_walk_ret": 3,
    "bw_acl_bucket_ret": 3,
    "bw_lpm_ret": 5,
}

DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", re.M)
CUT_MODULES = re.compile(r"ifeq \(\$\(DESIGN_NAME\),(\w+)\)\s*\nexport BW_CUT_MODULES\s*=\s*([^\n]+)")


def fail(message):
    print(f"unit_parts: {message}", file=sys.stderr)
    sys.exit(1)


# -----------------------------------------------------------------------------
# Layout designs of a unit
# -----------------------------------------------------------------------------


def cut_modules():
    """Glue design to the modules that syn/cut.tcl removes from it."""
    with open(os.path.join(ROOT, "syn", "config.mk")) as handle:
        text = handle.read()
    return {glue: modules.split() for glue, modules in CUT_MODULES.findall(text)}


def glue_of(design, cuts):
    """The glue design of the unit or table that holds a layout design."""
    if design in cuts:
        return design
    if design in WRAPPERS:
        parent, path = WRAPPERS[design][:2]
        nested = [glue for glue, (_, instance) in NESTED.items() if path.endswith(f".{instance}")]
        return nested[0] if nested else f"{parent}_pnr_glue"
    owners = [glue for glue, modules in cuts.items() if design in modules]
    return owners[0] if len(owners) == 1 else None


def unit_name(glue):
    """bw_em for bw_em_pnr_glue, bw_em_pnr_flow for bw_em_pnr_flow_glue."""
    return glue.removesuffix("_glue").removesuffix("_pnr")


def unit_of(design, cuts):
    """The unit of bw_top that a layout design belongs to, if any."""
    glue = glue_of(design, cuts)
    while glue in NESTED:
        glue = NESTED[glue][0]
    return unit_name(glue) if glue in cuts else None


def netlist_ports(path, module):
    """Port name to (direction, width) of one module of a netlist."""
    with open(path) as handle:
        text = handle.read()
    found = re.search(rf"^\s*module\s+{re.escape(module)}\s*\((.*?)^\s*endmodule", text, re.M | re.S)
    if not found:
        fail(f"{path} defines no module {module}")
    ports = {}
    for direction, msb, lsb, names in DECLARATION.findall(found.group(1)):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        for name in names.split(","):
            ports[name.strip()] = (direction, width)
    return ports


# -----------------------------------------------------------------------------
# Yosys elaboration
# -----------------------------------------------------------------------------


def elaborate(flist_path, macro_libs, unit, glue, cuts, retype, out):
    """Elaborate the glue wrapper with its cut modules kept, retype the laid
    out instances and write the unit as Verilog and JSON."""
    files = os.path.join(out, "elab.f")
    with open(flist_path) as handle, open(files, "w") as write:
        write.write(handle.read())
        write.write(os.path.join(ROOT, "syn", "sub", f"{glue}.sv") + "\n")
    lines = [f"read_liberty -lib {' '.join(macro_libs)}"] if macro_libs else []
    lines += [f"read_verilog -lib {path}" for path in sorted({path for _, _, _, path in retype})]
    # A netlist that Yosys wrote (1_2_yosys.v) marks its module as the top,
    # and flatten would then keep that module and delete the glue wrapper.
    if retype:
        lines.append("setattr -mod -unset top =A:top")
    lines += [
        f"read_slang -DSYNTHESIS -DBW_MACROS -DBW_CONFIG={CONFIG} -f {files} --top {glue}"
        f" -G CFG=bw_pkg::{CONFIG} --keep-hierarchy -Wno-undefined-param-override",
        "setattr -mod -set keep_hierarchy 1 " + " ".join(f"{module}*" for module in cuts[glue]),
        "flatten",
        f"hierarchy -top {glue}",
    ]
    for cells, count, module, _ in retype:
        lines.append(f"select -assert-count {count} {glue}/{cells}")
        lines.append(f"chtype -set {module} {glue}/{cells}")
    lines += [
        f"hierarchy -check -top {glue}",
        "proc",
        "opt_clean -purge",
        "bmuxmap",
        "demuxmap",
        "bwmuxmap",
        f"rename {glue} {unit}",
        f"write_verilog -noattr {os.path.join(out, 'unit_rtl.v')}",
        f"write_json {os.path.join(out, 'unit.json')}",
    ]
    script = os.path.join(out, "unit.ys")
    with open(script, "w") as handle:
        handle.writelines(line + "\n" for line in lines)
    log = os.path.join(out, "yosys.log")
    if subprocess.run(["yosys", "-q", "-l", log, "-s", script]).returncode:
        fail(f"Yosys failed, see {log}")
    with open(os.path.join(out, "unit.json")) as handle:
        return json.load(handle)["modules"]


# -----------------------------------------------------------------------------
# Unit from the glue netlist
# -----------------------------------------------------------------------------


def plain(name):
    """A name as syn/cut.tcl leaves it after rename -unescape."""
    name = name.lstrip("\\")
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def ident(name):
    name = name.lstrip("\\")
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name) else f"\\{name} "


def bit_name(base, width, index):
    return plain(base if width == 1 else f"{base}[{index}]")


def glue_unit(modules, unit, glue_path, glue, kept):
    """The unit written anew around the glue netlist."""
    top = modules[unit]
    ports = top["ports"]
    cells = {name: cell for name, cell in top["cells"].items() if cell["type"].startswith(kept)}
    glue_ports = netlist_ports(glue_path, glue)

    # Every unit port bit and instance pin bit, by the name of its glue port
    wires = {}
    locations = {}
    drivers = {}
    for name, port in ports.items():
        width = len(port["bits"])
        for index, bit in enumerate(port["bits"]):
            expr = ident(name) if width == 1 else f"{ident(name)}[{index}]"
            drives = port["direction"] == "input"
            locations[bit_name(name, width, index)] = (expr, bit, drives)
            if drives and isinstance(bit, int):
                drivers.setdefault(bit, []).append(expr)
    for cell_name, cell in cells.items():
        for pin, bits in cell["connections"].items():
            direction = cell["port_directions"][pin]
            wire = plain(f"{cell_name}__{pin}")
            wires[wire] = len(bits)
            for index, bit in enumerate(bits):
                expr = wire if len(bits) == 1 else f"{wire}[{index}]"
                drives = direction == "output"
                locations[bit_name(f"{cell_name}__{pin}", len(bits), index)] = (expr, bit, drives)
                if drives and isinstance(bit, int):
                    drivers.setdefault(bit, []).append(expr)

    # Glue ports joined to their pins
    glue_pins = []
    glue_driven = set()
    for name, (direction, width) in glue_ports.items():
        if width != 1:
            fail(f"{glue} port {name} has {width} bits, the cut leaves single bits")
        if name not in locations:
            fail(f"{glue} port {name} names no unit port or instance pin of the RTL")
        expr, _, drives = locations[name]
        if drives != (direction == "input"):
            fail(f"{glue} port {name} is an {direction}, against the RTL")
        glue_pins.append(f".{ident(name)}({expr})")
        if not drives:
            glue_driven.add(name)

    # Nets that pass the glue, and constants
    assigns = []
    for name, (expr, bit, drives) in locations.items():
        if drives or name in glue_driven:
            continue
        if isinstance(bit, str):
            assigns.append(f"assign {expr} = 1'b{bit};")
            continue
        sources = drivers.get(bit, [])
        if len(sources) != 1:
            fail(f"{name}: driven by glue logic in the RTL, but {glue} has no such port")
        assigns.append(f"assign {expr} = {sources[0]};")

    lines = [f"module {unit} ("]
    lines.append(",\n".join(f"    {ident(name)}" for name in ports))
    lines.append(");")
    for name, port in ports.items():
        width = len(port["bits"])
        bus = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {port['direction']} {bus}{ident(name)};")
    for wire, width in wires.items():
        bus = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  wire {bus}{wire};")
    lines.append(f"  {glue} u_glue (")
    lines.append(",\n".join(f"      {pin}" for pin in glue_pins))
    lines.append("  );")
    for cell_name, cell in cells.items():
        lines.append(f"  {ident(cell['type'])} {ident(plain(cell_name))} (")
        pins = [f"      .{ident(pin)}({plain(f'{cell_name}__{pin}')})" for pin in cell["connections"]]
        lines.append(",\n".join(pins))
        lines.append("  );")
    lines += [f"  {line}" for line in assigns]
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# Assembly
# -----------------------------------------------------------------------------


def rebuild(work, netlist, flist_path, macro_libs, out, cuts, groups, glue):
    """Write out/unit.v, the unit or table of one glue design with the
    netlists of its entries in groups, and return the files of rtl/bw_top.f
    that the netlists replace and the files to simulate, unit.v first."""
    with open(flist_path) as handle:
        flist = handle.read().splitlines()
    unit = unit_name(glue)
    instance_prefix = NESTED[glue][1] if glue in NESTED else UNIT_INSTANCE
    os.makedirs(out, exist_ok=True)

    glue_path = None
    retype = []
    dropped = set()
    netlists = []

    # Tables with a glue of their own, rebuilt first and retyped like a part
    for inner, (outer, instance) in NESTED.items():
        if outer == glue and inner in groups:
            table_out = os.path.join(out, unit_name(inner))
            files, simulated = rebuild(work, netlist, flist_path, macro_libs, table_out, cuts, groups, inner)
            retype.append((pattern(f"{instance_prefix}.{instance}"), 1, unit_name(inner), simulated[0]))
            dropped.update(files)
            netlists.extend(simulated)

    for entry in groups[glue]:
        design, _, index = entry.partition(":")
        run = f"{design}_{index}" if index else design
        path = os.path.join(work, run, "results", "asap7", run, "base", netlist)
        if not os.path.isfile(path):
            fail(f"no netlist {path}, run make pnr")

        if design == glue:
            glue_path = path
            netlists.append(path)
            continue

        # Laid-out instances retyped to the netlist, renamed after its run
        if design in WRAPPERS:
            _, _, instance, count = WRAPPERS[design]
            if ("{" in instance) != bool(index):
                fail(f"{entry}: {design} {'needs an' if '{' in instance else 'takes no'} index")
            cells = pattern(f"{instance_prefix}.{instance.format(*index.split('_'))}")
        else:
            count = REPEATED.get(design, 1)
            cells = f"t:{design}$*"
        with open(path) as handle:
            text = handle.read()
        copy = os.path.join(out, f"{run}.v")
        with open(copy, "w") as handle:
            handle.write(renamed(text, design, run))
        retype.append((cells, count, run, copy))
        netlists.append(copy)
        dropped.update(line for line in flist if line.endswith(f"/{design}.sv"))

    modules = elaborate(flist_path, macro_libs, unit, glue, cuts, retype, out)

    # Netlist ports against the RTL pins of the instances
    for _, _, run, copy in retype:
        ports = netlist_ports(copy, run)
        for name, cell in modules[unit]["cells"].items():
            if cell["type"] != run:
                continue
            pins = {pin: len(bits) for pin, bits in cell["connections"].items()}
            if pins != {port: width for port, (_, width) in ports.items()}:
                fail(f"{name}: the ports of {run} differ from the RTL in name or width")

    with open(os.path.join(out, "unit_rtl.v")) as handle:
        text = handle.read()
    if glue_path:
        text = re.sub(rf"^module {re.escape(unit)}\(.*?^endmodule\n", "", text, count=1, flags=re.M | re.S)
        kept = tuple(f"{module}$" for module in cuts[glue]) + tuple(run for _, _, run, _ in retype)
        text += glue_unit(modules, unit, glue_path, glue, kept)
    unit_file = os.path.join(out, "unit.v")
    with open(unit_file, "w") as handle:
        handle.write(text)
    return dropped, [unit_file] + netlists


def assemble(work, netlist, flist_path, macro_libs, out, entries):
    """Write out/unit.v, the unit of the entries, and return the unit's name,
    the files of rtl/bw_top.f that it replaces and the files to simulate in
    their place, unit.v first."""
    with open(flist_path) as handle:
        flist = handle.read().splitlines()
    cuts = cut_modules()

    # Entries by glue design, with the unit's glue above a table's
    groups = {}
    for entry in entries:
        glue = glue_of(entry.partition(":")[0], cuts)
        if glue not in cuts:
            fail(f"{entry} is no layout design of a unit laid out in parts")
        groups.setdefault(glue, []).append(entry)
        while glue in NESTED:
            glue = NESTED[glue][0]
            groups.setdefault(glue, [])
    tops = [glue for glue in groups if glue not in NESTED]
    if len(tops) != 1:
        fail("the entries must be layouts of one unit")
    unit = unit_name(tops[0])
    if not any(line.endswith(f"/{unit}.sv") for line in flist):
        fail(f"{unit} is no unit of {flist_path}")

    dropped, files = rebuild(work, netlist, flist_path, macro_libs, out, cuts, groups, tops[0])
    dropped.update(line for line in flist if line.endswith(f"/{unit}.sv"))
    return unit, dropped, files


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
    parser.add_argument("entries", nargs="+", help="design or design:index of one unit")
    opts = parser.parse_args()

    _, dropped, files = assemble(opts.work, opts.netlist, opts.flist, opts.macro_libs, opts.out,
                                       opts.entries)
    with open(opts.flist) as handle:
        flist = handle.read().splitlines()
    with open(os.path.join(opts.out, "files.f"), "w") as handle:
        handle.writelines(line + "\n" for line in flist if line not in dropped)
        handle.writelines(path + "\n" for path in files)
    return 0


if __name__ == "__main__":
    sys.exit(main())
