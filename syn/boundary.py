#!/usr/bin/env python3
# =============================================================================
# boundary.py : port bits and crossings of the submodule layouts
# =============================================================================
"""List the combinational port bits of every design of PNR_SUBMODULES and the
paths that cross from one design into another.

Each design is elaborated as the flow reads it (read_slang with the files,
defines and top parameters of syn/config.mk, syn/cut.tcl for a glue design),
mapped to generic gates and flops without enables, and its ports are walked
to the first flop or RAM macro. Each unit is then elaborated once more with
the instances that other designs lay out kept as boxes, and every net bit
that leaves one design and enters another is a crossing. A crossing is
untimed when the driving port is not driven straight by a flop or macro and
the receiving port reaches logic before one.

With --delays, the port delays of the untimed crossings are written from the
finished layouts of the driving designs (doc/implementation.rst section
6.2): one Tcl file per design, which syn/bw_top.sdc sources."""

import argparse
import collections
import concurrent.futures
import glob
import json
import math
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# -----------------------------------------------------------------------------
# Units and their parts
# -----------------------------------------------------------------------------

# For each unit laid out as submodules: the wrapper that holds it, the
# instances that another design lays out (a pattern of the instance path in
# the wrapper, and the design of PNR_SUBMODULES; an indexed design takes the
# index from the pattern's group), and the glue designs, innermost first,
# each with the path of the unit instance whose own logic it lays out. A
# part laid out under its own name, such as a new parser module, takes one
# line in "parts": (r"u_unit\.u_entry", "bw_hdr_entry").
UNITS = {
    "bw_hdr_parse": {
        "wrapper": "bw_hdr_parse_pnr_glue",
        "parts": [
            (r"u_unit\.g_step\[(\d+)\]\.u_step", "bw_hdr_parse_pnr_step"),
            (r"u_unit\.u_entry", "bw_hdr_entry"),
            (r"u_unit\.u_result", "bw_hdr_result"),
        ],
        "glue": [("u_unit", "bw_hdr_parse_pnr_glue")],
    },
    "bw_lpm": {
        "wrapper": "bw_lpm_pnr_glue",
        "parts": [
            # index STAGE_IPV6, in the order of the wrapper's parameters
            (r"u_unit\.g_walk\[(?P<i1>\d+)\]\.u_walk\.g_stage\[(?P<i0>\d+)\]\.u_stage", "bw_lpm_pnr_node"),
            (r"u_unit\.u_l0_bank", "bw_lpm_pnr_l0_bank"),
            # the level-0 prefix bank has the rows and width of the walk bank
            (r"u_unit\.u_l0p_bank", "bw_lpm_pnr_l0_bank"),
            (r"u_unit\.u_res_bank", "bw_lpm_pnr_result_bank"),
            (r"u_unit\.g_ret\[\d+\]\.u_ret", "bw_lpm_ret"),
        ],
        "glue": [("u_unit", "bw_lpm_pnr_glue")],
    },
    "bw_em": {
        "wrapper": "bw_em_pnr_glue",
        "parts": [
            (r"u_unit\.u_host", "bw_em_pnr_host"),
            (r"u_unit\.u_flow\.u_choice(\d)", "bw_em_pnr_flow_choice"),
            (r"u_unit\.u_flow\.u_stash", "bw_em_pnr_flow_stash"),
            (r"u_unit\.u_flow\.u_match_(?:c0|c1|stash)", "bw_em_pnr_flow_match"),
            (r"u_unit\.u_flow\.u_ret", "bw_em_ret"),
        ],
        "glue": [("u_unit.u_flow", "bw_em_pnr_flow_glue"), ("u_unit", "bw_em_pnr_glue")],
    },
    "bw_acl_walk": {
        "wrapper": "bw_acl_walk_pnr_glue",
        "parts": [
            (r"u_unit\.g_level\[(\d+)\]\.u_level", "bw_acl_walk_pnr_level"),
            (r"u_unit\.g_ret\[\d+\]\.u_ret", "bw_acl_walk_ret"),
        ],
        "glue": [("u_unit", "bw_acl_walk_pnr_glue")],
    },
    "bw_acl_bucket": {
        "wrapper": "bw_acl_bucket_pnr_glue",
        "parts": [
            (r"u_unit\.g_bank\[(\d+)\]\.u_bank", "bw_acl_bucket_pnr_bank"),
            (r"u_unit\.g_slot\[(\d+)\]\.u_match", "bw_acl_bucket_pnr_match"),
            (r"u_unit\.u_key", "bw_acl_bucket_key"),
            (r"u_unit\.g_ret\[\d+\]\.u_ret", "bw_acl_bucket_ret"),
        ],
        "glue": [("u_unit", "bw_acl_bucket_pnr_glue")],
    },
    "bw_update": {
        "wrapper": "bw_update_pnr_glue",
        "parts": [
            (r"u_unit\.u_axi", "bw_update_axi"),
            (r"u_unit\.u_cmd", "bw_update_cmd"),
            (r"u_unit\.u_exec", "bw_update_exec"),
        ],
        "glue": [("u_unit", "bw_update_pnr_glue")],
    },
}

