#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from the unit and top-level tests under Verilator."""
import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

TARGET = 90.0

# units of the block by file name, first match wins
UNITS = [
    ("host_port", ["imc_host_*", "imc_fifo.sv"]),
    ("meta_cache", ["imc_meta_*", "imc_ram_*"]),
    ("layout", ["imc_layout*"]),
    ("codec", ["imc_comp*", "imc_decomp*"]),
    ("rmw", ["imc_rmw.sv"]),
    ("realloc_repack", ["imc_realloc.sv", "imc_repack*"]),
    ("alloc", ["imc_alloc.sv"]),
    ("capacity", ["imc_capacity.sv"]),
    ("mem_port", ["imc_mem_*"]),
    ("csr", ["imc_csr*"]),
    ("top", ["imc_top.sv", "imc_reset_sync.sv", "imc_pkg.sv"]),
    ("macros", ["macros/*"]),
]


def unit_of(path):
    name = os.path.relpath(path, os.path.join(ROOT, "rtl"))
    for unit, patterns in UNITS:
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return "other"


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3:
                sys.exit("%s:%d: expected: file lines reason" % (path, number))
            pattern, lines, reason = fields
            if lines == "*":
                span = (0, 1 << 30)
            elif lines == "property":
                span = None
            else:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", lines)
                if not match:
                    sys.exit("%s:%d: lines must be *, property, N or N-M" % (path, number))
                span = (int(match.group(1)), int(match.group(2) or match.group(1)))
            rules.append([pattern, span, reason, 0, lines])
    return rules


PROPERTY_SPANS = {}


def property_spans(path):
    """Line spans of the named property declarations of a source file."""
    if path not in PROPERTY_SPANS:
        spans = []
        start = None
        with open(path, errors="replace") as handle:
            for number, text in enumerate(handle, 1):
                word = text.split("//", 1)[0].split()
                if word and word[0] == "property" and start is None:
                    start = number
                elif word and word[0] == "endproperty" and start is not None:
                    spans.append((start, number))
                    start = None
        PROPERTY_SPANS[path] = spans
    return PROPERTY_SPANS[path]


def excluded(rules, path, line):
    name = os.path.relpath(path, ROOT)
    for rule in rules:
        if not fnmatch.fnmatch(name, rule[0]):
            continue
        spans = property_spans(path) if rule[1] is None else [rule[1]]
        if any(first <= line <= last for first, last in spans):
            rule[3] += 1
            return True
    return False


def span_lines(text):
    lines = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_points(path):
    """Line and branch points per source file from merged Verilator coverage data.

    A line is hit when any point whose span holds it was hit, in any instance. A branch is
    one arm of an if, case or conditional, named by its line, column and arm, so that builds
    of different tops agree on it and the instances of a module count once."""
    files = {}
    with open(path, "rb") as handle:
        for raw in handle:
            if not raw.startswith(b"C '"):
                continue
            key, count = raw[3:].decode(errors="replace").rstrip("\n").rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01")[1:])
            if "f" not in fields or "l" not in fields:
                continue
            points = files.setdefault(os.path.realpath(os.path.join(ROOT, fields["f"])),
                                      {"lines": {}, "branches": {}})
            hits = int(count)
            line = int(fields["l"])
            for number in set(span_lines(fields["S"]) if "S" in fields else []) | {line}:
                points["lines"][number] = points["lines"].get(number, 0) + hits
            if fields.get("t") == "branch":
                branch = (line, fields.get("n", ""), fields.get("o", ""))
                points["branches"][branch] = points["branches"].get(branch, 0) + hits
    return files


