#!/usr/bin/env python3
"""Print a row of sign-off figures for each laid-out unit."""
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec")


class ReportError(Exception):
    pass


class DrcCapped(ReportError):
    pass


def read_signoff(path):
    figures = {"paths": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        try:
            if key in ("cells", "macros", "unrouted") and len(words) == 2:
                figures[key] = int(words[1])
            elif key == "area" and len(words) == 2:
                figures[key] = float(words[1])
            elif key in CHECKS and len(words) == 4 and words[1] in CORNERS:
                figures[(key, words[1])] = (float(words[2]), float(words[3]))
            elif key in ("recovery", "removal") and words[1] in CORNERS:
                if words[2:] == ["none"]:
                    figures[(key, words[1])] = None
                elif len(words) == 5:
                    figures[(key, words[1])] = (float(words[2]), words[3], words[4])
                else:
                    raise ValueError
            elif key == "tree" and len(words) == 5 and words[1] in CORNERS:
                figures[(key, words[1])] = tuple(float(word) for word in words[2:])
            elif key == "reference" and len(words) == 4:
                figures[key] = (words[1], float(words[2]), float(words[3]))
            elif key.startswith("path_") and len(words) == 5 and words[1] in CORNERS:
                figures["paths"].append((key[5:], words[1], float(words[2]), words[3], words[4]))
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")

    wanted = ["cells", "macros", "area", "unrouted", "reference"]
    wanted += [("tree", corner) for corner in CORNERS]
    wanted += [(check, corner) for check in CHECKS for corner in CORNERS]
    wanted += [(check, corner) for check in ("recovery", "removal") for corner in CORNERS]
    for key in wanted:
        if key not in figures:
            raise ReportError(f"{path}: no line for {key}")
    return figures


def count_drc(path, cap):
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if line.startswith("violation type:"):
            count += 1
        elif not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")

    # the router stops writing at its cap, so a full report gives no count
    if count >= cap:
        raise DrcCapped(f"{path}: {count} violations, the router's cap of {cap}, "
                        "so the real count is unknown")
    return count


def run_time(log_dir):
    seconds = 0.0
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"{log_dir}: no stage logs")
    for log in logs:
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, secs = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
    return seconds


def read_unit(build, unit, drc_cap):
    base = Path("asap7") / unit / "base"
    reports = build / unit / "reports" / base
    for name in ("signoff.rpt", "5_route_drc.rpt"):
        if not (reports / name).is_file():
            raise ReportError(f"{reports / name}: missing")
    figures = read_signoff(reports / "signoff.rpt")
    figures["drc"] = count_drc(reports / "5_route_drc.rpt", drc_cap)
    figures["seconds"] = run_time(build / unit / "logs" / base)
    return figures


def misses(figures):
    found = []
    for check in CHECKS:
        for corner in CORNERS:
            if figures[(check, corner)][0] < 0:
                found.append(f"{check} {corner}")
    if figures["drc"]:
        found.append("DRC")
    if figures["unrouted"]:
        found.append("unrouted")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--paths", type=int, default=3, help="worst paths shown for each miss")
    parser.add_argument("--drc-cap", type=int, required=True,
                        help="most violations the router writes to its DRC report")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "cells", "macros", "area um2"]
    header += [f"{check} {corner} WNS/TNS" for corner in CORNERS for check in CHECKS]
    header += ["port ref WC/BC", "DRC", "unrouted", "minutes", "result"]
    rows = [header]
    failed = False
    notes = []
    for unit in args.units:
        try:
            figures = read_unit(args.build, unit, args.drc_cap)
        except (OSError, ReportError) as error:
            result = "DRC count unknown" if isinstance(error, DrcCapped) else "no report"
            rows.append([unit] + ["-"] * (len(header) - 2) + [result])
            notes.append(f"{unit}: {error}")
            failed = True
            continue
        row = [unit, str(figures["cells"]), str(figures["macros"]), f"{figures['area']:.0f}"]
        row += ["{:.1f}/{:.1f}".format(*figures[(check, corner)]) for corner in CORNERS for check in CHECKS]
        row.append("{:.1f}/{:.1f}".format(*figures["reference"][1:]))
        row += [str(figures["drc"]), str(figures["unrouted"]), f"{figures['seconds'] / 60:.1f}"]
        missed = misses(figures)
        row.append("missed " + ", ".join(missed) if missed else "met")
        rows.append(row)
        if missed:
            failed = True
        for check in CHECKS:
            for corner in CORNERS:
                worst = [path for path in figures["paths"]
                         if path[0] == check and path[1] == corner and path[2] < 0]
                for _, _, slack, start, end in worst[:args.paths]:
                    notes.append(f"{unit}: {check} {corner} {slack:.1f} ps from {start} to {end}")
        for check in ("recovery", "removal"):
            for corner in CORNERS:
                path = figures[(check, corner)]
                if path is not None and path[0] < 0:
                    notes.append(f"{unit}: {check} {corner} {path[0]:.1f} ps from {path[1]} to {path[2]}")

    widths = [max(len(row[column]) for row in rows) for column in range(len(header))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for note in notes:
        print(note)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