# Peak memory allowed for one Yosys run, two of which run at once
MEMORY_MB = 2500

# Classes of a port bit: registered at a flop or RAM macro, or combinational
# (logic, or straight from an input port to an output port). A constant
# output or an unused input carries no path.
REGISTERED = ("flop", "macro")
COMBINATIONAL = ("logic", "through")

# -----------------------------------------------------------------------------
# Flow settings
# -----------------------------------------------------------------------------


def make_list(name):
    """Entries of a variable of the Makefile, as make expands it."""
    text = subprocess.run(
        ["make", "--no-print-directory", "-s", "-C", ROOT, f"print-{name}", "-f", "Makefile", "-f", "-"],
        input="print-%:\n\t@echo '$($*)'\n", capture_output=True, text=True, check=True).stdout
    return text.split()


def flow_settings(design, index, config):
    """Variables of syn/config.mk for one design, as the flow sees them."""
    names = ("VERILOG_FILES", "VERILOG_DEFINES", "VERILOG_TOP_PARAMS", "BW_CUT_MODULES",
             "DESIGN_NICKNAME", "BW_MACROS")
    rules = "".join(f"\t@echo '{name}=$({name})'\n" for name in names)
    command = ["make", "--no-print-directory", "-s", "-f", os.path.join(ROOT, "syn", "config.mk"), "-f", "-",
               f"DESIGN_NAME={design}", f"BW_CONFIG={config}", "settings"]
    if index is not None:
        command.append("BW_INDEX=" + "_".join(str(value) for value in index))
    text = subprocess.run(command, input="settings:\n" + rules, capture_output=True, text=True,
                          check=True).stdout
    settings = {}
    for line in text.splitlines():
        name, _, value = line.partition("=")
        settings[name] = value.split()
    return settings


def split_entry(entry):
    """Design and index of an entry of PNR_SUBMODULES (bw_lpm_pnr_node:4_1),
    the index as a tuple of the values of the wrapper's index parameters."""
    design, _, index = entry.partition(":")
    return design, (tuple(int(value) for value in index.split("_")) if index else None)


def match_index(match):
    """Index tuple of an instance path, from groups i0, i1 ... where the
    pattern names them, else from its groups in order."""
    named = match.groupdict()
    if named:
        return tuple(int(named[f"i{k}"]) for k in range(len(named)))
    return tuple(int(group) for group in match.groups()) if match.groups() else None


# -----------------------------------------------------------------------------
# Yosys runs
# -----------------------------------------------------------------------------

MAPPING = """
opt_clean -purge
proc
opt_clean
memory -nomap
memory_map
opt -fast
techmap
dfflegalize -cell {$_DFF_P_} 01 -cell {$_DFF_PN0_} 01 -cell {$_DFF_PN1_} 01
opt_clean
flatten
"""


def yosys_script(settings, top, libs, out, keep=None, cut=False, read_only=False):
    """Tcl script for Yosys: the flow's read_slang, the cut or the kept parts,
    then generic gates and a JSON netlist of the top module."""
    args = ["-D", "SYNTHESIS", "--keep-hierarchy", "--compat=vcs", "--ignore-assertions", "--top", top]
    args += settings["VERILOG_DEFINES"] + settings["VERILOG_FILES"]
    params = settings["VERILOG_TOP_PARAMS"]
    for key, value in zip(params[::2], params[1::2]):
        args += ["-G", f"{key}={value}"]
    for macro in settings["BW_MACROS"]:
        args += ["--blackboxed-module", macro]
    lines = ["yosys -import"]
    lines += [f"read_liberty -lib {{{lib}}}" for lib in libs]
    lines.append("read_slang " + " ".join("{" + arg + "}" for arg in args))
    lines.append("setattr -unset init")
    lines.append(f"hierarchy -check -top {top}")
    if read_only:
        return "\n".join(lines) + "\n"
    if cut:
        lines.append(f"source {{{os.path.join(ROOT, 'syn', 'cut.tcl')}}}")
    if keep:
        # brackets of generate names would be a character class in a selection
        patterns = [re.sub(r"[\[\]]", "?", module) for module in keep]
        lines.append("blackbox " + " ".join("{" + pattern + "}" for pattern in patterns))
    lines += ["yosys " + line for line in MAPPING.strip().splitlines()]
    # a unit keeps the names of the instance pins, which name the glue ports
    lines.append("yosys opt_clean" if keep else "yosys opt_clean -purge")
    lines.append(f"select -module {top}")
    lines.append("select *")
    lines.append(f"write_json -selected -noscopeinfo {{{out}}}")
    return "\n".join(lines) + "\n"


