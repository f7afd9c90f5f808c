#!/usr/bin/env python3
"""Mutation table and runs."""

import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.csv"
KNOWN = ROOT / "dv" / "mutants" / "known_survivors.txt"
MAX_WAIVED = 2
# Blocks with their units, top, file list and the variable that holds the simulator command.
# A unit is named by its files: rtl/tmq_<unit>*.sv.
BLOCKS = {
    "engine": {
        "units": ["ingress", "recip", "fairvalue", "inventory", "constraint", "decision", "config"],
        "top": "tmq_top",
        "list": "rtl/tmq.f",
        "simulator": "TMQ_SIM",
    },
    "book": {
        "units": ["book_intake", "book_orders", "book_levels", "book_publish", "book_config"],
        "top": "tmq_book_top",
        "list": "rtl/tmq_book.f",
        "simulator": "TMQ_BOOK_SIM",
    },
    "risk": {
        "units": ["risk_intake", "risk_limits", "risk_state", "risk_output", "risk_config"],
        "top": "tmq_risk_top",
        "list": "rtl/tmq_risk.f",
        "simulator": "TMQ_RISK_SIM",
    },
    "oe": {
        "units": ["oe_orders", "oe_sendq", "oe_tx", "oe_buffers", "oe_rx", "oe_decode", "oe_session",
                  "oe_config"],
        "top": "tmq_oe_top",
        "list": "rtl/tmq_oe.f",
        "simulator": "TMQ_OE_SIM",
    },
}
UNITS = [unit for block in BLOCKS.values() for unit in block["units"]]
UNIT_TEST = "tmq_recip_tb"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]
HEADER = [
    "# Deliberate test bugs: one-line faults for mutation testing. Each one is planted only in a",
    "# copy of the RTL under build/mutants and is never applied to rtl/. Rows are added",
    "# by 'scripts/mutants.py draw'; a row is removed only when its line is gone or it",
    "# does not build. A row follows its line when the line moves: if the old text no longer",
    "# stands at the recorded line but stands exactly once elsewhere in its file, the line number",
    "# is updated ('scripts/mutants.py relocate'). A removed row stays in the table with a note",
    "# that begins 'Removed.' and is never run. A note that begins 'Equivalent.' records an",
    "# equivalence proof; any other note is a waiver with its reason, two at most.",
]

# Faults in the order they are tried, each with its class hint
FAULTS = [
    (" == ", " != ", "control"),
    (" != ", " == ", "control"),
    (" && ", " || ", "control"),
    (" || ", " && ", "control"),
    ("1'b0", "1'b1", "control"),
    ("1'b1", "1'b0", "control"),
    ("!", "", "control"),
    (" < ", " <= ", "data"),
    (" <= ", " < ", "data"),
    (" > ", " >= ", "data"),
    (" >= ", " > ", "data"),
    (" + ", " - ", "data"),
    (" - ", " + ", "data"),
    (" & ", " | ", "data"),
    (" | ", " & ", "data"),
    ("'0", "'1", "data"),
    ("'1", "'0", "data"),
    ("~", "", "data"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|enable|kill|busy|stale|gap|live|owed|pending|refresh|full|empty"
    r"|push|pop|init|seen|commit|guard|flag|fair|pull|free|sent|hold|drop|select"
)
SKIP_START = re.compile(
    r"\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|int|integer|localparam"
    r"|parameter|typedef|import|function|endfunction|task|genvar|for|case|unique|priority"
    r"|default:|end|begin)\b|\s*`"
)
RESET_BRANCH = re.compile(r"if\s*\(\s*!\s*rst_n\w*\s*\)")
ASSERTION = re.compile(r"assert|assume|cover|property|\$|##|\|->|\|=>|disable iff")


def removed(row: dict) -> bool:
    return row["waiver"].startswith("Removed.")


def relocate(rows: list[dict]) -> list[str]:
    """Move each live row to its line, or remove it when the line is gone or ambiguous."""
    messages = []
    for row in rows:
        if removed(row):
            continue
        path = ROOT / row["file"]
        lines = path.read_text(encoding="utf-8").splitlines() if path.exists() else []
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1].strip() == row["old"]:
            continue
        hits = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(hits) == 1:
            messages.append(f"relocate: {row['id']} {row['file']}:{number} moved to line {hits[0]}")
            row["line"] = str(hits[0])
            continue
        reason = "its file is gone" if not path.exists() else (
            "its text is gone" if not hits else f"its text stands {len(hits)} times")
        messages.append(f"relocate: {row['id']} {row['file']}:{number} removed, {reason}")
        row["waiver"] = f"Removed. The line is gone: {reason}."
    return messages


