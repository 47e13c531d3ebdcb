#!/usr/bin/env python3
# =============================================================================
# equiv.py : equivalence proof of a surviving mutant
# =============================================================================
"""Proves one row of dv/mutants/mutants.tsv equivalent to the unmutated RTL
with Yosys: both are read with read_slang at the given top, parameters and
build, asynchronous flops are made synchronous for the SAT engine, and
equiv_make, equiv_simple, equiv_induct and equiv_status -assert must prove
every matched signal. Exits non-zero when a signal stays unproven or a step
fails."""

import argparse
import os
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def row_of(mutant):
    with open(os.path.join(ROOT, "dv", "mutants", "mutants.tsv")) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if fields[0] == mutant:
                return dict(zip(["id", "file", "line", "kind", "old", "new", "test"], fields))
    sys.exit(f"{mutant}: no such row")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--top", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    parser.add_argument("--config", default="BW_CFG_DEFAULT", help="build of bw_pkg")
    opts = parser.parse_args()

    row = row_of(opts.mutant)
    work = os.path.join(ROOT, "build", "equiv", f"{row['id']}_{opts.config}")
    os.makedirs(work, exist_ok=True)

    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if lines[index] != row["old"]:
        sys.exit(f"{row['id']}: line {row['line']} of {row['file']} is not the row's old text")
    lines[index] = row["new"]
    gate_file = os.path.join(work, os.path.basename(row["file"]))
    with open(gate_file, "w") as handle:
        handle.write("\n".join(lines))

    with open(os.path.join(ROOT, "rtl", "bw_top.f")) as handle:
        sources = [l.strip() for l in handle if l.strip().startswith("rtl/")]
    gold = [os.path.join(ROOT, s) for s in sources]
    gate = [gate_file if s == row["file"] else os.path.join(ROOT, s) for s in sources]
    options = [f"-D BW_CONFIG={opts.config}", "-D SYNTHESIS", f"--top {opts.top}"]
    options += [f"-G {p}" for p in opts.param]

    script = []
    for name, files in (("gold", gold), ("gate", gate)):
        script += [f"read_slang {' '.join(options)} {' '.join(files)}",
                   "proc", "memory", "async2sync", "opt_clean", "flatten",
                   f"rename {opts.top} {name}", f"design -stash {name}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "equiv_make gold gate equiv", "hierarchy -top equiv",
               "equiv_simple -seq 2", "equiv_induct", "equiv_status -assert"]
    ys = os.path.join(work, "equiv.ys")
    with open(ys, "w") as handle:
        handle.write("\n".join(script) + "\n")

    log = os.path.join(work, "equiv.log")
    result = subprocess.run(["yosys", "-q", "-l", log, ys], cwd=work)
    with open(log, errors="replace") as handle:
        summary = [l.strip() for l in handle if "$equiv cells" in l]
    print(f"{row['id']} {opts.top} {' '.join(opts.param)} {opts.config}: " +
          (summary[-1] if summary else "no equiv summary"))
    if result.returncode != 0:
        print(f"{row['id']}: not proved equivalent ({log})")
        return 1
    print(f"{row['id']}: proved equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
