#!/usr/bin/env python3
"""Build the testbenches with coverage, run them, merge and check the figures."""

import argparse
import glob
import os
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

RUNS = "dv/coverage/runs.txt"
EXCLUSIONS = "dv/coverage/exclusions.txt"
CONFIG = "dv/coverage/verilator.vlt"
COMPILE_MK = "dv/coverage/verilated.mk"
COVER_FILES = "rtl/sva/jl_cov_*.sv"
CHECKER_FILES = "rtl/sva/*.sv"
TOP_LISTS = ["rtl/jl.f", "rtl/jl_sva.f", "dv/tb/tb.f"]
MEASURED = re.compile(r"^rtl/[^/]+\.v$")


def read_lines(path):
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if text:
                yield number, text


def sh(command, log, cwd=None, timeout=None, niceness=0):
    with open(log, "a") as out:
        out.write(f"# {' '.join(shlex.quote(c) for c in command)}\n")
        out.flush()
        try:
            return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                  stdin=subprocess.DEVNULL, timeout=timeout,
                                  preexec_fn=lambda: os.nice(niceness)).returncode
        except subprocess.TimeoutExpired:
            out.write("TIMEOUT\n")
            return None


# builds and runs

class Build:
    def __init__(self, name, lists, defines):
        self.name = name
        self.lists = lists
        self.defines = defines
        # The top-level build and its runs are the critical path, so the
        # units, which finish long before, yield the processor to them.
        self.niceness = 0 if name.startswith("top") else 5
        self.ok = False
        self.seconds = 0.0


class Run:
    def __init__(self, name, build, plusargs, pass_line):
        self.name = name
        self.build = build
        self.plusargs = plusargs
        self.pass_line = pass_line
        self.result = "NOT RUN"
        self.seconds = 0.0
        self.data = None


def cover_files(lists):
    """The cover modules whose bind target is among the listed RTL files."""
    listed = set()
    for path in lists:
        for _, text in read_lines(path):
            listed.add(os.path.basename(text))
    chosen = []
    for path in sorted(glob.glob(COVER_FILES)):
        target = re.search(r"^bind\s+(\w+)", open(path).read(), re.M)
        if target and f"{target.group(1)}.v" in listed:
            chosen.append(path)
    return chosen


def collect(path, top_defines, errors):
    builds, runs = {}, []
    for number, text in read_lines(path):
        fields = text.split()
        if fields[0] == "unit" and len(fields) == 2:
            files = f"dv/unit/{fields[1]}/files.f"
            if not os.path.isfile(files):
                errors.append(f"{path}:{number}: no {files}")
                continue
            build = builds.setdefault(files, Build(f"unit_{fields[1]}", [files], []))
            runs.append(Run(f"unit/{fields[1]}", build, [], "PASS"))
        elif fields[0] == "top" and len(fields) >= 3 and fields[2].isdigit():
            test, seed, args = fields[1], fields[2], fields[3:]
            defines = sorted(a for a in args if a.startswith("+define+"))
            plusargs = [a for a in args if not a.startswith("+define+")]
            key = "top " + " ".join(defines)
            name = "top" + "".join("_" + d.split("=")[-1] for d in defines)
            build = builds.setdefault(key, Build(name, TOP_LISTS, defines + top_defines))
            runs.append(Run(f"{test} seed={seed}", build,
                            [f"+TEST={test}", f"+verilator+seed+{seed}"] + plusargs, "TEST PASSED"))
        else:
            errors.append(f"{path}:{number}: expected 'unit NAME' or 'top TEST SEED plusargs...'")
    return list(builds.values()), runs


def make_build(build, out, jobs, verilator_flags, cxx_flags):
    folder = os.path.join(out, build.name)
    log = os.path.join(folder, "build.log")
    os.makedirs(folder, exist_ok=True)
    open(log, "w").close()
    start = time.monotonic()
    files = [a for path in build.lists for a in ("-f", path)]
    files += cover_files(build.lists)
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert",
               "--coverage-line", "--coverage-user", "--coverage-per-instance",
               "--top-module", "tb", "--Mdir", os.path.join(folder, "obj"), "-o", "vtb",
               "-j", str(jobs)] + shlex.split(verilator_flags) + [CONFIG] + files + build.defines
    code = sh(command, log, niceness=build.niceness)
    if code == 0:
        code = sh(["make", "-j", str(jobs), "-f", os.path.abspath(COMPILE_MK), "VM_PREFIX=Vtb"]
                  + shlex.split(cxx_flags), log, cwd=os.path.join(folder, "obj"),
                  niceness=build.niceness)
    build.ok = code == 0
    build.seconds = time.monotonic() - start


