#!/usr/bin/env python3
# =============================================================================
# boundary_check.py : port delays of an untimed crossing on a small case
# =============================================================================
"""Check the port delays of syn/boundary.py --delays on two small netlists.

The driver has output y[0] from a flop through two inverters and a buffer,
and y[1] straight from a flop. The receiver has inputs x[1:0], each through
an inverter into a flop. y[0] to x[0] is an untimed crossing, y[1] to x[1] a
registered one. The clock of driver flop f0, the reference of its port
delays, passes a buffer, so the reference has a latency of its own. OpenSTA
times the driver with syn/bw_top.sdc, a propagated clock and the arrival
section of syn/layout_report.tcl, syn/boundary.py --delays writes the files
of both designs, and OpenSTA reads syn/bw_top.sdc again with each file.

The files must hold the arrivals of group y counted from the reference, the
latest rounded up and the earliest rounded down to 0.1 ps, applied from the
reference pin, so that y[0] passes by less than 0.1 ps in the driver. x[0]
takes them in the windows of syn/bw_top.sdc (+40 and -40 ps), and x[1] and
y[1] keep the delays of syn/bw_top.sdc (734.25 and -3 ps in, 734.25 ps out).

Run it with FLOW_HOME set: python3 syn/boundary_check.py (work files in
build/boundary/check)."""

import json
import math
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

DRIVER = """module drv (clk, a, y);
  input clk;
  input [1:0] a;
  output [1:0] y;
  wire clk_f0, q0, n0, n1;
  BUFx2_ASAP7_75t_R c0 (.A(clk), .Y(clk_f0));
  DFFHQNx1_ASAP7_75t_R f0 (.CLK(clk_f0), .D(a[0]), .QN(q0));
  DFFHQNx1_ASAP7_75t_R f1 (.CLK(clk), .D(a[1]), .QN(y[1]));
  INVx1_ASAP7_75t_R u1 (.A(q0), .Y(n0));
  INVx1_ASAP7_75t_R u2 (.A(n0), .Y(n1));
  BUFx2_ASAP7_75t_R u3 (.A(n1), .Y(y[0]));
endmodule
"""

RECEIVER = """module rcv (clk, x, q);
  input clk;
  input [1:0] x;
  output [1:0] q;
  wire n0, n1;
  INVx1_ASAP7_75t_R u1 (.A(x[0]), .Y(n0));
  INVx1_ASAP7_75t_R u2 (.A(x[1]), .Y(n1));
  DFFHQNx1_ASAP7_75t_R f0 (.CLK(clk), .D(n0), .QN(q[0]));
  DFFHQNx1_ASAP7_75t_R f1 (.CLK(clk), .D(n1), .QN(q[1]));
endmodule
"""

CROSSINGS = [("y[0]", "logic", "x[0]", "logic", True), ("y[1]", "flop", "x[1]", "logic", False)]



def expected_lines(report):
    """Lines the files and the timer's constraints must hold, from the
    driver's report of its output ports."""
    reference = None
    arrivals = {}
    with open(report) as handle:
        for line in handle:
            words = line.split()
            if words[0] == "reference":
                reference = (words[1], float(words[3]), float(words[5]))
            else:
                arrivals[words[1]] = (float(words[3]), float(words[5]))
    pin, latest_reference, earliest_reference = reference
    latest = math.ceil((max(late for late, _ in arrivals.values()) - latest_reference) * 10) / 10
    earliest = math.floor((min(early for _, early in arrivals.values()) - earliest_reference) * 10) / 10
    from_pin = f"-reference_pin [get_pins {{{pin}}}]"
    lines = {
        "drv.tcl": ["set_output_delay -max [expr {$clk_period - %.1f}] -clock clk {*}$reference "
                    "[get_ports {y[0]}]" % latest],
        "rcv.tcl": ["set_input_delay -max [expr {%.1f + $setup_late}] -clock clk {*}$reference "
                    "[get_ports {x[0]}]" % latest,
                    "set_input_delay -min [expr {%.1f + $hold_early}] -clock clk {*}$reference "
                    "[get_ports {x[0]}]" % earliest],
        "drv.sdc": [f"set_output_delay {2777 - latest:.4f} -clock [get_clocks {{clk}}] -max -add_delay "
                    f"{from_pin} [get_ports {{y[0]}}]",
                    f"set_output_delay 734.2500 -clock [get_clocks {{clk}}] -max -add_delay "
                    f"{from_pin} [get_ports {{y[1]}}]"],
        "rcv.sdc": [f"set_input_delay {latest + 40:.4f} -clock [get_clocks {{clk}}] -max -add_delay "
                    "-reference_pin [get_pins {f0/CLK}] [get_ports {x[0]}]",
                    f"set_input_delay {earliest - 40:.4f} -clock [get_clocks {{clk}}] -min -add_delay "
                    "-reference_pin [get_pins {f0/CLK}] [get_ports {x[0]}]",
                    "set_input_delay 734.2500 -clock [get_clocks {clk}] -max -add_delay "
                    "-reference_pin [get_pins {f0/CLK}] [get_ports {x[1]}]",
                    "set_input_delay -3.0000 -clock [get_clocks {clk}] -min -add_delay "
                    "-reference_pin [get_pins {f0/CLK}] [get_ports {x[1]}]"],
    }
    return lines, latest_reference


