#!/usr/bin/env python3
"""Run the unit and top-level tests in parallel and summarize the results."""

import argparse
import collections
import glob
import os
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

TEST_LISTS = ["dv/tests/testlist.txt", "dv/tests/testlist_perf.txt"]
ALL_LISTS = "dv/tests/testlist*.txt"
KNOWN_ISSUES = "dv/tests/known_issues.txt"
SECONDS = "scripts/test_seconds.tsv"
TOP_LISTS = ["rtl/jl.f", "rtl/jl_sva.f", "dv/tb/tb.f"]
UNIT_PASS = "PASS"
UNIT_SEED = "-"
RANDOM_START_DEFINE = "+define+JL_TB_RANDOM_START"
TOP_PASS = "TEST PASSED"


RUNNING = set()


def stop(signum, _frame):
    """Take the simulations down with the runner."""
    for process in list(RUNNING):
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


class Test:
    def __init__(self, name, key, command, log, pass_text, build):
        self.name = name
        self.key = key
        self.command = command
        self.log = log
        self.pass_text = pass_text
        self.build = build
        self.result = None
        self.seconds = 0.0


def read_lines(path):
    """Yield (line number, fields) for every line that is not blank or a comment."""
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if text:
                yield number, text.split()


def collect(args, errors):
    tests = []

    # unit tests
    for folder in [] if args.no_unit else sorted(glob.glob("dv/unit/*/")):
        unit = os.path.basename(os.path.normpath(folder))
        files = os.path.join(folder, "files.f")
        if not os.path.isfile(files):
            errors.append(f"{folder}: no files.f")
            continue
        command = args.unit_cmd.format(files=files)
        log = os.path.join(args.out, f"unit_{unit}.log")
        name = f"unit/{unit}"
        tests.append(Test(name, (name, UNIT_SEED), command, log, UNIT_PASS, files))

    # top-level tests
    for path in TOP_LISTS:
        if not os.path.isfile(path):
            errors.append(f"{path}: missing")
    for path in args.lists:
        if not os.path.isfile(path):
            errors.append(f"{path}: missing")
            continue
        count = 0
        for number, fields in read_lines(path):
            if len(fields) < 2 or not fields[1].isdigit():
                errors.append(f"{path}:{number}: expected 'name seed plusargs...'")
                continue
            name, seed, plusargs = fields[0], fields[1], fields[2:]
            if "random-start" in plusargs:
                plusargs = [p for p in plusargs if p != "random-start"]
                plusargs.append(RANDOM_START_DEFINE)
                plusargs += shlex.split(args.random_start.format(seed=seed))
            command = args.top_cmd.format(
                test=name, seed=seed, plusargs=" ".join(shlex.quote(p) for p in plusargs)
            )
            log = os.path.join(args.out, f"{name}.{seed}.log")
            build = " ".join(sorted(p for p in plusargs if p.startswith(("+define+", "-"))))
            test = Test(f"{name} seed={seed}", (name, seed), command, log, TOP_PASS, f"top {build}")
            tests.append(test)
            count += 1
        if count == 0:
            errors.append(f"{path}: no tests")
    return tests


def all_lines(lists):
    """(name, seed) of every unit testbench and every line of every test list."""
    lines = set()
    for folder in glob.glob("dv/unit/*/"):
        lines.add((f"unit/{os.path.basename(os.path.normpath(folder))}", UNIT_SEED))
    for path in set(glob.glob(ALL_LISTS)) | set(lists):
        if os.path.isfile(path):
            for _, fields in read_lines(path):
                lines.add(tuple(fields[:2]))
    return lines


def read_known_issues(lists, errors):
    """Map (name, seed) to the reason, for every entry that names a test line."""
    known = {}
    if not os.path.isfile(KNOWN_ISSUES):
        return known
    lines = all_lines(lists)
    for number, fields in read_lines(KNOWN_ISSUES):
        where = f"{KNOWN_ISSUES}:{number}"
        if len(fields) < 3:
            errors.append(f"{where}: expected 'name seed reason...'")
            continue
        key = (fields[0], fields[1])
        if key not in lines:
            errors.append(f"{where}: no test line {fields[0]} with seed {fields[1]}")
        elif key in known:
            errors.append(f"{where}: {fields[0]} with seed {fields[1]} is listed twice")
        else:
            known[key] = " ".join(fields[2:])
    return known


def read_seconds(path):
    """Map (name, seed) to the seconds of an earlier run, for the order only."""
    seconds = {}
    if path and os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 3:
                    seconds[(fields[0], fields[1])] = float(fields[2])
    return seconds