def unit_of(path: Path) -> str | None:
    for unit in UNITS:
        if path.name.startswith(f"tmq_{unit}") and "coeff" not in path.name:
            return unit
    return None


def block_of(unit: str) -> str:
    return next(name for name, block in BLOCKS.items() if unit in block["units"])


def mask(text: str) -> str:
    """Blank out part-selects and strings so that no fault lands in them."""
    text = re.sub(r'"[^"]*"', lambda m: " " * len(m.group()), text)
    return re.sub(r"\[[^\[\]]*:[^\[\]]*\]", lambda m: " " * len(m.group()), text)


def region(code: str) -> tuple[int, int, bool] | None:
    """Return the span of the line that holds an expression, and whether it is a condition."""
    match = re.match(r"\s*(?:end\s+)?(?:else\s+)?if\s*\(", code)
    if match:
        depth = 1
        for index in range(match.end(), len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                return match.end(), index, True
        return match.end(), len(code), True
    if SKIP_START.match(code):
        return None
    match = re.search(r"<=|(?<![=!<>])=(?!=)", code)
    if match:
        return match.end(), len(code), "?" in code[match.end():]
    return None


def candidates(path: Path) -> dict[int, tuple[str, int, int, bool]]:
    """Lines of one file that can take a fault, with their expression spans."""
    result = {}
    in_block_comment = False
    conditional_depth = 0
    depth = 0
    reset_depth = None
    previous = ""
    for number, line in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
        code = line
        if in_block_comment:
            if "*/" not in code:
                continue
            in_block_comment = False
            code = " " * (code.index("*/") + 2) + code[code.index("*/") + 2:]
        if "/*" in code:
            in_block_comment = "*/" not in code[code.index("/*"):]
            code = code[: code.index("/*")]
        code = code.split("//")[0]
        stripped = code.strip()

        # Skip preprocessor guards, which hold assertions and models
        if re.match(r"`if(n)?def", stripped):
            conditional_depth += 1
        elif stripped.startswith("`endif"):
            conditional_depth = max(0, conditional_depth - 1)

        # Skip reset branches, whose faults only move the start state
        in_reset = reset_depth is not None
        if RESET_BRANCH.search(code):
            in_reset = True
            reset_depth = depth
        for keyword in re.findall(r"\b(begin|end)\b", code):
            depth += 1 if keyword == "begin" else -1
            if reset_depth is not None and depth <= reset_depth and keyword == "end":
                reset_depth = None
        if RESET_BRANCH.search(code) and not re.search(r"\bbegin\b", code):
            reset_depth = None

        # Skip the blanket default at the top of a combinational block
        blanket = "always_comb" in previous and re.fullmatch(r"[\w.]+\s*=\s*'[01];", stripped)
        if stripped:
            previous = stripped
        if in_reset or blanket or conditional_depth or not stripped or ASSERTION.search(code):
            continue

        span = region(code)
        if span:
            result[number] = (mask(code), *span)
    return result


def faults_for(masked: str, start: int, end: int) -> list[tuple[int, str, str, str]]:
    found = []
    for old, new, kind in FAULTS:
        if old in ("!", "~"):
            pattern = re.escape(old) + r"(?=[\w(])"
        elif old in ("'0", "'1"):
            pattern = r"(?<![\w'])" + old + r"\b"
        else:
            pattern = re.escape(old)
        match = re.compile(pattern).search(masked, start, end)
        if match:
            found.append((match.start(), old, new, kind))
    return found


def read_table() -> list[dict]:
    if not TABLE.exists():
        return []
    with TABLE.open(encoding="utf-8", newline="") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows))


