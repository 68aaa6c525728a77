#!/usr/bin/env python3
# ============================================================================
# draw.py : Draw mutant lines and faults into the table
# ============================================================================

import argparse
import os
import re
import subprocess
import sys

UNITS = ["aw_csr", "aw_sched", "aw_mask", "aw_ptw", "aw_fetch", "aw_kvbuf",
         "aw_qk", "aw_smax", "aw_pv", "aw_out", "aw_append", "aw_merge"]

# Shared library modules counted in the share of one unit
LIBRARY_OWNERS = {"aw_fp_kv8_to_bf16": "aw_pv"}

# Modules that only merge jobs run
MERGE_ONLY = ("aw_merge", "aw_sched_merge")

# Names that belong to tree masks
TREE_NAMES = re.compile(r"tree|j0|jq|block_only|block_low|qp_prev")

OPERATORS = ["eq_flip", "rel_bound", "and_or", "logic_and_or", "add_sub",
             "const_bit", "negate", "index_shift", "reset_flip", "swap"]

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new",
           "test", "status", "reason"]

HEADER = """\
# Mutant table. Every row is a deliberate test bug: make mutants applies it
# to a copy of rtl/ in the build folder, never to the design. Rows are only
# added by later draws, and a row leaves only when it does not build or its
# line is gone. Status is not run, killed, survived, equivalent or waived.
"""

CONTROL_WORDS = set("""
valid ready busy state st fsm phase step cnt count ptr idx index head tail en
enable flag pend pending done last first full empty err error grant req ack
take fire issue hold urgent credit credits sel start abort stall run tag older
pick elig active sent avail room fail ok want go stop clear set push pop free
own owner lock seq mode kill flush cancel known fresh empties load init wait
match hit miss need left rank code status beat beats level wr rd live end
write read outstanding inflight pushed popped any slot ctx bank turn next
""".split())

DATA_WORDS = set("""
data addr sum acc mant exp score weight max val value scale prod out result
lse word bits rest page cand min plus user desc lane row col dot mul add
""".split())

TOKEN = re.compile(r"""
 (?P<num>\d+\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+|'[01]|\d[\d_]*)
|(?P<id>[A-Za-z_][\w$]*|`\w+)
|(?P<op>===|!==|==|!=|<=|>=|<<<|>>>|<<|>>|&&|\|\||~&|~\||~\^|\^~|\+:|-:
   |[-+*/%<>!~&|^?:=])
|(?P<open>[\[\](){}])
|(?P<ws>\s+)
|(?P<other>.)
""", re.X)

DECL = re.compile(r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam"
                  r"|parameter|logic|real|time)\b")
STRUCT = re.compile(r"^\s*(end\b|begin\b|else\b|always\b|initial\b|endcase\b"
                    r"|case\b|casez\b|casex\b|for\b|generate\b|endgenerate\b"
                    r"|endmodule\b|module\b|`|\);|\)\s*\w*\s*\(|\.\w+\s*\()")
LABEL = re.compile(r"^\s*((?:[A-Za-z_]\w*|\d+'[bBdDhH][0-9a-fA-F_]+|default)"
                   r"(?:\s*,\s*(?:[A-Za-z_]\w*|\d+'[bBdDhH][0-9a-fA-F_]+))*)"
                   r"\s*:(?!:)\s*")
CONSTANT = re.compile(r"(\{\s*\(?[\w\s]+\)?\s*\{)?\d*'?[bBdDhH]?[0-9a-fA-F_]+\}*\s*;")
SIGNAL = re.compile(r"^\s*(?:input|output|inout)?\s*(?:wire|reg|logic)?\s*"
                    r"(?:signed\s+)?(\[[^\]]*\])?\s*([A-Za-z_]\w*)\s*"
                    r"(\[[^\]]*\])?\s*[;=]")


# ---- Tokens ----
def tokens(text):
    out = []
    for match in TOKEN.finditer(text):
        out.append([match.lastgroup, match.group(), match.start()])
    return out


