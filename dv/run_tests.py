#!/usr/bin/env python3
"""Top-level test runner."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

ENVIRONMENT = """\
The simulator commands come from the environment, as the Makefile sets them.
In each, {test} and {seed} are replaced per run.

  TMQ_SIM              command that runs the testbench top, from the repository root
  TMQ_SIM_ARGS         words added to every run
  TMQ_SIM_RANDOM_ARGS  words added to runs marked random_init (random start state)
  TMQ_SIM_X_ARGS       words added to runs marked with the option x (upper-cased
                       here), such as TMQ_SIM_SMALL_ARGS for small; an option
                       whose variable is not set fails its run
  TMQ_SIM_COMPILE      run once before the tests (optional)
  TMQ_SIM_JOBS         parallel runs (default: the number of cores)
  TMQ_SIM_TIMEOUT      seconds per test (default 900)
  TMQ_TEST_DIR         where logs go (default build/test/top)

Every run gets +TEST=name +SEED=n.
"""

RESULT = re.compile(r"^TEST (\S+) (PASSED|FAILED \((\d+) errors\))\s*$")


def read_list(path):
    """Return (name, seed, options) for every test line."""
    tests = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2 or not words[1].isdigit():
                sys.exit(f"{path}:{number}: expected 'name seed [options]'")
            tests.append((words[0], int(words[1]), words[2:]))
    return tests


BUILDS = ("sim", "coverage")


def read_known(path, build):
    """Return {name or name:seed: reason} for the lines that name this build."""
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3 or words[1] not in BUILDS:
                raise ValueError(f"{path}:{number}: expected 'name[:seed] build reason' "
                                 f"with build one of {', '.join(BUILDS)}")
            if words[1] == build:
                known[words[0]] = words[2]
    return known


def fill(template, **values):
    for key, value in values.items():
        template = template.replace("{" + key + "}", str(value))
    return template


def option_variable(option):
    """Return the environment variable that holds the words of a test option."""
    if option == "random_init":
        return "TMQ_SIM_RANDOM_ARGS"
    return f"TMQ_SIM_{option.upper()}_ARGS"


def run_one(name, seed, options, log_dir, timeout):
    """Run one test and return (status, detail, seconds)."""
    words = [os.environ["TMQ_SIM"], os.environ.get("TMQ_SIM_ARGS", "")]

    # Refuse an option that the environment gives no words for, rather than run without it
    for option in options:
        variable = option_variable(option)
        if variable not in os.environ:
            return "FAIL", f"option {option} needs {variable}, which is not set", 0.0
        words.append(os.environ[variable])
    words.append(f"+TEST={name} +SEED={seed}")
    command = fill(" ".join(words), test=name, seed=seed)
    log_path = os.path.join(log_dir, f"{name}_{seed}.log")
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        # Run in a process group of its own, so a timeout ends the simulator and not only the shell
        process = subprocess.Popen(command, shell=True, cwd=ROOT, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "FAIL", f"timed out after {timeout} s, see {log_path}", time.monotonic() - start
    seconds = time.monotonic() - start

    result = None
    with open(log_path, encoding="utf-8", errors="replace") as log:
        for line in log:
            match = RESULT.match(line.strip())
            if match and match.group(1) == name:
                result = match
    if result is None:
        return "FAIL", f"no result line (exit {code}), see {log_path}", seconds
    if result.group(2) != "PASSED":
        return "FAIL", f"{result.group(3)} errors, see {log_path}", seconds
    if code != 0:
        return "FAIL", f"passed but exited {code}, see {log_path}", seconds
    return "PASS", "", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__, epilog=ENVIRONMENT,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("names", nargs="*", help="run only these tests")
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_failures.txt"))
    parser.add_argument("--build", choices=BUILDS, default="sim",
                        help="build being run: only known failures listed for it are excused")
    parser.add_argument("-j", "--jobs", type=int,
                        default=int(os.environ.get("TMQ_SIM_JOBS", os.cpu_count() or 1)))
    args = parser.parse_args()

    if not os.environ.get("TMQ_SIM"):
        print("TMQ_SIM is not set: the simulator command comes from the Makefile")
        print("0 passed, 1 failed")
        return 1

    tests = read_list(args.list)
    if args.names:
        tests = [test for test in tests if test[0] in args.names]
    if not tests:
        print("no test selected")
        print("0 passed, 1 failed")
        return 1
    try:
        known = read_known(args.known, args.build)
    except ValueError as error:
        print(error)
        print(f"0 passed, {len(tests)} failed")
        return 1
    log_dir = os.path.abspath(os.environ.get("TMQ_TEST_DIR",
                                             os.path.join(ROOT, "build", "test", "top")))
    os.makedirs(log_dir, exist_ok=True)
    timeout = int(os.environ.get("TMQ_SIM_TIMEOUT", "900"))

    # Compile once
    compile_command = os.environ.get("TMQ_SIM_COMPILE", "")
    if compile_command.strip():
        print(f"compiling: {compile_command}", flush=True)
        compile_log = os.path.join(log_dir, "compile.log")
        with open(compile_log, "w", encoding="utf-8") as log:
            process = subprocess.run(compile_command, shell=True, cwd=ROOT, stdout=log,
                                     stderr=subprocess.STDOUT, check=False)
        if process.returncode != 0:
            print(f"compile failed (exit {process.returncode}), see {compile_log}")
            print(f"0 passed, {len(tests)} failed")
            return 1

    print(f"running {len(tests)} tests, {args.jobs} at a time", flush=True)
    counts = {"passed": 0, "failed": 0, "known": 0}

    def report(name, seed, result):
        status, detail, seconds = result
        reason = known.get(f"{name}:{seed}", known.get(name))
        if status == "PASS":
            counts["passed"] += 1
            note = "  (listed as known failing, now passes)" if reason is not None else ""
            print(f"PASS  {name} seed {seed}  {seconds:.0f} s{note}", flush=True)
        elif reason is not None:
            counts["failed"] += 1
            counts["known"] += 1
            print(f"KNOWN {name} seed {seed}  {seconds:.0f} s  {detail}  [{reason}]", flush=True)
        else:
            counts["failed"] += 1
            print(f"FAIL  {name} seed {seed}  {seconds:.0f} s  {detail}", flush=True)

    # The first run of each set of options alone fills the simulator's cache when there is no
    # compile step, because options such as small build a different testbench
    remaining = list(tests)
    if not compile_command.strip():
        seen = set()
        for test in list(remaining):
            key = tuple(sorted(test[2]))
            if key in seen:
                continue
            seen.add(key)
            remaining.remove(test)
            name, seed, options = test
            report(name, seed, run_one(name, seed, options, log_dir, timeout))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_one, name, seed, options, log_dir, timeout): (name, seed)
                   for name, seed, options in remaining}
        for future in concurrent.futures.as_completed(futures):
            name, seed = futures[future]
            report(name, seed, future.result())

    passed, failed, known_failed = counts["passed"], counts["failed"], counts["known"]
    if known_failed:
        print(f"{known_failed} of the failures are known and listed in {args.known} "
              f"for the {args.build} build")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == known_failed else 1


if __name__ == "__main__":
    sys.exit(main())