def write_table(rows: list[dict]) -> None:
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", encoding="utf-8", newline="") as handle:
        handle.write("\n".join(HEADER) + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args: argparse.Namespace) -> int:
    rows = read_table()
    for message in relocate(rows):
        print(message)
    taken = {(row["file"], int(row["line"])) for row in rows if not removed(row)}
    tests = dict(item.split("=", 1) for item in args.test)
    tests.setdefault("recip", UNIT_TEST)
    block = block_of(args.unit) if args.unit else args.block
    units = [args.unit] if args.unit else BLOCKS[block]["units"]

    # Each block holds its own total, half of it in control logic
    live = [row for row in rows if not removed(row) and block_of(row["unit"]) == block]

    # Gather every line of the chosen units and shuffle them once
    files = [
        path for path in sorted((ROOT / "rtl").glob("tmq_*.sv")) if unit_of(path) in units
    ]
    spans = {}
    lines = []
    for path in files:
        relative = path.relative_to(ROOT).as_posix()
        text = [line.strip() for line in path.read_text(encoding="utf-8").splitlines()]

        # Skip a line whose text stands twice, because its row could not follow it
        for number, span in candidates(path).items():
            if text.count(text[number - 1]) == 1:
                spans[(relative, number)] = span
        lines += [f"{relative}:{number}" for number in range(1, len(text) + 1)]
    source = Path(args.build) / "mutants" / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(args.seed).randbytes(1 << 20))
    shuffled = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()
    print(f"draw: {' '.join(units)}: {len(lines)} lines shuffled, {len(spans)} can take a fault")

    # Keep lines with a fault until each class has its half of the live rows
    chooser = random.Random(args.seed)
    want = {"control": args.total // 2, "data": args.total - args.total // 2}
    have = {kind: sum(row["class"] == kind for row in live) for kind in want}
    limit = args.count if args.count is not None else args.total - len(live)
    added = 0
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for entry in shuffled:
        if added >= limit or all(have[kind] >= want[kind] for kind in want):
            break
        file, number = entry.rsplit(":", 1)
        key = (file, int(number))
        if key in taken or key not in spans:
            continue
        masked, start, end, condition = spans[key]
        found = faults_for(masked, start, end)
        if not found:
            continue
        index, old, new, kind = chooser.choice(found)
        if condition or CONTROL_WORDS.search(masked[start:end]):
            kind = "control"
        if have[kind] >= want[kind]:
            continue
        text = (ROOT / file).read_text(encoding="utf-8").splitlines()[key[1] - 1]
        unit = unit_of(ROOT / file)
        rows.append(
            {
                "id": str(next_id),
                "unit": unit,
                "class": kind,
                "file": file,
                "line": number,
                "old": text.strip(),
                "new": (text[:index] + new + text[index + len(old):]).strip(),
                "test": tests.get(unit, ""),
                "waiver": "",
            }
        )
        print(f"draw: {next_id} {unit} {kind} {file}:{number}: '{old.strip()}' -> '{new.strip()}'")
        taken.add(key)
        have[kind] += 1
        added += 1
        next_id += 1
    if added < limit:
        print(f"draw: only {added} of {limit} rows found a line within the class halves")
    write_table(rows)
    live = sum(not removed(row) and block_of(row["unit"]) == block for row in rows)
    print(f"draw: {block}: {live} live rows ({have['control']} control, {have['data']} data), "
          f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


def relocate_command(_args: argparse.Namespace) -> int:
    rows = read_table()
    messages = relocate(rows)
    for message in messages:
        print(message)
    write_table(rows)
    live = sum(not removed(row) for row in rows)
    print(f"relocate: {len(messages)} rows changed, {live} live rows of {len(rows)}")
    return 0


def run_test(test: str, block: str, copy: Path, handle) -> str:
    """Run one test of a block in a copy of the tree and say whether it passed."""
    simulator = BLOCKS[block]["simulator"]
    if not test:
        return "no test"
    if test.endswith("_tb"):
        command = f"make --no-print-directory unit UNIT_TOPS={test}"
    elif not os.environ.get(simulator):
        return f"no simulator ({simulator} unset, run through make)"
    else:
        seed = "1"
        extra = os.environ.get("TMQ_SIM_ARGS", "").format(test=test, seed=seed)
        command = f"{os.environ[simulator]} +TEST={test} +SEED={seed} {extra}"
    start = handle.tell()
    try:
        result = subprocess.run(
            command, shell=True, cwd=copy, stdout=handle, stderr=subprocess.STDOUT,
            timeout=1800, check=False,
        )
    except subprocess.TimeoutExpired:
        return "timeout"
    handle.flush()

    # Scan the log line by line, because a fault that floods it with errors can make it huge
    closed = passed = failed = False
    with open(handle.name, encoding="utf-8", errors="replace") as log:
        log.seek(start)
        for line in log:
            closed |= re.search(r"unit benches [1-9]\d* passed, 0 failed", line) is not None
            passed |= "PASSED" in line
            failed |= "FAILED" in line
    good = closed if test.endswith("_tb") else passed and not failed
    return "passed" if good and result.returncode == 0 else "failed"


def copy_tree(copy: Path) -> None:
    shutil.rmtree(copy, ignore_errors=True)
    for name in ("rtl", "dv", "lint", "tools", "Makefile"):
        if (ROOT / name).is_dir():
            shutil.copytree(ROOT / name, copy / name)
        elif (ROOT / name).exists():
            shutil.copy2(ROOT / name, copy / name)


def run_baseline(block: str, test: str, build: Path) -> str:
    """Run a test on an unchanged copy, which it must pass for its mutants to count."""
    copy = build / "mutants" / f"baseline-{block}-{test or 'none'}"
    copy_tree(copy)
    with (copy / "baseline.log").open("w", encoding="utf-8") as handle:
        return run_test(test, block, copy, handle)


def run_one(row: dict, build: Path) -> str:
    """Plant one fault in a copy of the tree and run its test there."""
    copy = build / "mutants" / row["id"]
    copy_tree(copy)

    # Find the line, which must still read as drawn
    target = copy / row["file"]
    lines = target.read_text(encoding="utf-8").splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return "line gone"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines), encoding="utf-8")

    # Check that the mutant builds, then run the test that should catch it
    block = BLOCKS[block_of(row["unit"])]
    with (copy / "mutant.log").open("w", encoding="utf-8") as handle:
        built = subprocess.run(
            f"slang --quiet --top {block['top']} -f {block['list']} -f rtl/macros.f",
            shell=True, cwd=copy, stdout=handle, stderr=subprocess.STDOUT, check=False,
        )
        if built.returncode:
            return "no build"
        outcome = run_test(row["test"], block_of(row["unit"]), copy, handle)

    # Drop the copy's simulator cache and bench logs, which only repeat mutant.log
    shutil.rmtree(copy / "build", ignore_errors=True)
    # A wall-clock time-out is no kill; the testbench's own cycle watchdog fails the test instead
    return {"failed": "killed", "passed": "survived"}.get(outcome, outcome)


