#!/usr/bin/env python3
# Macro abstracts with trimmed supply rails

import argparse
import re
import sys
from pathlib import Path

# Keep every supply rail this far inside the macro's left and right edges. The platform's
# register files leave M4 unobstructed within 0.1 um of each edge, and their 0.096 um rails
# reach into that strip 0.024 um from the signal pins, where the router places its pin
# access. Wide M4 needs 0.072 um of spacing.
MARGIN = 0.144

RECT = re.compile(r"^(\s*RECT\s+)(\S+)(\s+)(\S+)(\s+)(\S+)(\s+)(\S+)(\s*;.*)$")


def trim(text, name):
    size = re.search(r"^\s*SIZE\s+(\S+)\s+BY\s+(\S+)\s*;", text, re.M)
    if not size:
        raise SystemExit(f"trim: no SIZE in {name}")
    width = float(size.group(1))
    lines = []
    supply = False
    trimmed = 0
    for line in text.splitlines():
        words = line.split()

        # Track the supply pins
        if words[:1] == ["PIN"]:
            supply = words[1] in ("VDD", "VSS")
        elif words[:1] == ["END"] and supply and len(words) == 2 and words[1] in ("VDD", "VSS"):
            supply = False

        # Pull both ends of each rail inside the margin
        match = RECT.match(line) if supply else None
        if match:
            left = float(match.group(2))
            right = float(match.group(6))
            new_left = max(left, MARGIN)
            new_right = min(right, width - MARGIN)
            if (new_left, new_right) != (left, right):
                trimmed += 1
                line = (f"{match.group(1)}{new_left:.3f}{match.group(3)}{match.group(4)}"
                        f"{match.group(5)}{new_right:.3f}{match.group(7)}{match.group(8)}{match.group(9)}")
        lines.append(line)
    return "\n".join(lines) + "\n", trimmed


def main():
    parser = argparse.ArgumentParser(description="Write copies of macro LEFs with trimmed supply rails")
    parser.add_argument("out_dir", type=Path)
    parser.add_argument("lefs", nargs="+", type=Path)
    args = parser.parse_args()

    args.out_dir.mkdir(parents=True, exist_ok=True)
    for lef in args.lefs:
        text, trimmed = trim(lef.read_text(), lef.name)
        (args.out_dir / lef.name).write_text(text)
        print(f"trim: {lef.name} {trimmed} rail rectangles trimmed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
