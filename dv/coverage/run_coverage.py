#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : coverage build, runs, merge and figures
# =============================================================================
"""Merge the coverage data of the tests of dv/tests.list, less those of
dv/coverage/left_out.list and the known failures, and check the line, branch
and covergroup figures against dv/coverage/exclusions.list. make test builds
with coverage and leaves the data and its verdicts in build/coverage; a test
whose data do not come from the current rtl/ and dv/ is built and run here.
Exits non-zero on a failed or missing run, a missing data file, an unparsed
line, a stale exclusion, a figure below the target or a covergroup bin never
hit."""

import argparse
import collections
import json
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

HERE = os.path.join(ROOT, "dv", "coverage")
OUT = os.path.join(ROOT, "build", "coverage")
TARGET = 90.0
WORST = 10


# constructs whose lines carry points that never count: a span from its first
# to its last keyword, or one line of a pattern
CONSTRUCTS = {"property": ("property", "endproperty"), "sequence": ("sequence", "endsequence"),
              "case-return": (r"[\w', ]+:\s+return\b", None),
              "if-return": (r"if\s*\(.*\)\s*return\b", None)}


class CoverageError(Exception):
    pass


# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------

def read_selection(path, entries, known):
    """Every test of dv/tests.list runs unless it is left out in the list
    (a name and its reason on each line) or is a known failure."""
    names = {e["name"] for e in entries}
    left_out = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            words = text.split(None, 1)
            if len(words) < 2:
                raise CoverageError(f"{path}:{number}: {words[0]} has no reason")
            if words[0] not in names:
                raise CoverageError(f"{path}:{number}: {words[0]} is not in dv/tests.list")
            left_out[words[0]] = words[1]
    chosen = []
    for entry in entries:
        if entry["name"] in left_out:
            print(f"left out {entry['name']}: {left_out[entry['name']]}")
        elif entry["name"] in known:
            print(f"left out {entry['name']}: listed in dv/known_failures.list")
        else:
            chosen.append(entry)
    if not chosen:
        raise CoverageError(f"{path}: no tests selected")
    return chosen