def run_yosys(script, log, env):
    """Run one Yosys script and return its peak memory in MB."""
    with tempfile.NamedTemporaryFile("w", suffix=".tcl", delete=False) as handle:
        handle.write(script)
        path = handle.name
    try:
        with open(log + ".err", "w") as err:
            process = subprocess.Popen(["yosys", "-q", "-l", log, "-c", path], env=env,
                                       stdout=subprocess.DEVNULL, stderr=err)
            _, status, usage = os.wait4(process.pid, 0)
    finally:
        os.unlink(path)
    peak = usage.ru_maxrss // 1024
    if os.waitstatus_to_exitcode(status) != 0:
        raise RuntimeError(f"yosys failed, see {log} and {log}.err")
    if peak > MEMORY_MB:
        raise RuntimeError(f"yosys took {peak} MB, more than {MEMORY_MB} MB, see {log}")
    return peak


def module_names(settings, top, libs, work):
    """Module names after elaboration, for the kept parts of a unit."""
    out = os.path.join(work, f"{top}.modules")
    script = yosys_script(settings, top, libs, "/dev/null", read_only=True)
    script += f"tee -q -o {{{out}}} ls\n"
    peak = run_yosys(script, os.path.join(work, f"{top}.modules.log"), os.environ.copy())
    with open(out) as handle:
        return [line.strip() for line in handle if "$" in line], peak


# -----------------------------------------------------------------------------
# Netlist walk
# -----------------------------------------------------------------------------


class Netlist:
    """Drivers and loads of every bit of a flat JSON netlist."""

    def __init__(self, path, top):
        with open(path) as handle:
            module = json.load(handle)["modules"][top]
        self.ports = module["ports"]
        self.names = module["netnames"]
        self.cells = module["cells"]
        self.driver = {}
        self.loads = collections.defaultdict(list)
        for name, port in self.ports.items():
            for position, bit in enumerate(port["bits"]):
                if port["direction"] == "input":
                    self.driver[bit] = ("port", name, position)
                else:
                    self.loads[bit].append(("port", name, position))
        for name, cell in self.cells.items():
            directions = cell.get("port_directions", {})
            for pin, bits in cell["connections"].items():
                if pin not in directions:
                    raise RuntimeError(f"cell {name} of type {cell['type']} has no direction for {pin}")
                for position, bit in enumerate(bits):
                    if isinstance(bit, str):
                        continue
                    if directions[pin] == "output":
                        self.driver[bit] = ("cell", name, pin, position)
                    else:
                        self.loads[bit].append(("cell", name, pin, position))

    def kind(self, cell):
        kind = self.cells[cell]["type"]
        if kind.startswith("$_DFF"):
            return "flop"
        if kind == "$_BUF_":
            return "buffer"
        return "logic" if kind.startswith("$") else "box"

    def source(self, bit):
        """Driver of a bit behind any buffers."""
        while not isinstance(bit, str):
            driver = self.driver.get(bit, ("undriven",))
            if driver[0] != "cell" or self.kind(driver[1]) != "buffer":
                return driver
            bit = self.cells[driver[1]]["connections"]["A"][0]
        return ("const", bit)

    def sinks(self, bit):
        """Loads of a bit behind any buffers."""
        found = []
        pending = [bit]
        while pending:
            for load in self.loads.get(pending.pop(), []):
                if load[0] == "cell" and self.kind(load[1]) == "buffer":
                    pending.append(self.cells[load[1]]["connections"]["Y"][0])
                else:
                    found.append(load)
        return found

    def output_class(self, bit):
        driver = self.source(bit)
        if driver[0] != "cell":
            return {"port": "through"}.get(driver[0], driver[0])
        kind = self.kind(driver[1])
        return "macro" if kind == "box" else kind

    def input_class(self, bit, loads=None):
        kinds = set()
        for load in (self.sinks(bit) if loads is None else loads):
            kind = "through" if load[0] == "port" else self.kind(load[1])
            kinds.add("macro" if kind == "box" else kind)
        for kind in ("logic", "through", "flop", "macro"):
            if kind in kinds:
                return kind
        return "unused"

    def port_bits(self, name):
        """Layout names of the bits of a port, least significant first."""
        width = len(self.ports[name]["bits"])
        if width == 1:
            return [name]
        offset = self.names[name].get("offset", 0)
        return [f"{name}[{offset + position}]" for position in range(width)]


