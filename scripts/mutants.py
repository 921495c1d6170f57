#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, check that each row's old text is
on its line, or run each row against its test."""

import argparse
import collections
import glob
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = "dv/mutants/mutants.tsv"
HEADER = (
    "# Deliberate test bugs: each row is a one-line fault that is applied to a copy\n"
    "# of rtl/ and must make the named test fail. rtl/ itself never holds them.\n"
    "# A fault that no test can see names its proof of equivalence (formal/<id>,\n"
    "# formal/mutants/miters.tsv) instead, or is waived with the reason in its note.\n"
    "# Rows are only added by scripts/mutants.py draw. A row leaves only when its\n"
    "# line is gone or its fault does not build, and goes to the notes at the end\n"
    "# with the reason. Its id and line are never drawn again.\n"
)
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "note"]
LEFT_HEADER = "# Rows that left the table: id, file, line, class, old text and reason\n"
LEFT = "# left"
LEFT_COLUMNS = ["id", "file", "line", "class", "old", "reason"]
TABLE_SIZE = 30
NO_TEST = "-"
WAIVED = "waived"
MAX_WAIVED = 2
PROOF = "formal/"
PROOF_PASS = "PROVED"
SHARED = {
    "jl_fifo",
    "jl_skid",
    "jl_ram_sp",
    "jl_ram_tiles",
    "jl_h3",
    "jl_secded_enc",
    "jl_secded_dec",
    "jl_rst_sync",
    "jl_top",
}
SEED = b"juneau-lpm mutants"
TEST_LISTS = ["dv/tests/testlist.txt", "dv/tests/testlist_perf.txt"]
UNIT_PASS = "PASS"
TOP_PASS = "TEST PASSED"
SECONDS = "scripts/test_seconds.tsv"

CONTROL_NAMES = re.compile(
    r"valid|ready|req|ack|done|state|cnt|count|credit|ptr|full|empty|busy|hold|"
    r"grant|sel|_en\b|enable|_we\b|stall|pend|fence|kick|head|tail|start|last|err"
)
SKIP_LINE = re.compile(
    r"^\s*(input|output|inout|parameter|localparam|module|endmodule|genvar|integer|"
    r"`|always|initial|function|endfunction|task|endtask|generate|endgenerate|for\s*\(|"
    r"begin|end\b|endcase|default\s*:?\s*$)"
    r"|\$(display|error|fatal|warning|info|finish)|\bassert\b|\bcover\b|\brst_n\b"
)
DECLARATION = re.compile(r"^\s*(wire|reg)\b[^=]*;\s*$")


# mutation operators

def outside_brackets(code, position):
    """False inside an index, a part select or a replication count."""
    opened = []
    for index, char in enumerate(code[:position]):
        if char in "([{":
            opened.append((char, index))
        elif char in ")]}" and opened:
            opened.pop()
    for char, index in opened:
        if char == "[":
            return False
        if char == "(" and code[:index].rstrip().endswith("{"):
            return False
    return True


def replace_first(pattern, replacement):
    def operator(code):
        for match in re.finditer(pattern, code):
            if outside_brackets(code, match.start()):
                return code[: match.start()] + match.expand(replacement) + code[match.end() :]
        return None

    return operator


def flip_constant(code):
    for match in re.finditer(r"(\d+)'([bBdDhH])([0-9a-fA-F_]+)", code):
        if not outside_brackets(code, match.start()):
            continue
        base = match.group(2).lower()
        digits = match.group(3).replace("_", "")
        value = int(digits, {"b": 2, "d": 10, "h": 16}[base]) ^ 1
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return code[: match.start()] + f"{match.group(1)}'{base}{text}" + code[match.end() :]
    return None


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for position in range(match.end() - 1, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                inner = code[match.end() : position]
                return code[: match.end()] + f"!({inner})" + code[position:]
    return None


TERM = r"!?~?[A-Za-z_]\w*(?:\[[^\]]*\])?"
OPERATORS = [
    ("eq_to_ne", replace_first(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne_to_eq", replace_first(r"!=(?!=)", "==")),
    ("and_to_or", replace_first(r"&&", "||")),
    ("or_to_and", replace_first(r"\|\|", "&&")),
    ("lt_to_le", replace_first(r"(?<=\s)<(?=\s)", "<=")),
    ("gt_to_ge", replace_first(r"(?<=\s)>(?=\s)", ">=")),
    ("ge_to_gt", replace_first(r"(?<=\s)>=(?=\s)", ">")),
    ("plus_one_to_minus", replace_first(r"(?<=\s)\+(\s+(?:\d*'[dD])?1)\b(?!')", r"-\1")),
    ("minus_one_to_plus", replace_first(r"(?<=\s)-(\s+(?:\d*'[dD])?1)\b(?!')", r"+\1")),
    ("add_to_sub", replace_first(r"(?<=\s)\+(?=\s)", "-")),
    ("xor_to_or", replace_first(r"(?<=\s)\^(?=\s)", "|")),
    ("flip_constant", flip_constant),
    ("invert_condition", invert_condition),
    ("drop_term", replace_first(r"\s*(?:&&|\|\|)\s*" + TERM + r"(?=\s*(?:[);,]|&&|\|\|))", "")),
]


def split_comment(text):
    position = text.find("//")
    if position < 0:
        return text, ""
    return text[:position], text[position:]


def normalize(text):
    return " ".join(text.split())


def classify(code):
    if re.search(r"\bif\s*\(|\bcase\s*\(|==|!=|&&|\|\||(?<=\s)[<>]=?(?=\s)", code):
        return "control"
    target = code.split("<=")[0] if "<=" in code else code.split("=")[0]
    if CONTROL_NAMES.search(target):
        return "control"
    return "datapath"


# table

def read_table(path):
    """The live rows and the notes of the rows that left."""
    rows = []
    left = []
    if not os.path.isfile(path):
        return rows, left
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith(LEFT + "\t"):
                fields = line.split("\t")[1:]
                if len(fields) != len(LEFT_COLUMNS):
                    sys.exit(f"{path}:{number}: expected {len(LEFT_COLUMNS)} fields after '{LEFT}'")
                left.append(dict(zip(LEFT_COLUMNS, fields)))
                continue
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{path}:{number}: expected {len(COLUMNS)} columns")
            rows.append(dict(zip(COLUMNS, fields)))
    ids = [row["id"] for row in rows + left]
    repeated = sorted({name for name in ids if ids.count(name) > 1})
    if repeated:
        sys.exit(f"{path}: ids used twice: {' '.join(repeated)}")
    return rows, left


def write_table(path, rows, left):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
        if left:
            handle.write("\n" + LEFT_HEADER)
            for note in left:
                handle.write("\t".join([LEFT] + [str(note[column]) for column in LEFT_COLUMNS]) + "\n")


def leave_note(row, reason):
    note = {column: row[column] for column in LEFT_COLUMNS if column in row}
    note["reason"] = " ".join(reason.split())
    return note


def id_number(name):
    return int(name[1:])


# draw

def unit_files():
    files = []
    for path in sorted(glob.glob("rtl/jl_*.v")):
        module = os.path.basename(path)[:-2]
        if module not in SHARED:
            files.append(path)
    return files


def unit_of(path):
    parts = os.path.basename(path)[:-2].split("_")
    return "_".join(parts[:2])


def candidates():
    """Every unit line that at least one operator can change."""
    found = {}
    for path in unit_files():
        in_block_comment = False
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n").replace("\t", " ")
                if in_block_comment:
                    if "*/" in text:
                        in_block_comment = False
                    continue
                if "/*" in text and "*/" not in text:
                    in_block_comment = True
                    continue
                code, _ = split_comment(text)
                if not code.strip() or SKIP_LINE.search(code) or DECLARATION.search(code):
                    continue
                applicable = [name for name, operator in OPERATORS if operator(code)]
                if applicable:
                    found[f"{path}:{number}"] = (path, number, text, code, applicable)
    return found


def random_source(path):
    with open(path, "wb") as handle:
        for counter in range(1 << 14):
            handle.write(hashlib.sha256(SEED + counter.to_bytes(4, "big")).digest())


def draw(args):
    rows, left = read_table(args.table)
    taken = {(row["file"], normalize(row["old"])) for row in rows + left}
    found = candidates()
    if not found:
        sys.exit("no candidate lines in the unit files")

    os.makedirs(args.out, exist_ok=True)
    source = os.path.join(args.out, "random_source")
    random_source(source)
    shuffled = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(sorted(found)) + "\n",
        capture_output=True,
        text=True,
        check=True,
    ).stdout.split()

    # by default the table is filled to its size, half of it in control logic
    live = {kind: sum(1 for row in rows if row["class"] == kind) for kind in ("control", "datapath")}
    wanted = {
        "control": args.control if args.control is not None else max(0, TABLE_SIZE // 2 - live["control"]),
        "datapath": args.datapath if args.datapath is not None else max(0, TABLE_SIZE // 2 - live["datapath"]),
    }
    if not any(wanted.values()):
        print(f"{args.table} holds {len(rows)} rows, {live['control']} in control logic; nothing drawn")
        return 0
    used = {name: 0 for name, _ in OPERATORS}
    order = [name for name, _ in OPERATORS]
    operators = dict(OPERATORS)
    next_id = 1 + max((id_number(row["id"]) for row in rows + left), default=0)
    added = 0
    for key in shuffled:
        path, number, text, code, applicable = found[key]
        if (path, normalize(text)) in taken:
            continue
        kind = classify(code)
        if wanted[kind] == 0:
            continue
        name = min(applicable, key=lambda op: (used[op], order.index(op)))
        used[name] += 1
        _, comment = split_comment(text)
        new = operators[name](code) + comment
        rows.append(
            {
                "id": f"M{next_id:03d}",
                "unit": unit_of(path),
                "file": path,
                "line": number,
                "class": kind,
                "old": text.strip(),
                "new": new.strip(),
                "test": NO_TEST,
                "note": "-",
            }
        )
        taken.add((path, normalize(text)))
        wanted[kind] -= 1
        next_id += 1
        added += 1
        if not any(wanted.values()):
            break
    write_table(args.table, rows, left)
    print(f"{added} rows added to {args.table}")
    if any(wanted.values()):
        print(f"short of lines: {wanted}")
        return 1
    return 0


# line check

def place(row):
    """Where the row's old text is now: ('ok'|'moved'|'gone'|'ambiguous', line)."""
    if not os.path.isfile(row["file"]):
        return "gone", None
    with open(row["file"]) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    old = normalize(row["old"])
    if 0 < number <= len(lines) and normalize(lines[number - 1]) == old:
        return "ok", number
    matches = [index + 1 for index, text in enumerate(lines) if normalize(text) == old]
    if not matches:
        return "gone", None
    if len(matches) > 1:
        # lines that differ only in spacing, such as an aligned reset value
        exact = [number for number in matches if lines[number - 1].strip() == row["old"].strip()]
        if len(exact) != 1:
            return "ambiguous", matches
        matches = exact
    return "moved", matches[0]


