#!/usr/bin/env python3
# =============================================================================
# check_cells.py : ASAP7 cell models against the PDK models
# =============================================================================
"""Checks the cell models that the netlist simulations use.

sequential   every cell of the PDK's sequential file against its model in
             dv/netlist/asap7_seq_cells.sv, in Icarus, under random inputs
             sampled between clock edges
combinational every other PDK cell, full truth table in Icarus and in
             Verilator, which must agree and never be unknown
chain        four flops on a buffered clock in Verilator with the models of
             the netlist check, where a pulse must move one flop per edge

Exit status is non-zero when a cell differs, is missing, or a tool fails."""

import argparse
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
SEQ_MODELS = os.path.join(ROOT, "dv", "netlist", "asap7_seq_cells.sv")
VERILATOR = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
STEPS = 4000
MODULE = re.compile(r"^module (\w+) \(([^)]*)\);(.*?)^endmodule", re.M | re.S)
PORT = re.compile(r"^\s*(input|output)\s+([^;]*);", re.M)


def cells_of(path):
    cells = []
    for match in MODULE.finditer(open(path).read()):
        name, _, body = match.groups()
        inputs, outputs = [], []
        for kind, names in PORT.findall(body):
            names = [n.strip().split()[-1] for n in names.split(",") if n.strip()]
            (outputs if kind == "output" else inputs).extend(names)
        cells.append((name, inputs, outputs))
    return cells


def run(cmd, log):
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0


def verilate(bench, top, files, work):
    """Builds one bench in Verilator and returns its output, None on a failed build."""
    mdir = os.path.join(work, f"{top}_obj")
    if not run(VERILATOR + [bench] + files + ["--top-module", top, "--Mdir", mdir, "-o", "sim"],
               os.path.join(work, f"{top}_verilator.log")):
        return None
    return subprocess.run([os.path.join(mdir, "sim")], capture_output=True, text=True).stdout


# =============================================================================
# Sequential cells
# =============================================================================

