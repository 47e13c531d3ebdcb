#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the tests listed in dv/tests.list
# =============================================================================
"""Compile each distinct (top, file list, defines) once with Verilator, run every
test, and print one line per test and a closing 'N passed, N failed' line.
Tests named in dv/known_failures.list still run; their failures are reported as
expected failures and do not fail the run, and an unexpected pass is reported.

With --coverage the builds carry line and user coverage, every run writes
build/coverage/dat/<test>.dat and build/coverage/run.json records the verdicts
and the digest of rtl/ and dv/, so make coverage can merge the data of this
tree without running the tests again.

Builds and runs share one pool of job slots, which is also handed to the
C++ compiles as a GNU make jobserver. The pool starts the build whose chain
of build and longest run is the longest, and a run as soon as its build is
done, from the estimates of dv/run_times.json.

The C++ compiles go through ccache when it is installed, with the cache in
build/ccache, so the Verilator runtime is compiled once for all builds and a
copy of the tree recompiles only the files that differ. Without ccache every
build compiles in full, and the runner says so."""

import argparse
import hashlib
import heapq
import json
import os
import select
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import traceback

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-initial", "unique", "--x-assign", "unique", "-O2",
    "-CFLAGS", "-O1", "--build-jobs", "4", "--output-groups", "4",
    "--output-split-cfuncs", "1000",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
COVERAGE_MAKE = ["OPT_FAST=-Og"]
BIND_FILE = os.path.join("dv", "coverage", "bw_cov_bind.sv")
CCACHE_DIR = os.path.join(ROOT, "build", "ccache")
CCACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"
COVERAGE_OUT = os.path.join(ROOT, "build", "coverage")
TIMES_FILE = os.path.join(ROOT, "dv", "run_times.json")

# Hangs are caught by each testbench's cycle watchdog. The wall-clock limit is
# a backstop only, at least this factor above the run time of dv/run_times.json.
TIMEOUT_FACTOR = 5
TIMEOUT_FLOOR = 900


def read_list_line(line):
    """One entry of a test list, or None for a blank or comment line."""
    line = line.split("#", 1)[0].strip()
    if not line:
        return None
    words = shlex.split(line)
    if len(words) < 3:
        raise ValueError("expected '<name> <top> <file list> [args]'")
    return {"name": words[0], "top": words[1], "flist": words[2], "args": words[3:]}


