#!/usr/bin/env python3
# Layout report check

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PATH_ROW = re.compile(r"^(\S+) \((.+?)\)\s+(\S+) \((.+?)\)\s+(-?\d+(?:\.\d+)?)$")
DRC_LINES = re.compile(r"^(violation type:|\s*srcs:|\s*bbox = |\s*congestion information:|\s*$)")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def unparsed(path, line):
    raise ReportError(f"unparsed line in {path}: {line!r}")


def read_summary(path):
    values = {}
    for line in read_lines(path):
        match = re.fullmatch(r"(cells|unrouted) (\d+)|area (\d+\.\d+)", line)
        if not match:
            unparsed(path, line)
        if match.group(1):
            values[match.group(1)] = int(match.group(2))
        else:
            values["area"] = float(match.group(3))
    for key in ("cells", "area", "unrouted"):
        if key not in values:
            raise ReportError(f"no {key} in {path}")
    return values


# Keep the row of least slack, one per path group
def read_worst_path(path):
    worst = None
    for line in read_lines(path):
        if not line.strip() or re.fullmatch(r"Startpoint\s+Endpoint\s+Slack|-+", line):
            continue
        match = PATH_ROW.match(line)
        if not match:
            unparsed(path, line)
        row = (float(match.group(5)), match.group(1), match.group(3))
        if worst is None or row[0] < worst[0]:
            worst = row
    if worst is None:
        raise ReportError(f"no path in {path}")
    return worst


def count_drc(path):
    count = 0
    for line in read_lines(path):
        if not DRC_LINES.match(line):
            unparsed(path, line)
        count += line.startswith("violation type:")
    return count


def read_verdict(path):
    lines = read_lines(path)
    match = re.fullmatch(r"exit (\d+)", lines[0]) if len(lines) == 1 else None
    if not match:
        unparsed(path, "\n".join(lines))
    return int(match.group(1))


def read_seconds(unit_dir):
    start, end = (read_lines(unit_dir / name) for name in ("start.txt", "end.txt"))
    if len(start) != 1 or len(end) != 1 or not (start[0].isdigit() and end[0].isdigit()):
        raise ReportError(f"unparsed time stamps in {unit_dir}")
    return int(end[0]) - int(start[0])


def check_unit(pnr_dir, unit):
    unit_dir = pnr_dir / unit
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    summary = read_summary(reports / "6_corners.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    paths = {(check, corner): read_worst_path(reports / f"6_{check}_{corner}.rpt")
             for check in CHECKS for corner in CORNERS}
    verdict = read_verdict(unit_dir / "equiv" / "verdict.txt")
    seconds = read_seconds(unit_dir)

    misses = []
    if summary["unrouted"]:
        misses.append(f"{summary['unrouted']} unrouted nets")
    if drc:
        misses.append(f"{drc} router DRC violations")
    for (check, corner), (slack, start, end) in paths.items():
        if slack < 0:
            misses.append(f"{check} at {corner} {slack:.2f} ps from {start} to {end}")
    if verdict:
        misses.append(f"equivalence exit {verdict}")

    slacks = " ".join(f"{check} {corner} {paths[(check, corner)][0]:.2f}"
                      for corner in CORNERS for check in CHECKS)
    print(f"pnr_check: {unit}: {summary['cells']} cells, {summary['area']:.1f} um2, "
          f"{summary['unrouted']} unrouted, {drc} DRC, {slacks} ps, "
          f"equivalence exit {verdict}, {seconds} s")
    return misses


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_check.py PNR_DIR UNIT...")
    pnr_dir = Path(sys.argv[1])
    failed = []
    for unit in sys.argv[2:]:
        try:
            misses = check_unit(pnr_dir, unit)
        except ReportError as error:
            misses = [str(error)]
        for miss in misses:
            print(f"pnr_check: {unit}: FAIL {miss}")
        if misses:
            failed.append(unit)
    if failed:
        print(f"pnr_check: {len(failed)} of {len(sys.argv) - 2} units failed: {' '.join(failed)}")
        sys.exit(1)
    print(f"pnr_check: all {len(sys.argv) - 2} units pass")


if __name__ == "__main__":
    main()