def read_exclusions(path):
    """Each line is 'line|branch <file> <text>' or 'bin <covergroup.point.bin>',
    then ' -- ' and the reason. The text must equal exactly one stripped
    source line of the file, so an exclusion follows its line when the file
    is edited and fails when the line is gone."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            if " -- " not in text:
                raise CoverageError(f"{path}:{number}: no ' -- reason'")
            what, reason = text.split(" -- ", 1)
            if not reason.strip():
                raise CoverageError(f"{path}:{number}: empty reason")
            words = what.split(None, 2)
            if words[0] in ("line", "branch") and len(words) == 3:
                exclusions.append({"kind": words[0], "file": words[1], "text": words[2].strip(),
                                   "reason": reason.strip(), "where": f"{path}:{number}",
                                   "used": 0})
            elif words[0] == "function" and len(words) == 3:
                exclusions.append({"kind": "function", "file": words[1], "name": words[2].strip(),
                                   "reason": reason.strip(), "where": f"{path}:{number}",
                                   "used": 0, "hit": 0})
            elif words[0] == "construct" and len(words) == 2 and words[1] in CONSTRUCTS:
                exclusions.append({"kind": "construct", "name": words[1], "reason": reason.strip(),
                                   "where": f"{path}:{number}", "used": 0})
            elif words[0] == "bin" and len(words) == 2:
                exclusions.append({"kind": "bin", "bin": words[1], "reason": reason.strip(),
                                   "where": f"{path}:{number}", "used": 0})
            else:
                raise CoverageError(f"{path}:{number}: cannot parse '{what}'")
    return exclusions


# -----------------------------------------------------------------------------
# Data files
# -----------------------------------------------------------------------------

POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_dat(path, points):
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            raise CoverageError(f"{path}:{number}: unparsed line: {line[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            if "\x02" not in item:
                raise CoverageError(f"{path}:{number}: unparsed key item {item!r}")
            name, value = item.split("\x02", 1)
            fields[name] = value
        for name in ("t", "f", "l"):
            if name not in fields:
                raise CoverageError(f"{path}:{number}: point without '{name}'")
        key = match.group(1)
        if key in points:
            points[key][1] += int(match.group(2))
        else:
            points[key] = [fields, int(match.group(2))]


def line_set(fields):
    """Source lines of one line point, from its S list (for example 12-14,17)."""
    lines = set()
    spec = fields["S"]
    for part in spec.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def rel(path):
    if os.path.isabs(path):
        path = os.path.relpath(path, ROOT)
    return os.path.normpath(path)


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------

def source_lines(path, cache):
    if path not in cache:
        full = os.path.join(ROOT, path)
        if not os.path.exists(full):
            raise CoverageError(f"coverage names {path}, which does not exist")
        with open(full, errors="replace") as handle:
            cache[path] = [l.strip() for l in handle.read().splitlines()]
    return cache[path]


def excluded_lines(exclusions, kind, cache):
    """Map (file, line number) to the exclusion that removes it."""
    result = {}
    for ex in exclusions:
        if ex["kind"] != kind:
            continue
        lines = source_lines(ex["file"], cache)
        found = [i + 1 for i, text in enumerate(lines) if text == ex["text"]]
        if len(found) != 1:
            raise CoverageError(f"{ex['where']}: '{ex['text']}' matches {len(found)} lines of "
                                f"{ex['file']}, expected exactly one")
        result[(ex["file"], found[0])] = ex
    return result


def construct_lines(exclusions, paths, cache):
    """Map (file, line number) to the construct exclusion that removes it."""
    result = {}
    for ex in exclusions:
        if ex["kind"] != "construct":
            continue
        first, last = CONSTRUCTS[ex["name"]]
        for path in paths:
            inside = False
            for number, text in enumerate(source_lines(path, cache), 1):
                if last is None:
                    if re.match(first, text):
                        result[(path, number)] = ex
                    continue
                if not inside and re.match(first + r"\s+\w+", text):
                    inside = True
                if inside:
                    result[(path, number)] = ex
                if inside and text.startswith(last):
                    inside = False
    return result


def function_lines(exclusions, cache):
    """Map (file, line number) to the function exclusion whose body holds it."""
    result = {}
    for ex in exclusions:
        if ex["kind"] != "function":
            continue
        lines = source_lines(ex["file"], cache)
        starts = [i for i, text in enumerate(lines)
                  if re.match(r"function\b.*\b" + re.escape(ex["name"]) + r"\s*\(", text)]
        if len(starts) != 1:
            raise CoverageError(f"{ex['where']}: function {ex['name']} found {len(starts)} times "
                                f"in {ex['file']}, expected once")
        for index in range(starts[0], len(lines)):
            result[(ex["file"], index + 1)] = ex
            if lines[index].startswith("endfunction"):
                break
    return result


def figures(points, exclusions):
    cache = {}
    paths = {rel(f["f"]) for f, _ in points.values() if f["t"] != "covergroup"}
    paths = sorted(p for p in paths if p.startswith("rtl" + os.sep))
    # the if arm of a one-line if-return is a point of its own, and only it
    # is removed, so the line and the else arm still count
    constructs = construct_lines(exclusions, paths, cache)
    skip_if_arm = {k: v for k, v in constructs.items() if v["name"] == "if-return"}
    skip_line = {k: v for k, v in constructs.items() if v["name"] != "if-return"}
    skip_line.update(excluded_lines(exclusions, "line", cache))
    skip_function = function_lines(exclusions, cache)
    skip_branch = excluded_lines(exclusions, "branch", cache)

    # every source line named by a line point, hit when any point names it
    line_hit = collections.defaultdict(dict)
    branch_hit = collections.defaultdict(dict)
    bins = {}
    for fields, count in points.values():
        kind = fields["t"]
        if kind == "covergroup":
            name = fields.get("page", "").replace("v_covergroup/", "") + ":" + fields["h"]
            bins[name] = bins.get(name, 0) + count
            continue
        path = rel(fields["f"])
        if not path.startswith("rtl" + os.sep):
            continue
        if kind not in ("line", "branch"):
            raise CoverageError(f"point of unknown type {kind!r} in {path}")
        if kind == "branch" and fields.get("o") == "if" and (path, int(fields["l"])) in skip_if_arm:
            ex = skip_if_arm[(path, int(fields["l"]))]
            ex["used"] += 1
            ex["hit"] = ex.get("hit", 0) + count
            continue
        if (path, int(fields["l"])) in skip_function:
            ex = skip_function[(path, int(fields["l"]))]
            ex["used"] += 1
            ex["hit"] += count
            continue

        # an if arm lists its body lines, so both kinds name source lines
        if "S" in fields:
            for number in line_set(fields):
                if (path, number) in skip_line:
                    skip_line[(path, number)]["used"] += 1
                    skip_line[(path, number)]["hit"] = skip_line[(path, number)].get("hit", 0) + count
                    continue
                line_hit[path][number] = line_hit[path].get(number, False) or count > 0
        if kind == "branch":
            number = int(fields["l"])
            if (path, number) in skip_branch:
                skip_branch[(path, number)]["used"] += 1
                continue
            arm = (number, fields.get("n", ""), fields.get("o", ""))
            branch_hit[path][arm] = branch_hit[path].get(arm, False) or count > 0
    return line_hit, branch_hit, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report(line_hit, branch_hit, bins, exclusions, expected_files):
    failures = []
    lines_total = sum(len(v) for v in line_hit.values())
    lines_hit = sum(sum(v.values()) for v in line_hit.values())
    arms_total = sum(len(v) for v in branch_hit.values())
    arms_hit = sum(sum(v.values()) for v in branch_hit.values())
    line_pct = percent(lines_hit, lines_total)
    branch_pct = percent(arms_hit, arms_total)

    # a file of instances and assignments only has no statement to count
    missing = sorted(set(expected_files) - set(line_hit))
    if missing:
        print("files without line or branch points: " + " ".join(missing))

    print(f"line coverage   {line_pct:6.2f} % ({lines_hit} of {lines_total} lines, rtl/)")
    print(f"branch coverage {branch_pct:6.2f} % ({arms_hit} of {arms_total} branch arms, rtl/)")
    if lines_total == 0 or line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.2f} % below {TARGET:.0f} %")
    if arms_total == 0 or branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.2f} % below {TARGET:.0f} %")

    rows = []
    for path in sorted(set(line_hit) | set(branch_hit)):
        lt = len(line_hit.get(path, {}))
        lh = sum(line_hit.get(path, {}).values())
        bt = len(branch_hit.get(path, {}))
        bh = sum(branch_hit.get(path, {}).values())
        rows.append((lh - lt + bh - bt, path, lh, lt, bh, bt))
    rows.sort()
    print(f"worst files (missed lines plus missed branch arms):")
    print(f"  {'file':44s} {'line':>16s} {'branch':>16s}")
    for _, path, lh, lt, bh, bt in rows[:WORST]:
        print(f"  {path:44s} {lh:5d}/{lt:<5d}{percent(lh, lt):5.1f}% "
              f"{bh:5d}/{bt:<5d}{percent(bh, bt):5.1f}%")

    skip_bin = {ex["bin"]: ex for ex in exclusions if ex["kind"] == "bin"}
    hit_bins = [b for b, c in bins.items() if c > 0]
    missed = sorted(b for b, c in bins.items() if c == 0)
    print(f"covergroup bins {len(hit_bins)} of {len(bins)} hit")
    for name in missed:
        short = name.split(":", 1)[1]
        if short in skip_bin:
            skip_bin[short]["used"] += 1
            print(f"  excluded: {short} ({skip_bin[short]['reason']})")
        else:
            print(f"  missed:   {short}")
            failures.append(f"covergroup bin {short} never hit")
    if not bins:
        failures.append("no covergroup bins in the data")

    for ex in exclusions:
        if ex["kind"] in ("function", "construct") and ex.get("hit"):
            failures.append(f"{ex['where']}: excluded {ex['kind']} {ex['name']} counted "
                            f"{ex['hit']} times, so its points do count in simulation")
        if ex["used"] == 0:
            what = ex.get("bin") or ex.get("name") or f"{ex['file']} '{ex['text']}'"
            failures.append(f"{ex['where']}: exclusion {what} matched no uncovered point")
    return failures, line_pct, branch_pct


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def rtl_files():
    files = []
    with open(os.path.join(ROOT, "rtl", "bw_top.f")) as handle:
        for line in handle:
            path = os.path.normpath(line.strip())
            if not line.strip().startswith("rtl/"):
                continue
            with open(os.path.join(ROOT, path)) as source:
                if re.search(r"^module\s", source.read(), re.M):
                    files.append(path)
    return files


def load_manifest(digest):
    """Verdicts of the coverage runs of this tree, by test name."""
    path = os.path.join(OUT, "run.json")
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        manifest = json.load(handle)
    return manifest.get("tests", {}) if manifest.get("tree") == digest else {}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=0)
    parser.add_argument("--filter", default="",
                        help="build and run only these tests, then merge every data file")
    parser.add_argument("--merge-only", action="store_true",
                        help="merge the data files of the last run without building")
    opts = parser.parse_args()

    start = time.time()
    failures = []
    entries = run_tests.read_list(os.path.join(ROOT, "dv", "tests.list"))
    known = run_tests.read_known()
    chosen = read_selection(os.path.join(HERE, "left_out.list"), entries, known)
    exclusions = read_exclusions(os.path.join(HERE, "exclusions.list"))
    dat_dir = os.path.join(OUT, "dat")
    os.makedirs(dat_dir, exist_ok=True)

    # runs of make test on this tree count, other tests are built and run here
    digest = run_tests.tree_digest()
    done = load_manifest(digest)
    if opts.merge_only:
        to_run = []
    elif opts.filter:
        to_run = [e for e in chosen if opts.filter in e["name"]]
    else:
        to_run = [e for e in chosen if e["name"] not in done]
    print(f"coverage: data of this tree from make test for {len(chosen) - len(to_run)} "
          f"tests, {len(to_run)} to run")
    if to_run:
        results, _ = run_tests.run_entries(to_run, opts.jobs, coverage=True,
                                           timeout=opts.timeout or None)
        run_tests.write_manifest(to_run, results, digest)
        for entry in to_run:
            print(f"{'PASS' if results.get(entry['name'], (False,))[0] else 'FAIL'}  {entry['name']}",
                  flush=True)
        done = load_manifest(digest)
    for entry in chosen:
        verdict = done.get(entry["name"])
        if verdict is None:
            if not opts.merge_only:
                failures.append(f"{entry['name']}: no run of this tree")
        elif not verdict["passed"]:
            failures.append(f"{entry['name']}: did not pass (exit {verdict['code']}, "
                            f"{verdict['log']})")

    # every selected test must have left its data file
    points = {}
    for entry in chosen:
        dat = os.path.join(dat_dir, entry["name"] + ".dat")
        if not os.path.exists(dat):
            failures.append(f"{entry['name']}: no coverage data file")
            continue
        parse_dat(dat, points)

    merged = os.path.join(OUT, "merged.dat")
    dats = [os.path.join(dat_dir, e["name"] + ".dat") for e in chosen
            if os.path.exists(os.path.join(dat_dir, e["name"] + ".dat"))]
    if dats:
        result = subprocess.run(["verilator_coverage", "--write", merged,
                                 "--write-info", os.path.join(OUT, "merged.info"),
                                 "--annotate", os.path.join(OUT, "annotated")] + dats,
                                cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
        if result.returncode != 0:
            failures.append("verilator_coverage failed: " + result.stdout.strip()[-400:])

    line_hit, branch_hit, bins = figures(points, exclusions)
    more, line_pct, branch_pct = report(line_hit, branch_hit, bins, exclusions, rtl_files())
    failures += more

    print(f"coverage: {len(chosen)} tests, {time.time() - start:.0f} s")
    for failure in failures:
        print(f"FAIL  {failure}")
    print("coverage: " + ("passed" if not failures else f"{len(failures)} failures"))
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"FAIL  {error}")
        print("coverage: 1 failures")
        sys.exit(1)