def sta(work, design, script, env):
    lib = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "lib", "NLDM")
    lines = ["define_corners WC BC"]
    for corner, kind in (("WC", "SS"), ("BC", "FF")):
        lines.append(f"read_liberty -corner {corner} {lib}/asap7sc7p5t_SEQ_RVT_{kind}_nldm_220123.lib")
        lines.append(f"read_liberty -corner {corner} {lib}/asap7sc7p5t_INVBUF_RVT_{kind}_nldm_220122.lib.gz")
    lines += [f"read_verilog {work}/{design}.v", f"link_design {design}",
              f"read_sdc {ROOT}/syn/bw_top.sdc", "set_propagated_clock [all_clocks]",
              "set_load 2.0 [all_outputs]"] + script
    path = os.path.join(work, f"{design}.tcl")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    result = subprocess.run(["sta", "-no_init", "-no_splash", "-exit", path], capture_output=True, text=True,
                            env=dict(os.environ, DESIGN_NAME=design, **env))
    if result.returncode != 0 or "Error" in result.stdout + result.stderr:
        sys.exit(f"boundary_check: sta failed on {design}\n{result.stdout}{result.stderr}")
    return result.stdout


def main():
    if "FLOW_HOME" not in os.environ:
        sys.exit("boundary_check: FLOW_HOME must name the OpenROAD flow scripts")
    work = os.path.join(ROOT, "build", "boundary", "check")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for design, text in (("drv", DRIVER), ("rcv", RECEIVER)):
        with open(os.path.join(work, f"{design}.v"), "w") as handle:
            handle.write(text)

    # Arrivals at the driver's outputs, as syn/layout_report.tcl reports them
    with open(os.path.join(ROOT, "syn", "layout_report.tcl")) as handle:
        section = handle.read().split("# Arrival at the output ports", 1)[1]
    reports = os.path.join(work, "pnr", "drv", "reports", "asap7", "drv", "base")
    os.makedirs(reports)
    with open(os.path.join(work, "arrival.tcl"), "w") as handle:
        handle.write(section)
    sta(work, "drv", [f"source {work}/arrival.tcl"],
        {"BW_LAYOUT_REPORT": os.path.join(reports, "bw_layout.rpt")})

    # Port delays of the untimed crossing
    crossings = [{"unit": "check", "driver": "drv", "driver_pin": f"u_drv.{out[:1]}", "driver_port": out,
                  "driver_class": out_class, "receiver": "rcv", "receiver_pin": f"u_rcv.{into[:1]}",
                  "receiver_port": into, "receiver_class": in_class, "untimed": untimed}
                 for out, out_class, into, in_class, untimed in CROSSINGS]
    with open(os.path.join(work, "crossings.json"), "w") as handle:
        json.dump({"config": "CHECK", "runs": {"drv": "drv", "rcv": "rcv"}, "crossings": crossings}, handle)
    subprocess.run([sys.executable, os.path.join(ROOT, "syn", "boundary.py"), "--delays", "--work", work,
                    "--pnr-work", os.path.join(work, "pnr"), "--out", work], check=True)

    # Both designs timed again with their files
    found = {}
    for design in ("drv", "rcv"):
        delays = os.path.join(work, "CHECK", f"{design}.tcl")
        with open(delays) as handle:
            found[f"{design}.tcl"] = handle.read()
        sdc = os.path.join(work, f"{design}.sdc")
        report = sta(work, design, [f"write_sdc -no_timestamp {sdc}", "report_checks -to [get_ports y[0]]"
                                    if design == "drv" else ""], {"BW_PORT_DELAYS": delays})
        with open(sdc) as handle:
            found[f"{design}.sdc"] = handle.read()
        if design == "drv":
            slack = float(re.search(r"(-?[0-9.]+)\s+slack", report).group(1))
    expected, latency = expected_lines(os.path.join(reports, "bw_layout_ports.rpt"))
    failures = [f"{name}: no line '{line}'" for name, lines in expected.items() for line in lines
                if line not in found[name].splitlines()]
    if latency <= 0:
        failures.append(f"drv: reference latency {latency:.3f} ps, expected above zero")
    if not 0 <= slack < 0.1:
        failures.append(f"drv: y[0] slack {slack:.2f} ps, expected 0 to 0.1")
    for failure in failures:
        print(f"boundary_check: {failure}")
    print(f"boundary_check: {'fail' if failures else 'pass'} ({work})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