def make_run(run, out, timeout):
    folder = os.path.join(out, run.build.name)
    stem = re.sub(r"[^\w.]+", "_", run.name)
    log = os.path.join(folder, f"{stem}.log")
    data = run.data = os.path.join(folder, f"{stem}.dat")
    open(log, "w").close()
    if os.path.exists(data):
        os.remove(data)
    if not run.build.ok:
        run.result = "FAIL(build)"
        return
    start = time.monotonic()
    code = sh([os.path.join(folder, "obj", "vtb")] + run.plusargs
              + [f"+verilator+coverage+file+{data}"], log, timeout=timeout,
              niceness=run.build.niceness)
    run.seconds = time.monotonic() - start
    passed = re.search(rf"^{run.pass_line}$", open(log, errors="replace").read(), re.M)
    if code is None:
        run.result = "TIMEOUT"
    elif code != 0 or not passed:
        run.result = f"FAIL(exit {code})"
    elif not os.path.isfile(data):
        run.result = "FAIL(no coverage data)"
    else:
        run.result = "PASS"


# coverage data

def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
            if match:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
                yield fields, int(match.group(2))


def line_numbers(span, first):
    numbers = set()
    for part in (span or str(first)).split(","):
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers


def read_exclusions(errors):
    exclusions = []
    for number, text in read_lines(EXCLUSIONS):
        match = re.match(r"^(\S+?):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            errors.append(f"{EXCLUSIONS}:{number}: expected 'file:first[-last] reason'")
            continue
        first = int(match.group(2))
        exclusions.append({"where": f"{EXCLUSIONS}:{number}", "file": match.group(1),
                           "lines": range(first, int(match.group(3) or first) + 1), "used": False})
    return exclusions


def excluded(exclusions, path, numbers):
    for item in exclusions:
        if item["file"] == path and any(n in item["lines"] for n in numbers):
            item["used"] = True
            return True
    return False


def declared_covers():
    """(module, label) of every labelled cover property in rtl/sva/."""
    declared = set()
    for path in sorted(glob.glob(CHECKER_FILES)):
        text = re.sub(r"//[^\n]*", "", open(path).read())
        modules = [(m.start(), m.group(1)) for m in re.finditer(r"^\s*module\s+(\w+)", text, re.M)]
        for match in re.finditer(r"\b(\w+)\s*:\s*cover\s+property\b", text):
            owner = [name for start, name in modules if start < match.start()]
            if owner:
                declared.add((owner[-1], match.group(1)))
    return declared


def summarize(merged, exclusions):
    lines, branches, covers = {}, {}, {}
    for fields, count in read_points(merged):
        path, kind = fields.get("f", ""), fields.get("t", "")
        if kind == "user":
            # variants of one module (name__B5 and so on) are added up
            module = fields.get("page", "").split("/")[-1].split("__")[0]
            local = fields.get("h", "").split(".")[-1]
            local = local.replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
            name = f"{module} {local}"
            covers[name] = covers.get(name, 0) + count
            continue
        if not MEASURED.match(path):
            continue
        first = int(fields.get("l", 0))
        if kind == "line":
            for number in line_numbers(fields.get("S"), first):
                if not excluded(exclusions, path, [number]):
                    lines[(path, number)] = lines.get((path, number), 0) + count
        elif kind == "branch":
            if not excluded(exclusions, path, [first]):
                key = (path, first, fields.get("n"), fields.get("o"))
                branches[key] = branches.get(key, 0) + count
    return lines, branches, covers


def percent(points):
    hit = sum(1 for count in points.values() if count > 0)
    return hit, len(points), 100.0 * hit / len(points) if points else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--runs", default=RUNS, help="list of runs")
    parser.add_argument("--jobs", type=int, default=4, help="compile jobs per build")
    parser.add_argument("--processes", type=int, default=4, help="builds and runs at once")
    parser.add_argument("--timeout", type=float, required=True, help="seconds per run")
    parser.add_argument("--verilator-flags", default="")
    parser.add_argument("--cxx-flags", default="")
    parser.add_argument("--top-defines", default="", help="added to every top-level build")
    parser.add_argument("--line-bar", type=float, required=True)
    parser.add_argument("--branch-bar", type=float, required=True)
    parser.add_argument("--report-only", action="store_true",
                        help="merge the data already in --out; runs are not checked")
    args = parser.parse_args()

    errors = []
    builds, runs = collect(args.runs, shlex.split(args.top_defines), errors)
    exclusions = read_exclusions(errors)
    os.makedirs(args.out, exist_ok=True)
    start = time.monotonic()

    if args.report_only:
        builds, runs = [], []
        errors.append("report only: builds and runs not checked")

    # The top-level build is the longest, so it goes first, and the runs of a
    # build join the queue as soon as it is done, in the order of the list.
    order = sorted(builds, key=lambda b: not b.name.startswith("top"))
    with ThreadPoolExecutor(max_workers=args.processes) as pool:
        def build_then_run(build):
            make_build(build, args.out, args.jobs, args.verilator_flags, args.cxx_flags)
            print(f"build {build.name}: {'ok' if build.ok else 'FAILED'} in {build.seconds:.0f} s",
                  flush=True)
            return [pool.submit(make_run, run, args.out, args.timeout)
                    for run in runs if run.build is build]

        pending = [pool.submit(build_then_run, build) for build in order]
        for batch in pending:
            for future in batch.result():
                future.result()
    for build in builds:
        if not build.ok:
            errors.append(f"build {build.name} failed ({args.out}/{build.name}/build.log)")
    for run in runs:
        if run.result != "PASS":
            errors.append(f"run {run.name}: {run.result}")

    if args.report_only:
        data = sorted(glob.glob(os.path.join(args.out, "*", "*.dat")))
    else:
        data = [run.data for run in runs if run.data and os.path.isfile(run.data)]
    merged = os.path.join(args.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    if not data or sh(["verilator_coverage", "--write", merged] + data,
                      os.path.join(args.out, "merge.log")) != 0 or not os.path.isfile(merged):
        errors.append("no merged coverage data")
        lines, branches, covers = {}, {}, {}
    else:
        sh(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
            "--annotate-points", merged], os.path.join(args.out, "merge.log"))
        lines, branches, covers = summarize(merged, exclusions)

    # report
    report = [f"build {b.name}: {b.seconds:.0f} s" for b in builds]
    report += [f"run {r.name}: {r.result} in {r.seconds:.0f} s" for r in runs]
    for label, points, bar in (("lines", lines, args.line_bar), ("branches", branches, args.branch_bar)):
        hit, total, value = percent(points)
        if value is None:
            report.append(f"{label}: no points")
            errors.append(f"no {label} measured")
            continue
        report.append(f"{label}: {hit}/{total} = {value:.1f}% (bar {bar:.0f}%)")
        if value < bar:
            errors.append(f"{label} {value:.1f}% below {bar:.0f}%")
    by_file = {}
    for (path, _), count in lines.items():
        entry = by_file.setdefault(path, [0, 0])
        entry[0] += count > 0
        entry[1] += 1
    for _, path in read_lines(TOP_LISTS[0]):
        if not MEASURED.match(path) or path in by_file:
            continue
        source = open(path).read()
        if not re.search(r"\b(always|initial)\b", source):
            report.append(f"  {path}: no procedural code, nothing to measure")
        elif not excluded(exclusions, path, range(1, source.count("\n") + 2)):
            report.append(f"  {path}: no points")
            errors.append(f"{path}: not measured by any run")
    for path, (hit, total) in sorted(by_file.items()):
        report.append(f"  {path}: lines {hit}/{total} = {100.0 * hit / total:.1f}%")
    report.append("cover points:")
    for name, count in sorted(covers.items()):
        report.append(f"  {name}: {count}")
        if count == 0:
            errors.append(f"cover point never hit: {name}")
    measured = {(name.split()[0], name.split(".")[-1].split()[-1]) for name in covers}
    for module, label in sorted(declared_covers() - measured):
        report.append(f"  {module} {label}: not in any build")
        errors.append(f"cover point {module} {label} is in no build")
    for item in exclusions:
        if not item["used"]:
            errors.append(f"{item['where']}: exclusion matches no point")
    report.append(f"wall time {time.monotonic() - start:.0f} s")
    text = "\n".join(report) + "\n"
    with open(os.path.join(args.out, "report.txt"), "w") as handle:
        handle.write(text)
        handle.writelines(f"ERROR: {e}\n" for e in errors)
    print(text, end="")
    for error in errors:
        print(f"ERROR: {error}", file=sys.stderr)
    print(f"coverage: {'FAIL' if errors else 'PASS'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
