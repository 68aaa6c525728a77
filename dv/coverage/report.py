#!/usr/bin/env python3
# ============================================================================
# report.py : Line, branch and cover point figures of the RTL
# ============================================================================

import argparse
import collections
import os
import re
import sys

HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
TARGET = 90.0
FOLDER_UNITS = {"rtl/include": "tables", "rtl/top": "top"}

# Verilator keeps the written arms of if and case statements as line points
# and only an if without else, and ?:, as branch points. The arms are
# counted as branches too, so that a missed case item or else is seen.
ARMS = ("if", "elsif", "else", "case")


class Unusable(Exception):
    pass


# ---------------------------------------------------------------------------
# Inputs
# ---------------------------------------------------------------------------

def read_records(path):
    if not os.path.isfile(path) or os.path.getsize(path) == 0:
        raise Unusable(f"{path} is missing or empty")
    records = []
    with open(path, encoding="utf-8") as stream:
        if stream.readline().rstrip("\n") != HEADER:
            raise Unusable(f"{path}: first line is not '{HEADER}'")
        for number, text in enumerate(stream, start=2):
            match = RECORD.match(text.rstrip("\n"))
            if not match:
                raise Unusable(f"{path}:{number}: unreadable record")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise Unusable(f"{path}:{number}: field without a value")
                fields[key] = value
            if "page" not in fields:
                raise Unusable(f"{path}:{number}: record without a page")
            records.append((fields, int(match.group(2))))
    return records


def lines_of(path):
    # Non-empty lines with comments removed
    with open(path, encoding="utf-8") as stream:
        for number, text in enumerate(stream, start=1):
            text = text.split("#", 1)[0].strip()
            if text:
                yield number, text.split(None, 1)


def squeeze(text):
    return " ".join(text.split())


def read_exclusions(path):
    entries = []
    for number, (target, *reason) in lines_of(path):
        where = f"{path}:{number}"
        if not reason:
            raise Unusable(f"{where}: exclusion without a reason")
        name, _, span = target.partition(":")
        if not os.path.exists(name):
            raise Unusable(f"{where}: {name} does not exist")
        first = last = 0
        reason = reason[0]
        if span:
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
            if not match or not os.path.isfile(name):
                raise Unusable(f"{where}: bad line range '{target}'")
            first, last = int(match.group(1)), int(match.group(2) or match.group(1))
            with open(name, encoding="utf-8") as source:
                file_lines = source.read().splitlines()
            if not 1 <= first <= last <= len(file_lines):
                raise Unusable(f"{where}: lines {span} are not in {name}")

            # A line range names the code that its first line must hold, so
            # that an entry left behind by an RTL edit is found
            quoted = re.fullmatch(r'"([^"]+)"\s+(\S.*)', reason)
            if not quoted:
                raise Unusable(f"{where}: a line range needs its code in double quotes before the reason")
            code, reason = squeeze(quoted.group(1)), quoted.group(2)
            if code not in squeeze(file_lines[first - 1]):
                raise Unusable(f"{where}: line {first} of {name} does not hold '{code}'")
        entries.append({"name": name, "first": first, "last": last,
                        "reason": reason, "where": where, "points": 0})
    return entries


def read_cover_points(path):
    points = []
    for number, parts in lines_of(path):
        if len(parts) < 2 or parts[0].count(".") != 1:
            raise Unusable(f"{path}:{number}: expected 'covergroup.coverpoint description'")
        points.append(tuple(parts))
    if not points:
        raise Unusable(f"{path} lists no cover point")
    return points


# ---------------------------------------------------------------------------
# Line and branch points
# ---------------------------------------------------------------------------

def unit_of(path):
    # rtl/units/aw_mask_leaf.v counts to mask, rtl/lib/aw_fp_add.v to fp
    folder = os.path.dirname(path)
    words = os.path.basename(path).split(".")[0].split("_")
    if folder in FOLDER_UNITS:
        return FOLDER_UNITS[folder]
    return words[1] if len(words) > 1 and words[0] == "aw" else folder


def source_lines(fields):
    # An else arm has no line list and stands on the line of its if
    lines = set()
    for piece in fields.get("S", fields.get("l", "")).split(","):
        low, _, high = piece.partition("-")
        if low.isdigit():
            lines.update(range(int(low), int(high or low) + 1))
    return lines


def exclusion_for(entries, path, lines):
    for entry in entries:
        if path != entry["name"] and not path.startswith(entry["name"].rstrip("/") + "/"):
            continue
        if entry["first"] and not all(entry["first"] <= line <= entry["last"] for line in lines):
            continue
        return entry
    return None


def code_points(records, entries):
    # Instances, parameter sets and runs that share a source position count once
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    for fields, count in records:
        kind, path = fields.get("t"), fields.get("f", "")
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        numbers = source_lines(fields)
        entry = exclusion_for(entries, path, numbers or {0})
        if entry:
            entry["points"] += 1
            continue
        if kind == "line":
            for number in numbers:
                lines[(path, number)] += count
        if kind == "branch" or fields.get("o") in ARMS:
            key = (path, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
            branches[key] += count
    return lines, branches


def tally(points):
    table = collections.defaultdict(lambda: [0, 0])
    for key, count in points.items():
        for row in (table[unit_of(key[0])], table["total"]):
            row[0] += count > 0
            row[1] += 1
    return table


def percent(row):
    return 100.0 * row[0] / row[1] if row[1] else 0.0


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number == spans[-1][1] + 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans)