def read_list(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            try:
                entry = read_list_line(line)
            except ValueError as error:
                sys.exit(f"{path}:{number}: {error}")
            if entry:
                entries.append(entry)
    return entries


def read_known():
    path = os.path.join(ROOT, "dv", "known_failures.list")
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        return {line.split("#", 1)[0].strip() for line in handle} - {""}


def build_name(entry):
    """Readable name of a build, the key of dv/run_times.json."""
    defines = sorted(a for a in entry["args"] if a.startswith("+define+") or a.startswith("-D"))
    return " ".join([entry["top"], entry["flist"]] + defines)


def build_key(entry, coverage=False):
    """Rows that differ only in plusargs or in the order of their defines
    share one build."""
    defines = [a for a in entry["args"] if a.startswith("+define+") or a.startswith("-D")]
    text = "|".join([entry["top"], entry["flist"]] + sorted(defines) + build_flags(coverage) +
                    make_flags(coverage))
    return entry["top"] + "_" + hashlib.sha1(text.encode()).hexdigest()[:8], defines


def build_flags(coverage):
    """With coverage, the -CFLAGS -O1 of the plain build is dropped, so the
    constructors, which register every coverage point and are megabytes long
    in the whole-block testbench, are compiled without optimization.

    Verilator concatenates the small C++ files into four groups of each kind,
    because every compile loads the precompiled header, which is large in the
    whole-block testbench (some 300 files). Four groups take about a third
    less CPU time than sixteen there and in the ACL unit testbench. Large
    files stay on their own, so a mutant copy still recompiles little more
    than the file its line changes.

    Verilator otherwise writes each scheduling function of the design as a
    single function (some 30,000 lines in the whole-block testbench), and
    the compiler takes time out of proportion on functions that long. Split
    at 1,000 statements, the code of each cycle of that testbench compiles
    in about a quarter less CPU time and the builds of make test in about a
    fifth less. The runs take about 5 percent longer and write the same
    coverage data."""
    flags = list(VERILATOR_FLAGS)
    if coverage:
        index = flags.index("-CFLAGS")
        del flags[index:index + 2]
        flags += COVERAGE_FLAGS
    # the C++ compile runs under the jobserver of the pool
    index = flags.index("--build-jobs")
    del flags[index:index + 2]
    flags.remove("--binary")
    return flags + ["--main", "--exe"]


def make_flags(coverage):
    """Variables of the C++ compile. The coverage build compiles the model
    code of each cycle with -Og instead of the -Os of Verilator's makefile.
    The builds take most of the CPU time of make test and the runs little,
    and -Og compiles the ECMP unit testbench in about 40 percent less CPU
    time than -O1 while its run takes about a third longer. Without
    optimization the runs took 6 to 13 times as long.

    The testbench classes take the same -Og as the design. At -O0 they
    saved 13 percent of the C++ compile of the BW_CFG_MIN whole-block build,
    but its runs took twice as long, because they spend most of their time
    in those classes."""
    return list(COVERAGE_MAKE) if coverage else []


def compiler_cache():
    """Environment of ccache for the C++ compiles, or None without ccache.
    The cache is build/ccache of this tree, or the folder in BW_CCACHE_DIR,
    which dv/mutants/run.py sets so that its copies share the cache of make
    test. Paths below the tree are hashed relative to it, and the precompiled
    header and the files Verilator has just written are cached as well."""
    if not shutil.which("ccache"):
        return None
    return {"CCACHE_DIR": os.environ.get("BW_CCACHE_DIR") or CCACHE_DIR,
            "CCACHE_BASEDIR": ROOT,
            "CCACHE_NOHASHDIR": "1",
            "CCACHE_SLOPPINESS": CCACHE_SLOPPINESS,
            "CCACHE_MAXSIZE": "2G"}


def cache_counts(path):
    """Compiles served from the cache and compiles done, from a ccache
    statistics log."""
    hits = misses = 0
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                word = line.strip()
                if word in ("direct_cache_hit", "preprocessed_cache_hit"):
                    hits += 1
                elif word == "cache_miss":
                    misses += 1
    return hits, misses


def tree_digest():
    """Digest of every file under rtl/ and dv/, which the builds and runs read,
    less the run time estimates."""
    digest = hashlib.sha1()
    for top in ("rtl", "dv"):
        for folder, dirs, files in os.walk(os.path.join(ROOT, top)):
            dirs[:] = sorted(d for d in dirs if d != "__pycache__")
            for name in sorted(files):
                path = os.path.join(folder, name)
                if path == TIMES_FILE:
                    continue
                digest.update(os.path.relpath(path, ROOT).encode() + b"\0")
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    digest.update(" ".join(VERILATOR_FLAGS + COVERAGE_FLAGS + COVERAGE_MAKE).encode())
    return digest.hexdigest()


# -----------------------------------------------------------------------------
# Job slots
# -----------------------------------------------------------------------------

class Jobserver:
    """A pipe of job tokens in the form GNU make reads. A pool started by
    another runner (dv/mutants/run.py) passes its own pipe in BW_JOBSERVER."""

    def __init__(self, jobs):
        inherited = os.environ.get("BW_JOBSERVER")
        if inherited:
            self.read_fd, self.write_fd = (int(fd) for fd in inherited.split(","))
        else:
            self.read_fd, self.write_fd = os.pipe()
            os.write(self.write_fd, b"+" * jobs)
        os.set_inheritable(self.read_fd, True)
        os.set_inheritable(self.write_fd, True)

    def acquire(self):
        # make sets the shared read end non-blocking, so wait with select
        while True:
            try:
                if os.read(self.read_fd, 1):
                    return
            except (BlockingIOError, InterruptedError):
                select.select([self.read_fd], [], [], 1.0)

    def release(self):
        os.write(self.write_fd, b"+")

    def env(self):
        env = dict(os.environ)
        fds = f"{self.read_fd},{self.write_fd}"
        env["MAKEFLAGS"] = f"-j --jobserver-auth={fds}"
        env["BW_JOBSERVER"] = fds
        return env

    def fds(self):
        return (self.read_fd, self.write_fd)


def execute(cmd, log, env=None, pass_fds=(), timeout=None):
    """Run one command to a log; returns exit code (or 'timeout'), wall and
    CPU seconds (user and system of the command and its children)."""
    start = time.time()
    with open(log, "w") as handle:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                env=env, pass_fds=pass_fds, process_group=0)
        expired = []

        def expire():
            expired.append(True)
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        if timer:
            timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
    code = "timeout" if expired else proc.returncode
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


