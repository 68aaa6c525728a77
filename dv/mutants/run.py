#!/usr/bin/env python3
# ============================================================================
# run.py : Mutant copies, verdicts and the run report
# ============================================================================
"""Prepare mutant copies, judge their runs and report them.

prepare  copies rtl/ once for each enabled row, applies the row's change
         and writes the verdict files for make to build
judge    reads one row's test result and log and writes its verdict
report   prints one line for each enabled row, a summary, and fails on
         a survivor that is neither equivalent nor waived
apply    makes one row's copy alone, for an equivalence proof
"""

import argparse
import os
import re
import shutil
import sys

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "status", "reason"]

# A kill needs the testbench's own verdict, its watchdog, or a checker
# message, which every bound checker starts with the module name. The
# simulator compiles and runs in one step, so its log must also show that
# the test ran, because a compile error can quote a module name too.
TEST_FAILED = re.compile(r"TEST FAILED")
CHECKER = re.compile(r"(^|[\s:])aw_\w+: \S")
TEST_ENDED = re.compile(r"TEST (PASSED|FAILED)")

MAX_WAIVED = 2
SKIP = {"rtl", "build", ".git"}


# ---- Files ----
def read_table(path):
    header = []
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                header.append(line)
                continue
            fields = line.rstrip("\n").split("\t")
            if fields == COLUMNS or not line.strip():
                continue
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(path, header, rows):
    with open(path, "w") as handle:
        handle.writelines(header)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")


def read_units(path):
    with open(path) as handle:
        return [line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()]


def read_tests(path):
    tests = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"^\$\(call test,\s*([^,]+),([^,]*),([^,]*),([^,]*),\s*([a-z]+)", line)
            if match:
                tests[match.group(1).strip()] = match.group(5)
    return tests


def read_verdict(folder):
    try:
        with open(os.path.join(folder, "verdict")) as handle:
            verdict, _, detail = handle.read().strip().partition("\t")
            return verdict, detail
    except FileNotFoundError:
        return "no verdict", "the run left no verdict"


def write_verdict(folder, verdict, detail):
    with open(os.path.join(folder, "verdict"), "w") as handle:
        handle.write(f"{verdict}\t{detail}\n")


# ---- Copies ----
def make_copy(root, folder):
    """A root whose rtl/ is a copy and whose other entries link back."""
    copy = os.path.join(folder, "root")
    os.makedirs(copy)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(copy, "rtl"))
    for entry in sorted(os.listdir(root)):
        if entry not in SKIP:
            os.symlink(os.path.join(root, entry), os.path.join(copy, entry))
    return copy


def spaced(text):
    """Text with its runs of blanks made single, so a realigned line still matches."""
    return " ".join(text.split())


def mutate(copy, row):
    """Apply the row's change; return a note, or None when it cannot apply."""
    path = os.path.join(copy, row["file"])
    if not os.path.exists(path):
        return None, "file is gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    note = f"line {number}"
    old = spaced(row["old"])
    if not (0 < number <= len(lines) and spaced(lines[number - 1]) == old):
        matches = [n for n, text in enumerate(lines, 1) if spaced(text) == old]
        if len(matches) != 1:
            return None, "line is gone" if not matches else "old text is on several lines"
        number = matches[0]
        note = f"moved to line {number}"
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return note, None


def prepare(args):
    root = os.getcwd()
    _, rows = read_table(args.table)
    units = read_units(args.units)
    tests = read_tests(args.tests)
    os.makedirs(args.out)
    runs = []
    baselines = set()
    for row in rows:
        if row["unit"] not in units:
            continue
        folder = os.path.join(args.out, row["id"])
        os.makedirs(folder)
        if row["test"] not in tests:
            write_verdict(folder, "no test", f"{row['test']} is not in {args.tests}")
            continue
        copy = make_copy(root, folder)
        note, problem = mutate(copy, row)
        if problem:
            write_verdict(folder, "not applied", problem)
            continue
        with open(os.path.join(folder, "note"), "w") as handle:
            handle.write(note + "\n")
        run = row["test"] + (".vl" if tests[row["test"]] == "verilator" else ".sim")
        with open(os.path.join(folder, "run"), "w") as handle:
            handle.write(run + "\n")
        runs.append(os.path.join(folder, "verdict"))
        baselines.add(run)

    # the same tests on an unchanged copy
    for run in sorted(baselines):
        folder = os.path.join(args.out, "base-" + run)
        os.makedirs(folder)
        make_copy(root, folder)
        with open(os.path.join(folder, "run"), "w") as handle:
            handle.write(run + "\n")
        runs.append(os.path.join(folder, "verdict"))
    with open(os.path.join(args.out, "runs"), "w") as handle:
        handle.write("\n".join(runs) + "\n")
    return 0


def apply_row(args):
    _, rows = read_table(args.table)
    row = next((r for r in rows if r["id"] == args.row), None)
    if row is None:
        print(f"{args.row} is not in {args.table}")
        return 1
    if os.path.exists(args.out):
        if not os.path.isdir(os.path.join(args.out, "root")):
            print(f"{args.out} exists and holds no copy")
            return 1
        shutil.rmtree(args.out)
    os.makedirs(args.out)
    note, problem = mutate(make_copy(os.getcwd(), args.out), row)
    print(f"{args.row}: {problem or note}")
    return 1 if problem else 0