def read_entries(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                entries.append(fields)
    return entries


def split_units(args):
    """The unit list in lanes, with every test of one build in the same lane."""
    lanes = [[] for _ in range(args.unit_lanes)]
    builds = []
    for fields in read_entries(os.path.join(ROOT, "dv", "unit.list")):
        key = (fields[1], fields[3], tuple(arg for arg in fields[4:] if arg.startswith("+define+")))
        if key not in builds:
            builds.append(key)
        lanes[builds.index(key) % args.unit_lanes].append(" ".join(fields))
    paths = []
    for number, lines in enumerate(lanes):
        if lines:
            path = os.path.join(args.build, "unit-%d.list" % number)
            with open(path, "w") as handle:
                handle.write("\n".join(lines) + "\n")
            paths.append(path)
    return paths


def start_list(args, name, lane, extra):
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"),
               "--sim", os.path.join(ROOT, "dv", "verilator", "sim.py"),
               "--jobs", str(args.jobs), "--known", args.known,
               "--build", os.path.join(args.build, name), "--timeout", str(args.timeout)] + extra
    if args.only:
        command += ["--only", args.only]
    # Each lane builds under a lock of its own, so the unit builds go on beside the long
    # top-level build. A VERILATOR_LOCK set by the caller still holds every build to one.
    env = dict(os.environ)
    env.setdefault("VERILATOR_LOCK", os.path.join(os.path.abspath(args.build), lane + ".lock"))
    print(" ".join(command), flush=True)
    return subprocess.Popen(command, env=env)


def read_covers(logs):
    """Cover points of the test plan, summed over the top-level logs. A line names one point
    per value, the last words of its name labelling the values in order."""
    points = {}
    for log in logs:
        with open(log, errors="replace") as handle:
            for line in handle:
                fields = line.split()
                if len(fields) < 3 or fields[0] != "COVER":
                    continue
                values = fields[2:]
                words = fields[1].split("_")
                if len(values) == 1:
                    names = [fields[1]]
                elif len(words) > len(values):
                    prefix = "_".join(words[:-len(values)])
                    names = [prefix + "_" + word for word in words[-len(values):]]
                else:
                    names = ["%s_%d" % (fields[1], i) for i in range(len(values))]
                for name, value in zip(names, values):
                    points[name] = points.get(name, 0) + int(value)
    return points


def read_removed(path):
    removed = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                sys.exit("%s:%d: expected: cover point and reason" % (path, number))
            removed[fields[0]] = fields[1]
    return removed


def hit_points(rules, path):
    """The points of rtl/ that the runs merged in a data file reached, and all of them."""
    hit = set()
    every = set()
    rtl = os.path.realpath(os.path.join(ROOT, "rtl"))
    for source, points in read_points(path).items():
        if not source.startswith(rtl + os.sep):
            continue
        for line, count in points["lines"].items():
            if not excluded(rules, source, line):
                every.add((source, line))
                if count:
                    hit.add((source, line))
        for key, count in points["branches"].items():
            if not excluded(rules, source, key[0]):
                every.add((source,) + key)
                if count:
                    hit.add((source,) + key)
    return hit, every


def run_seconds(log):
    with open(log, errors="replace") as handle:
        found = re.findall(r"^run: exit \d+, ([\d.]+) s$", handle.read(), re.M)
    return float(found[-1]) if found else None