class Pool:
    """Runs tasks by priority, each holding one job slot."""

    def __init__(self, server):
        self.server = server
        self.ready = []
        self.count = 0
        self.busy = 0
        self.cond = threading.Condition()

    def submit(self, priority, task):
        with self.cond:
            heapq.heappush(self.ready, (-priority, self.count, task))
            self.count += 1
            self.cond.notify_all()

    def run(self):
        while True:
            with self.cond:
                while not self.ready and self.busy:
                    self.cond.wait()
                if not self.ready:
                    return
            self.server.acquire()
            with self.cond:
                _, _, task = heapq.heappop(self.ready)
                self.busy += 1
            threading.Thread(target=self._work, args=(task,), daemon=True).start()

    def _work(self, task):
        try:
            task()
        except Exception:  # a runner fault fails its tests, not the pool
            traceback.print_exc()
        finally:
            self.server.release()
            with self.cond:
                self.busy -= 1
                self.cond.notify_all()


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------

def build(key, entry, defines, log_dir, coverage, server, cache=None):
    out_dir = os.path.join(ROOT, "build", "tests", key)
    os.makedirs(out_dir, exist_ok=True)
    # Sources are named relative to the tree, because their names are
    # compiled into the model and a copy of the tree must hit the cache.
    extra = [BIND_FILE] if coverage else []
    cmd = ["verilator"] + build_flags(coverage) + defines + [
        "-f", entry["flist"]] + extra + [
        "--top-module", entry["top"], "--Mdir", out_dir, "-o", "sim"]
    log = os.path.join(log_dir, key + ".build.log")
    stats = os.path.join(out_dir, "ccache.stats")
    if os.path.exists(stats):
        os.remove(stats)
    code, wall, cpu = execute(cmd, log)
    verilate_cpu = cpu
    if code == 0:
        make = ["make", "-C", out_dir, "-f", f"V{entry['top']}.mk"] + make_flags(coverage)
        env = server.env()
        if cache:
            make.append("OBJCACHE=ccache")
            env.update(cache)
            env["CCACHE_STATSLOG"] = stats
        more, more_wall, more_cpu = execute(make, log + ".make", env=env,
                                            pass_fds=server.fds())
        with open(log, "a") as handle, open(log + ".make", errors="replace") as made:
            handle.write(made.read())
        os.remove(log + ".make")
        code, wall, cpu = more, wall + more_wall, cpu + more_cpu
    binary = os.path.join(out_dir, "sim")
    ok = code == 0 and os.path.exists(binary)
    return ok, binary, log, wall, cpu, verilate_cpu, cache_counts(stats)


def run(entry, binary, log_dir, timeout, dat=None):
    plus = [a for a in entry["args"] if not (a.startswith("+define+") or a.startswith("-D"))]
    cmd = [binary, "+verilator+rand+reset+2"] + plus
    if dat:
        if os.path.exists(dat):
            os.remove(dat)
        cmd.append("+verilator+coverage+file+" + dat)
    log = os.path.join(log_dir, entry["name"] + ".log")
    code, wall, cpu = execute(cmd, log, timeout=timeout)
    with open(log, errors="replace") as handle:
        text = handle.read()
    passed = code == 0 and "TEST PASSED" in text and "%Error" not in text \
        and "%Fatal" not in text
    return passed, code, wall, cpu, log


def load_times():
    """Wall seconds by build and by test; an entry of a --times file is a
    pair of wall and CPU seconds."""
    times = {"builds": {}, "runs": {}}
    if os.path.exists(TIMES_FILE):
        with open(TIMES_FILE) as handle:
            data = json.load(handle)
        for kind in times:
            for name, value in data.get(kind, {}).items():
                times[kind][name] = value[0] if isinstance(value, list) else value
    return times


