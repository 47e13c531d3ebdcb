#!/usr/bin/env python3
# =============================================================================
# run.py : apply each mutant to a copy and run its test
# =============================================================================
"""Reads dv/mutants/mutants.tsv (id, file, line, kind, old text, new text, test)
and, for each row, copies the tracked files into build/mutants/<id>/, replaces
the line, and runs the named test there. A mutant is killed when the test
fails, the watchdog included. A mutant whose copy does not build (in the
test's Verilator build or in slang) is no kill, and its row must leave the
table. dv/mutants/waivers.tsv closes survivors in one of two ways. A row
marked proved is not simulated. Its dv/mutants/equiv.py command is run
instead and must prove the mutant equivalent. A row marked waived may survive,
and at most two rows may be waived. Exit status is non-zero when an unwaived
mutant survives, a proof fails, more than two rows are waived or a row cannot
be applied. The copies build and run at once and share one pool of job slots,
handed to each copy's dv/run_tests.py as a make jobserver, and the output of
each copy's run is kept in build/mutants/<id>/mutant.log.

With --table, another table of the same kind is run instead, such as
dv/mutants/check_bugs.tsv, the deliberate test bugs that show that a check of
a test can fail. Its columns are named by its last comment line, and a row
without a line number replaces the one line of its file that equals its old
text. Such a table has no waivers, each copy goes to build/<table>/<id>/, and
the run closes with "N passed, N failed", a passed row being a killed one.

Each copy builds as make test does, with coverage, and its C++ compiles share
the ccache folder of this tree, so a copy compiles only the files that its
changed line alters. When make test has not built a testbench here, its first
copy builds alone and the other copies of that testbench wait for it."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402


MUTANTS = "dv/mutants/mutants.tsv"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test"]
HEADINGS = {"old text": "old", "new text": "new"}


def load(path):
    """Rows of a table, keyed by the headings of its last comment line that
    starts with id (old text and new text become old and new)."""
    rows = []
    columns = COLUMNS
    with open(os.path.join(ROOT, path)) as handle:
        for line in handle:
            if line.startswith("#"):
                headings = line[1:].strip().split("\t")
                if headings[0] == "id" and len(headings) > 1:
                    columns = [HEADINGS.get(name, name) for name in headings]
                continue
            if not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(columns):
                sys.exit(f"{path}: {len(fields)} fields where {len(columns)} are named: "
                         f"{line.strip()}")
            rows.append(dict(zip(columns, fields)))
    return rows


def place(lines, row):
    """Index of the line that the row replaces, or None."""
    if row.get("line"):
        index = int(row["line"]) - 1
        return index if index < len(lines) and lines[index] == row["old"] else None
    found = [index for index, line in enumerate(lines) if line == row["old"]]
    return found[0] if len(found) == 1 else None


def load_closures():
    """Rows of dv/mutants/waivers.tsv: id, closure (proved or waived), text."""
    closures = {}
    path = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
    if not os.path.exists(path):
        return closures
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 3 or fields[1] not in ("proved", "waived"):
                sys.exit(f"waivers.tsv: malformed row: {line.strip()}")
            closures[fields[0]] = (fields[1], fields[2])
    return closures


def prove(row, command, server):
    """Runs the row's equiv.py command from the repository."""
    words = command.split()
    if (len(words) < 3 or words[0] != "python3" or words[1] != "dv/mutants/equiv.py"
            or words[2] != row["id"]):
        return row, "bad proof", f"not an equiv.py command for {row['id']}: {command}"
    server.acquire()
    try:
        result = subprocess.run([sys.executable, os.path.join(ROOT, words[1])] + words[2:],
                                cwd=ROOT, capture_output=True, text=True)
    finally:
        server.release()
    return row, "proved" if result.returncode == 0 else "unproved", result.stdout + result.stderr


def tests_line(name):
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words and words[0] == name:
                return line
    return None


def run_one(row, folder, timeout, server, cache, wait, done):
    try:
        if wait:
            wait.wait()
        return check_one(row, folder, timeout, server, cache)
    finally:
        if done:
            done.set()


