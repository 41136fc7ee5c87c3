#!/usr/bin/env python3
"""Reads the sign-off reports of routed units and prints them as tables."""

import argparse
import json
import math
import re
import sys

SLACK_CHECKS = [("WC", "setup"), ("WC", "hold"), ("BC", "setup"), ("BC", "hold")]
SIZE_KEYS = ["cells", "macros", "area", "core", "utilization"]
ROUTING_KEYS = ["unrouted", "routed"]


class ReportError(Exception):
    pass


def read_sections(path):
    """Splits a sign-off report into its '# name' sections of lines."""
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}")
    sections = {}
    current = None
    for number, line in enumerate(lines, 1):
        line = line.strip()
        if not line:
            continue
        if line.startswith("#"):
            current = line[1:].strip()
            sections[current] = []
        elif current is None:
            raise ReportError(f"{path}:{number}: line outside a section")
        else:
            sections[current].append((number, line.split()))
    return sections


def number(path, line_number, text):
    try:
        value = float(text)
    except ValueError:
        raise ReportError(f"{path}:{line_number}: '{text}' is not a number")
    if not math.isfinite(value):
        raise ReportError(f"{path}:{line_number}: '{text}' is not a finite number")
    return value


def section(sections, path, name):
    if name not in sections or not sections[name]:
        raise ReportError(f"{path}: section '{name}' is missing or empty")
    return sections[name]


def read_signoff(path):
    sections = read_sections(path)
    figures = {}

    for line_number, words in section(sections, path, "slack"):
        if len(words) != 4:
            raise ReportError(f"{path}:{line_number}: expected corner, check, worst and total slack")
        corner, check = words[0], words[1]
        figures[f"{corner} {check}"] = number(path, line_number, words[2])
    for corner, check in SLACK_CHECKS:
        if f"{corner} {check}" not in figures:
            raise ReportError(f"{path}: no {check} slack at corner {corner}")

    for name, keys in (("size", SIZE_KEYS), ("routing", ROUTING_KEYS)):
        values = {}
        for line_number, words in section(sections, path, name):
            if len(words) != 2:
                raise ReportError(f"{path}:{line_number}: expected a name and a value")
            values[words[0]] = number(path, line_number, words[1])
        for key in keys:
            if key not in values:
                raise ReportError(f"{path}: no '{key}' in section '{name}'")
            figures[key] = values[key]
    return figures


def count_drc(path):
    """Counts the violations of the router's report, which is empty when clean."""
    try:
        with open(path) as handle:
            text = handle.read()
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}")
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if count == 0 and text.strip():
        raise ReportError(f"{path}: text without a violation entry")
    return count


def read_status(path):
    try:
        with open(path) as handle:
            text = handle.read().strip()
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}")
    if not re.fullmatch(r"-?\d+", text):
        raise ReportError(f"{path}: '{text}' is not an exit status")
    return int(text)


def read_seconds(path):
    try:
        with open(path) as handle:
            text = handle.read().strip()
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}")
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: '{text}' is not a number of seconds")
    return int(text)


PATH_REPORTS = [("WC", "setup"), ("BC", "hold")]
STAGE_LINE = re.compile(r"^\s*\d+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+[\^v]\s+(\S+)/\S+\s+\((\S+)\)\s*$", re.MULTILINE)
BUFFER_CELL = re.compile(r"^(BUF|INV|HB)")


def read_worst_path(path):
    """Returns the path of least slack in a timing report, over all groups."""
    try:
        with open(path) as handle:
            text = handle.read()
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}")
    worst = None
    for block in re.split(r"^(?=Startpoint: )", text, flags=re.MULTILINE)[1:]:
        start = re.match(r"Startpoint: (\S+)", block)
        end = re.search(r"^Endpoint: (\S+)", block, re.MULTILINE)
        slack = re.search(r"^\s*(-?[\d.]+)\s+slack \(", block, re.MULTILINE)
        if not (start and end and slack):
            raise ReportError(f"{path}: a path without start, end or slack")
        arrival = block.split("data arrival time")[0]
        stages = [(instance, cell) for instance, cell in STAGE_LINE.findall(arrival)
                  if instance != start.group(1)]
        candidate = {
            "start": start.group(1),
            "end": end.group(1),
            "slack": float(slack.group(1)),
            "levels": len(stages),
            "buffers": sum(1 for _, cell in stages if BUFFER_CELL.match(cell)),
        }
        if worst is None or candidate["slack"] < worst["slack"]:
            worst = candidate
    if worst is None:
        raise ReportError(f"{path}: no path")
    return worst


def read_between(path):
    """Reads the worst setup path between each pair of units of a whole block."""
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}")
    paths = []
    for line_number, line in enumerate(lines[1:], 2):
        words = line.split()
        if len(words) != 6 or words[4] != "to":
            raise ReportError(f"{path}:{line_number}: expected slack, units, start 'to' end")
        paths.append({"slack": number(path, line_number, words[0]), "from": words[1], "to": words[2],
                      "start": words[3], "end": words[5]})
    if not paths:
        raise ReportError(f"{path}: no path between units")
    return paths


def judge(unit):
    """Returns the reasons that a unit fails sign-off."""
    reasons = list(unit.get("errors", []))
    if unit.get("figures"):
        figures = unit["figures"]
        for corner, check in SLACK_CHECKS:
            slack = figures[f"{corner} {check}"]
            if slack < 0:
                reasons.append(f"{check} slack {slack:.1f} ps at {corner}")
        if figures["drc"] > 0:
            reasons.append(f"{figures['drc']:.0f} DRC violations")
        if figures["unrouted"] > 0 or figures["routed"] != 1:
            reasons.append(f"{figures['unrouted']:.0f} unrouted nets")
    if unit.get("equivalence") != 0:
        status = unit.get("equivalence")
        reasons.append("equivalence not run" if status is None else f"equivalence failed (exit {status})")
    return reasons


