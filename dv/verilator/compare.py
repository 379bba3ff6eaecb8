#!/usr/bin/env python3
"""Run a test list under the main simulator and under Verilator and print every test with both
results, marked DIFFERENT where its outcome, closing line or cycle count differs."""
import argparse
import concurrent.futures
import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
import run_tests  # noqa: E402


CYCLES = re.compile(r"^cycles (\d+)$", re.M)


def closing_line(log):
    """The last count of checks and the cycle count the test printed at its end."""
    if not os.path.exists(log):
        return "no log"
    with open(log, errors="replace") as handle:
        text = handle.read()
    found = run_tests.CLOSING.findall(text)
    cycles = CYCLES.findall(text)
    line = "%s passed, %s failed" % found[-1] if found else "no closing line"
    return line + (", %s cycles" % cycles[-1] if cycles else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--top", help="top of a short list (name seed plusargs)")
    parser.add_argument("--files", nargs="*", default=[])
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim", default="tools/sim.sh", help="the main simulator's wrapper")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    jobs = []
    for fields in run_tests.read_list(args.list):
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

    # One pool for both simulators, with every main run ahead of the Verilator runs, because a
    # Verilator build may wait long for the machine's build lock. A test is printed as soon as
    # both of its runs are done.
    simulators = {"main": args.sim, "verilator": os.path.join(HERE, "sim.py")}
    for label in simulators:
        os.makedirs(os.path.join(args.build, label), exist_ok=True)
    results = {}
    same = differ = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for label, sim in simulators.items():
            for name, top, seed, files, plusargs in jobs:
                future = pool.submit(run_tests.run_one, sim, os.path.join(args.build, label),
                                     name, top, seed, files, plusargs, args.timeout)
                futures[future] = label
        for future in concurrent.futures.as_completed(futures):
            name, ok, note, seconds, log = future.result()
            results[(futures[future], name)] = (ok, note, closing_line(log), seconds)
            if ("main", name) not in results or ("verilator", name) not in results:
                continue
            main_ok, main_note, main_line, main_seconds = results[("main", name)]
            ver_ok, ver_note, ver_line, ver_seconds = results[("verilator", name)]
            agree = main_ok == ver_ok and main_line == ver_line
            same += agree
            differ += not agree
            print("%-24s %-4s %-40s %-4s %-40s %7.1fs %7.1fs %s" % (
                name, "PASS" if main_ok else "FAIL", main_line, "PASS" if ver_ok else "FAIL",
                ver_line, main_seconds, ver_seconds, "same" if agree else
                "DIFFERENT (%s / %s)" % (main_note or "ok", ver_note or "ok")), flush=True)
    print("%d passed, %d failed" % (same, differ))
    return 0 if differ == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