def check_one(row, folder, timeout, server, cache):
    dest = os.path.join(ROOT, "build", folder, row["id"])
    shutil.rmtree(dest, ignore_errors=True)
    files = subprocess.run(["git", "ls-files"], cwd=ROOT, capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        target = os.path.join(dest, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), target)
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = place(lines, row)
    if index is None:
        return row, "line gone", ""
    lines[index] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    entry = tests_line(row["test"])
    if entry is None:
        return row, "no test", ""

    # a copy that slang refuses would fail lint, elaboration and synthesis,
    # even where Verilator builds it
    config = "BW_CFG_DEFAULT"
    for word in entry.split():
        if word.startswith("+define+BW_CONFIG="):
            config = word.split("=", 1)[1]
    lint = subprocess.run(["slang", f"-DBW_CONFIG={config}", "-DSYNTHESIS", "-f", "rtl/bw_top.f",
                           "--top", "bw_top", "-q"], cwd=dest, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "no build", lint.stdout + lint.stderr
    with open(os.path.join(dest, "dv", "mutant.list"), "w") as handle:
        handle.write(entry)
    env = server.env()
    if cache:
        env["BW_CCACHE_DIR"] = cache["CCACHE_DIR"]
    result = subprocess.run([sys.executable, "dv/run_tests.py", "--list", "dv/mutant.list",
                             "--coverage", "--timeout", str(timeout)],
                            cwd=dest, capture_output=True, text=True, env=env,
                            pass_fds=server.fds())
    out = result.stdout
    with open(os.path.join(dest, "mutant.log"), "w") as handle:
        handle.write(out + result.stderr)
    if re.search(r"^build .*: FAILED", out, re.M):
        return row, "no build", out
    if "0 failed" in out.strip().split("\n")[-1]:
        return row, "survived", out
    return row, "killed", out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=0,
                        help="wall-clock limit per run, 0 for the backstop of dv/run_tests.py")
    opts = parser.parse_args()

    mutants = os.path.normpath(opts.table) == os.path.normpath(MUTANTS)
    folder = os.path.splitext(os.path.basename(opts.table))[0]
    closures = load_closures() if mutants else {}
    waived = {k for k, (closure, _) in closures.items() if closure == "waived"}

    def close(row):
        closure = closures.get(row["id"], ("", ""))
        if closure[0] == "proved":
            return prove(row, closure[1], server)
        return run_one(row, folder, opts.timeout, server, cache, *order[row["id"]])

    rows = load(opts.table)
    outcome = {}
    server = run_tests.Jobserver(opts.jobs)
    cache = run_tests.compiler_cache()
    if cache:
        print(f"C++ compiler cache: ccache in {os.path.relpath(cache['CCACHE_DIR'], ROOT)}, "
              f"shared by the copies", flush=True)
    else:
        print("C++ compiler cache: none, ccache is not installed, every copy compiles in full",
              flush=True)

    # the first copy of a testbench that make test has not built fills the cache
    first = {}
    order = {}
    for row in rows:
        order[row["id"]] = (None, None)
        line = tests_line(row["test"])
        proved = closures.get(row["id"], ("", ""))[0] == "proved"
        if not cache or line is None or proved:
            continue
        key, _ = run_tests.build_key(run_tests.read_list_line(line), coverage=True)
        if os.path.exists(os.path.join(ROOT, "build", "tests", key, "sim")):
            continue
        if key in first:
            order[row["id"]] = (first[key], None)
        else:
            first[key] = threading.Event()
            order[row["id"]] = (None, first[key])

    hits = compiles = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(rows) or 1) as pool:
        jobs = [pool.submit(close, row) for row in rows]
        for job in jobs:
            row, status, out = job.result()
            outcome[row["id"]] = status
            if status in ("unproved", "bad proof"):
                print(out)
            counts = re.search(r"^ccache: (\d+) of (\d+) compiles cached", out, re.M)
            if counts:
                hits += int(counts.group(1))
                compiles += int(counts.group(2))

    bad = 0
    for row in rows:
        status = outcome[row["id"]]
        note = ""
        if status == "survived" and row["id"] in waived:
            note = " (waived)"
        elif status != "killed" and status != "proved":
            bad += 1
        where = f"{row['file']}:{row['line']}" if row.get("line") else row["file"]
        print(f"{row['id']:>4} {status:<10} {row['test']:<28} {where}{note}")
    if not mutants:
        if cache:
            print(f"ccache: {hits} of {compiles} compiles of the copies cached")
        passed = sum(1 for s in outcome.values() if s == "killed")
        print(f"{passed} passed, {len(rows) - passed} failed")
        return 0 if passed == len(rows) and rows else 1
    unknown = sorted(set(closures) - {row["id"] for row in load(MUTANTS)})
    if unknown:
        print(f"waivers.tsv names rows that are not in dv/mutants/mutants.tsv: {' '.join(unknown)}")
        bad += len(unknown)
    if len(waived) > 2:
        print(f"{len(waived)} rows waived, at most two allowed")
        bad += 1
    killed = sum(1 for s in outcome.values() if s == "killed")
    proved = sum(1 for s in outcome.values() if s == "proved")
    survived = sum(1 for r in rows if outcome[r["id"]] == "survived" and r["id"] in waived)
    if cache:
        print(f"ccache: {hits} of {compiles} compiles of the copies cached")
    print(f"{killed} killed, {proved} proved equivalent, {survived} waived, "
          f"{bad} unwaived survivors or unusable rows, {len(rows)} rows")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
