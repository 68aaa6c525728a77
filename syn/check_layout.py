#!/usr/bin/env python3
# ============================================================================
# check_layout.py : Judge one routed unit from its reports
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SECTIONS = ["cells", "wiring"] + [f"{check} {corner}" for corner in CORNERS for check in CHECKS] + ["end"]

# ---- Lines of a timing path report ----
PATH_LINES = [
    re.compile(r"^$"),
    re.compile(r"^-+$"),
    re.compile(r"^\s*Delay\s+Time\s+Description$"),
    re.compile(r"^(Startpoint|Endpoint): (?P<name>\S+)( \(.*\))?$"),
    re.compile(r"^\s+\(.*\)$"),
    re.compile(r"^(Path Group|Path Type|Corner): \S+$"),
    re.compile(r"^No paths found\.$"),
    re.compile(r"^\s*-?\d+\.\d+\s+-?\d+\.\d+\s+.*$"),
    re.compile(r"^\s*-?\d+\.\d+\s+.*$"),
]
SLACK_LINE = re.compile(r"^\s*(?P<slack>-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def split_sections(path):
    sections = {}
    current = None
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("==== "):
            current = line[5:]
            if current in sections:
                raise ReportError(f"{path}:{number}: section '{current}' appears twice")
            sections[current] = []
        elif current is None:
            raise ReportError(f"{path}:{number}: cannot parse line before the first section")
        else:
            sections[current].append((number, line))
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"{path}: missing section '{name}'")
    return sections


def parse_value(path, lines, key, kind):
    pattern = re.compile(rf"^{key} (?P<value>-?\d+(\.\d+)?)$")
    values = []
    for number, line in lines:
        match = pattern.match(line)
        if match:
            values.append(kind(match["value"]))
    if len(values) != 1:
        raise ReportError(f"{path}: expected one '{key}' line, found {len(values)}")
    return values[0]


def parse_paths(path, lines):
    """Every path of one section as (start, end, slack)."""
    paths = []
    start = end = None
    empty = False
    for number, line in lines:
        if not any(pattern.match(line) for pattern in PATH_LINES):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if line.startswith("No paths found."):
            empty = True
        elif line.startswith("Startpoint: "):
            start = line.split()[1]
        elif line.startswith("Endpoint: "):
            end = line.split()[1]
        match = SLACK_LINE.match(line)
        if match:
            if start is None or end is None:
                raise ReportError(f"{path}:{number}: slack without start and end point")
            paths.append((start, end, float(match["slack"])))
            start = end = None
    if not paths:
        reason = "no path is timed" if empty else "no slack line"
        raise ReportError(f"{path}: {reason}")
    return paths


def count_drc(path):
    """The router writes one 'violation type' entry per violation."""
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def read_number(path):
    text = "\n".join(read_lines(path)).strip()
    if not re.fullmatch(r"-?\d+", text):
        raise ReportError(f"{path}: cannot parse '{text}'")
    return int(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--size", required=True)
    parser.add_argument("--reports", required=True, type=Path)
    parser.add_argument("--equiv", required=True, type=Path)
    parser.add_argument("--seconds", required=True, nargs=2, type=Path)
    parser.add_argument("--figures", required=True, type=Path)
    args = parser.parse_args()

    # ---- Reports ----
    layout = args.reports / "6_layout.rpt"
    try:
        sections = split_sections(layout)
        cells = parse_value(layout, sections["cells"], "cells", int)
        area = parse_value(layout, sections["cells"], "area", float)
        unrouted = parse_value(layout, sections["wiring"], "unrouted", int)
        paths = {name: parse_paths(layout, sections[name]) for name in SECTIONS[2:-1]}
        drc = count_drc(args.reports / "5_route_drc.rpt")
        synth_seconds, layout_seconds = (read_number(path) for path in args.seconds)
        equiv_code = read_number(args.equiv / "result")
        equiv_seconds = read_number(args.equiv / "seconds")
    except ReportError as error:
        print(f"FAIL   {args.unit}: {error}")
        return 2

    # ---- Figures ----
    worst = {name: min(slack for _, _, slack in found) for name, found in paths.items()}
    verdict = "proved" if equiv_code == 0 else f"not proved (exit {equiv_code})"
    figures = [
        ("unit", args.unit),
        ("size", args.size or "as written"),
        ("cells", f"{cells}"),
        ("area_um2", f"{area:.1f}"),
    ]
    figures += [(f"{name.replace(' ', '_')}_ps", f"{worst[name]:.1f}") for name in SECTIONS[2:-1]]
    figures += [
        ("drc", f"{drc}"),
        ("unrouted", f"{unrouted}"),
        ("equivalence", verdict),
        ("synth_s", f"{synth_seconds}"),
        ("layout_s", f"{layout_seconds}"),
        ("equivalence_s", f"{equiv_seconds}"),
    ]
    text = "".join(f"{key:<16} {value}\n" for key, value in figures)

    # ---- Failing paths ----
    failures = []
    for name, found in paths.items():
        for start, end, slack in found:
            if slack < 0:
                failures.append(f"path {name} {slack:.1f} from {start} to {end}")
    if drc:
        failures.append(f"{drc} routing violations")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if equiv_code != 0:
        failures.append(f"routed netlist {verdict}")
    text += "".join(f"{line}\n" for line in failures)

    args.figures.write_text(text)
    sys.stdout.write(text)
    print(f"{'FAIL' if failures else 'PASS':<6} {args.unit}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
