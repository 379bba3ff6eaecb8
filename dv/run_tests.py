#!/usr/bin/env python3
"""Run a list of self-checking simulations in parallel and summarize them."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

CLOSING = re.compile(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed", re.M)
# the testbench reports a failed check as "check failed: WHAT"
FAILED_CHECK = re.compile(r"check failed: (.*?)\s*$", re.M)
# a simulator message that points at a line of the design, such as a failed assertion
DESIGN_MESSAGE = re.compile(r"^.*\brtl/\S+\.s?vh?:\d+.*$", re.M)


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                entries.append(line.split())
    return entries


def read_known(path):
    """Listed failures by test name: the reason, the closing line and the failed checks that
    the run must end with. A test line starts at the margin, and its closing and check lines
    are indented below it."""
    known = {}
    entry = None
    if path and os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                if not line.strip() or line.startswith("#"):
                    continue
                if not line[0].isspace():
                    name, _, reason = line.strip().partition(" ")
                    entry = {"reason": reason.strip(), "closing": None, "checks": []}
                    known[name] = entry
                    continue
                kind, _, value = line.strip().partition(" ")
                if entry is None or kind not in ("closing", "check"):
                    raise ValueError("%s:%d: a closing or check line under a test" % (path, number))
                if kind == "closing":
                    entry["closing"] = CLOSING.findall(value)[-1] if CLOSING.search(value) else None
                else:
                    entry["checks"].append(value.strip())
    return known


def listed_ending(entry, log, code):
    """Empty when the run ended as its entry of the known list says, else what differs. The
    run must exit 1 with the listed closing line, its failed checks must be exactly the listed
    ones, and no message may point at the design's sources, as a failed assertion does."""
    if entry["closing"] is None:
        return "no closing line listed"
    if code != 1:
        return "exit %d" % code
    if not os.path.exists(log):
        return "no log"
    with open(log, errors="replace") as handle:
        text = handle.read()
    closing = CLOSING.findall(text)
    if not closing:
        return "no closing line"
    if closing[-1] != entry["closing"]:
        return "closing line %s passed, %s failed, listed %s passed, %s failed" % (
            closing[-1] + entry["closing"])
    checks = FAILED_CHECK.findall(text)
    if sorted(checks) != sorted(entry["checks"]):
        unlisted = [check for check in checks if check not in entry["checks"]]
        missing = [check for check in entry["checks"] if check not in checks]
        return "failed checks differ (unlisted: %s; listed but not failed: %s)" % (
            " | ".join(unlisted) or "none", " | ".join(missing) or "none")
    design = DESIGN_MESSAGE.findall(text)
    if design:
        return "%d messages from the design, the first: %s" % (len(design), design[0].strip())
    return ""


def run_timed(command, timeout):
    """Exit code, a note and the CPU seconds of the command and everything it waited for."""
    process = subprocess.Popen(command)
    deadline = time.time() + timeout
    note = ""
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if time.time() > deadline and not note:
            process.kill()
            note = "wall-clock time-out"
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    code = -1 if note else process.returncode
    return code, note, usage.ru_utime + usage.ru_stime


def run_one(sim, build, name, top, seed, files, plusargs, timeout):
    result = run_measured(sim, build, name, top, seed, files, plusargs, timeout)
    return result[:5] + result[6:]


def run_measured(sim, build, name, top, seed, files, plusargs, timeout):
    log = os.path.join(build, name + ".log")
    # the testbench seeds its own generator from +SEED, the same in every simulator
    if not any(arg.startswith("+SEED=") for arg in plusargs):
        plusargs = plusargs + ["+SEED=%s" % seed]
    command = [sim, top, seed, log] + files + ["--"] + plusargs
    start = time.time()
    code, note, cpu = run_timed(command, timeout)
    text = ""
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            text = handle.read()
    closing = CLOSING.findall(text)
    if code == 0 and not closing:
        note = "no closing line"
    ok = code == 0 and bool(closing) and closing[-1][1] == "0" and int(closing[-1][0]) > 0
    if code != 0 and not note:
        note = "exit %d" % code
    if code == 0 and closing and not ok:
        note = "closing line %s passed, %s failed" % closing[-1]
    return name, ok, note, time.time() - start, log, cpu, code


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--top", help="top of a short list (name seed plusargs)")
    parser.add_argument("--files", nargs="*", default=[])
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    os.makedirs(args.build, exist_ok=True)
    known = read_known(args.known)
    jobs = []
    for fields in read_list(args.list):
        if args.top:
            name, seed, plusargs = fields[0], fields[1], fields[2:]
            top, files = args.top, list(args.files)
        else:
            name, top, seed = fields[0], fields[1], fields[2]
            files = fields[3].split(",")
            plusargs = fields[4:]
        if args.only and not re.search(args.only, name):
            continue
        jobs.append((name, top, seed, files, plusargs))
    if not jobs:
        print("no test selected from %s" % args.list)
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_failed = 0
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_measured, args.sim, args.build, name, top, seed, files,
                               plusargs, args.timeout)
                   for name, top, seed, files, plusargs in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, note, seconds, log, cpu, code = future.result()
            cpu_total += cpu
            differs = listed_ending(known[name], log, code) if name in known and not ok else ""
            if ok:
                passed += 1
                state = "PASS" if name not in known else "PASS (listed as a known failure)"
            elif name in known and not differs:
                failed += 1
                known_failed += 1
                state = "KNOWN FAIL (%s): %s" % (note, known[name]["reason"])
            elif name in known:
                failed += 1
                state = "FAIL (%s, not as listed: %s) see %s" % (note, differs, log)
            else:
                failed += 1
                state = "FAIL (%s) see %s" % (note, log)
            print("%-28s %6.1fs %7.1fs CPU %s" % (name, seconds, cpu, state), flush=True)

    print("%d known failures" % known_failed)
    print("%.0f s of CPU in %d runs" % (cpu_total, len(jobs)))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == known_failed else 1


if __name__ == "__main__":
    sys.exit(main())
