#!/usr/bin/env python3
"""RTL line and branch coverage from an lcov file."""

import sys
from collections import defaultdict

TARGET = 90.0


def main() -> int:
    path = sys.argv[1]
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None

    # Collect hit counts of the RTL files alone
    with open(path, encoding="utf-8") as handle:
        for record in handle:
            record = record.strip()
            if record.startswith("SF:"):
                source = record[3:] if record[3:].startswith("rtl/") else None
            elif source and record.startswith("DA:"):
                line, count = record[3:].split(",")[:2]
                lines[source][line] = max(lines[source].get(line, 0), int(count))
            elif source and record.startswith("BRDA:"):
                line, block, branch, count = record[5:].split(",")
                key = (line, block, branch)
                hits = 0 if count == "-" else int(count)
                branches[source][key] = max(branches[source].get(key, 0), hits)

    # Report each file and the total
    totals = [0, 0, 0, 0]
    print(f"{'file':40} {'lines':>15} {'branches':>15}")
    for source in sorted(set(lines) | set(branches)):
        counts = [
            sum(hit > 0 for hit in lines[source].values()),
            len(lines[source]),
            sum(hit > 0 for hit in branches[source].values()),
            len(branches[source]),
        ]
        totals = [total + count for total, count in zip(totals, counts)]
        print(f"{source:40} {counts[0]:>7}/{counts[1]:<7} {counts[2]:>7}/{counts[3]:<7}")
    line_share = 100.0 * totals[0] / max(totals[1], 1)
    branch_share = 100.0 * totals[2] / max(totals[3], 1)
    print(f"coverage: lines {line_share:.1f}%, branches {branch_share:.1f}%, target {TARGET:.0f}%")
    return 0 if min(line_share, branch_share) >= TARGET else 1


if __name__ == "__main__":
    sys.exit(main())