def check(args):
    rows, left = read_table(args.table)
    kept = []
    problems = 0
    changed = False
    for row in rows:
        state, where = place(row)
        label = f"{row['id']} {row['file']}:{row['line']}"
        if state == "moved" and args.fix_lines:
            print(f"{label}: moved to line {where}, fixed")
            row["line"] = where
            changed = True
        elif state == "moved":
            print(f"{label}: old text is at line {where}")
            problems += 1
        elif state == "gone" and args.drop_gone:
            print(f"{label}: old text gone, row left the table ({row['class']})")
            reason = f"old text gone from {row['file']}"
            if not os.path.isfile(row["file"]):
                reason = f"{row['file']} removed"
            if args.reason:
                reason += f" ({args.reason})"
            left.append(leave_note(row, reason))
            changed = True
            continue
        elif state == "gone":
            print(f"{label}: old text gone")
            problems += 1
        elif state == "ambiguous":
            print(f"{label}: old text not on its line, found at lines {', '.join(map(str, where))}")
            problems += 1
        kept.append(row)
    if changed:
        write_table(args.table, kept, left)
    control = sum(1 for row in kept if row["class"] == "control")
    print(f"{len(kept)} rows, {control} in control logic, {problems} not on their line")
    return 1 if problems else 0


def leave(args):
    """Move rows to the notes with the reason, for a fault that does not build."""
    rows, left = read_table(args.table)
    unknown = sorted(set(args.ids) - {row["id"] for row in rows})
    if unknown:
        sys.exit(f"not in the table: {' '.join(unknown)}")
    kept = []
    for row in rows:
        if row["id"] in args.ids:
            left.append(leave_note(row, args.reason))
            print(f"{row['id']} {row['file']}:{row['line']}: left the table")
        else:
            kept.append(row)
    write_table(args.table, kept, left)
    return 0


