#!/usr/bin/env python3
"""Draw the one-line RTL mutants into dv/mutants/mutants.csv."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile

MUTANTS = "dv/mutants"
TABLE = f"{MUTANTS}/mutants.csv"
DRAWN = f"{MUTANTS}/drawn.txt"
SEED = f"{MUTANTS}/seed.hex"
OPERATORS = f"{MUTANTS}/operators.txt"
NOT_UNITS = {"common", "include", "lint", "top"}
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "context", "test", "caught_by",
          "status"]
HEADER = ("# Deliberate test bugs. Each row is a one-line fault that the runner plants in a\n"
          "# copy of the tree under build/mutants, never in the product. Rows are only\n"
          "# added; one leaves only if it does not build or its line is gone.\n")

SKIP = re.compile(r"^\s*(end|begin|else\b\s*(begin)?\s*$|always|initial|for\b|case|casez|endcase"
                  r"|module|endmodule|input|output|inout|reg\b|integer|genvar|localparam"
                  r"|parameter|function|endfunction|task|endtask|generate|endgenerate|`|\.|\)|default\s*:\s*begin)")
RESET_IF = re.compile(r"^\s*(end\s+else\s+)?if\s*\(\s*!\s*rst_n\s*\)")
IF_LINE = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
CONTROL_NAME = re.compile(r"(valid|ready|state|busy|count|cnt|ptr|head|tail|credit|pend|full|empty"
                          r"|done|req|ack|gnt|grant|stall|phase|wrap|enable|_en\b|start|last|first"
                          r"|hit|match|sel|mask|wait|idle|stop|abort|drain|fire|flag|error|err\b"
                          r"|take|push|pop|alloc|free|used|avail|level|fin\b|_fin)", re.I)
CONTROL_OP = re.compile(r"==|!=|&&|\|\||[^<>=!]<[^<=]|[^-<>=]>[^>=]|<=|>=|!\s*[\w(]")


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def balanced(text):
    return all(text.count(a) == text.count(b) for a, b in ("()", "[]", "{}"))


def assignment(text):
    """Index just past the assignment operator, or None."""
    depth = 0
    for i, ch in enumerate(text):
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif ch == "=" and depth == 0:
            before = text[i - 1] if i else ""
            after = text[i + 1] if i + 1 < len(text) else ""
            if after == "=" or before in "!=>":
                return None
            return i + 1
        elif ch == "?" and depth == 0:
            return None
    return None


def region(text):
    """The part of a statement line that may be mutated, as (start, end, is_if)."""
    code = code_part(text)
    if not code.strip() or SKIP.match(code) or RESET_IF.match(code) or not balanced(code):
        return None
    match = IF_LINE.match(code)
    if match:
        start = match.end()
        depth = 1
        for i in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[i], 0)
            if depth == 0:
                return start, i, True
        return None
    if not code.endswith(";"):
        return None
    label = re.match(r"^\s*[\w']+\s*:\s*(?!=)", code)
    offset = label.end() if label and "?" not in code[:label.end()] else 0
    body = code[offset:]
    if not re.match(r"^\s*(wire|assign)\b", body) and re.match(r"^\s*\w+\s*\(", body):
        return None
    eq = assignment(body)
    if eq is None:
        return None
    return offset + eq, len(code) - 1, False


def reset_branches(lines):
    """Line numbers inside an asynchronous reset branch."""
    inside, level, reset_level, found = False, 0, 0, set()
    for number, text in enumerate(lines, 1):
        code = code_part(text)
        level -= len(re.findall(r"\bend\b", code))
        if inside and level <= reset_level:
            inside = False
        if inside:
            found.add(number)
        if RESET_IF.match(code) and re.search(r"\bbegin\b", code):
            inside, reset_level = True, level
        level += len(re.findall(r"\bbegin\b", code))
    return found


def same(a, b):
    return " ".join(a.split()) == " ".join(b.split())


def before(lines, number):
    """The nearest non-blank line above a line, which tells apart lines of the same text."""
    for text in reversed(lines[:number - 1]):
        if text.strip():
            return text
    return ""


def place(lines, row):
    """Where a row's old text is now, as (line, None), or (None, why) if it cannot be placed.

    The text must still follow its context line, so that a line that is gone is
    not mistaken for another line of the same text. The draw takes no line of a
    reset branch, so neither does the search.
    """
    in_reset = reset_branches(lines)
    found = [i + 1 for i, text in enumerate(lines) if same(text, row["old"]) and i + 1 not in in_reset]
    if not found:
        return None, "gone"
    matches = [m for m in found if same(before(lines, m), row.get("context") or "")]
    if not matches:
        return None, f"moved: the text is at line {' '.join(map(str, found))} but not after its context line"
    # the line may have moved, so we take the match nearest to where it was
    number = int(row["line"])
    return min(matches, key=lambda match: (abs(match - number), match)), None


def depth_map(text):
    depths, depth = [], 0
    for ch in text:
        if ch in ")]}":
            depth -= 1
        depths.append(depth)
        if ch in "([{":
            depth += 1
    return depths


def in_brackets(text, pos):
    """True inside a select or a replication count, where a change alters widths."""
    if text[:pos].count("[") > text[:pos].count("]"):
        return True
    return any(m.start(1) <= pos < m.end(1) for m in re.finditer(r"\{\s*(\([^(){}]*\))\s*\{", text))


def first_match(pattern, text, start, end, keep=lambda m: True):
    for m in re.finditer(pattern, text[start:end]):
        if keep(m):
            return start + m.start(), start + m.end(), m
    return None


# operators, each (line, start, end, is_if) -> new line or None

def invert_condition(line, start, end, is_if):
    if not is_if:
        return None
    return line[:start] + "!(" + line[start:end] + ")" + line[end:]


def replace_first(line, start, end, pattern, table, keep=lambda m: True):
    found = first_match(pattern, line, start, end, keep)
    if not found:
        return None
    a, b, m = found
    return line[:a] + table[m.group(0)] + line[b:]


def swap_and_or(line, start, end, is_if):
    return replace_first(line, start, end, r"&&|\|\|", {"&&": "||", "||": "&&"})


def swap_eq_ne(line, start, end, is_if):
    return replace_first(line, start, end, r"(?<![=!])(==|!=)(?!=)", {"==": "!=", "!=": "=="})


def shift_compare(line, start, end, is_if):
    table = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_first(line, start, end, r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", table)


def add_sub(line, start, end, is_if):
    def binary(m):
        pos = start + m.start()
        before = line[start:pos].rstrip()
        return (before and (before[-1].isalnum() or before[-1] in "_)]}'")
                and not in_brackets(line, pos) and line[pos + 1:pos + 2] != ":")
    return replace_first(line, start, end, r"[+-]", {"+": "-", "-": "+"}, binary)


def const_plus_one(line, start, end, is_if):
    pattern = r"(?<![\w'$.])(\d+)'([bdh])([0-9a-fA-F_]+)|(?<![\w'$.])(\d+)(?![\w'{])"
    keep = lambda m: not in_brackets(line, start + m.start())
    found = first_match(pattern, line, start, end, keep)
    if not found:
        return None
    a, b, m = found
    if m.group(4):
        text = str(int(m.group(4)) + 1)
    else:
        width, base = int(m.group(1)), m.group(2)
        radix = {"b": 2, "d": 10, "h": 16}[base]
        value = (int(m.group(3).replace("_", ""), radix) + 1) % (1 << width)
        digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        text = f"{width}'{base}{digits}"
    return line[:a] + text + line[b:]


def swap_bit(line, start, end, is_if):
    found = first_match(r"\[(\d+)\]", line, start, end,
                        lambda m: not in_brackets(line, start + m.start()))
    if not found:
        return None
    a, b, m = found
    index = int(m.group(1))
    return line[:a] + f"[{index - 1 if index else 1}]" + line[b:]


def drop_term(line, start, end, is_if):
    text = line[start:end]
    if "?" in text:
        return None
    depths = depth_map(text)
    cut = None
    for m in re.finditer(r"&&|\|\||(?<![&|~^])[&|^](?![&|~^=])", text):
        if depths[m.start()] == 0 and text[:m.start()].strip():
            cut = m.start()
    if cut is None:
        return None
    return line[:start] + text[:cut].rstrip() + line[end:]


OPERATOR_CODE = {f.__name__: f for f in (invert_condition, swap_and_or, swap_eq_ne, shift_compare,
                                         add_sub, const_plus_one, swap_bit, drop_term)}


def operators():
    names = []
    for text in open(OPERATORS):
        if text.strip() and not text.startswith("#"):
            names.append(text.split()[0])
    return names


def mutations(line, names):
    spot = region(line)
    if not spot:
        return []
    found = []
    for name in names:
        new = OPERATOR_CODE[name](line, *spot)
        if new is not None and new != line:
            found.append((name, new))
    return found


def classify(line):
    code = code_part(line)
    spot = region(line)
    if spot[2] or re.match(r"^\s*\w+\s*:", code):
        return "control"
    left = code[:spot[0]]
    if CONTROL_NAME.search(left) or CONTROL_OP.search(" " + code[spot[0]:spot[1]] + " "):
        return "control"
    return "data"


def unit_tests(unit):
    path = f"dv/unit/{unit}/tests.mk"
    if os.path.exists(path):
        names = re.findall(r"^UNIT_TESTS\s*\+=\s*(\S+)", open(path).read(), re.M)
        if names:
            return names[0]
    return "top"


def shuffled(items):
    result = subprocess.run(["shuf", f"--random-source={SEED}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def builds(snapshot, unit, path, number, new):
    """Lint the unit with the fault in place; a fault that does not build is not drawn."""
    with tempfile.TemporaryDirectory() as scratch:
        shutil.copytree(snapshot, scratch, dirs_exist_ok=True)
        lines = open(f"{snapshot}/{path}").read().split("\n")
        if new is not None:
            lines[number - 1] = new
        open(f"{scratch}/{path}", "w").write("\n".join(lines))
        command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                   "-f", "dv/sim/stubs.f", "-f", "rtl/common/common.f", "-f", f"rtl/{unit}/{unit}.f",
                   "--top-module", f"nd_{unit}"]
        return subprocess.run(command, cwd=scratch, capture_output=True).returncode == 0


def source_file(source, unit):
    return next(path for path in sorted(source) if path.startswith(f"rtl/{unit}/"))


def write_table(path, rows):
    with open(path, "w", newline="") as out:
        out.write(HEADER)
        writer = csv.DictWriter(out, FIELDS, lineterminator="\n", extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def remove(path, ident, reason):
    rows = [r for r in csv.DictReader(l for l in open(path) if not l.startswith("#"))]
    row = next((r for r in rows if r["id"] == ident), None)
    if row is None:
        sys.exit(f"{path} has no row {ident}")
    # a row leaves only if its line is gone or its fault does not build
    present = os.path.exists(row["file"]) and place(open(row["file"]).read().split("\n"), row)[0]
    if present and not reason.startswith("does not build"):
        sys.exit(f"{ident}: its line is still in {row['file']}; a row with its line in place leaves "
                 f"only with a reason that starts with 'does not build'")
    write_table(path, [r for r in rows if r["id"] != ident])
    with open(DRAWN, "a") as out:
        out.write(f"{ident} left the table: {reason}\n\n")
    print(f"{ident} removed from {path}")


def changed_lines(rev):
    """Line numbers of every RTL file that differ from revision rev, by path."""
    diff = subprocess.run(["git", "diff", "-U0", rev, "--", "rtl"], capture_output=True, text=True,
                          check=True).stdout
    found = {}
    path = None
    for text in diff.split("\n"):
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            start, _, count = re.match(r"@@ -\S+ \+(\d+)(,(\d+))? @@", text).groups()
            count = 1 if count is None else int(count)
            found.setdefault(path, set()).update(range(int(start), int(start) + count))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--add", nargs="*", default=None,
                        help="later draw: add rows for these units only")
    parser.add_argument("--remove", nargs=2, metavar=("ID", "REASON"),
                        help="take a row out whose line is gone or whose fault does not build")
    parser.add_argument("--since", metavar="REV",
                        help="with --add: draw only from lines added or changed since this revision")
    parser.add_argument("--table", default=TABLE)
    args = parser.parse_args()

    if args.remove:
        remove(args.table, *args.remove)
        return

    rows = []
    if os.path.exists(args.table):
        if args.add is None:
            sys.exit(f"{args.table} exists: the draw is made once, later draws use --add")
        rows = [r for r in csv.DictReader(l for l in open(args.table) if not l.startswith("#"))]
    taken = {(r["file"], r["old"]) for r in rows}
    if args.since and args.add is None:
        sys.exit("--since goes with --add")
    recent = changed_lines(args.since) if args.since else None

    # ids are never reused, also not those of rows that have left
    kept = len(rows)
    earlier = sum(int(n) for n in re.findall(r"^draw of (\d+)", open(DRAWN).read(), re.M)) \
        if os.path.exists(DRAWN) else 0
    first_id = max([earlier] + [int(r["id"][1:]) for r in rows]) + 1
    names = operators()

    # the RTL may change while we draw, so everything is read from one copy
    snapshot = tempfile.mkdtemp()
    for folder in ("rtl", "dv/sim"):
        shutil.copytree(folder, f"{snapshot}/{folder}")
    source = {}

    rtl = f"{snapshot}/rtl"
    units = sorted(d for d in os.listdir(rtl) if d not in NOT_UNITS and os.path.isdir(f"{rtl}/{d}")
                   and any(f.endswith(".v") for f in os.listdir(f"{rtl}/{d}")))
    if args.add:
        units = [u for u in units if u in args.add]
    pools = {}
    for unit in units:
        for name in sorted(os.listdir(f"{rtl}/{unit}")):
            if not name.endswith(".v"):
                continue
            path = f"rtl/{unit}/{name}"
            lines = source[path] = open(f"{snapshot}/{path}").read().split("\n")
            in_reset = reset_branches(lines)
            for number, line in enumerate(lines, 1):
                if number in in_reset or (path, line.strip()) in taken:
                    continue
                if recent is not None and number not in recent.get(path, ()):
                    continue
                if mutations(line, names):
                    pools.setdefault((unit, classify(line)), []).append(f"{path}:{number}")

    # slots alternate control and data over the units in shuffled order
    order = shuffled(units)
    slots = []
    for i in range(args.control + args.data):
        kind = "control" if i % 2 == 0 else "data"
        if sum(1 for s in slots if s[1] == kind) >= (args.control if kind == "control" else args.data):
            kind = "data" if kind == "control" else "control"
        slots.append((order[i % len(order)], kind))

    broken = [u for u in units if not builds(snapshot, u, source_file(source, u), 1, None)]
    if broken:
        sys.exit(f"these units do not build as they are, so nothing was drawn: {' '.join(broken)}")

    drawn = {key: shuffled(pool) for key, pool in pools.items()}
    log = []
    for unit, kind in slots:
        key = (unit, kind)
        while drawn.get(key):
            path, number = drawn[key].pop(0).rsplit(":", 1)
            number = int(number)
            line = source[path][number - 1]
            choices = mutations(line, names)
            if not choices:
                continue
            first = number % len(choices)
            for name, new in choices[first:] + choices[:first]:
                if builds(snapshot, unit, path, number, new):
                    break
            else:
                log.append(f"{path}:{number} {kind} no operator builds, next line taken")
                continue
            ident = f"M{first_id + len(rows) - kept:02d}"
            context = before(source[path], number).strip()
            rows.append({"id": ident, "unit": unit, "file": path, "line": number,
                         "kind": kind, "operator": name, "old": line.strip(), "new": new.strip(),
                         "context": context,
                         "test": unit_tests(unit), "caught_by": "", "status": "drawn"})
            log.append(f"{ident} {path}:{number} {kind} {name}")
            break
        else:
            sys.exit(f"no {kind} line left in {unit}")

    shutil.rmtree(snapshot)
    write_table(args.table, rows)
    with open(DRAWN, "a") as out:
        counts = ", ".join(f"{u} {len(pools.get((u, 'control'), []))}/{len(pools.get((u, 'data'), []))}"
                           for u in units)
        out.write(f"draw of {len(slots)} over {' '.join(order)}\n")
        out.write(f"candidates (control/data): {counts}\n")
        out.write("\n".join(log) + "\n\n")
    print(f"{len(slots)} mutants drawn into {args.table}")


if __name__ == "__main__":
    main()
