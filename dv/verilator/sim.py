#!/usr/bin/env python3
"""Run one simulation under Verilator: sim.py TOP SEED LOG FILELIST... [-- PLUSARG...]

The testbench is built into VERILATOR_BUILD (default build/verilator) once per top, file
list, set of +define+ arguments and, where they are not the defaults, optimization and
options, and every test of that top runs on the one build, chosen
at run time by its plusargs (+TEST= for tb_top). Later runs reuse the build while its
sources are unchanged. With VERILATOR_COVERAGE=1 the build counts line and branch coverage,
in a folder of its own, and the run writes its data beside LOG with the extension .dat.
VERILATOR_JOBS sets the compile jobs (default 4), VERILATOR_OPT the C++ optimization
(default -Og) and VERILATOR_OPTIONS adds options to the build. Builds take the machine-wide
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

# The DFG peephole pass spends minutes on the block's wide datapaths and changes no result,
# and the gate pass's merge of duplicate logic ran for over ten minutes on the testbench that
# holds every test without an end in sight, so both are turned off. Files are not joined into
# larger compile units, because a joined unit outgrew the memory limit below.
BUILD_OPTIONS = [
    "--cc", "--build", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-fno-dfg-peephole", "-fno-dedup", "--x-assign", "unique", "--x-initial", "unique",
    "--output-groups", "0", "--output-split", "20000", "--output-split-cfuncs", "2000",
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


def source_stamp(command, files):
    """A digest of the build command and of the size and time of every source it reads, so
    that a run whose build is current starts without waiting for the lock."""
    seen = []
    pending = list(files)
    folders = []
    while pending:
        name = pending.pop(0)
        if not os.path.exists(name):
            seen.append(name + " missing")
            continue
        info = os.stat(name)
        seen.append("%s %d %d" % (name, info.st_size, info.st_mtime_ns))
        if name.endswith(".c"):
            with open(name, errors="replace") as handle:
                for line in handle:
                    if line.startswith("#include \""):
                        pending.append(os.path.normpath(os.path.join(
                            os.path.dirname(name), line.split('"')[1])))
            continue
        if not name.endswith(".f"):
            continue
        with open(name) as handle:
            for line in handle:
                line = line.split("//", 1)[0].strip()
                if line.startswith("+incdir+"):
                    folders.append(line[len("+incdir+"):])
                elif line.startswith("-f "):
                    pending.append(line[3:].strip())
                elif line and not line.startswith(("+", "-")):
                    pending.append(line)
    for folder in folders:
        for base, _, names in sorted(os.walk(folder)):
            for name in sorted(names):
                path = os.path.join(base, name)
                info = os.stat(path)
                seen.append("%s %d %d" % (path, info.st_size, info.st_mtime_ns))
    return hashlib.sha1("\n".join([" ".join(command)] + seen).encode()).hexdigest()


def build(top, files, defines, root, coverage):
    jobs = os.environ.get("VERILATOR_JOBS", "4")
    optimize = os.environ.get("VERILATOR_OPT", "-Og")
    options = os.environ.get("VERILATOR_OPTIONS", "").split()

    # a build of other optimization or options gets a folder of its own, so it never replaces
    # the default build that the other runs share
    named = [top] + files + defines
    if optimize != "-Og" or options:
        named += [optimize] + options
    key = hashlib.sha1(" ".join(named).encode()).hexdigest()[:10]
    mdir = os.path.join(root, "%s-%s%s" % (top, key, "-cov" if coverage else ""))
    os.makedirs(mdir, exist_ok=True)
    command = ["verilator"] + BUILD_OPTIONS + [
        "-j", jobs, "--build-jobs", jobs,
        "-MAKEFLAGS", "OPT_FAST=" + optimize, "-MAKEFLAGS", "OPT_SLOW=-O0",
        "-MAKEFLAGS", "OPT_GLOBAL=" + optimize,
        "--top-module", top, "--Mdir", mdir, "-o", top,
        "--exe", os.path.join(HERE, "tb_main.cpp"), "-CFLAGS", "-DTB_MODEL=V%s" % top]
    if coverage:
        command += COVERAGE_OPTIONS
    command += options
    command += defines + source_args(files)
    log = os.path.join(mdir, "build.log")
    stamp_path = os.path.join(mdir, "sources.sha1")
    stamp = source_stamp(command, files)
    binary = os.path.join(mdir, top)
    if os.path.exists(binary) and os.path.exists(stamp_path):
        with open(stamp_path) as handle:
            if handle.read().strip() == stamp:
                return binary, log, 0
    lock_path = os.environ.get("VERILATOR_LOCK", os.path.join("build", "verilator.lock"))
    os.makedirs(os.path.dirname(os.path.abspath(lock_path)), exist_ok=True)
    with open(lock_path, "a") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(binary) and os.path.exists(stamp_path):
            with open(stamp_path) as handle:
                if handle.read().strip() == stamp:
                    return binary, log, 0
        with open(log, "w") as out:
            out.write(" ".join(command) + "\n")
            out.flush()
            start = time.time()
            code = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT,
                                  preexec_fn=limit_memory).returncode
            peak = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss
            out.write("build: exit %d, %.0f s, largest process %.2f GB\n" % (
                code, time.time() - start, peak / (1 << 20)))
        # the stamp is of the sources as they were when the build started
        with open(stamp_path, "w") as handle:
            handle.write(stamp + "\n" if code == 0 else "")
    return binary, log, code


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

    # a define changes the build, every other plusarg only the run
    defines = [arg for arg in plusargs if arg.startswith("+define+")]
    plusargs = [arg for arg in plusargs if not arg.startswith("+define+")]
    binary, build_log, code = build(top, files, defines, root, coverage)
    if code != 0 or not os.path.exists(binary):
        with open(log, "w") as out, open(build_log, errors="replace") as text:
            out.write(text.read())
            out.write("verilator build failed with exit %d\n" % code)
        return 1

    command = [binary, "+verilator+seed+%d" % (int(seed) or 1), "+verilator+rand+reset+2"]
    if coverage:
        command.append("+verilator+coverage+file+" + os.path.splitext(log)[0] + ".dat")
    with open(log, "w") as out:
        out.write("build %s\n" % os.path.dirname(binary))
        out.flush()
        start = time.time()
        code = subprocess.run(command + plusargs, stdout=out, stderr=subprocess.STDOUT).returncode
        out.write("run: exit %d, %.1f s\n" % (code, time.time() - start))
    return code


if __name__ == "__main__":
    sys.exit(main())
