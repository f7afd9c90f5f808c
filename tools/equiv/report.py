#!/usr/bin/env python3
# Equivalence report reader

import json
import sys
from pathlib import Path

# The job file names this report in the folder of the run
REPORT_NAME = "report.json"


class ReportError(Exception):
    pass


def field(section, key, kind, where):
    if not isinstance(section, dict) or key not in section:
        raise ReportError(f"no {where}{key} in the equivalence report")
    value = section[key]
    if not isinstance(value, kind) or (kind is int and isinstance(value, bool)):
        raise ReportError(f"unparsed {where}{key} in the equivalence report: {value!r}")
    return value


# Read one run's report into the figures that the layout check judges. A missing
# report or a missing or malformed section raises ReportError.
def read(equiv_dir):
    path = Path(equiv_dir) / REPORT_NAME
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        report = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        raise ReportError(f"unparsed report {path}: {error}") from error

    verdict = field(report, "verdict", str, "")
    end = field(report, "end", str, "")
    comparison = field(report, "comparison", dict, "")
    designs = field(report, "designs", list, "")
    tops = {}
    for design in designs:
        tops[field(design, "role", str, "designs.")] = field(design, "top", str, "designs.")
    if set(tops) != {"golden", "candidate"}:
        raise ReportError(f"unparsed designs in the equivalence report: {sorted(tops)}")

    return {
        "equal": verdict == "EQUIVALENT" and end == "pass",
        "verdict": verdict,
        "exit": field(report, "exit_code", int, ""),
        "why": field(report, "why", str, ""),
        "claim": field(report, "claim", str, ""),
        "comparable": field(comparison, "compare_points_comparable", int, "comparison."),
        "compared": field(comparison, "compare_points_compared", int, "comparison."),
        "differences": field(comparison, "differences_found", int, "comparison."),
        "golden_top": tops["golden"],
        "candidate_top": tops["candidate"],
    }


if __name__ == "__main__":
    try:
        print(read(sys.argv[1]))
    except ReportError as error:
        sys.exit(str(error))