def unit_rows(unit):
    figures = unit.get("figures") or {}

    def show(key, fmt):
        return fmt.format(figures[key]) if key in figures else "-"

    status = unit.get("equivalence")
    equivalence = "-" if status is None else ("proved" if status == 0 else f"failed ({status})")
    seconds = unit.get("seconds")
    return [
        ("Area (um2)", show("area", "{:,.0f}")),
        ("Cells", show("cells", "{:,.0f}")),
        ("Macros", show("macros", "{:.0f}")),
        ("Utilization (%)", show("utilization", "{:.1f}")),
        ("Setup slack, WC (ps)", show("WC setup", "{:+.1f}")),
        ("Hold slack, WC (ps)", show("WC hold", "{:+.1f}")),
        ("Setup slack, BC (ps)", show("BC setup", "{:+.1f}")),
        ("Hold slack, BC (ps)", show("BC hold", "{:+.1f}")),
        ("DRC violations", show("drc", "{:.0f}")),
        ("Unrouted nets", show("unrouted", "{:.0f}")),
        ("Equivalence", equivalence),
        ("Run time (s)", "-" if seconds is None else str(seconds)),
    ]


def describe_path(worst):
    return (f"{worst['slack']:+.1f} ps, {worst['start']} to {worst['end']}, "
            f"{worst['levels']} cells on the path, {worst['buffers']} of them buffers or inverters")


def print_unit(unit):
    rows = unit_rows(unit)
    width = max(len(name) for name, _ in rows)
    print(f"{unit['unit']}")
    for name, value in rows:
        print(f"  {name:<{width}}  {value}")
    for key, worst in sorted((unit.get("paths") or {}).items()):
        print(f"  Worst {key} path: {describe_path(worst)}")
    for between in unit.get("between") or []:
        print(f"  From {between['from']} to {between['to']}: {between['slack']:+.1f} ps, "
              f"{between['start']} to {between['end']}")
    reasons = judge(unit)
    print(f"  {'Result':<{width}}  {'pass' if not reasons else 'FAIL'}")
    for reason in reasons:
        print(f"    {reason}")


def print_summary(units):
    headings = ["Unit", "Area", "Cells", "Macros", "Util", "Setup WC", "Hold BC", "DRC", "Unrouted",
                "Equivalence", "Time", "Result"]
    picks = [0, 1, 2, 3, 4, 7, 8, 9, 10, 11]
    table = []
    for unit in units:
        values = [value for _, value in unit_rows(unit)]
        table.append([unit["unit"]] + [values[i] for i in picks] + ["pass" if not judge(unit) else "FAIL"])
    widths = [max(len(row[i]) for row in [headings] + table) for i in range(len(headings))]
    for row in [headings] + table:
        print("  ".join(cell.rjust(widths[i]) if i else cell.ljust(widths[i]) for i, cell in enumerate(row)))
    paths = [(unit["unit"], key, worst) for unit in units
             for key, worst in sorted((unit.get("paths") or {}).items())]
    if paths:
        print()
        print("Worst paths")
        for name, key, worst in paths:
            print(f"  {name} {key}: {describe_path(worst)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", help="unit name")
    parser.add_argument("--signoff", help="sign-off report of the layout")
    parser.add_argument("--drc", help="the router's violation report")
    parser.add_argument("--paths", help="folder of the timing reports of the worst paths")
    parser.add_argument("--between", help="report of the worst paths between units")
    parser.add_argument("--equivalence", help="file holding the exit status of the equivalence check")
    parser.add_argument("--seconds", help="file holding the run time in seconds")
    parser.add_argument("--out", help="JSON summary of the unit to write")
    parser.add_argument("--summary", nargs="+", metavar="JSON", help="print the table of these units")
    args = parser.parse_args()

    if args.summary:
        units = []
        for path in args.summary:
            try:
                with open(path) as handle:
                    units.append(json.load(handle))
            except (OSError, ValueError) as error:
                units.append({"unit": path, "errors": [f"no summary: {error}"]})
        print_summary(units)
        return 1 if any(judge(unit) for unit in units) else 0

    if not (args.unit and args.out):
        parser.error("--unit and --out are needed, or --summary")
    unit = {"unit": args.unit, "errors": []}
    try:
        figures = read_signoff(args.signoff)
        figures["drc"] = count_drc(args.drc)
        unit["figures"] = figures
    except (ReportError, TypeError) as error:
        unit["errors"].append(str(error))
    if args.paths:
        unit["paths"] = {}
        for corner, check in PATH_REPORTS:
            try:
                unit["paths"][f"{corner} {check}"] = read_worst_path(
                    f"{args.paths}/signoff_{corner}_{check}.txt")
            except ReportError as error:
                unit["errors"].append(str(error))
    if args.between:
        try:
            unit["between"] = read_between(args.between)
        except ReportError as error:
            unit["errors"].append(str(error))
    try:
        unit["equivalence"] = read_status(args.equivalence)
    except (ReportError, TypeError) as error:
        unit["errors"].append(str(error))
    try:
        unit["seconds"] = read_seconds(args.seconds)
    except (ReportError, TypeError) as error:
        unit["errors"].append(str(error))
    with open(args.out, "w") as handle:
        json.dump(unit, handle, indent=1)
    print_unit(unit)
    return 1 if judge(unit) else 0


if __name__ == "__main__":
    sys.exit(main())
