#!/usr/bin/env python3
# ============================================================================
# check_layout.py : Judge one routed unit from its reports
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
TIMING = [f"{check} {corner}" for corner in CORNERS for check in CHECKS]
SECTIONS = ["cells", "wiring", "reset"] + TIMING + ["end"]
RESET_KEYS = ("async_pins", "tied_async_pins", "untimed_recovery", "untimed_removal")

# A path whose end line names one of these checks ends at a reset pin
RESET_CHECKS = {"recovery": "recovery check", "removal": "removal check"}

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
CHECK_NOTE = re.compile(r"\((?P<check>recovery check|removal check|[^)]*)")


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


def parse_paths(path, name, lines, required=True):
    """Every path of one section as (start, end, check, slack)."""
    corner = name.split()[1]
    paths = []
    start = end = check = None
    empty = False
    previous = ""
    for number, line in lines:
        if not any(pattern.match(line) for pattern in PATH_LINES):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if line.startswith("No paths found."):
            empty = True
        elif line.startswith("Startpoint: "):
            start = line.split()[1]
        elif line.startswith("Endpoint: "):
            end = line.split()[1]
            check = ""
            match = CHECK_NOTE.search(line)
            if match:
                check = match["check"]
        elif previous.startswith("Endpoint: ") and line.lstrip().startswith("("):
            check = CHECK_NOTE.search(line)["check"]
        elif line.startswith("Corner: ") and line.split()[1] != corner:
            raise ReportError(f"{path}:{number}: path of corner {line.split()[1]} in section '{name}'")
        match = SLACK_LINE.match(line)
        if match:
            if start is None or end is None:
                raise ReportError(f"{path}:{number}: slack without start and end point")
            paths.append((start, end, check, float(match["slack"])))
            start = end = check = None
        previous = line
    if required and not paths:
        reason = "no path is timed" if empty else "no slack line"
        raise ReportError(f"{path}: {reason} in section '{name}'")
    return paths


def parse_reset(path, lines):
    """Counts of the reset section, and the names of untimed pins."""
    counts = {}
    for number, line in lines:
        words = line.split()
        if len(words) == 2 and words[0] in RESET_KEYS and words[1].isdigit() and words[0] not in counts:
            counts[words[0]] = int(words[1])
        elif len(words) != 2 or words[0] != "untimed_pin":
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    for key in RESET_KEYS:
        if key not in counts:
            raise ReportError(f"{path}: missing '{key}' in section 'reset'")
    return counts


def parse_timing(path, sections, reset_pins):
    """Every path of each timing section.

    The recovery and removal sections hold only paths to reset pins, at
    least one where the unit has such pins and none where it has none. The
    setup and hold sections also list reset paths, which are judged with
    the rest but left out of their figures.
    """
    found = {}
    for name in TIMING:
        check = name.split()[0]
        if check in RESET_CHECKS:
            paths = parse_paths(path, name, sections[name], required=reset_pins > 0)
            if reset_pins == 0 and paths:
                raise ReportError(f"{path}: section '{name}' has paths, but the unit has no reset pins")
            for _, end, kind, _ in paths:
                if kind != RESET_CHECKS[check]:
                    raise ReportError(f"{path}: path to {end} ({kind}) in section '{name}'")
        else:
            paths = parse_paths(path, name, sections[name])
            if all(kind in RESET_CHECKS.values() for _, _, kind, _ in paths):
                raise ReportError(f"{path}: no data path in section '{name}'")
        found[name] = paths
    return found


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
        reset = parse_reset(layout, sections["reset"])
        paths = parse_timing(layout, sections, reset["async_pins"])
        drc = count_drc(args.reports / "5_route_drc.rpt")
        synth_seconds, layout_seconds = (read_number(path) for path in args.seconds)
        equiv_code = read_number(args.equiv / "result")
        equiv_seconds = read_number(args.equiv / "seconds")
    except ReportError as error:
        print(f"FAIL   {args.unit}: {error}")
        return 2

    # ---- Figures ----
    worst = {}
    for name, found in paths.items():
        if name.split()[0] in RESET_CHECKS:
            slacks = [slack for _, _, _, slack in found]
        else:
            slacks = [slack for _, _, kind, slack in found if kind not in RESET_CHECKS.values()]
        worst[name] = f"{min(slacks):.1f}" if slacks else "none"
    verdict = "proved" if equiv_code == 0 else f"not proved (exit {equiv_code})"
    figures = [
        ("unit", args.unit),
        ("size", args.size or "as written"),
        ("cells", f"{cells}"),
        ("area_um2", f"{area:.1f}"),
    ]
    figures += [("reset_pins", f"{reset['async_pins']}")]
    figures += [(f"{name.replace(' ', '_')}_ps", worst[name]) for name in TIMING]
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
        for start, end, _, slack in found:
            if slack < 0:
                failures.append(f"path {name} {slack:.1f} from {start} to {end}")
    for check in RESET_CHECKS:
        if reset[f"untimed_{check}"]:
            failures.append(f"{reset[f'untimed_{check}']} reset pins without a {check} check")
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