# ---------------------------------------------------------------------------
# Covergroup bins
# ---------------------------------------------------------------------------

def covergroup_bins(records):
    # Keyed by covergroup.coverpoint, summed over runs and instances
    bins = collections.defaultdict(lambda: collections.defaultdict(int))
    for fields, count in records:
        if "bin" not in fields or fields.get("bin_type") in ("ignore", "illegal", "default"):
            continue
        name = fields.get("h", "")
        suffix = "." + fields["bin"]
        words = name[: -len(suffix)].split(".") if name.endswith(suffix) else []
        if len(words) < 2:
            raise Unusable(f"bin {fields['bin']} has no covergroup.coverpoint in '{name}'")
        # Verilator names the class of an embedded covergroup __vlAnonCG_<name>
        group = re.sub(r"^__vlAnonCG_", "", words[-2])
        bins[f"{group}.{words[-1]}"][fields["bin"]] += count
    return bins


# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--runs", nargs="*", default=[])
    args = parser.parse_args()

    try:
        records = read_records(args.data)
        entries = read_exclusions(args.exclusions)
        plan = read_cover_points(args.points)
        lines, branches = code_points(records, entries)
        bins = covergroup_bins(records)
    except (Unusable, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"coverage: {error}")
        return 2
    if not lines or not branches:
        print(f"coverage: {args.data} holds no line or branch point of rtl/")
        return 2
    unused = [entry["where"] for entry in entries if not entry["points"]]
    if unused:
        print(f"coverage: exclusions that match no point: {', '.join(unused)}")
        return 2

    # Units
    line_units, branch_units = tally(lines), tally(branches)
    summary = [f"{'unit':<8} {'lines':>13} {'':>6}   {'branches':>13}"]
    for unit in sorted(set(line_units) - {"total"}) + ["total"]:
        line_row, branch_row = line_units[unit], branch_units[unit]
        summary.append(f"{unit:<8} {line_row[0]:>6} / {line_row[1]:<4} {percent(line_row):5.1f}%   "
                       f"{branch_row[0]:>6} / {branch_row[1]:<4} {percent(branch_row):5.1f}%")

    # Cover points
    points = []
    missed = []
    for name, description in plan:
        found = bins.get(name)
        if found is None:
            missed.append(name)
            points.append(f"  MISSING {name:<32}           {description}")
            continue
        empty = sorted(bin_name for bin_name, count in found.items() if count == 0)
        if empty:
            missed.append(name)
        points.append(f"  {'MISSED ' if empty else 'HIT    '} {name:<32} {len(found) - len(empty):>3} / "
                      f"{len(found):<3}  {description}")
        if empty:
            points.append(f"          empty: {', '.join(empty)}")
    for name in sorted(set(bins) - {name for name, _ in plan}):
        points.append(f"  EXTRA   {name:<32} (not in {args.points})")

    # Uncovered code, largest first
    missed_lines = collections.defaultdict(set)
    missed_arms = collections.defaultdict(list)
    for (path, number), count in lines.items():
        if not count:
            missed_lines[path].add(number)
    for (path, number, _, arm), count in branches.items():
        if not count:
            missed_arms[path].append(f"{number} {arm}")
    uncovered = []
    order = sorted(set(missed_lines) | set(missed_arms),
                   key=lambda path: (-len(missed_lines[path]) - len(missed_arms[path]), path))
    for path in order:
        uncovered.append(f"  {path}: {len(missed_lines[path])} lines, {len(missed_arms[path])} arms")
        if missed_lines[path]:
            uncovered.append(f"    lines {ranges(missed_lines[path])}")
        if missed_arms[path]:
            uncovered.append(f"    arms  {', '.join(sorted(missed_arms[path], key=lambda arm: int(arm.split()[0])))}")

    # Verdict
    shortfall = []
    for kind, units in (("lines", line_units), ("branches", branch_units)):
        if percent(units["total"]) < TARGET:
            shortfall.append(f"{kind} {percent(units['total']):.1f}% below {TARGET:.0f}%")
    if missed:
        shortfall.append(f"{len(missed)} of {len(plan)} cover points not hit")
    verdict = [f"Cover points hit: {len(plan) - len(missed)} / {len(plan)}",
               "Shortfall: " + ", ".join(shortfall) if shortfall else "All targets met"]

    exclusions = [f"  {entry['name']}{':%d-%d' % (entry['first'], entry['last']) if entry['first'] else ''}"
                  f" ({entry['points']} records): {entry['reason']}" for entry in entries]
    text = (["Line and branch coverage of rtl/, merged over the runs below", ""] + summary
            + ["", "Exclusions"] + exclusions + ["", "Cover points"] + points
            + ["", "Uncovered lines and branch arms"] + uncovered
            + ["", "Runs: " + " ".join(args.runs), ""] + verdict)
    os.makedirs(os.path.dirname(os.path.abspath(args.report)), exist_ok=True)
    with open(args.report, "w", encoding="utf-8") as stream:
        stream.write("\n".join(text) + "\n")
    print("\n".join(summary + verdict))
    return 1 if shortfall else 0


if __name__ == "__main__":
    sys.exit(main())