# ---- Verdict ----
def judge(args):
    with open(os.path.join(args.folder, "run")) as handle:
        run = handle.read().strip()
    test = os.path.join(args.folder, "build", "test", run)
    try:
        with open(os.path.join(test, "result")) as handle:
            result = handle.read().strip()
    except FileNotFoundError:
        write_verdict(args.folder, "does not build", "no result, see make.log")
        return 0
    with open(os.path.join(test, "log"), errors="replace") as handle:
        log = handle.read()
    evidence = [line.strip() for line in log.split("\n")
                if TEST_FAILED.search(line) or CHECKER.search(line)]
    if args.seconds >= args.timeout:
        write_verdict(args.folder, "timed out", f"stopped after {args.seconds} s")
    elif result == "PASS":
        write_verdict(args.folder, "survived", "test passed")
    elif evidence and (TEST_ENDED.search(log) or run.endswith(".vl")):
        write_verdict(args.folder, "killed", evidence[0][:120])
    elif not TEST_ENDED.search(log):
        write_verdict(args.folder, "does not build", "the test never ran, see its log")
    else:
        write_verdict(args.folder, "no verdict", "failed without a check, see its log")
    return 0


# ---- Report ----
def report(args):
    header, rows = read_table(args.table)
    units = read_units(args.units)
    failed = False
    counts = {}

    # unchanged copies first: a test that fails without a mutant kills nothing
    broken = set()
    if os.path.isdir(args.out):
        for entry in sorted(os.listdir(args.out)):
            if entry.startswith("base-"):
                verdict, detail = read_verdict(os.path.join(args.out, entry))
                if verdict != "survived":
                    broken.add(entry[5:].rsplit(".", 1)[0])
                    print(f"FAIL   {entry[5:]} fails without a mutant: {verdict}, {detail}")
                    failed = True

    waived = sum(1 for row in rows if row["status"] == "waived")
    for row in rows:
        if row["unit"] not in units:
            counts["not enabled"] = counts.get("not enabled", 0) + 1
            continue
        verdict, detail = read_verdict(os.path.join(args.out, row["id"]))
        if row["test"] in broken and verdict in ("killed", "survived"):
            verdict, detail = "no verdict", f"{row['test']} fails without a mutant"
        excused = row["status"] in ("equivalent", "waived") and row["reason"].strip()
        if verdict == "killed":
            word = "KILLED"
            if row["status"] in ("equivalent", "waived"):
                word = "FAIL"
                detail = f"killed, but marked {row['status']}: {detail}"
                failed = True
        elif verdict in ("survived", "timed out") and excused:
            word = row["status"].upper()
            detail = row["reason"]
        elif verdict in ("does not build", "not applied"):
            word = "NOCOUNT"
        elif verdict == "survived":
            word = "SURVIVED"
            failed = True
        else:
            word = "FAIL"
            detail = f"{verdict}, {detail}"
            failed = True
        counts[word.lower()] = counts.get(word.lower(), 0) + 1
        place = f"{row['file']}:{row['line']}"
        note = os.path.join(args.out, row["id"], "note")
        if os.path.exists(note):
            with open(note) as handle:
                moved = handle.read().strip()
            if moved.startswith("moved"):
                place += f" ({moved})"
        print(f"{word:<11} {row['id']}  {row['unit']:<9} {row['test']:<16} {place}  {detail}")
        if args.update and verdict in ("killed", "survived", "timed out") and not excused:
            row["status"] = "killed" if verdict == "killed" else "survived"

    if waived > MAX_WAIVED:
        print(f"FAIL   {waived} rows are waived, at most {MAX_WAIVED} may be")
        failed = True
    for row in rows:
        if row["status"] in ("equivalent", "waived") and not row["reason"].strip():
            print(f"FAIL   {row['id']} is {row['status']} without a reason")
            failed = True
    summary = ", ".join(f"{n} {v}" for v, n in sorted(counts.items()))
    print(f"mutants: {summary or 'no row ran'}")
    if args.update:
        write_table(args.table, header, rows)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    sub = parser.add_subparsers(dest="command", required=True)
    step = sub.add_parser("prepare")
    step.add_argument("table")
    step.add_argument("units")
    step.add_argument("out")
    step.add_argument("--tests", default="dv/tests.mk")
    step = sub.add_parser("judge")
    step.add_argument("folder")
    step.add_argument("seconds", type=int)
    step.add_argument("timeout", type=int)
    step = sub.add_parser("report")
    step.add_argument("table")
    step.add_argument("units")
    step.add_argument("out")
    step.add_argument("--update", action="store_true", help="write the verdicts into the table")
    step = sub.add_parser("apply")
    step.add_argument("table")
    step.add_argument("row")
    step.add_argument("out")
    args = parser.parse_args()
    return {"prepare": prepare, "judge": judge, "report": report,
            "apply": apply_row}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