def masks(toks):
    """Mark tokens inside [] or inside a replication count."""
    inside = []
    square = 0
    stack = []
    previous = None
    for tok in toks:
        kind, text = tok[0], tok[1]
        skip = square > 0 or any(stack)
        if text == "[":
            square += 1
        elif text == "]":
            square -= 1
        elif text == "(":
            stack.append(previous is not None and previous[1] == "{")
        elif text == ")" and stack:
            stack.pop()
        inside.append(skip or text in "[]")
        if kind != "ws":
            previous = tok
    return inside


def is_binary(sig, index):
    if index == 0:
        return False
    kind, text = sig[index - 1][0], sig[index - 1][1]
    return kind in ("id", "num") or text in (")", "]", "}")


def splice(text, start, old, new):
    return text[:start] + new + text[start + len(old):]


def flip_number(text):
    match = re.fullmatch(r"(\d+\s*'[sS]?)([bBdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        base = {"b": 2, "d": 10, "h": 16}[match.group(2).lower()]
        digits = match.group(3).rstrip("_")
        last = int(digits[-1], base) ^ 1
        digit = "0123456789abcdef"[last]
        if match.group(2) in "BH":
            digit = digit.upper()
        return match.group(1) + match.group(2) + digits[:-1] + digit
    if re.fullmatch(r"\d+", text):
        return str(int(text) ^ 1)
    return None


# ---- Operators ----
def apply(operator, code, spans, line_kind, in_reset, signals):
    """Return the line with one fault, or None where the operator fits not."""
    for start, end in spans:
        region = code[start:end]
        toks = tokens(region)
        hidden = masks(toks)
        sig = [t + [h] for t, h in zip(toks, hidden) if t[0] != "ws"]
        new = fault(operator, region, sig, line_kind, in_reset, signals)
        if new is not None and new != region:
            return code[:start] + new + code[end:]
    return None


def fault(operator, region, sig, line_kind, in_reset, signals):
    if operator == "reset_flip":
        if not in_reset or line_kind != "stmt":
            return None
        body = region.strip()
        match = re.fullmatch(r"(\{[^{}]+\{)(1'b[01])(\}\})", body)
        if match:
            return region.replace(body, match.group(1) + flip_number(match.group(2)) + match.group(3))
        flipped = flip_number(body)
        if flipped is not None:
            return region.replace(body, flipped)
        return region.replace(body, "~(" + body + ")")
    if in_reset and operator == "const_bit":
        return None
    if operator == "negate":
        if line_kind == "if":
            return "!(" + region.strip() + ")"
        for kind, text, start, hide in sig:
            if text == "!" and not hide:
                return splice(region, start, "!", "")
        return None
    for index, (kind, text, start, hide) in enumerate(sig):
        if hide and operator != "index_shift":
            continue
        binary = is_binary(sig, index)
        if operator == "eq_flip" and text in ("==", "!="):
            return splice(region, start, text, "!=" if text == "==" else "==")
        if operator == "rel_bound" and text in ("<", "<=", ">", ">=") and binary:
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text]
            return splice(region, start, text, swap)
        if operator == "and_or" and text in ("&", "|"):
            return splice(region, start, text, "|" if text == "&" else "&")
        if operator == "logic_and_or" and text in ("&&", "||"):
            return splice(region, start, text, "||" if text == "&&" else "&&")
        if operator == "add_sub" and text in ("+", "-") and binary:
            return splice(region, start, text, "-" if text == "+" else "+")
        if operator == "const_bit" and kind == "num":
            flipped = flip_number(text)
            if flipped is not None:
                return splice(region, start, text, flipped)
        if operator == "index_shift" and text == "[" and index > 0 and sig[index - 1][0] == "id":
            close = next((k for k in range(index + 1, len(sig)) if sig[k][1] == "]"), None)
            if close is None:
                continue
            inner = region[start + 1:sig[close][2]]
            parts = inner.split(":")
            if all(re.fullmatch(r"\s*\d+\s*", p) for p in parts) and len(parts) <= 2:
                step = -1 if int(parts[-1]) > 0 else 1
                shifted = ":".join(str(int(p) + step) for p in parts)
                return region[:start + 1] + shifted + region[sig[close][2]:]
            if len(parts) == 1 and "+:" not in inner and "-:" not in inner:
                return region[:start + 1] + inner + " + 1'b1" + region[sig[close][2]:]
        if operator == "swap" and kind == "id" and text in signals:
            return splice(region, start, text, signals[text])
    return None