# -----------------------------------------------------------------------------
# Designs
# -----------------------------------------------------------------------------


def analyse_design(entry, config, libs, work):
    """Direction and class of every port bit of one design, by layout name."""
    design, index = split_entry(entry)
    settings = flow_settings(design, index, config)
    run = settings["DESIGN_NICKNAME"][0]
    out = os.path.join(work, f"{run}.json")
    env = dict(os.environ, DESIGN_NAME=design, BW_CUT_MODULES=" ".join(settings["BW_CUT_MODULES"]))
    script = yosys_script(settings, design, libs, out, cut=bool(settings["BW_CUT_MODULES"]))
    peak = run_yosys(script, os.path.join(work, f"{run}.log"), env)
    netlist = Netlist(out, design)
    os.unlink(out)
    classes = {}
    for name, port in netlist.ports.items():
        for layout, bit in zip(netlist.port_bits(name), port["bits"]):
            if port["direction"] == "input":
                classes[layout] = ("input", netlist.input_class(bit))
            else:
                classes[layout] = ("output", netlist.output_class(bit))
    return entry, run, classes, peak


def unescape(name):
    """Port name after Yosys rename -unescape, as syn/cut.tcl leaves it."""
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------


def cell_path(name):
    """Hierarchical path of a flattened cell, without Yosys escapes."""
    return name.removeprefix("$flatten").replace("\\", "")


def stand_ins(parts, entries):
    """Layout of PNR_SUBMODULES that stands for each kept instance: the
    design itself, or the indexed layout at or below the instance's index."""
    laid_out = collections.defaultdict(list)
    for entry in entries:
        design, index = split_entry(entry)
        laid_out[design].append(index)
    layouts = {}
    for path, (design, index) in parts.items():
        indices = laid_out.get(design)
        if not indices:
            raise RuntimeError(f"{path}: no layout of {design} in PNR_SUBMODULES")
        if index is None or indices == [None]:
            layouts[path] = design
            continue
        # the first value at or below the instance's, the others equal
        below = [value for value in indices
                 if value is not None and value[1:] == index[1:] and value[0] <= index[0]]
        if not below:
            raise RuntimeError(f"{path}: no layout of {design} at or below index {index}")
        layouts[path] = f"{design}:" + "_".join(str(value) for value in max(below))
    return layouts


