#!/usr/bin/env python3
"""Run a test list under the main simulator and under Verilator and print every test with both
results. A test agrees only when it passes under both with the same closing line and cycle
count. It is marked DIFFERENT where its outcome, closing line or cycle count differs, and
FAILED where it fails under both. A failure under both counts as a known failure only when the
test is in the known list, both runs reached the same closing line with the same exit, and each
ended as its entry of the list says, so a time-out, a crash, a missing closing line or another
failed check always fails the comparison."""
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
    parser.add_argument("--known", default="")
    args = parser.parse_args()
    known = run_tests.read_known(args.known)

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

    # One pool for both simulators, with the two runs of each test queued side by side. The
    # Verilator build then starts with the first test while the other workers run the main
    # simulator, and comparisons come out all through a long list instead of only after every
    # main run. A test is printed as soon as both of its runs are done.
    simulators = {"main": args.sim, "verilator": os.path.join(HERE, "sim.py")}
    for label in simulators:
        os.makedirs(os.path.join(args.build, label), exist_ok=True)
    results = {}
    same = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for name, top, seed, files, plusargs in jobs:
            for label, sim in simulators.items():
                future = pool.submit(run_tests.run_one, sim, os.path.join(args.build, label),
                                     name, top, seed, files, plusargs, args.timeout)
                futures[future] = (label, name)
        for future in concurrent.futures.as_completed(futures):
            label, name = futures[future]
            try:
                _, ok, note, seconds, log, code = future.result()
                line = closing_line(log)
                differs = run_tests.listed_ending(known[name], log, code) if name in known else ""
            except Exception as error:  # a runner that cannot start counts as a crash
                ok, note, seconds, line = False, "runner error %s" % error, 0.0, "no log"
                differs = "runner error"
            results[(label, name)] = (ok, note, line, seconds, differs)
            if ("main", name) not in results or ("verilator", name) not in results:
                continue
            main_ok, main_note, main_line, main_seconds, main_differs = results[("main", name)]
            ver_ok, ver_note, ver_line, ver_seconds, ver_differs = results[("verilator", name)]
            lines_match = main_line == ver_line
            same_failure = (not main_ok and not ver_ok and lines_match and main_note == ver_note
                            and "time-out" not in main_note and not main_line.startswith("no "))
            if main_ok and ver_ok and lines_match:
                state = "same" if name not in known else "same (listed as a known failure)"
                same += 1
            elif same_failure and name in known and not main_differs and not ver_differs:
                state = "KNOWN FAIL, same under both"
                failed += 1
                known_failed += 1
            elif same_failure and name in known:
                state = "FAILED under both, not as listed (%s / %s)" % (main_differs or "as listed",
                                                                        ver_differs or "as listed")
                failed += 1
            elif same_failure:
                state = "FAILED under both"
                failed += 1
            elif not main_ok and not ver_ok and lines_match:
                state = "FAILED under both, nothing to compare"
                failed += 1
            else:
                state = "DIFFERENT"
                failed += 1
            if state != "same" and (main_note or ver_note):
                state += " (%s / %s)" % (main_note or "ok", ver_note or "ok")
            print("%-24s %-4s %-40s %-4s %-40s %7.1fs %7.1fs %s" % (
                name, "PASS" if main_ok else "FAIL", main_line, "PASS" if ver_ok else "FAIL",
                ver_line, main_seconds, ver_seconds, state), flush=True)
    print("%d known failures" % known_failed)
    print("%d passed, %d failed" % (same, failed))
    return 0 if failed == known_failed else 1


if __name__ == "__main__":
    sys.exit(main())
