#!/usr/bin/env python3
"""Per-unit summary of the layout runs in build/pnr; fails on anything missing or unmet."""

import argparse
import json
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")
GROUPS_SHOWN = 8


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"no {path}")
    return path.read_text(errors="replace")


def read_json(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Missing(f"{path} does not parse: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise Missing(f"{path} has no {key}")
    return float(metrics[key])


def current_rtl_commit():
    try:
        out = subprocess.run(["git", "log", "-1", "--format=%h", "--", "rtl"], capture_output=True,
                             text=True, check=True)
        return out.stdout.strip()
    except (OSError, subprocess.CalledProcessError):
        return None


def unit_row(unit_dir, unit):
    """Figures of one unit, and the list of what is missing or unmet."""
    row = {"unit": unit}
    problems = []
    if not unit_dir.is_dir():
        for name in ("rtl", "size", "slack", "paths", "groups", "record", "drc_file", "lec", "time"):
            row[name] = None
        return row, [f"not run (no {unit_dir})"]

    def take(name, function):
        try:
            row[name] = function()
        except Missing as error:
            row[name] = None
            problems.append(str(error))

    # RTL the run was made from
    def rtl():
        words = read_text(unit_dir / "rtl_commit.txt").split()
        if len(words) != 2:
            raise Missing(f"{unit_dir / 'rtl_commit.txt'} is not '<commit> clean|modified'")
        return words

    take("rtl", rtl)

    # size from the flow's final report
    report_json = unit_dir / "logs/asap7" / unit / "base/6_report.json"

    def size():
        metrics = read_json(report_json)
        return (
            int(metric(metrics, "finish__design__instance__count__stdcell", report_json)),
            int(metric(metrics, "finish__design__instance__count__macros", report_json)),
            metric(metrics, "finish__design__instance__area", report_json),
            metric(metrics, "finish__design__instance__utilization", report_json),
        )

    take("size", size)

    # sign-off slacks per corner
    signoff_log = unit_dir / "signoff.log"

    def slacks():
        text = read_text(signoff_log)
        found = {}
        for corner, side, value in re.findall(r"^signoff slack (\S+) (setup|hold) (\S+)$", text, re.M):
            try:
                found[(corner, side)] = float(value)
            except ValueError as error:
                raise Missing(f"{signoff_log}: slack '{value}' is not a number") from error
        for corner in CORNERS:
            for side in SIDES:
                if (corner, side) not in found:
                    raise Missing(f"{signoff_log} has no {side} slack at {corner}")
        return found

    take("slack", slacks)

    # watched paths, worst slack per corner and side
    def watched():
        found = {}
        if not signoff_log.is_file():
            return found
        text = read_text(signoff_log)
        for name, corner, side, value in re.findall(r"^signoff path (\S+) (\S+) (setup|hold) (\S+)$", text, re.M):
            found.setdefault(name, []).append(f"{corner} {side} {value}")
        return found

    take("paths", watched)

    # failing path groups, worst first within each corner and side
    def failing_groups():
        if not signoff_log.is_file():
            return []
        text = read_text(signoff_log)
        return re.findall(r"^signoff group (\S+) (setup|hold) (\S+) (\d+) (.+)$", text, re.M)

    take("groups", failing_groups)

    # routing and router checks from the sign-off run record
    record_path = unit_dir / "signoff.json"

    def record():
        data = read_json(record_path)
        checks = {check.get("name"): check for check in data.get("checks", [])}
        counts = {}
        for name in ("routed", "route_violations", "setup", "hold"):
            if name not in checks:
                raise Missing(f"{record_path} has no check {name}")
            if "found" not in checks[name]:
                raise Missing(f"{record_path}: check {name} has no count ({checks[name].get('state')})")
            counts[name] = (int(checks[name]["found"]), checks[name].get("state"))
        counts["end"] = data.get("end")
        return counts

    take("record", record)

    # the router's own list of violations
    drc_path = unit_dir / "reports/asap7" / unit / "base/5_route_drc.rpt"
    take("drc_file", lambda: len(re.findall(r"^\s*violation type", read_text(drc_path), re.M)))

    # equivalence of the routed netlist
    lec_dir = unit_dir / "lec"

    def equivalence():
        code_text = read_text(lec_dir / "exit_code").strip()
        if not code_text.isdigit():
            raise Missing(f"{lec_dir / 'exit_code'} holds '{code_text}'")
        code = int(code_text)
        verdict = re.search(r"Verdict: (\S+)", read_text(lec_dir / "lec.log"))
        word = verdict.group(1) if verdict else "no verdict"
        return code, word

    take("lec", equivalence)

    # run time
    def run_time():
        start = int(read_text(unit_dir / "start_time").strip())
        end = int(read_text(unit_dir / "end_time").strip())
        return end - start

    take("time", run_time)

    # what is unmet
    if row["slack"]:
        for (corner, side), value in sorted(row["slack"].items()):
            if value < 0:
                problems.append(f"{side} slack {value:.2f} ps at {corner}")
    if row["record"]:
        if row["record"]["routed"][0] != 0:
            problems.append(f"{row['record']['routed'][0]} nets not routed")
        if row["record"]["route_violations"][0] != 0:
            problems.append(f"{row['record']['route_violations'][0]} router DRC violations")
        if row["record"]["end"] != "pass":
            problems.append(f"sign-off run record ends '{row['record']['end']}'")
    if row["drc_file"]:
        problems.append(f"{row['drc_file']} violations listed in {drc_path}")
    if row["lec"] and row["lec"][0] != 0:
        problems.append(f"equivalence exit {row['lec'][0]} ({row['lec'][1]})")
    if row["rtl"] and row["rtl"][1] != "clean":
        problems.append("run made from modified RTL")
    return row, problems


def cell(value, form):
    return "-" if value is None else form.format(value)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", default="build/pnr", help="folder of the unit runs")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    head = ("unit", "rtl", "cells", "macros", "area um2", "util", "WC setup", "WC hold", "BC setup",
            "BC hold", "drc", "unrouted", "equivalence", "minutes", "result")
    rows = []
    failed = False
    notes = []
    latest = current_rtl_commit()
    for unit in args.units:
        row, problems = unit_row(Path(args.dir) / unit, unit)
        slack = row["slack"] or {}
        size = row["size"] or (None, None, None, None)
        record = row["record"] or {}
        rtl = row["rtl"][0] if row["rtl"] else None
        if rtl and latest and rtl != latest:
            notes.append(f"{unit}: measured on RTL {rtl}; rtl/ has changed since ({latest})")
        rows.append((
            unit,
            cell(rtl, "{}"),
            cell(size[0], "{:,}"),
            cell(size[1], "{}"),
            cell(size[2], "{:,.0f}"),
            cell(size[3], "{:.0%}"),
            cell(slack.get(("WC", "setup")), "{:.1f}"),
            cell(slack.get(("WC", "hold")), "{:.1f}"),
            cell(slack.get(("BC", "setup")), "{:.1f}"),
            cell(slack.get(("BC", "hold")), "{:.1f}"),
            cell(record.get("route_violations", (None,))[0], "{}"),
            cell(record.get("routed", (None,))[0], "{}"),
            cell(row["lec"][1].lower() if row["lec"] else None, "{}"),
            cell(row["time"] / 60 if row["time"] is not None else None, "{:.0f}"),
            "pass" if not problems else "FAIL",
        ))
        for name, slacks in (row["paths"] or {}).items():
            notes.append(f"{unit}: path {name} slack (ps) " + ", ".join(slacks))
        shown = {}
        for corner, side, slack, endpoints, pair in row["groups"] or []:
            shown[(corner, side)] = shown.get((corner, side), 0) + 1
            if shown[(corner, side)] <= GROUPS_SHOWN:
                notes.append(f"{unit}: {corner} {side} {slack} ps at {endpoints} endpoints, {pair}")
        for (corner, side), count in sorted(shown.items()):
            if count > GROUPS_SHOWN:
                notes.append(f"{unit}: {count - GROUPS_SHOWN} more {corner} {side} groups in signoff.log")
        for problem in problems:
            notes.append(f"{unit}: {problem}")
        failed = failed or bool(problems)

    widths = [max(len(str(r[i])) for r in rows + [head]) for i in range(len(head))]
    for line in [head] + rows:
        print("  ".join(str(value).ljust(width) for value, width in zip(line, widths)).rstrip())
    for note in notes:
        print(note)
    print("all units pass" if not failed else "some units fail or are missing figures")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