def analyse_unit(unit, spec, entries, designs, config, libs, work):
    """Every bit that leaves one design of a unit and enters another, with
    the layout port and class on each side."""
    wrapper = spec["wrapper"]
    settings = flow_settings(wrapper, None, config)
    modules, peak = module_names(settings, wrapper, libs, work)
    keep = []
    parts = {}
    for module in modules:
        path = module.split("$", 1)[1].split(".", 1)[1]
        for pattern, design in spec["parts"]:
            match = re.fullmatch(pattern, path)
            if match:
                keep.append(module)
                parts[path] = (design, match_index(match))
    out = os.path.join(work, f"{unit}.unit.json")
    script = yosys_script(settings, wrapper, libs, out, keep=keep)
    peak = max(peak, run_yosys(script, os.path.join(work, f"{unit}.unit.log"), os.environ.copy()))
    netlist = Netlist(out, wrapper)
    os.unlink(out)
    layouts = stand_ins(parts, entries)
    glue_entries = dict(spec["glue"])

    # Owner of every cell: a kept part, or the innermost glue around it
    owners = {}
    for name in netlist.cells:
        path = cell_path(name)
        if path in parts:
            owners[name] = ("part", path)
            continue
        for root, _ in spec["glue"]:
            if path.startswith(root + "."):
                owners[name] = ("glue", root)
                break
        else:
            raise RuntimeError(f"{unit}: cell {name} belongs to no design")

    def glue_port(root, path, pin, position, width):
        """Port of glue design root that a pin of instance path becomes: the
        glue's own pin (slot_o_3_), or the cut pin of an instance inside it
        (u_unit_g_stage_1__u_stage__addr_i_3_). The wrapper instance of a
        glue is the last name of its path (u_unit, u_flow)."""
        if path == root:
            base = pin
        else:
            base = root.rsplit(".", 1)[-1] + path[len(root):] + "__" + pin
        return unescape(f"{base}[{position}]") if width > 1 else unescape(base)

    def instance_pin(bit, root, path, direction):
        """Pin of instance path that carries a bit into or out of glue root,
        with the port of that glue (u_unit.u_flow, route_o,
        u_unit_u_flow__route_o_3_)."""
        classes = designs[glue_entries[root]]["classes"]
        for name, net in netlist.names.items():
            if bit not in net["bits"] or not name.startswith(path + ".") or "." in name[len(path) + 1:]:
                continue
            pin = name[len(path) + 1:]
            port = glue_port(root, path, pin, net["bits"].index(bit), len(net["bits"]))
            if classes.get(port, ("",))[0] == direction:
                return pin, port
        raise RuntimeError(f"{unit}: no {direction} of {glue_entries[root]} carries bit {bit} of {path}")

    def glue_side(root, other, direction, bit, load):
        """Port of glue design root that faces design other (a part or a glue).

        Outside the glue's own instance the bit is on a pin of that instance.
        Inside it, the bit is on a pin of the outermost nested glue instance
        that holds the other side (u_flow in the EM unit), or else on the pin
        of the part itself, which the cut has made a port."""
        if not other.startswith(root + "."):
            pin, port = instance_pin(bit, root, root, direction)
            return (glue_entries[root], f"{root}.{pin}", port)
        inner = [nested for nested in glue_entries
                 if nested.startswith(root + ".") and (other == nested or other.startswith(nested + "."))]
        if inner:
            nested = min(inner, key=len)
            pin, port = instance_pin(bit, root, nested, direction)
            return (glue_entries[root], f"{nested}.{pin}", port)
        path, pin, position = cell_path(load[1]), load[2], load[3]
        width = len(netlist.cells[load[1]]["connections"][pin])
        return (glue_entries[root], f"{path}.{pin}", glue_port(root, path, pin, position, width))

    def part_side(load):
        """Layout, instance pin, layout port and class of a part pin bit."""
        path, pin, position = cell_path(load[1]), load[2], load[3]
        entry = layouts[path]
        layout = designs[entry]["bits"].get((pin, position))
        if layout is None:
            raise RuntimeError(f"{path}: pin {pin} bit {position} is no port of {entry}")
        return (entry, f"{path}.{pin}", layout), designs[entry]["classes"][layout][1]

    mismatches = []

    def glue_check(glue, port, direction, found):
        side, expected = designs[glue]["classes"][port]
        if side != direction or expected != found:
            mismatches.append(f"{glue} {direction} {port}: {expected} alone, {found} in {unit}")

    crossings = []
    for bit in set(netlist.driver) | set(netlist.loads):
        driver = netlist.source(bit)
        if driver[0] != "cell":
            continue
        owner = owners[driver[1]]
        targets = collections.defaultdict(list)
        for load in netlist.sinks(bit):
            if load[0] != "cell" or owners[load[1]] == owner:
                continue
            target = owners[load[1]]
            key = target + (load[2], load[3]) if target[0] == "part" else target
            targets[key].append(load)
        for target, loads in targets.items():
            part_load = loads[0] if target[0] == "part" else None
            if owner[0] == "part":
                source, out_class = part_side(driver)
            else:
                out_class = "flop" if netlist.kind(driver[1]) == "flop" else "logic"
                source = glue_side(owner[1], target[1], "output", bit, part_load)
                glue_check(source[0], source[2], "output", out_class)
            if target[0] == "part":
                sink, in_class = part_side(part_load)
            else:
                in_class = netlist.input_class(bit, loads=loads)
                sink = glue_side(target[1], owner[1], "input", bit, driver if owner[0] == "part" else None)
                glue_check(sink[0], sink[2], "input", in_class)
            crossings.append({"unit": unit, "driver": source[0], "driver_pin": source[1], "driver_port": source[2],
                              "driver_class": out_class, "receiver": sink[0], "receiver_pin": sink[1],
                              "receiver_port": sink[2], "receiver_class": in_class,
                              "untimed": out_class in COMBINATIONAL and in_class in COMBINATIONAL})
    return unit, crossings, mismatches, peak


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------


