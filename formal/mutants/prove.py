#!/usr/bin/env python3
"""Prove one mutant equivalent to the unchanged RTL, from reset, with SymbiYosys."""

import argparse
import os
import re
import signal
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
SPECS = os.path.join(HERE, "miters.tsv")
COLUMNS = ["id", "top", "files", "params", "free", "zero", "hold", "depth"]

SBY = """[options]
mode prove
depth {depth}

[engines]
smtbmc yices

[script]
read_rtlil miter.il
prep -top miter
opt_merge
opt_clean

[files]
{miter}
"""


def spec_of(mutant):
    with open(SPECS) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"{SPECS}: expected {len(COLUMNS)} columns in: {line.strip()}")
            row = dict(zip(COLUMNS, fields))
            if row["id"] == mutant:
                return row
    sys.exit(f"{SPECS}: no miter for {mutant}")


def listed(value):
    return [] if value == "-" else value.split(",")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mutant")
    parser.add_argument("--gold", required=True, help="unchanged rtl folder")
    parser.add_argument("--gate", required=True, help="mutated rtl folder")
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=float, default=900)
    args = parser.parse_args()

    spec = spec_of(args.mutant)
    os.makedirs(args.work, exist_ok=True)
    work = os.path.abspath(args.work)
    miter = os.path.join(work, "miter.il")

    command = ["yosys", "-q", "-l", os.path.join(work, "miter.log"), "-y", os.path.join(HERE, "miter.py"), "--",
               "--gold", os.path.abspath(args.gold), "--gate", os.path.abspath(args.gate),
               "--top", spec["top"], "--files", spec["files"], "--out", miter]
    for item in listed(spec["params"]):
        command += ["--param", item]
    for item in listed(spec["free"]):
        command += ["--free", item]
    for item in listed(spec["zero"]):
        command += ["--zero", item]
    for item in listed(spec["hold"]):
        command += ["--hold", os.path.join(HERE, item)]
    built = subprocess.run(command, cwd=work, env=dict(os.environ, TMPDIR="/tmp"))
    if built.returncode != 0 or not os.path.isfile(miter):
        print(f"{args.mutant}: miter build failed ({work}/miter.log)")
        return 1

    sby_file = os.path.join(work, f"{args.mutant}.sby")
    with open(sby_file, "w") as handle:
        handle.write(SBY.format(depth=spec["depth"], miter=miter))
    log_path = os.path.join(work, "sby.log")
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sby", "-f", "-d", os.path.join(work, "sby"), sby_file], cwd=work,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=dict(os.environ, TMPDIR="/tmp"))

        # The solvers go down with the proof. SymbiYosys ends the steps it
        # started in their own groups on a terminate, not on a kill.
        def stop(signum, _frame):
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=10)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
            os._exit(128 + signum)

        signal.signal(signal.SIGTERM, stop)
        signal.signal(signal.SIGINT, stop)
        try:
            code = process.wait(timeout=args.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    with open(log_path, errors="replace") as log:
        text = log.read()
    done = re.findall(r"DONE \(([A-Z]+), rc=", text)
    status = "TIMEOUT" if code is None else (done[-1] if done else "ERROR")
    proved = code == 0 and status == "PASS"
    print(f"{args.mutant}: {'PROVED' if proved else 'NOT PROVED'} ({status}, k-induction depth "
          f"{spec['depth']}, {log_path})")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