def select(args, rules):
    """Print the top-level tests that reach the figures of a whole run: beside the unit list,
    the test that adds most points and unreached cover points per second goes first, until
    none adds any."""
    folder = args.select
    have = set()
    for data in glob.glob(os.path.join(folder, "unit", "*.dat")):
        have |= hit_points(rules, data)[0]
    removed = read_removed(args.removed)
    tests = {}
    for fields in read_entries(os.path.join(ROOT, "dv", "tests.list")):
        log = os.path.join(folder, "top", fields[0] + ".log")
        seconds = run_seconds(log) if os.path.exists(log) else None
        if seconds is None or not os.path.exists(log[:-4] + ".dat"):
            print("FAIL: no complete run of %s in %s" % (fields[0], folder))
            return 1
        covers = {name for name, count in read_covers([log]).items()
                  if count and name not in removed}
        tests[fields[0]] = (hit_points(rules, log[:-4] + ".dat")[0], covers, seconds, fields)
    reached = set()
    chosen = []
    while True:
        best = None
        for name, (points, covers, seconds, _) in tests.items():
            gain = len(points - have) + len(covers - reached)
            if name not in chosen and gain and (
                    best is None or gain / max(seconds, 1.0) > best[0]):
                best = (gain / max(seconds, 1.0), name)
        if best is None:
            break
        chosen.append(best[1])
        have |= tests[best[1]][0]
        reached |= tests[best[1]][1]
    for name, (_, _, seconds, fields) in tests.items():
        if name in chosen:
            print("%-60s # %.0f s" % (" ".join(fields), seconds))
    print("# %d tests, %.0f s of %.0f s" % (len(chosen), sum(tests[name][2] for name in chosen),
                                           sum(test[2] for test in tests.values())))
    return 0


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--exclusions", default=os.path.join(HERE, "exclusions.txt"))
    parser.add_argument("--tests", default=os.path.join("dv", "coverage", "tests.list"),
                        help="top-level tests to run, in the format of dv/tests.list")
    parser.add_argument("--removed", default=os.path.join(HERE, "removed_covers.txt"),
                        help="cover points of the test plan that no test can reach, with reasons")
    parser.add_argument("--unit-lanes", type=int, default=2,
                        help="unit builds that may run at once, each with --jobs runs")
    parser.add_argument("--select", default="",
                        help="print the tests that reach the figures of the whole run in this "
                             "folder (of make coverage-full) in the least time")
    parser.add_argument("--only", default="", help="tests to run, by name (partial runs)")
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data of an earlier run without running tests")
    parser.add_argument("--runs", nargs="*", default=[],
                        help="folders of runs whose logs and data to merge (default: all "
                             "folders under --build)")
    args = parser.parse_args()

    if args.select:
        return select(args, read_exclusions(args.exclusions))

    started = time.time()
    os.environ["VERILATOR_COVERAGE"] = "1"
    failures = []
    # a test of the coverage run is a test of the top-level list, with the same arguments
    listed = read_entries(os.path.join(ROOT, "dv", "tests.list"))
    for fields in read_entries(args.tests):
        if fields not in listed:
            failures.append("%s in %s differs from its line in dv/tests.list" % (
                fields[0], args.tests))

    if not args.report_only:
        os.makedirs(args.build, exist_ok=True)
        top = start_list(args, "top", "top", ["--list", args.tests, "--top", "tb_top",
                                              "--files", "rtl/imc.f", "dv/tb/tb.f"])
        units = [start_list(args, "unit", "unit-%d" % number, ["--list", path])
                 for number, path in enumerate(split_units(args))]
        if any([unit.wait() != 0 for unit in units]):
            failures.append("a unit test failed")
        if top.wait() != 0:
            failures.append("a top-level test failed")

    # every test that left a log must have left its data
    known = run_tests.read_known(args.known)
    data = []
    folders = args.runs or sorted(glob.glob(os.path.join(args.build, "*")))
    logs = sorted(log for folder in folders for log in glob.glob(os.path.join(folder, "*.log")))
    if not args.report_only:
        # logs left in the folders by earlier runs of other tests are not merged
        ran = {os.path.join(args.build, "unit", fields[0] + ".log")
               for fields in read_entries(os.path.join(ROOT, "dv", "unit.list"))}
        ran |= {os.path.join(args.build, "top", fields[0] + ".log")
                for fields in read_entries(args.tests)}
        logs = [log for log in logs if log in ran]
    for log in logs:
        name = os.path.splitext(log)[0]
        if os.path.exists(name + ".dat"):
            data.append(name + ".dat")
        elif os.path.basename(name) not in known:
            failures.append("no coverage data from %s" % log)
    if not data:
        failures.append("no coverage data in %s" % args.build)
        print("\n".join("FAIL: " + failure for failure in failures))
        return 1

    os.makedirs(args.build, exist_ok=True)
    merged = os.path.join(args.build, "merged.dat")
    command = ["verilator_coverage", "--write", merged] + data
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
        print("FAIL: %s" % " ".join(command[:3]))
        return 1

    rules = read_exclusions(args.exclusions)
    files = read_points(merged)
    rtl = os.path.realpath(os.path.join(ROOT, "rtl"))
    sources = sorted(os.path.realpath(path) for path in
                     glob.glob(os.path.join(rtl, "**", "*.sv"), recursive=True))
    per_file = {}
    for path in sources:
        if path not in files:
            if not excluded(rules, path, 1):
                failures.append("no coverage points from %s" % os.path.relpath(path, ROOT))
            continue
        points = files[path]
        lines = [(line, count) for line, count in points["lines"].items()
                 if not excluded(rules, path, line)]
        branches = [(key, count) for key, count in points["branches"].items()
                    if not excluded(rules, path, key[0])]
        per_file[path] = (sum(1 for _, count in lines if count), len(lines),
                          sum(1 for _, count in branches if count), len(branches))

    print("%-34s %16s %16s" % ("file", "lines", "branches"))
    units = {}
    for path, (line_hit, line_total, branch_hit, branch_total) in per_file.items():
        if line_total + branch_total == 0:
            continue
        print("%-34s %6d/%-6d%3.0f%% %6d/%-6d%3.0f%%" % (
            os.path.relpath(path, ROOT), line_hit, line_total, percent(line_hit, line_total),
            branch_hit, branch_total, percent(branch_hit, branch_total)))
        sums = units.setdefault(unit_of(path), [0, 0, 0, 0])
        for i, value in enumerate((line_hit, line_total, branch_hit, branch_total)):
            sums[i] += value
    print()
    print("%-34s %16s %16s" % ("unit", "lines", "branches"))
    total = [0, 0, 0, 0]
    for unit, _ in UNITS + [("other", [])]:
        if unit not in units:
            continue
        sums = units[unit]
        print("%-34s %6d/%-6d%5.1f%% %6d/%-6d%5.1f%%" % (
            unit, sums[0], sums[1], percent(sums[0], sums[1]), sums[2], sums[3],
            percent(sums[2], sums[3])))
        total = [a + b for a, b in zip(total, sums)]
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print("%-34s %6d/%-6d%5.1f%% %6d/%-6d%5.1f%%" % (
        "total", total[0], total[1], line_figure, total[2], total[3], branch_figure))
    for rule in rules:
        if rule[3] == 0:
            failures.append("exclusion %s %s matched no point" % (rule[0], rule[4]))
    print("points excluded: %d (%s)" % (sum(rule[3] for rule in rules), args.exclusions))

    top_logs = [log for log in logs if os.path.basename(os.path.dirname(log)) == "top"]
    covers = read_covers(top_logs)
    removed = read_removed(args.removed)
    print()
    print("%-34s %10s" % ("cover point (top-level tests)", "count"))
    for name in sorted(covers):
        print("%-34s %10d%s" % (name, covers[name], "  removed" if name in removed else ""))
    if not covers:
        failures.append("no COVER line in the top-level logs")
    for name in sorted(covers):
        if name in removed:
            if covers[name] != 0:
                failures.append("removed cover point %s was reached %d times, against its "
                                "reason: %s" % (name, covers[name], removed[name]))
        elif covers[name] == 0:
            failures.append("cover point %s was never reached" % name)
    for name in sorted(removed):
        if name not in covers:
            failures.append("removed cover point %s is printed by no test" % name)
        else:
            print("removed %s: %s" % (name, removed[name]))

    print("runs merged: %d (%s)" % (len(data), ", ".join(
        sorted(os.path.basename(os.path.splitext(name)[0]) for name in data))))
    if args.only or args.runs:
        failures.append("partial run: only the tests named above count, not both lists in full")
    for figure, kind in ((line_figure, "line"), (branch_figure, "branch")):
        if figure < TARGET:
            failures.append("%s coverage %.1f%% is below the target of %.0f%%" % (
                kind, figure, TARGET))
    for failure in failures:
        print("FAIL: " + failure)
    print("coverage %s: lines %.1f%%, branches %.1f%%, target %.0f%%, %.0f s" % (
        "FAILED" if failures else "met", line_figure, branch_figure, TARGET,
        time.time() - started))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