def port_group(port):
    """Bus of a layout port bit (walk_o[3] and u_unit_u_stage__walk_o_3_ to
    walk_o and u_unit_u_stage__walk_o)."""
    return re.sub(r"(\[\d+\]|_\d+_)$", "", port)


def signal(pin):
    """Signal of an instance pin without the instance (u_unit.g_level[3].u_level.ptr_o to ptr_o)."""
    return pin.rsplit(".", 1)[-1]


def design_table(entries, designs):
    counts = collections.Counter()
    lines = [f"{'design':32} {'outputs':>8} {'registered':>10} {'comb.':>6} {'const':>6}"
             f" {'inputs':>8} {'registered':>10} {'comb.':>6} {'unused':>6}"]
    groups = []
    for entry in entries:
        kinds = collections.Counter(designs[entry]["classes"].values())
        row = [entry]
        for direction, none in (("output", "const"), ("input", "unused")):
            total = sum(count for (side, _), count in kinds.items() if side == direction)
            registered = sum(kinds[direction, kind] for kind in REGISTERED)
            combinational = sum(kinds[direction, kind] for kind in COMBINATIONAL)
            row += [total, registered, combinational, total - registered - combinational]
            counts[direction, "registered"] += registered
            counts[direction, "combinational"] += combinational
        lines.append(f"{row[0]:32} {row[1]:8} {row[2]:10} {row[3]:6} {row[4]:6} {row[5]:8} {row[6]:10}"
                     f" {row[7]:6} {row[8]:6}")
        bits = collections.defaultdict(collections.Counter)
        for port, (direction, kind) in designs[entry]["classes"].items():
            if kind in COMBINATIONAL:
                bits[direction, port_group(port)][kind] += 1
        for (direction, group), kinds in sorted(bits.items()):
            detail = ", ".join(f"{kind} {count}" for kind, count in sorted(kinds.items()))
            groups.append(f"{entry:32} {direction:6} {group:48} {detail}")
    return lines, groups


def crossing_table(crossings):
    """Crossing and untimed bits per unit, pair of designs and signal, with
    the number of instance pairs."""
    table = collections.defaultdict(lambda: [set(), 0, 0, collections.Counter()])
    for bit in crossings:
        driver, receiver = signal(bit["driver_pin"]), signal(bit["receiver_pin"])
        name = driver if driver == receiver else f"{driver} -> {receiver}"
        row = table[bit["unit"], bit["driver"], bit["receiver"], name]
        row[0].add((bit["driver_pin"], bit["receiver_pin"]))
        row[1] += 1
        row[2] += bit["untimed"]
        if not bit["untimed"]:
            where = ("driver" if bit["driver_class"] in REGISTERED else
                     "receiver" if bit["receiver_class"] in REGISTERED else "no path")
            row[3][where] += 1
    lines = [f"{'unit':14} {'driver':26} {'receiver':26} {'signal':28} {'pairs':>5} {'bits':>6} {'untimed':>7}"
             "  timed bits registered at"]
    for (unit, driver, receiver, name), (pairs, bits, untimed, where) in sorted(table.items()):
        detail = ", ".join(f"{key} {count}" for key, count in sorted(where.items()))
        lines.append(f"{unit:14} {driver:26} {receiver:26} {name:28} {len(pairs):5} {bits:6} {untimed:7}  {detail}")
    return lines


