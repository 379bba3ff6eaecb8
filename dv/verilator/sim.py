#!/usr/bin/env python3
"""Run one simulation under Verilator: sim.py TOP SEED LOG FILELIST... [-- PLUSARG...]

The testbench is built into VERILATOR_BUILD (default build/verilator) once per top, file
list and +TEST= plusarg, which selects the one test the build holds. Later runs reuse the
build while its sources are unchanged. With VERILATOR_COVERAGE=1 the build counts line and
branch coverage, in a folder of its own, and the run writes its data beside LOG with the
extension .dat. VERILATOR_OPTIONS adds options to the build. Builds take the machine-wide
lock build/verilator.lock (VERILATOR_LOCK overrides), so only one runs at a time.
"""
import fcntl
import hashlib
import os
import resource
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))

# The DFG peephole pass spends minutes on the block's wide datapaths and changes no
# result, so it is turned off. The generated files are compiled one by one and one at a
# time, because two jobs joined them into two units and the compiler took 19 GB on one.
# The C++ is compiled with -Og, and start-up code with -O0, because -Os on the largest
# functions took more memory than a build may use. Long functions are split for the same
# reason.
BUILD_OPTIONS = [
    "--cc", "--build", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-fno-dfg-peephole", "--x-assign", "unique", "--x-initial", "unique",
    "-j", "1", "--build-jobs", "1", "--output-groups", "0", "--output-split-cfuncs", "5000",
    "-MAKEFLAGS", "OPT_FAST=-Og", "-MAKEFLAGS", "OPT_SLOW=-O0", "-MAKEFLAGS", "OPT_GLOBAL=-Og",
]

# every process of a build is held to this much memory, so a compile that outgrows it fails
# instead of taking the machine from the other runs
BUILD_MEMORY = 6 << 30


COVERAGE_OPTIONS = ["--coverage-line", os.path.join(HERE, "coverage.vlt")]


def limit_memory():
    resource.setrlimit(resource.RLIMIT_AS, (BUILD_MEMORY, BUILD_MEMORY))


def source_args(files):
    args = []
    for name in files:
        args += ["-f", name] if name.endswith(".f") else [name]
    return args


def build(top, files, test, root, coverage):
    key = hashlib.sha1(" ".join([top] + files).encode()).hexdigest()[:10]
    mdir = os.path.join(root, "%s-%s%s%s" % (top, key, "-" + test if test else "",
                                             "-cov" if coverage else ""))
    os.makedirs(mdir, exist_ok=True)
    command = ["verilator"] + BUILD_OPTIONS + [
        "--top-module", top, "--Mdir", mdir, "-o", top,
        "--exe", os.path.join(HERE, "tb_main.cpp"), "-CFLAGS", "-DTB_MODEL=V%s" % top]
    if test:
        command += ["-DTB_ONE_TEST", "-DTB_TEST_" + test]
    if coverage:
        command += COVERAGE_OPTIONS
    command += os.environ.get("VERILATOR_OPTIONS", "").split()
    command += source_args(files)
    log = os.path.join(mdir, "build.log")
    lock_path = os.environ.get("VERILATOR_LOCK", os.path.join("build", "verilator.lock"))
    os.makedirs(os.path.dirname(os.path.abspath(lock_path)), exist_ok=True)
    with open(lock_path, "a") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        with open(log, "w") as out:
            out.write(" ".join(command) + "\n")
            out.flush()
            start = time.time()
            code = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                  preexec_fn=limit_memory).returncode
            peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss
            out.write("build: exit %d, %.0f s, largest process %.2f GB\n" % (
                code, time.time() - start, peak / (1 << 20)))
    return os.path.join(mdir, top), log, code


def main():
    if len(sys.argv) < 4:
        print(__doc__)
        return 2
    top, seed, log = sys.argv[1:4]
    rest = sys.argv[4:]
    split = rest.index("--") if "--" in rest else len(rest)
    files, plusargs = rest[:split], rest[split + 1:]
    coverage = os.environ.get("VERILATOR_COVERAGE", "") == "1"
    root = os.environ.get("VERILATOR_BUILD", os.path.join("build", "verilator"))

    test = ""
    for plusarg in plusargs:
        if plusarg.startswith("+TEST="):
            test = plusarg[len("+TEST="):]
    binary, build_log, code = build(top, files, test, root, coverage)
    if code != 0 or not os.path.exists(binary):
        with open(log, "w") as out, open(build_log, errors="replace") as text:
            out.write(text.read())
            out.write("verilator build failed with exit %d\n" % code)
        return 1

    command = [binary, "+verilator+seed+%d" % (int(seed) or 1), "+verilator+rand+reset+2"]
    if coverage:
        command.append("+verilator+coverage+file+" + os.path.splitext(log)[0] + ".dat")
    with open(log, "w") as out:
        return subprocess.run(command + plusargs, stdout=out, stderr=subprocess.STDOUT).returncode


if __name__ == "__main__":
    sys.exit(main())
