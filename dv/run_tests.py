#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the tests listed in dv/tests.list
# =============================================================================
"""Compile each distinct (top, file list, defines) once with Verilator, run every
test, and print one line per test and a closing 'N passed, N failed' line.
Tests named in dv/known_failures.list still run; their failures are reported as
expected failures and do not fail the run, and an unexpected pass is reported."""

import argparse
import concurrent.futures
import hashlib
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-initial", "unique", "--x-assign", "unique", "-O2",
    "-CFLAGS", "-O1", "--build-jobs", "4",
]


def read_list(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if len(words) < 3:
                sys.exit(f"{path}:{number}: expected '<name> <top> <file list> [args]'")
            entries.append({"name": words[0], "top": words[1], "flist": words[2],
                            "args": words[3:]})
    return entries


def build_key(entry):
    defines = [a for a in entry["args"] if a.startswith("+define+") or a.startswith("-D")]
    text = "|".join([entry["top"], entry["flist"]] + defines)
    return entry["top"] + "_" + hashlib.sha1(text.encode()).hexdigest()[:8], defines


def build(key, entry, defines, log_dir):
    out_dir = os.path.join(ROOT, "build", "tests", key)
    os.makedirs(out_dir, exist_ok=True)
    cmd = ["verilator"] + VERILATOR_FLAGS + defines + [
        "-f", os.path.join(ROOT, entry["flist"]), "--top-module", entry["top"],
        "--Mdir", out_dir, "-o", "sim"]
    log = os.path.join(log_dir, key + ".build.log")
    with open(log, "w") as handle:
        result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, os.path.join(out_dir, "sim"), log


def run(entry, binary, log_dir, timeout):
    plus = [a for a in entry["args"] if not (a.startswith("+define+") or a.startswith("-D"))]
    cmd = [binary, "+verilator+rand+reset+2"] + plus
    log = os.path.join(log_dir, entry["name"] + ".log")
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    elapsed = time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and "TEST PASSED" in text and "%Error" not in text \
        and "%Fatal" not in text
    return passed, code, elapsed, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=300)
    opts = parser.parse_args()

    entries = [e for e in read_list(opts.list) if opts.filter in e["name"]]
    known_path = os.path.join(ROOT, "dv", "known_failures.list")
    known = set()
    if os.path.exists(known_path):
        known = {l.split("#", 1)[0].strip() for l in open(known_path)} - {""}
    log_dir = os.path.join(ROOT, "build", "tests", "logs")
    os.makedirs(log_dir, exist_ok=True)

    builds = {}
    for entry in entries:
        key, defines = build_key(entry)
        builds.setdefault(key, (entry, defines))

    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = {pool.submit(build, key, e, d, log_dir): key for key, (e, d) in builds.items()}
        for future in concurrent.futures.as_completed(futures):
            key = futures[future]
            ok, binary, log = future.result()
            binaries[key] = binary if ok else None
            print(f"build {key}: {'ok' if ok else 'FAILED (' + log + ')'}", flush=True)

    passed = failed = xfail = 0
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = {}
        for entry in entries:
            key, _ = build_key(entry)
            if binaries[key] is None:
                results[entry["name"]] = (False, "build", 0.0, "")
            else:
                futures[pool.submit(run, entry, binaries[key], log_dir, opts.timeout)] = entry
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]["name"]] = future.result()

    for entry in entries:
        name = entry["name"]
        ok, code, elapsed, log = results[name]
        if ok and name in known:
            print(f"XPASS {name} ({elapsed:.1f} s): listed as a known failure but passed")
            passed += 1
        elif ok:
            print(f"PASS  {name} ({elapsed:.1f} s)")
            passed += 1
        elif name in known:
            print(f"XFAIL {name} (exit {code}, {log}): known issue")
            xfail += 1
        else:
            print(f"FAIL  {name} (exit {code}, {log})")
            failed += 1
    if not entries:
        print("no tests selected")
        failed += 1
    if xfail:
        print(f"known failures: {xfail} (listed in the README known issues)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