def check_sequential(seq_file, work):
    pdk = cells_of(seq_file)
    models = {name for name, _, _ in cells_of(SEQ_MODELS)}
    missing = [name for name, _, _ in pdk if name not in models]
    for name in missing:
        print(f"sequential: no model of {name}")

    renamed = os.path.join(work, "seq_models.sv")
    text = open(SEQ_MODELS).read()
    with open(renamed, "w") as handle:
        handle.write(re.sub(r"^module (\w+)", r"module \1_model", text, flags=re.M))

    lines = ["`timescale 1ns / 10ps", "module tb_seq;",
             "  reg CLK = 0, D = 0, SE = 0, SI = 0, ENA = 0, RESETN = 0, SETN = 1;",
             "  integer checks = 0, errors = 0;"]
    compare = []
    checked = [(name, inputs, outputs) for name, inputs, outputs in pdk if name in models]
    for name, inputs, outputs in checked:
        out = outputs[0]
        pins = ", ".join(f".{pin}({pin})" for pin in inputs)
        lines.append(f"  wire pdk_{name}, model_{name};")
        lines.append(f"  {name} u_pdk_{name} (.{out}(pdk_{name}), {pins});")
        lines.append(f"  {name}_model u_model_{name} (.{out}(model_{name}), {pins});")
        compare.append(f"      checks++; if (pdk_{name} !== model_{name}) begin errors++; "
                       f"if (errors <= 20) $display(\"%0t {name} pdk %b model %b\", $time, "
                       f"pdk_{name}, model_{name}); end")
    # Inputs change 2 ns after each clock edge and are compared 1 ns later.
    # Set is released only while reset is high (see the model of DFFASRHQNx1).
    lines += ["  always #5 CLK = ~CLK;", "  initial begin",
              "    #2 RESETN = 0;", "    #20 RESETN = 1;",
              f"    repeat ({STEPS}) begin",
              "      {D, SE, SI, ENA} = $random;",
              "      if ($random % 13 == 0) RESETN = ~RESETN;",
              "      if ($random % 29 == 0 && RESETN) SETN = ~SETN;",
              "      #1;", "      if ($time > 60) begin"] + compare + [
              "      end", "      #4;", "    end",
              "    $display(\"sequential: %0d comparisons, %0d mismatches\", checks, errors);",
              "    $finish;", "  end", "endmodule"]
    bench = os.path.join(work, "tb_seq.sv")
    with open(bench, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    vvp = os.path.join(work, "tb_seq.vvp")
    log = os.path.join(work, "seq.log")
    if not run(["iverilog", "-g2012", "-o", vvp, bench, renamed, seq_file], log):
        print(f"sequential: Icarus build failed ({log})")
        return False
    result = subprocess.run(["vvp", "-n", vvp], capture_output=True, text=True)
    summary = re.search(r"sequential: (\d+) comparisons, (\d+) mismatches", result.stdout)
    print(result.stdout.strip())
    return (summary is not None and int(summary.group(1)) > 0 and summary.group(2) == "0"
            and not missing and bool(checked))


# =============================================================================
# Combinational cells
# =============================================================================

def check_combinational(files, work):
    cells = [cell for path in files for cell in cells_of(path)]
    lines = ["`timescale 1ns / 10ps", "module tb_comb;"]
    body = []
    for name, inputs, outputs in cells:
        width = max(len(inputs), 1)
        lines.append(f"  reg [{width - 1}:0] in_{name};")
        pins = [f".{pin}(in_{name}[{k}])" for k, pin in enumerate(inputs)]
        for out in outputs:
            lines.append(f"  wire out_{name}_{out};")
            pins.append(f".{out}(out_{name}_{out})")
        lines.append(f"  {name} u_{name} ({', '.join(pins)});")
        values = ", ".join(f"out_{name}_{out}" for out in outputs)
        body.append(f"    for (int v = 0; v < {2 ** len(inputs)}; v++) begin in_{name} = v; #1; "
                    f"$display(\"{name} %0d {' '.join(['%b'] * len(outputs))}\", v, {values}); end")
    lines += ["  initial begin"] + body + ["    $finish;", "  end", "endmodule"]
    bench = os.path.join(work, "tb_comb.sv")
    with open(bench, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    vvp = os.path.join(work, "tb_comb.vvp")
    if not run(["iverilog", "-g2012", "-o", vvp, bench] + files, os.path.join(work, "comb_icarus.log")):
        print("combinational: Icarus build failed")
        return False
    icarus = subprocess.run(["vvp", "-n", vvp], capture_output=True, text=True).stdout
    verilator = verilate(bench, "tb_comb", files, work)
    if verilator is None:
        print("combinational: Verilator build failed")
        return False

    def table(text):
        return [line for line in text.splitlines() if re.match(r"^\w+_ASAP7_75t_R \d+", line)]

    rows_icarus, rows_verilator = table(icarus), table(verilator)
    unknown = [row for row in rows_icarus if re.search(r"[xz]", " ".join(row.split()[2:]))]
    differ = [pair for pair in zip(rows_icarus, rows_verilator) if pair[0] != pair[1]]
    for row_icarus, row_verilator in differ[:20]:
        print(f"combinational: Icarus '{row_icarus}' Verilator '{row_verilator}'")
    for row in unknown[:20]:
        print(f"combinational: unknown output '{row}'")
    expected = sum(2 ** len(inputs) for _, inputs, _ in cells)
    print(f"combinational: {len(cells)} cells, {len(rows_icarus)} rows in Icarus, "
          f"{len(rows_verilator)} in Verilator of {expected}, {len(differ)} differ, "
          f"{len(unknown)} unknown")
    return (len(rows_icarus) == expected and len(rows_verilator) == expected and not differ
            and not unknown and expected > 0)


# =============================================================================
# Flop chain in Verilator
# =============================================================================

CHAIN = """`timescale 1ps / 1ps
module tb_chain;
  logic clk = 0, rst_n = 0, d = 0;
  wire [3:0] qn, q;
  wire clk_a, clk_b;
  BUFx2_ASAP7_75t_R u_buf_a (.A(clk), .Y(clk_a));
  BUFx2_ASAP7_75t_R u_buf_b (.A(clk_a), .Y(clk_b));
  DFFASRHQNx1_ASAP7_75t_R u_flop0 (.QN(qn[0]), .D(d), .RESETN(rst_n), .SETN(1'b1), .CLK(clk));
  INVx1_ASAP7_75t_R u_inv0 (.A(qn[0]), .Y(q[0]));
  DFFHQNx1_ASAP7_75t_R u_flop1 (.QN(qn[1]), .D(q[0]), .CLK(clk_a));
  INVx1_ASAP7_75t_R u_inv1 (.A(qn[1]), .Y(q[1]));
  DFFASRHQNx1_ASAP7_75t_R u_flop2 (.QN(qn[2]), .D(q[1]), .RESETN(rst_n), .SETN(1'b1), .CLK(clk));
  INVx1_ASAP7_75t_R u_inv2 (.A(qn[2]), .Y(q[2]));
  DFFHQNx1_ASAP7_75t_R u_flop3 (.QN(qn[3]), .D(q[2]), .CLK(clk_b));
  INVx1_ASAP7_75t_R u_inv3 (.A(qn[3]), .Y(q[3]));
  always #5 clk = ~clk;
  initial begin
    #12 rst_n = 1;
    @(negedge clk) d = 1;
    @(negedge clk) d = 0;
    repeat (4) @(negedge clk) $display("chain %b", q);
    $finish;
  end
endmodule
"""


def check_chain(files, work):
    bench = os.path.join(work, "tb_chain.sv")
    with open(bench, "w") as handle:
        handle.write(CHAIN)
    text = verilate(bench, "tb_chain", files, work)
    if text is None:
        print("chain: Verilator build failed")
        return False
    seen = re.findall(r"chain ([01]{4})", text)
    print(f"chain: {' '.join(seen)} (expected 0010 0100 1000 0000)")
    return seen == ["0010", "0100", "1000", "0000"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cells", required=True, help="folder of the PDK cell models")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "netlist", "cells"))
    opts = parser.parse_args()
    os.makedirs(opts.work, exist_ok=True)

    pdk = sorted(glob.glob(os.path.join(opts.cells, "*RVT*.v")))
    seq_files = [path for path in pdk if "_SEQ_" in os.path.basename(path)]
    comb_files = [path for path in pdk if path not in seq_files]
    if len(seq_files) != 1 or not comb_files:
        print(f"expected one sequential and some combinational PDK files in {opts.cells}")
        print("0 passed, 1 failed")
        return 1

    results = [check_sequential(seq_files[0], opts.work),
               check_combinational(comb_files, opts.work),
               check_chain(comb_files + [SEQ_MODELS], opts.work)]
    passed = sum(results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