def run(args: argparse.Namespace) -> int:
    rows = read_table()
    for message in relocate(rows):
        print(message)
    rows = [row for row in rows if not removed(row)]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    # Try other tests on the chosen rows without changing the table
    if args.test:
        rows = [dict(row, test=test, waiver="") for row in rows for test in args.test]
        for row in rows:
            row["id"] = f"{row['id']}-{row['test']}"
    if not rows:
        print("mutants: no rows to run")
        print("0 passed, 1 failed")
        return 1
    # Survivors still waiting for a test, listed with a reason each
    known = set()
    if KNOWN.exists():
        for line in KNOWN.read_text(encoding="utf-8").splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    print(f"mutants: {len(rows)} rows, {args.jobs} at a time", flush=True)
    passed = failed = waived = 0
    build = Path(args.build).resolve()
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Run each test once on the unchanged RTL
        tests = sorted({(block_of(row["unit"]), row["test"]) for row in rows})
        baseline = dict(zip(tests, pool.map(lambda key: run_baseline(*key, build), tests)))
        for (block, test), outcome in baseline.items():
            print(f"baseline {block} {test or '(none)'}: {outcome}", flush=True)

        # Plant each fault whose test passes unchanged
        good_rows = [row for row in rows
                     if baseline[(block_of(row["unit"]), row["test"])] == "passed"]
        for row in rows:
            if row not in good_rows:
                failed += 1
                print(f"mutant {row['id']} {row['unit']}: its test does not pass unchanged", flush=True)
        outcomes = {pool.submit(run_one, row, build): row for row in good_rows}
        for future in as_completed(outcomes):
            row = outcomes[future]
            outcome = future.result()
            # A note that begins "Equivalent." records a proof; any other note is a waiver
            settled = outcome == "survived" and bool(row["waiver"])
            equivalent = settled and row["waiver"].startswith("Equivalent.")
            waived += settled and not equivalent
            known_survivor = outcome == "survived" and row["id"] in known
            good = outcome.startswith("killed") or settled
            passed += good
            failed += not good and not known_survivor
            note = f" ({row['waiver']})" if settled else ""
            note += " (known survivor, not counted)" if known_survivor else ""
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}: {outcome}{note}", flush=True)
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} waived rows, more than the {MAX_WAIVED} allowed")
        failed += waived - MAX_WAIVED
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def netlist(copy: Path, module: str, file_list: str, log) -> str:
    """Write the optimized netlist of one module of a tree, macros as black boxes."""
    sources = [line.strip() for line in (copy / file_list).read_text().splitlines()
               if line.strip() and not line.startswith("//")]
    macros = [line.strip() for line in (copy / "rtl" / "macros.f").read_text().splitlines()
              if line.strip() and not line.startswith("//")]
    boxes = " ".join(f"--blackboxed-module {Path(macro).stem}" for macro in macros)
    script = (
        f"read_slang -D SYNTHESIS --ignore-assertions {boxes} --top {module} "
        f"{' '.join(sources + macros)}; prep -top {module}; opt -full; opt_clean -purge; "
        f"rename -enumerate; write_verilog -noattr netlist.v"
    )
    subprocess.run(["yosys", "-q", "-p", script], cwd=copy, stdout=log,
                   stderr=subprocess.STDOUT, check=True)
    return (copy / "netlist.v").read_text(encoding="utf-8")