def analyse(args):
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("boundary: FLOW_HOME must name the OpenROAD flow scripts")
    os.makedirs(args.work, exist_ok=True)
    # Yosys runs at a priority of 10 or lower, beside the layouts
    os.nice(max(0, 10 - os.nice(0)))
    wanted = {design for unit in args.units for _, design in UNITS[unit]["parts"] + UNITS[unit]["glue"]}
    entries = [entry for entry in make_list("PNR_SUBMODULES") if split_entry(entry)[0] in wanted]
    macros = flow_settings(UNITS[args.units[0]]["wrapper"], None, args.config)["BW_MACROS"]
    libs = [os.path.join(flow_home, "platforms", "asap7", "lib", "NLDM", f"{macro}.lib") for macro in macros]

    # Port bits of every design, and the bit of each pin of its instances
    # (counted from 0, where the layout port counts from its low index)
    designs = {}
    peaks = {}
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(analyse_design, entry, args.config, libs, args.work) for entry in entries]
        for job in jobs:
            entry, run, classes, peak = job.result()
            peaks[run] = peak
            positions = {}
            for port in classes:
                match = re.fullmatch(r"(.+)\[(\d+)\]", port)
                positions[port] = (match.group(1), int(match.group(2))) if match else (port, 0)
            lows = {}
            for name, position in positions.values():
                lows[name] = min(lows.get(name, position), position)
            bits = {(name, position - lows[name]): port for port, (name, position) in positions.items()}
            designs[entry] = {"run": run, "classes": classes, "bits": bits}

    # Crossings of every unit
    crossings = []
    mismatches = []
    with concurrent.futures.ProcessPoolExecutor(args.jobs) as pool:
        jobs = [pool.submit(analyse_unit, unit, UNITS[unit], entries, designs, args.config, libs, args.work)
                for unit in args.units]
        for job in jobs:
            unit, found, wrong, peak = job.result()
            crossings += found
            mismatches += wrong
            peaks[f"{unit} (unit)"] = peak

    rows, groups = design_table(entries, designs)
    lines = [f"Boundary analysis of the submodule layouts at {args.config} (make boundary, syn/boundary.py)", "",
             "Port bits of each design: registered at a flop or RAM macro, combinational, constant or unused", ""]
    lines += rows
    lines += ["", "Combinational port bits by port", ""] + groups
    lines += ["", "Crossings per unit, pair of designs and signal. Pairs counts the instance pairs; a",
              "bit is untimed when it leaves its driver from logic and reaches logic in its receiver.", ""]
    lines += crossing_table(crossings)
    lines += ["", f"{'unit':14} {'crossing bits':>13} {'untimed':>8}"]
    for unit in args.units + ["all"]:
        bits = [bit for bit in crossings if unit in (bit["unit"], "all")]
        lines.append(f"{unit:14} {len(bits):13} {sum(bit['untimed'] for bit in bits):8}")
    if mismatches:
        lines += ["", "Glue port bits classed differently alone and in the unit"] + mismatches
    lines += ["", "Peak memory of the Yosys runs in MB"]
    lines += [f"{run:36} {peak:6}" for run, peak in sorted(peaks.items())]
    text = "\n".join(lines) + "\n"
    with open(os.path.join(args.work, "boundary.txt"), "w") as handle:
        handle.write(text)
    with open(os.path.join(args.work, "crossings.json"), "w") as handle:
        json.dump({"config": args.config, "runs": {entry: designs[entry]["run"] for entry in entries},
                   "crossings": crossings}, handle, indent=0)
    sys.stdout.write(text)
    return 1 if mismatches else 0


# -----------------------------------------------------------------------------
# Port delays of the untimed crossings from the driving layouts
# -----------------------------------------------------------------------------

ARRIVAL_LINE = re.compile(r"^arrival (\S+) max (-?[0-9.]+) min (-?[0-9.]+)$")
REFERENCE_LINE = re.compile(r"^reference (\S+) max (-?[0-9.]+) min (-?[0-9.]+)$")


def read_arrivals(path):
    """Latest and earliest arrival at every output port of a layout, and the
    latest and earliest latency of the pin its port delays are counted
    from, in ps."""
    arrivals = {}
    reference = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = ARRIVAL_LINE.match(line.strip())
            if match:
                arrivals[match.group(1)] = (float(match.group(2)), float(match.group(3)))
                continue
            match = REFERENCE_LINE.match(line.strip())
            if not match:
                raise RuntimeError(f"{path}:{number}: cannot parse '{line.strip()}'")
            reference = (float(match.group(2)), float(match.group(3)))
    if reference is None:
        raise RuntimeError(f"{path}: no reference latency, a report from before it was added; "
                           "time the layout again with make pnr-retime")
    return arrivals, reference


def tcl_ports(ports):
    return "[get_ports {" + " ".join(sorted(ports)) + "}]"