# run

def find_test(name, args):
    if name.startswith(PROOF):
        mutant = name[len(PROOF) :]
        command = (
            f"{shlex.quote(sys.executable)} formal/mutants/prove.py {mutant} "
            f"--gold {shlex.quote(os.path.abspath('rtl'))} --gate rtl --work proof "
            f"--timeout {args.timeout:.0f}"
        )
        return command, None, PROOF_PASS
    unit = name[len("unit/") :] if name.startswith("unit/") else name
    files = f"dv/unit/{unit}/files.f"
    if os.path.isfile(files):
        return (
            args.unit_cmd.format(files=files),
            args.unit_build_cmd.format(files=files),
            UNIT_PASS,
        )
    for path in TEST_LISTS:
        if not os.path.isfile(path):
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) >= 2 and fields[0] == name:
                    plusargs = " ".join(shlex.quote(p) for p in fields[2:])
                    command = args.top_cmd.format(test=name, seed=fields[1], plusargs=plusargs)
                    return command, args.top_build_cmd, TOP_PASS
    return None


RUNNING = set()


def stop(signum, _frame):
    """Take the simulations and proofs down with the runner."""
    for process in list(RUNNING):
        try:
            os.killpg(process.pid, signal.SIGTERM)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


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


def execute(command, folder, log_path, timeout):
    """Exit code of the command, or None when it ran out of time."""
    with open(log_path, "wb") as log:
        log.write(f"# {command}\n".encode())
        log.flush()
        process, copier = start_capped(command, log, cwd=folder)
        RUNNING.add(process)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
        finally:
            RUNNING.discard(process)
            copier.join()


