#!/usr/bin/env python3
# Layout report check

import re
import sys
from pathlib import Path

# The reader of the equivalence report sits with the checker's job file
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "tools" / "equiv"))
import report as equiv_report  # noqa: E402

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
PATH_ROW = re.compile(r"^(\S+) \((.+?)\)\s+(\S+) \((.+?)\)\s+(-?\d+(?:\.\d+)?)$")
DRC_LINES = re.compile(r"^(violation type:|\s*srcs:|\s*bbox = |\s*congestion information:|\s*$)")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);$")
DELAY_LINE = re.compile(r"^set_(input|output)_delay \S+ -clock \[get_clocks \{\w+\}\] (-min|-max) -add_delay "
                        r"\[get_ports \{([^{}]+)\}\]$")
CLOCK_LINE = re.compile(r"^create_clock .*\[get_ports \{([^{}]+)\}\]$")
ASYNC_PIN = re.compile(r"\.(?:RESETN|SETN)\s*\(")
ASYNC_CHECKS = ("recovery", "removal")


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


# Count the asynchronous clear and set pins that the routed netlist connects
def count_async_pins(netlist):
    return sum(len(ASYNC_PIN.findall(line)) for line in read_lines(netlist))


# Keep the row of least slack, one per path group. A report of the asynchronous checks may
# hold no path only where the netlist has no asynchronous pin to check.
def read_worst_path(path, empty_allowed=False):
    worst = None
    lines = read_lines(path)
    if empty_allowed and [line.strip() for line in lines if line.strip()] == ["No paths found."]:
        return None
    for line in lines:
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


def read_ports(path, unit):
    ports = {}
    in_unit = False
    for line in read_lines(path):
        module = re.match(r"^module (\w+)", line)
        if module:
            in_unit = module.group(1) == unit
        match = PORT_LINE.match(line) if in_unit else None
        if match:
            direction, high, low, name = match.groups()
            if high is None:
                ports[name] = direction
            else:
                for bit in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
                    ports[f"{name}[{bit}]"] = direction
    if not ports:
        raise ReportError(f"no ports of {unit} in {path}")
    return ports


# Count the ports, clocks aside, that lack a minimum or a maximum delay of their direction.
# The constraints writer folds equal minimum and maximum delays into one line, which
# counts as missing both.
def count_undelayed_ports(netlist, constraints, unit):
    ports = read_ports(netlist, unit)
    clocks = set()
    delays = set()
    for line in read_lines(constraints):
        clock = CLOCK_LINE.match(line)
        if clock:
            clocks.update(clock.group(1).split())
        elif line.startswith(("set_input_delay", "set_output_delay")):
            match = DELAY_LINE.match(line)
            if not match:
                unparsed(constraints, line)
            for port in match.group(3).split():
                delays.add((port, match.group(1), match.group(2)))
    if not clocks:
        raise ReportError(f"no clock in {constraints}")
    return sum(1 for port, direction in ports.items() if port not in clocks and not all(
        (port, direction, bound) in delays for bound in ("-min", "-max")))


def read_verdict(path):
    lines = read_lines(path)
    match = re.fullmatch(r"exit (\d+)", lines[0]) if len(lines) == 1 else None
    if not match:
        unparsed(path, "\n".join(lines))
    return int(match.group(1))


# Read the exit code of the run and the figures of its report, which must agree
def read_equivalence(equiv_dir):
    exit_code = read_verdict(equiv_dir / "verdict.txt")
    try:
        report = equiv_report.read(equiv_dir)
    except equiv_report.ReportError as error:
        raise ReportError(str(error)) from error
    report["run_exit"] = exit_code
    return report


def equivalence_misses(equiv, unit):
    misses = []
    if equiv["run_exit"]:
        misses.append(f"equivalence exit {equiv['run_exit']}")
    if equiv["exit"] != equiv["run_exit"]:
        misses.append(f"equivalence report gives exit {equiv['exit']}, the run {equiv['run_exit']}")
    if not equiv["equal"]:
        misses.append(f"equivalence verdict {equiv['verdict']}: {equiv['why'] or 'no reason given'}")
    if equiv["differences"]:
        misses.append(f"{equiv['differences']} equivalence differences")
    if not equiv["compared"] or equiv["compared"] != equiv["comparable"]:
        misses.append(f"equivalence compared {equiv['compared']} of {equiv['comparable']} points")
    for role in ("golden", "candidate"):
        if equiv[f"{role}_top"] != unit:
            misses.append(f"equivalence {role} is {equiv[f'{role}_top']}, not {unit}")
    return misses


def read_seconds(unit_dir):
    start, end = (read_lines(unit_dir / name) for name in ("start.txt", "end.txt"))
    if len(start) != 1 or len(end) != 1 or not (start[0].isdigit() and end[0].isdigit()):
        raise ReportError(f"unparsed time stamps in {unit_dir}")
    return int(end[0]) - int(start[0])


def check_unit(pnr_dir, unit):
    unit_dir = pnr_dir / unit
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    results = unit_dir / "flow" / "results" / "asap7" / unit / "base"
    summary = read_summary(reports / "6_corners.rpt")
    drc = count_drc(reports / "5_route_drc.rpt")
    undelayed = count_undelayed_ports(results / "6_final.v", results / "6_final.sdc", unit)
    async_pins = count_async_pins(results / "6_final.v")
    paths = {(check, corner): read_worst_path(reports / f"6_{check}_{corner}.rpt",
                                              check in ASYNC_CHECKS and not async_pins)
             for check in CHECKS for corner in CORNERS}
    equiv = read_equivalence(unit_dir / "equiv")
    seconds = read_seconds(unit_dir)

    misses = []
    if summary["unrouted"]:
        misses.append(f"{summary['unrouted']} unrouted nets")
    if drc:
        misses.append(f"{drc} router DRC violations")
    if undelayed:
        misses.append(f"{undelayed} ports without separate minimum and maximum delays")
    for (check, corner), path in paths.items():
        if path is None:
            continue
        slack, start, end = path
        if slack < 0:
            misses.append(f"{check} at {corner} {slack:.2f} ps from {start} to {end}")
    misses += equivalence_misses(equiv, unit)

    slacks = " ".join(f"{check} {corner} " + ("none" if paths[(check, corner)] is None
                                               else f"{paths[(check, corner)][0]:.2f}")
                      for corner in CORNERS for check in CHECKS)
    print(f"pnr_check: {unit}: {summary['cells']} cells, {summary['area']:.1f} um2, "
          f"{summary['unrouted']} unrouted, {drc} DRC, {undelayed} ports without delays, "
          f"{async_pins} asynchronous pins, {slacks} ps, "
          f"{'equivalent' if equiv['equal'] else 'not equivalent'} at exit {equiv['run_exit']} "
          f"({equiv['compared']} of {equiv['comparable']} points), {seconds} s")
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