LOG_HEAD = 64 << 20
LOG_TAIL = 1 << 20


def copy_capped(source, log):
    """Copy a run's output to its log, keeping the first LOG_HEAD and the last
    LOG_TAIL bytes. A fault can make a checker fail in every cycle, and the
    whole output of such a run fills the disk."""
    written = 0
    dropped = 0
    tail = collections.deque()
    kept = 0
    while True:
        chunk = os.read(source, 1 << 16)
        if not chunk:
            break
        if written < LOG_HEAD:
            part = chunk[: LOG_HEAD - written]
            log.write(part)
            written += len(part)
            chunk = chunk[len(part) :]
        if chunk:
            tail.append(chunk)
            kept += len(chunk)
            while kept - len(tail[0]) >= LOG_TAIL:
                kept -= len(tail[0])
                dropped += len(tail.popleft())
    if dropped:
        log.write(f"\n[{dropped} bytes of output left out]\n".encode())
    for chunk in tail:
        log.write(chunk)


def start_capped(command, log, cwd=None):
    """Start a command whose output goes to the open log through copy_capped."""
    reader, writer = os.pipe()
    process = subprocess.Popen(
        shlex.split(command),
        cwd=cwd,
        stdout=writer,
        stderr=subprocess.STDOUT,
        stdin=subprocess.DEVNULL,
        start_new_session=True,
    )
    os.close(writer)

    def drain():
        copy_capped(reader, log)
        os.close(reader)

    copier = threading.Thread(target=drain)
    copier.start()
    return process, copier


def run(test, timeout):
    start = time.monotonic()
    with open(test.log, "wb") as log:
        log.write(f"# {test.command}\n".encode())
        log.flush()
        process, copier = start_capped(test.command, log)
        RUNNING.add(process)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
        RUNNING.discard(process)
        copier.join()
    test.seconds = time.monotonic() - start
    if code is None:
        test.result = "TIMEOUT"
        return
    with open(test.log, errors="replace") as log:
        text = log.read()
    passed = code == 0 and test.pass_text in text
    test.result = "PASS" if passed else f"FAIL(exit {code})" if code else "FAIL"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=float, required=True, help="seconds per test")
    parser.add_argument("--unit-cmd", required=True, help="command with {files}")
    parser.add_argument("--top-cmd", required=True, help="command with {test}, {seed}, {plusargs}")
    parser.add_argument("--lists", nargs="+", default=TEST_LISTS, help="top-level test lists")
    parser.add_argument("--no-unit", action="store_true", help="leave out the unit tests")
    parser.add_argument("--random-start", default="", help="options for a random start state, with {seed}")
    parser.add_argument("--seconds", default=SECONDS,
                        help="run times of an earlier run (name, seed, seconds), longest started first")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    errors = []
    tests = collect(args, errors)
    known = read_known_issues(args.lists, errors)
    for problem in errors:
        print(f"ERROR {problem}")

    lock = threading.Lock()
    output = []

    def finish(test):
        status = test.result
        if test.key in known and status != "PASS":
            status = "KNOWN"
        line = f"{status:<14} {test.name:<40} {test.seconds:7.1f}s  {test.log}"
        if status == "KNOWN":
            line += f"  ({known[test.key]})"
        with lock:
            print(line, flush=True)
            output.append((test, status))

    # Longest first, so that no long test starts near the end. A test missing
    # from the table of earlier run times goes first of all. A top-level
    # build takes a few seconds and leaves nothing in the simulator cache, so
    # tests of one build start side by side.
    expected = read_seconds(args.seconds)
    tests.sort(key=lambda test: -expected.get(test.key, float("inf")))

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:

        def task(test):
            try:
                run(test, args.timeout)
            except OSError as error:
                test.result = "FAIL"
                with open(test.log, "a") as log:
                    log.write(f"{error}\n")
            finish(test)

        for future in [pool.submit(task, test) for test in tests]:
            future.result()

    with open(os.path.join(args.out, "seconds.tsv"), "w") as handle:
        for test, _ in sorted(output, key=lambda item: -item[0].seconds):
            handle.write(f"{test.key[0]}\t{test.key[1]}\t{test.seconds:.0f}\n")

    passed = sum(1 for _, status in output if status == "PASS")
    known_failed = sum(1 for _, status in output if status == "KNOWN")
    failed = len(output) - passed - known_failed
    now_passing = [t.name for t, s in output if s == "PASS" and t.key in known]
    for name in now_passing:
        print(f"note: {name} passes but is listed as a known issue")
    if known_failed:
        print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed + len(errors)} failed")
    if failed or errors or not output:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