def passed(code, log_path, pass_text):
    with open(log_path, errors="replace") as log:
        return code == 0 and pass_text in log.read()


def apply(row, folder):
    """Put the row's fault into the copy; returns a problem or None."""
    path = os.path.join(folder, row["file"])
    if not os.path.isfile(path):
        return f"{row['file']} is gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if not (0 < number <= len(lines) and normalize(lines[number - 1]) == normalize(row["old"])):
        return f"old text not at {row['file']}:{number}"
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def run_row(row, args):
    started = time.monotonic()
    folder = os.path.join(args.out, row["id"])
    log_path = os.path.join(folder, "test.log")
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)

    if row["test"] == WAIVED:
        return "waived", row["note"], started
    test = find_test(row["test"], args) if row["test"] not in (NO_TEST, WAIVED) else None
    if row["test"] == NO_TEST:
        return "no-test", "no test named", started
    if test is None:
        return "no-test", f"unknown test {row['test']}", started
    proof = row["test"].startswith(PROOF)

    shutil.copytree("rtl", os.path.join(folder, "rtl"))
    for name in os.listdir("."):
        if name not in ("rtl", "build", ".git") and not name.startswith("."):
            os.symlink(os.path.abspath(name), os.path.join(folder, name))
    problem = apply(row, folder)
    if problem:
        return "not-applied", problem, started

    command, build_command, pass_text = test
    if proof:
        # the proof has its own time limit, so the run gets a minute more
        code = execute(command, folder, log_path, args.timeout + 60)
        if code is None:
            return "timeout", log_path, started
        if passed(code, log_path, pass_text):
            return "proved", log_path, started
        return "not-proved", log_path, started
    code = execute(build_command, folder, os.path.join(folder, "build.log"), args.timeout)
    if code != 0:
        return "build-error", os.path.join(folder, "build.log"), started
    code = execute(command, folder, log_path, args.timeout)
    if code is None:
        return "timeout", log_path, started
    if passed(code, log_path, pass_text):
        return "survived", log_path, started
    return "killed", log_path, started