def median(values, default):
    values = sorted(values)
    return values[len(values) // 2] if values else default


def run_entries(entries, jobs, coverage=False, timeout=None, quiet=False):
    """Build and run the entries; returns {name: (passed, code, wall, cpu, log)}
    and {build name: (ok, wall, cpu, Verilator cpu, (cached, compiled))}."""
    log_dir = os.path.join(ROOT, "build", "tests", "logs")
    dat_dir = os.path.join(COVERAGE_OUT, "dat")
    os.makedirs(log_dir, exist_ok=True)
    if coverage:
        os.makedirs(dat_dir, exist_ok=True)
    times = load_times()
    build_default = median(times["builds"].values(), 120.0)
    run_default = median(times["runs"].values(), 20.0)

    builds = {}
    for entry in entries:
        key, defines = build_key(entry, coverage)
        builds.setdefault(key, {"entry": entry, "defines": defines, "tests": []})
        builds[key]["tests"].append(entry)

    def run_estimate(entry):
        return times["runs"].get(entry["name"], run_default)

    server = Jobserver(jobs)
    pool = Pool(server)
    cache = compiler_cache()
    lock = threading.Lock()
    results = {}
    build_results = {}

    def say(text):
        if not quiet:
            with lock:
                print(text, flush=True)

    def run_task(entry, binary):
        def task():
            limit = timeout or max(TIMEOUT_FLOOR, TIMEOUT_FACTOR * run_estimate(entry))
            dat = os.path.join(dat_dir, entry["name"] + ".dat") if coverage else None
            result = run(entry, binary, log_dir, limit, dat)
            results[entry["name"]] = result
            say(f"ran   {entry['name']}: {'passed' if result[0] else 'failed'} "
                f"({result[2]:.1f} s, {result[3]:.1f} CPU s)")
        return task

    def build_task(key):
        def task():
            item = builds[key]
            ok, binary, log, wall, cpu, verilate_cpu, counts = build(
                key, item["entry"], item["defines"], log_dir, coverage, server, cache)
            name = build_name(item["entry"])
            build_results[name] = (ok, wall, cpu, verilate_cpu, counts)
            cached = f", {counts[0]} of {sum(counts)} compiles cached" if cache else ""
            say(f"build {key} ({name}): {'ok' if ok else 'FAILED (' + log + ')'} "
                f"({wall:.0f} s, {cpu:.0f} CPU s, {verilate_cpu:.0f} of them in Verilator"
                f"{cached})")
            for entry in item["tests"]:
                if ok:
                    pool.submit(run_estimate(entry), run_task(entry, binary))
                else:
                    results[entry["name"]] = (False, "build", 0.0, 0.0, log)
        return task

    # longest chain of build and run first
    for key, item in builds.items():
        chain = times["builds"].get(build_name(item["entry"]), build_default) + \
            max(run_estimate(e) for e in item["tests"])
        pool.submit(chain, build_task(key))
    pool.run()
    return results, build_results


def write_manifest(entries, results, digest):
    manifest = {"tree": digest, "tests": {}}
    path = os.path.join(COVERAGE_OUT, "run.json")
    if os.path.exists(path):
        with open(path) as handle:
            old = json.load(handle)
        if old.get("tree") == digest:
            manifest["tests"] = old.get("tests", {})
    for entry in entries:
        passed, code, wall, cpu, log = results.get(entry["name"], (False, "runner fault", 0, 0, ""))
        manifest["tests"][entry["name"]] = {"passed": passed, "code": str(code), "log": log}
    with open(path, "w") as handle:
        json.dump(manifest, handle, indent=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=0,
                        help="wall-clock limit per run in seconds, 0 for the default backstop")
    parser.add_argument("--coverage", action="store_true",
                        help="build with coverage and keep the data files for make coverage")
    parser.add_argument("--times", default="",
                        help="write the measured wall and CPU seconds to this JSON file")
    opts = parser.parse_args()

    start = time.time()
    start_cpu = os.times()
    cache = compiler_cache()
    if cache:
        print(f"C++ compiler cache: ccache in {os.path.relpath(cache['CCACHE_DIR'], ROOT)}",
              flush=True)
    else:
        print("C++ compiler cache: none, ccache is not installed, every build compiles in full",
              flush=True)
    entries = [e for e in read_list(opts.list) if opts.filter in e["name"]]
    known = read_known()
    digest = tree_digest() if opts.coverage else None
    results, build_results = run_entries(entries, opts.jobs, opts.coverage,
                                         opts.timeout or None)
    if opts.coverage:
        write_manifest(entries, results, digest)

    passed = failed = xfail = 0
    for entry in entries:
        name = entry["name"]
        ok, code, elapsed, cpu, log = results.get(name, (False, "runner fault", 0.0, 0.0, ""))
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

    end_cpu = os.times()
    build_cpu = sum(r[2] for r in build_results.values())
    run_cpu = sum(r[3] for r in results.values())
    total_cpu = end_cpu.children_user + end_cpu.children_system - \
        start_cpu.children_user - start_cpu.children_system
    print(f"time: {time.time() - start:.0f} s wall, {len(build_results)} builds "
          f"{build_cpu / 60:.1f} CPU min, {len(results)} runs {run_cpu / 60:.1f} CPU min, "
          f"all children {total_cpu / 60:.1f} CPU min")
    if cache:
        hits = sum(r[4][0] for r in build_results.values())
        compiles = sum(sum(r[4]) for r in build_results.values())
        print(f"ccache: {hits} of {compiles} compiles cached")
    if opts.times:
        with open(opts.times, "w") as handle:
            json.dump({"builds": {k: [round(v[1], 1), round(v[2], 1), round(v[3], 1)]
                                  for k, v in sorted(build_results.items())},
                       "runs": {k: [round(v[2], 1), round(v[3], 1)]
                                for k, v in sorted(results.items())}}, handle, indent=1)
    if xfail:
        print(f"known failures: {xfail} (listed in the README known issues)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