def port_delays(args):
    """Tcl files of set_input_delay and set_output_delay values for the
    untimed crossings, one per design, from the driving layouts' arrivals."""
    with open(os.path.join(args.work, "crossings.json")) as handle:
        data = json.load(handle)
    runs = data["runs"]
    untimed = [bit for bit in data["crossings"] if bit["untimed"]]

    # Latest and earliest arrival of every driving port group, from the
    # driving layout's report of its output ports, counted from the pin its
    # own port delays are counted from, at the slow corner (own) and at each
    # corner (sent)
    own = {}
    sent = {}
    missing = set()
    for entry in sorted({bit["driver"] for bit in untimed}):
        run = runs[entry]
        path = os.path.join(args.pnr_work, run, "reports", "asap7", run, "base", args.report)
        if not os.path.isfile(path):
            missing.add(entry)
            continue
        arrivals, reference = read_arrivals(path)
        for port, (latest, earliest) in arrivals.items():
            group = (entry, port_group(port))
            own[group] = max(own.get(group, -math.inf), latest - reference[0])
            held = sent.get(group, (-math.inf, math.inf))
            sent[group] = (max(held[0], latest - reference[0]), min(held[1], earliest - reference[1]))

    # The driving group's latest arrival, rounded up to 0.1 ps, is the
    # receiving port's maximum input delay, and the rest of the period the
    # driving port's maximum output delay. The earliest arrival, rounded
    # down, is the receiving port's minimum input delay. The receiving
    # design places the driver's sinks in its setup and hold windows of
    # syn/bw_top.sdc, so the two sides add up to one period less the skew
    # between them. A receiving port fed from several groups or instances
    # takes the latest and the earliest of them.
    outputs = collections.defaultdict(dict)
    inputs = collections.defaultdict(dict)
    for bit in untimed:
        if bit["driver"] in missing:
            continue
        group = (bit["driver"], port_group(bit["driver_port"]))
        if group not in own:
            raise RuntimeError(f"{runs[bit['driver']]}: no arrival at {bit['driver_port']}")
        outputs[bit["driver"]][bit["driver_port"]] = math.ceil(own[group] * 10) / 10
        latest = math.ceil(sent[group][0] * 10) / 10
        earliest = math.floor(sent[group][1] * 10) / 10
        held = inputs[bit["receiver"]].get(bit["receiver_port"], (-math.inf, math.inf))
        inputs[bit["receiver"]][bit["receiver_port"]] = (max(held[0], latest), min(held[1], earliest))

    out = os.path.join(args.out, data["config"])
    for old in glob.glob(os.path.join(out, "*.tcl")):
        os.unlink(old)
    if outputs or inputs:
        os.makedirs(out, exist_ok=True)
    written = []
    for entry in sorted(set(outputs) | set(inputs)):
        run = runs[entry]
        lines = [f"# {run}.tcl : port delays of the untimed crossings at {data['config']}",
                 "# Generated by syn/boundary.py --delays (make boundary-delays) from the",
                 "# arrivals at the output ports of the driving layouts. Do not edit.",
                 "# Counted from delay_reference of syn/bw_top.sdc, as the other ports.", ""]
        values = collections.defaultdict(list)
        for port, latest in outputs[entry].items():
            values["set_output_delay -max [expr {$clk_period - %.1f}]" % latest].append(port)
        for port, (latest, earliest) in inputs[entry].items():
            values["set_input_delay -max [expr {%.1f + $setup_late}]" % latest].append(port)
            values["set_input_delay -min [expr {%.1f + $hold_early}]" % earliest].append(port)
        for command, ports in sorted(values.items()):
            lines.append(f"{command} -clock clk {{*}}$reference {tcl_ports(ports)}")
        with open(os.path.join(out, f"{run}.tcl"), "w") as handle:
            handle.write("\n".join(lines) + "\n")
        written.append(f"{run}: {len(outputs[entry])} output and {len(inputs[entry])} input port bits")
    print(f"Port delays of the untimed crossings at {data['config']} in {out}" if written else
          f"Port delays of the untimed crossings at {data['config']}: no file written")
    for line in written:
        print(f"  {line}")
    for entry in sorted(missing):
        print(f"  no layout report of {runs[entry]}: its untimed crossings keep the delays of syn/bw_top.sdc")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--config", default="BW_CFG_MIN")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "boundary"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--units", nargs="+", default=list(UNITS), choices=list(UNITS))
    parser.add_argument("--delays", action="store_true",
                        help="write the port delays from the layouts and the crossings of an earlier run")
    parser.add_argument("--pnr-work", default=os.path.join(ROOT, "build", "pnr"))
    parser.add_argument("--report", default="bw_layout_ports.rpt",
                        help="output port arrivals of syn/layout_report.tcl in each layout's report folder")
    parser.add_argument("--out", default=os.path.join(ROOT, "syn", "port_delays"))
    args = parser.parse_args()
    return port_delays(args) if args.delays else analyse(args)


if __name__ == "__main__":
    sys.exit(main())