def run(args):
    rows, _ = read_table(args.table)
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no mutants selected")
        print("0 passed, 0 failed")
        return 1
    os.makedirs(args.out, exist_ok=True)
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    # Every test must pass on the unchanged RTL, or a kill proves nothing. The
    # baselines run beside the rows, and a row whose test fails without the
    # fault is marked once both are done.
    def base(name):
        log_path = os.path.join(args.out, f"baseline_{name.replace('/', '_')}.log")
        test = find_test(name, args)
        code = execute(test[0], ".", log_path, args.timeout)
        good = code is not None and passed(code, log_path, test[2])
        print(f"baseline {name}: {'PASS' if good else 'FAIL'}  {log_path}", flush=True)
        return good

    def report(row, status, seconds, detail):
        print(f"{status:<15} {row['id']} {row['unit']:<8} {row['test']:<24} {seconds:7.1f}s  {detail}",
              flush=True)

    def task(row):
        try:
            status, detail, started = run_row(row, args)
        except OSError as error:
            status, detail, started = "error", str(error), time.monotonic()
        seconds = time.monotonic() - started
        report(row, status, seconds, detail)
        return status, detail, seconds

    # Proofs start first, then the simulations, longest test first.
    expected = read_seconds(args.seconds)

    def length(test):
        if test.startswith(PROOF):
            return float("inf")
        if test.startswith("unit/"):
            return expected.get((test, "-"), 0.0)
        return max((seconds for (name, _), seconds in expected.items() if name == test), default=0.0)

    names = sorted({row["test"] for row in rows
                    if row["test"] not in (NO_TEST, WAIVED) and not row["test"].startswith(PROOF)
                    and find_test(row["test"], args) is not None})
    jobs = [("row", row, length(row["test"])) for row in rows]
    jobs += [("base", name, length(name)) for name in names]
    jobs.sort(key=lambda job: -job[2])
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for kind, item, _ in jobs:
            key = (kind, item["id"] if kind == "row" else item)
            futures[key] = pool.submit(task if kind == "row" else base, item)
        baseline = {name: futures[("base", name)].result() for name in names}
        results = []
        for row in rows:
            status, detail, seconds = futures[("row", row["id"])].result()
            if status in ("killed", "survived") and not baseline.get(row["test"], False):
                status, detail = "baseline-fails", f"{row['test']} fails without the fault"
                report(row, status, seconds, detail)
            results.append((row, status, seconds, detail))

    with open(os.path.join(args.out, "results.tsv"), "w") as handle:
        handle.write("id\tunit\ttest\tstatus\tseconds\tdetail\n")
        for row, status, seconds, detail in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{status}\t{seconds:.1f}\t{detail}\n")
    counts = {}
    for _, status, _, _ in results:
        counts[status] = counts.get(status, 0) + 1
    print("  ".join(f"{status} {count}" for status, count in sorted(counts.items())))
    good = counts.get("killed", 0) + counts.get("proved", 0) + counts.get("waived", 0)
    print(f"{good} passed, {len(results) - good} failed")
    if counts.get("waived", 0) > MAX_WAIVED:
        print(f"{counts['waived']} rows waived, at most {MAX_WAIVED} allowed")
        return 1
    return 0 if good == len(results) else 1


def read_seconds(path):
    """Map (test, seed) to the seconds of an earlier test run, for the order only."""
    seconds = {}
    if path and os.path.isfile(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 3:
                    seconds[(fields[0], fields[1])] = float(fields[2])
    return seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=TABLE)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="add rows to the table")
    draw_parser.add_argument("--control", type=int, default=None,
                             help="rows of control logic to add (default: up to half the table size)")
    draw_parser.add_argument("--datapath", type=int, default=None,
                             help="rows of datapath to add (default: up to half the table size)")
    draw_parser.add_argument("--out", default="build/mutants")

    run_parser = commands.add_parser("run", help="run every row against its test")
    run_parser.add_argument("--out", required=True)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=float, required=True, help="seconds per run")
    run_parser.add_argument("--units", nargs="*", default=[])
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--unit-cmd", required=True)
    run_parser.add_argument("--top-cmd", required=True)
    run_parser.add_argument("--unit-build-cmd", required=True)
    run_parser.add_argument("--top-build-cmd", required=True)
    run_parser.add_argument("--seconds", default=SECONDS,
                            help="run times of an earlier test run (name, seed, seconds), longest started first")

    check_parser = commands.add_parser("check", help="every row's old text is on its line")
    check_parser.add_argument("--fix-lines", action="store_true",
                              help="move a row to its old text when that is found once elsewhere")
    check_parser.add_argument("--drop-gone", action="store_true",
                              help="move the rows whose old text is no longer in the file to the notes")
    check_parser.add_argument("--reason", default="",
                              help="added to the note of each row that leaves, such as the change that removed it")

    leave_parser = commands.add_parser("leave", help="move rows to the notes with a reason")
    leave_parser.add_argument("ids", nargs="+")
    leave_parser.add_argument("--reason", required=True)

    args = parser.parse_args()
    return {"draw": draw, "check": check, "leave": leave, "run": run}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
