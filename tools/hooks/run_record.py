#!/usr/bin/env python3
"""Check the run record that synthesis writes beside its log."""

import json
import sys


def main() -> int:
    path = sys.argv[1]
    try:
        with open(path, encoding="utf-8") as handle:
            record = json.load(handle)
        end = record["end"]
        code = record["exit_code"]
        reasons = record.get("reasons", [])
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"run record {path}: unreadable ({error})")
        return 1

    # Print the verdict and the reasons behind it
    print(f"run record {path}: {record.get('step', '?')} {end}, exit {code}")
    for reason in reasons:
        print(f"  {reason.get('code', '?')}: {reason.get('detail', '')}")
    return 0 if end == "pass" and code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