def same_netlist(args: argparse.Namespace) -> int:
    """Show that a row's fault leaves the optimized netlist of its module unchanged."""
    rows = read_table()
    relocate(rows)
    build = Path(args.build).resolve()
    status = 0
    for row in [row for row in rows if row["id"] in args.ids]:
        module = Path(row["file"]).stem
        original = build / "mutants" / f"netlist-{row['id']}-original"
        changed = build / "mutants" / f"netlist-{row['id']}-changed"
        copy_tree(original)
        copy_tree(changed)
        target = changed / row["file"]
        lines = target.read_text(encoding="utf-8").splitlines(keepends=True)
        number = int(row["line"])
        indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        target.write_text("".join(lines), encoding="utf-8")
        print(f"netlist: {row['id']} {module}: synthesizing both versions", flush=True)
        file_list = BLOCKS[block_of(row["unit"])]["list"]
        with (changed / "netlist.log").open("w", encoding="utf-8") as log:
            same = (netlist(original, module, file_list, log)
                    == netlist(changed, module, file_list, log))
        print(f"netlist: {row['id']} {module}: {'identical' if same else 'different'}")
        status |= not same
    return status


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build"))
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the table")
    draw_parser.add_argument("--total", type=int, default=30, help="live rows the table holds")
    draw_parser.add_argument("--count", type=int, help="rows to add (default: up to the total)")
    draw_parser.add_argument("--block", choices=sorted(BLOCKS), default="engine",
                             help="draw from this block's units")
    draw_parser.add_argument("--unit", choices=UNITS, help="draw only from this unit's lines")
    draw_parser.add_argument("--seed", type=int, default=575)
    draw_parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST")
    commands.add_parser("relocate", help="follow moved lines and remove rows whose line is gone")
    netlist_parser = commands.add_parser("netlist", help="compare a row's module netlists")
    netlist_parser.add_argument("ids", nargs="+")
    run_parser = commands.add_parser("run", help="run mutants against their tests")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--test", action="append", default=[],
                            help="run the rows against this test instead of their own")
    run_parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    handlers = {"draw": draw, "relocate": relocate_command, "run": run, "netlist": same_netlist}
    return handlers[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
