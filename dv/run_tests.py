#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build and run the test lists, summarize results
# =============================================================================
"""Runs every test of dv/*/tests.list (or those named) under Verilator.

A list line is: name top filelist [plusargs...] [-- post-command]
A filelist with a Yosys script of the same name (X.f and X.ys) is a gate-level
test: the script is run first and the netlist it synthesized is compiled too.
A test passes when the simulation exits 0, prints "TEST PASS", prints no
"%Error" or "FAIL", and its post-command (run in the test folder, also after a failed
simulation) exits 0.
Tests named in dv/known_issues.list are run and reported but do not fail.
With --coverage the simulations are built with line and user coverage, each test
leaves its coverage.dat in its folder and the run is listed in build/coverage/run.tsv
for dv/coverage.py.
"""
import argparse
import concurrent.futures as cf
import glob
import os
import re
import shlex
import subprocess
import sys
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD = os.path.join(ROOT, "build", "sim")
COVERAGE_RUN = os.path.join(ROOT, "build", "coverage", "run.tsv")
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-O2", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-Irtl/common",
    # The loop testbenches' stimulus coroutines are one function each, which the C++
    # compiler takes tens of minutes to build with coverage unless it is split
    "--output-split-cfuncs", "2000",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]


def read_lists(pattern):
    tests = []
    for path in sorted(glob.glob(os.path.join(ROOT, pattern))):
        for raw in open(path):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            post = None
            if " -- " in line:
                line, post = line.split(" -- ", 1)
            fields = shlex.split(line)
            tests.append({"name": fields[0], "top": fields[1], "flist": fields[2],
                          "args": fields[3:], "post": post, "list": path})
    return tests


def known_issues():
    path = os.path.join(ROOT, "dv", "known_issues.list")
    known = {}
    if os.path.exists(path):
        for raw in open(path):
            line = raw.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def build(top, flist, jobs, coverage):
    key = top + "__" + re.sub(r"[^A-Za-z0-9]", "_", flist)
    flags = VERILATOR_FLAGS
    if coverage:
        key += "__cov"
        flags = VERILATOR_FLAGS + COVERAGE_FLAGS
    mdir = os.path.join(BUILD, key)
    exe = os.path.join(mdir, "V" + top)
    cmd = ["verilator"] + flags + ["--build-jobs", str(jobs), "--top-module", top,
                                   "-f", flist, "-Mdir", mdir, "-o", "V" + top]
    os.makedirs(mdir, exist_ok=True)
    log = os.path.join(mdir, "build.log")
    script = os.path.splitext(flist)[0] + ".ys"
    with open(log, "w") as fh:
        # The netlist is written without parallel_case, because a state register recoded
        # one-hot trips that assertion at its random start value before reset
        if os.path.exists(os.path.join(ROOT, script)):
            netlist = os.path.join(mdir, "netlist.v")
            write = "write_verilog -noattr -noparallelcase " + netlist
            rc = subprocess.call(["yosys", "-q", "-s", script, "-p", write], cwd=ROOT, stdout=fh,
                                 stderr=subprocess.STDOUT)
            if rc != 0:
                return False, exe, log
            cmd.append(netlist)
        rc = subprocess.call(cmd, cwd=ROOT, stdout=fh, stderr=subprocess.STDOUT)
    return rc == 0, exe, log