# ---- Lines ----
def statement_spans(code):
    """Expression spans and kind of one code line."""
    end = len(code.rstrip().rstrip(";").rstrip())
    label = LABEL.match(code)
    offset = 0
    if label and "?" not in code[:label.end()] and not re.match(r"^\s*(assign|wire)\b", code):
        offset = label.end()
    rest = code[offset:]
    head = re.match(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(", rest)
    if head:
        depth = 1
        pos = head.end()
        while pos < len(rest) and depth:
            depth += {"(": 1, ")": -1}.get(rest[pos], 0)
            pos += 1
        cond = (offset + head.end(), offset + pos - (0 if depth else 1))
        spans = [cond]
        tail = rest[pos:]
        if not depth and tail.strip() and not re.match(r"^\s*begin\b", tail):
            inner, _ = statement_spans(" " * (offset + pos) + tail)
            spans += inner
        return spans, "if" if not depth else "if_open"
    match = re.match(r"^\s*assign\s+[^=]*?=(?!=)\s*", rest)
    if not match:
        match = re.match(r"^\s*wire\b[^=]*?=(?!=)\s*", rest)
    if match:
        return [(offset + match.end(), end)], "assign"
    depth = 0
    for kind, text, start in tokens(rest):
        if text in "[{(":
            depth += 1
        elif text in "]})":
            depth -= 1
        elif depth == 0 and text in ("<=", "="):
            if start == 0 or not re.match(r"^\s*[A-Za-z_{]", rest):
                return [], None
            return [(offset + start + len(text), end)], "stmt"
    return [], None


def lhs_name(code):
    match = re.match(r"^\s*(?:[A-Za-z_]\w*\s*:\s*)?(?:assign\s+|wire\b[^=]*?\b(?=\w+\s*=))?"
                     r"\{?\s*([A-Za-z_]\w*)", code)
    return match.group(1) if match else ""


def classify(name, kind, in_reset):
    if kind in ("if", "if_open") or in_reset:
        return "control"
    words = re.sub(r"_(q|d|r|s\d+|next|nxt|reg)$", "", name).split("_")
    if words and words[-1] in CONTROL_WORDS:
        return "control"
    if words and words[-1] in DATA_WORDS:
        return "data"
    return "control" if any(w in CONTROL_WORDS for w in words) else "data"


def signals_of(lines):
    """Each signal and its neighbour of the same declared width."""
    declared = []
    for line in lines:
        code = line.split("//")[0]
        if not re.match(r"^\s*(input|output|inout|wire|reg)\b", code):
            continue
        match = SIGNAL.match(code)
        if match and match.group(2) not in ("clk", "rst_n", "signed"):
            key = ((match.group(1) or "").replace(" ", ""), (match.group(3) or "").replace(" ", ""))
            declared.append((match.group(2), key))
    neighbour = {}
    for index, (name, key) in enumerate(declared):
        same = [n for n, k in declared if k == key and n != name]
        if not same:
            continue
        later = [n for n, k in declared[index + 1:] if k == key]
        neighbour[name] = later[0] if later else same[-1]
    return neighbour


def candidates(text):
    """Yield (line number, class, {operator: new line}) for one file."""
    lines = text.split("\n")
    signals = signals_of(lines)
    in_header = False
    in_block_comment = False
    depth = 0
    reset_depth = None
    open_kind = None
    open_name = ""
    for number, line in enumerate(lines, 1):
        code = line
        if in_block_comment:
            if "*/" not in code:
                continue
            code = " " * (code.index("*/") + 2) + code[code.index("*/") + 2:]
            in_block_comment = False
        if "/*" in code:
            in_block_comment = "*/" not in code[code.index("/*"):]
            code = code[:code.index("/*")]
        code = code.split("//")[0].rstrip()
        words = re.findall(r"\b(begin|end)\b", code)
        if re.match(r"^\s*module\b", code):
            in_header = True
        if in_header:
            if re.match(r"^\s*\);", code):
                in_header = False
            continue
        entering_reset = re.match(r"^\s*if\s*\(\s*!\s*rst_n\s*\)", code) is not None
        for word in words:
            depth += 1 if word == "begin" else -1
            if reset_depth is not None and depth <= reset_depth:
                reset_depth = None
        in_reset = reset_depth is not None
        if entering_reset:
            reset_depth = depth - 1 if "begin" in words else depth
        if not code.strip() or entering_reset:
            continue
        if open_kind:
            spans, kind, name = [(0, len(code))], "cont", open_name
            klass = classify(open_name, open_kind, in_reset)
            if open_kind == "if_open":
                closing = code.count(")") > code.count("(")
                if closing:
                    open_kind = None
            elif code.endswith(";"):
                open_kind = None
        else:
            if DECL.match(code) and not re.match(r"^\s*wire\b[^;]*=", code):
                continue
            if STRUCT.match(code) and not re.match(r"^\s*(end\s+)?else\s+if\b", code):
                continue
            spans, kind = statement_spans(code)
            if not spans or (kind == "assign" and CONSTANT.fullmatch(code[spans[0][0]:].strip())):
                continue
            name = lhs_name(code[LABEL.match(code).end():] if kind != "assign" and LABEL.match(code)
                            and "?" not in code else code)
            if name.startswith("unused"):
                continue
            klass = classify(name, kind, in_reset)
            if kind == "if_open":
                open_kind, open_name = kind, name
            elif kind != "if" and not code.endswith(";"):
                open_kind, open_name = kind, name
        others = {k: v for k, v in signals.items() if v != name}
        found = {}
        for operator in OPERATORS:
            new = apply(operator, code, spans, kind, in_reset, others)
            if new is not None and line.startswith(code):
                found[operator] = new + line[len(code):]
        if found:
            yield number, klass, found


# ---- Tests ----
def read_source(path, commit):
    if commit is None:
        with open(path) as handle:
            return handle.read()
    return subprocess.run(["git", "show", f"{commit}:{path}"], capture_output=True, text=True,
                          check=True).stdout


def changed_lines(path, since, commit, blank=False):
    """Line numbers that git diff -U0 shows as added or changed since a commit."""
    command = ["git", "diff", "-U0"] + (["-w"] if blank else []) + [since] + \
        ([commit] if commit else []) + ["--", path]
    diff = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def list_sources(paths, commit):
    if commit is None:
        return sorted(p for p in paths if p.endswith(".v"))
    listed = subprocess.run(["git", "ls-tree", "-r", "--name-only", commit, "--"] + paths,
                            capture_output=True, text=True, check=True).stdout.split()
    return sorted(p for p in listed if p.endswith(".v"))


def read_tests(path, commit):
    tests = []
    for line in read_source(path, commit).split("\n"):
        match = re.match(r"^\$\(call test,\s*([^,]+),\s*([^,]+),", line)
        if match:
            tests.append((match.group(1).strip(), match.group(2).strip()))
    return tests


def merge_test(text):
    low = text.lower()
    if re.search(r"err|fail|fault|rank|bad", low):
        return "merge_errors"
    if re.search(r"nan|_inf|inf_|neg", low):
        return "merge_special_values"
    return "merge_basic"


def tree_test(text):
    low = text.lower()
    if re.search(r"bad|_t\b|limit", low):
        return "tree_bad_t"
    if re.search(r"err|fail|rank", low):
        return "tree_line1_error"
    if re.search(r"nan|_inf|inf_", low):
        return "tree_hidden_special"
    if "append" in low:
        return "tree_append"
    if re.search(r"zero|hide|visible", low):
        return "tree_zero_row"
    if re.search(r"block_only|block_low|prev", low):
        return "tree_block_boundary"
    return "tree_random"


def top_test(unit, text, path=""):
    low = text.lower()
    if os.path.basename(path)[:-2].startswith(MERGE_ONLY) or "merge" in low:
        return merge_test(text)
    if TREE_NAMES.search(low):
        return tree_test(text)
    if "append" in low or unit == "aw_append":
        return "append"
    if "urgent" in low:
        return "urgent_start"
    if unit in ("aw_out", "aw_csr") and re.search(r"err|resp|status|wr", low):
        return "result_write_error"
    if unit in ("aw_mask", "aw_ptw", "aw_sched") and re.search(r"err|fault|code|rank", low):
        return "fault_order"
    if unit in ("aw_csr", "aw_out"):
        return "one_page"
    if unit in ("aw_qk", "aw_smax", "aw_pv"):
        return "random"
    return "multi_page"


def unit_test(unit, text, tests, path=""):
    own = [name for name, flist in tests if flist.startswith("dv/unit/" + unit[3:] + "/")]
    return own[0] if own else top_test(unit, text, path)


# ---- Shares ----
def shares(total, counts):
    """Rows for each unit: proportional, at least one, largest remainder."""
    whole = sum(counts.values())
    share = {u: 1 for u in counts}
    left = total - len(counts)
    exact = {u: left * counts[u] / whole for u in counts}
    for unit in counts:
        share[unit] += int(exact[unit])
    order = sorted(counts, key=lambda u: (-(exact[u] - int(exact[u])), UNITS.index(u)))
    for unit in order[:total - sum(share.values())]:
        share[unit] += 1
    return share


def split(need, control_target, lines_of):
    """Control and datapath rows for each unit, overall half and half.

    A unit gets no more rows of a class than it has candidate lines of it,
    and the odd control row then passes to the next unit that can take it.
    """
    control = {u: min(max(need[u] // 2, need[u] - lines_of[u][1]), lines_of[u][0]) for u in need}
    extra = control_target - sum(control.values())
    for unit in [u for u in UNITS if u in need and need[u] % 2]:
        if extra > 0 and control[unit] < min(need[unit], lines_of[unit][0]):
            control[unit] += 1
            extra -= 1
    return {u: (control[u], need[u] - control[u]) for u in need}


def unit_of(path):
    name = os.path.basename(path)[:-2]
    if name in LIBRARY_OWNERS:
        return LIBRARY_OWNERS[name]
    for unit in sorted(UNITS, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return None


# ---- Main ----
def main():
    parser = argparse.ArgumentParser(description="Draw mutant rows into the table.")
    parser.add_argument("files", nargs="+", help="unit files, or their folder with --commit")
    parser.add_argument("--commit", help="read the files and the test list from this commit")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--random-source", default="dv/mutants/random_source.bin")
    parser.add_argument("--tests", default="dv/tests.mk")
    parser.add_argument("--total", type=int, default=30)
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw only on lines added or changed since this commit")
    parser.add_argument("--ignore-space", action="store_true",
                        help="with --changed-since, leave out lines whose change is only spacing")
    parser.add_argument("--lines", action="append", default=[], metavar="FILE:FIRST-LAST",
                        help="draw only inside these line ranges, one range per use")
    parser.add_argument("--list", action="store_true", help="print the candidates only")
    args = parser.parse_args()

    # candidates
    ranges = {}
    for item in args.lines:
        match = re.fullmatch(r"(.+):(\d+)-(\d+)", item)
        if not match:
            parser.error(f"--lines takes FILE:FIRST-LAST, not {item}")
        ranges.setdefault(match.group(1), []).append((int(match.group(2)), int(match.group(3))))
    lines = {}
    texts = {}
    for path in list_sources(args.files, args.commit):
        unit = unit_of(path)
        if unit is None:
            continue
        texts[path] = read_source(path, args.commit).split("\n")
        changed = (changed_lines(path, args.changed_since, args.commit, args.ignore_space)
                   if args.changed_since else None)
        for number, klass, found in candidates("\n".join(texts[path])):
            if ranges and not any(first <= number <= last for first, last in ranges.get(path, [])):
                continue
            if changed is None or number in changed:
                lines[(path, number)] = (unit, klass, found)
    if args.list:
        for (path, number), (unit, klass, found) in sorted(lines.items()):
            print(f"{unit}\t{path}:{number}\t{klass}\t{' '.join(found)}")
        return 0

    # table so far
    rows = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            body = [line.rstrip("\n") for line in handle if not line.startswith("#")]
        rows = [dict(zip(COLUMNS, line.split("\t"))) for line in body[1:] if line]
    taken = {(row["file"], row["old"]) for row in rows}

    # shares still open
    counts = {u: sum(1 for v in lines.values() if v[0] == u) for u in UNITS}
    earlier = rows
    if args.changed_since or ranges:
        # A draw on changed lines or line ranges shares its own total among
        # the units that have such lines, and counts only the rows already
        # on those lines.
        counts = {u: n for u, n in counts.items() if n}
        drawn = {(path, texts[path][number - 1].strip()) for path, number in lines}
        earlier = [r for r in rows if (r["file"], r["old"]) in drawn]
    share = shares(args.total, counts)
    have = {u: sum(1 for r in earlier if r["unit"] == u) for u in counts}
    need = {u: max(0, share[u] - have[u]) for u in counts}
    have_control = sum(1 for r in earlier if r["class"] == "control")
    control_target = max(0, args.total // 2 - have_control)
    lines_of = {u: tuple(sum(1 for v in lines.values() if v[0] == u and v[1] == k)
                         for k in ("control", "data")) for u in counts}
    quota = split(need, control_target, lines_of)

    # one shuf over every candidate
    keys = [f"{path}:{number}" for path, number in sorted(lines)]
    result = subprocess.run(["shuf", "--random-source=" + args.random_source],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True)
    tests = read_tests(args.tests, args.commit)
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    added = []
    for key in result.stdout.split():
        path, number = key.rsplit(":", 1)
        unit, klass, found = lines[(path, int(number))]
        slot = 0 if klass == "control" else 1
        old = texts[path][int(number) - 1].strip()
        if quota[unit][slot] == 0 or (path, old) in taken:
            continue
        # the fitting operator used least so far, from a turn that rotates
        first = len(rows) % len(OPERATORS)
        used = [r["operator"] for r in rows]
        operator = min(found, key=lambda o: (used.count(o),
                                             (OPERATORS.index(o) - first) % len(OPERATORS)))
        new = found[operator].strip()
        row = {"id": f"m{next_id:02d}", "unit": unit, "file": path, "line": number,
               "class": klass, "operator": operator, "old": old, "new": new,
               "test": unit_test(unit, old, tests, path), "status": "not run", "reason": ""}
        rows.append(row)
        added.append(row)
        taken.add((path, old))
        next_id += 1
        q = list(quota[unit])
        q[slot] -= 1
        quota[unit] = tuple(q)

    # write
    with open(args.table, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']}  {row['unit']:<10} {row['class']:<8} {row['operator']:<13}"
              f"{row['file']}:{row['line']}")
    for unit in quota:
        if any(quota[unit]):
            print(f"{unit}: {sum(quota[unit])} row(s) still open, no candidate line")
    print(f"{len(added)} rows added, {len(rows)} in the table")
    return 0


if __name__ == "__main__":
    sys.exit(main())