def run(test, exe, timeout, coverage):
    work = os.path.join(ROOT, "build", "tests", test["name"])
    os.makedirs(work, exist_ok=True)
    log = os.path.join(work, "sim.log")
    # Data left by an earlier run would count lines this run never reached
    if os.path.exists(os.path.join(work, "coverage.dat")):
        os.remove(os.path.join(work, "coverage.dat"))
    seed = str(zlib.crc32(test["name"].encode()) % 100000 + 1)
    cmd = [exe, "+verilator+seed+" + seed, "+verilator+rand+reset+2"] + test["args"]
    # A failed assertion stops the simulation at once, which would lose its coverage. The test
    # still fails on the %Error line it printed.
    if coverage:
        cmd.insert(1, "+verilator+error+limit+10000")
    start = time.time()
    env = dict(os.environ, CPD_ROOT=ROOT)
    try:
        with open(log, "w") as fh:
            rc = subprocess.call(cmd, cwd=work, stdout=fh, stderr=subprocess.STDOUT,
                                 timeout=timeout, env=env)
    except subprocess.TimeoutExpired:
        return False, "wall-clock time-out", log, time.time() - start
    text = open(log, errors="replace").read()
    ok = rc == 0 and "TEST PASS" in text and "%Error" not in text and "FAIL" not in text
    why = "" if ok else "exit %d" % rc
    # The post-check also runs after a failed simulation, so that a failing test still prints
    # its figures. It cannot turn a failure into a pass.
    if test["post"]:
        with open(log, "a") as fh:
            prc = subprocess.call(test["post"], shell=True, cwd=work, stdout=fh,
                                  stderr=subprocess.STDOUT, timeout=timeout, env=env)
        if ok and prc != 0:
            ok = False
            why = "post-check exit %d" % prc
        elif not ok and prc != 0:
            why += ", post-check exit %d" % prc
    return ok, why, log, time.time() - start


def figures(log):
    return [l.strip() for l in open(log, errors="replace") if l.startswith("FIGURE")]


def write_coverage_run(results, known):
    os.makedirs(os.path.dirname(COVERAGE_RUN), exist_ok=True)
    with open(COVERAGE_RUN, "w") as fh:
        for t, ok, why, log, secs in results:
            status = "PASS" if ok else ("KNOWN" if t["name"] in known else "FAIL")
            data = os.path.join(os.path.dirname(log), "coverage.dat")
            fh.write("%s\t%s\t%s\n" % (t["name"], status, os.path.relpath(data, ROOT)))


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("names", nargs="*")
    ap.add_argument("--lists", default="dv/*/tests.list")
    ap.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    ap.add_argument("--timeout", type=int, default=900)
    ap.add_argument("--coverage", action="store_true")
    opts = ap.parse_args()

    tests = read_lists(opts.lists)
    if opts.names:
        tests = [t for t in tests if any(re.fullmatch(n, t["name"]) for n in opts.names)]
        if not tests:
            print("no test matches", opts.names)
            return 1
    known = known_issues()

    # The testbench with the most tests is the largest build, so it starts first
    uses = {}
    for t in tests:
        key = (t["top"], t["flist"])
        uses[key] = uses.get(key, 0) + 1
    builds = dict.fromkeys(sorted(uses, key=lambda k: -uses[k]))
    build_jobs = max(1, opts.jobs // max(1, min(len(builds), opts.jobs)))
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = {k: pool.submit(build, k[0], k[1], build_jobs, opts.coverage) for k in builds}
        for k, f in futures.items():
            builds[k] = f.result()

    results = []
    with cf.ThreadPoolExecutor(max_workers=opts.jobs) as pool:
        futures = []
        for t in tests:
            ok, exe, blog = builds[(t["top"], t["flist"])]
            if not ok:
                futures.append((t, None, blog))
            else:
                futures.append((t, pool.submit(run, t, exe, opts.timeout, opts.coverage), None))
        for t, f, blog in futures:
            if f is None:
                results.append((t, False, "build failed, see " + os.path.relpath(blog, ROOT),
                                blog, 0.0))
            else:
                results.append((t,) + f.result())

    if opts.coverage:
        write_coverage_run(results, known)

    failed = 0
    for t, ok, why, log, secs in results:
        status = "PASS" if ok else ("KNOWN" if t["name"] in known else "FAIL")
        if status == "FAIL":
            failed += 1
        note = why if status != "PASS" else ""
        if status == "KNOWN":
            note = "%s (known issue: %s)" % (why, known[t["name"]])
        print("%-5s %-40s %6.1fs %s" % (status, t["name"], secs, note))
        if os.path.exists(log):
            for fig in figures(log):
                print("      " + fig)
    print("%d tests, %d failed, %d known issues" % (
        len(results), failed, sum(1 for r in results if not r[1] and r[0]["name"] in known)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
