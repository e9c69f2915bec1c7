#!/usr/bin/env python3
"""Merge Verilator coverage data and report RTL lines, branches and cover points."""

import argparse
import collections
import os
import re
import shlex
import sys


def points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    for text in open(path, errors="replace"):
        match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\001")[1:]:
            key, _, value = item.partition("\002")
            fields[key] = value
        yield fields, int(match.group(2))


def line_span(fields):
    span = set()
    for part in (fields.get("S") or fields["l"]).split(","):
        low, _, high = part.partition("-")
        span.update(range(int(low), int(high or low) + 1))
    return span


def read_exclusions(path):
    """Rules as (file, kind, key, text, number); kind is function, cover, unit or line."""
    rules = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        try:
            words = shlex.split(text)
        except ValueError as error:
            sys.exit(f"{path}:{number}: {error}")
        kind = words[1] if len(words) > 1 else ""
        need = 5 if kind == "line" else 4
        if kind not in ("function", "cover", "unit", "line") or len(words) < need:
            sys.exit(f"{path}:{number}: expected FILE function NAME, FILE cover NAME, "
                     f"FILE unit NAME or FILE line N \"TEXT\", then the reason")
        rules.append((words[0], kind, words[2], words[3] if kind == "line" else None, number))
    return rules


def place_rules(rules):
    """Line spans of every rule in the sources as they are now, and the rules that match nothing."""
    spans, stale = {}, []
    for file, kind, key, text, number in rules:
        if kind in ("cover", "unit"):
            continue
        if not os.path.exists(file):
            stale.append((number, f"{file} does not exist"))
            continue
        source = [line.strip() for line in open(file, errors="replace")]
        if kind == "line":
            line = int(key)
            if line <= len(source) and source[line - 1] == text:
                spans[number] = (file, line, line)
                continue
            moved = [i + 1 for i, code in enumerate(source) if code == text]
            where = f"now at line {' '.join(map(str, moved))}" if moved else "gone"
            stale.append((number, f"{file}:{line} no longer reads \"{text}\" ({where})"))
            continue
        start = [i + 1 for i, code in enumerate(source)
                 if re.match(rf"function\b.*\b{re.escape(key)}\s*[;(]", code)]
        if len(start) != 1:
            stale.append((number, f"{file} has {len(start)} functions named {key}"))
            continue
        end = next((i + 1 for i in range(start[0], len(source)) if source[i].startswith("endfunction")), None)
        if end is None:
            stale.append((number, f"{file}: function {key} has no endfunction"))
            continue
        spans[number] = (file, start[0], end)
    return spans, stale


def excluded(spans, file, line, used):
    for number, (name, low, high) in spans.items():
        if name == file and low <= line <= high:
            used.add(number)
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--design", help="data whose points count, not its hits")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    parser.add_argument("--notes", default="", help="runs left out or changed, one a line with the reason")
    parser.add_argument("--top", nargs="*", default=[], help="data of the top-level runs")
    parser.add_argument("--unit", nargs="*", default=[], help="data of the unit runs")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    spans, stale = place_rules(rules)
    cover_rules = {(file, key): number for file, kind, key, _, number in rules if kind == "cover"}
    unit_rules = {(file, key): number for file, kind, key, _, number in rules if kind == "unit"}
    used = set()
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    # cover point hits of the top-level runs and of the unit runs
    covers = collections.defaultdict(lambda: [0, 0])

    top = set(args.top)
    inputs = ([args.design] if args.design else []) + args.top + args.unit
    missing = [path for path in inputs if not os.path.exists(path)]
    for path in [p for p in inputs if p not in missing]:
        scale = 0 if path == args.design else 1
        for fields, count in points(path):
            file, kind = fields.get("f", ""), fields.get("t", "")
            if kind in ("user", "covergroup"):
                # one point per source line, summed over every instance
                name = fields.get("o") or fields.get("h", "")
                covers[(file, int(fields["l"]), name)][0 if path in top else 1] += count * scale
            elif file.startswith("rtl/") and kind == "line":
                for line in line_span(fields):
                    lines[(file, line)] += count * scale
            elif file.startswith("rtl/") and kind == "branch":
                branches[(file, int(fields["l"]), fields.get("n"), fields.get("o"))] += count * scale
                # the statements of a branch count as lines too
                if fields.get("S"):
                    for line in line_span(fields):
                        lines[(file, line)] += count * scale

    # per file, then per unit and in total
    files = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    for (file, line), count in lines.items():
        if excluded(spans, file, line, used):
            files[file][4] += 1
            continue
        files[file][0] += count > 0
        files[file][1] += 1
    for (file, line, _, _), count in branches.items():
        if excluded(spans, file, line, used):
            files[file][4] += 1
            continue
        files[file][2] += count > 0
        files[file][3] += 1

    def row(name, hit, total, bhit, btotal, skip):
        if not total and not btotal:
            return f"{name:44} {'no line or branch points':>36} {skip:5}"
        return (f"{name:44} {hit:5}/{total:<5} {percent(hit, total):5.1f}% "
                f"{bhit:5}/{btotal:<5} {percent(bhit, btotal):5.1f}% {skip:5}")

    report = [f"{'file':44} {'lines':>11}{'':7} {'branches':>11}{'':7} excluded"]
    units = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    for file in sorted(files):
        report.append(row(file, *files[file]))
        unit = file.split("/")[1] if file.count("/") > 1 else "top"
        units[unit] = [a + b for a, b in zip(units[unit], files[file])]
    # every unit is listed, with or without points (nd_top holds wiring only)
    for entry in sorted(os.listdir("rtl")) if os.path.isdir("rtl") else []:
        folder = os.path.join("rtl", entry)
        if os.path.isdir(folder) and any(name.endswith(".v") for name in os.listdir(folder)):
            units[entry]
        elif entry.endswith(".v"):
            units["top"]
    report += ["", f"{'unit':44} {'lines':>11}{'':7} {'branches':>11}{'':7} excluded"]
    total = [sum(u[i] for u in units.values()) for i in range(5)]
    for unit in sorted(units):
        report.append(row(unit, *units[unit]))
    report.append(row("total", *total))
    hit, count_lines, bhit, count_branches, _ = total

    # what is left, so the tests can be aimed at it
    report.append("")
    for file in sorted(files):
        left = sorted(line for (name, line), count in lines.items()
                      if name == file and not count and not excluded(spans, name, line, set()))
        arms = sorted({f"{line} {arm}" for (name, line, _, arm), count in branches.items()
                       if name == file and not count and not excluded(spans, name, line, set())})
        if left:
            report.append(f"{file} lines not run: {' '.join(map(str, left))}")
        if arms:
            report.append(f"{file} branches not taken: {', '.join(arms)}")

    # cover points count from the top-level runs, the unit hits are shown beside them
    report.append("")
    unhit = []
    for (file, line, name), (top_count, unit_count) in covers.items():
        number = cover_rules.get((file, name))
        unit_rule = unit_rules.get((file, name))
        if number:
            used.add(number)
        elif unit_rule:
            used.add(unit_rule)
            if not top_count and not unit_count:
                unhit.append((file, line, name))
        elif not top_count:
            unhit.append((file, line, name))
    report.append(f"cover points: {len(covers) - len(unhit)} of {len(covers)} hit in the top-level "
                  f"runs or excluded")
    report.append(f"  {'top':>9} {'unit':>9} {'state':12} point")
    for (file, line, name), (top_count, unit_count) in sorted(covers.items()):
        state = "NOT HIT" if (file, line, name) in unhit else \
            "excluded" if cover_rules.get((file, name)) else \
            "unit runs" if unit_rules.get((file, name)) and not top_count else "hit"
        report.append(f"  {top_count:9} {unit_count:9} {state:12} {file}:{line} {name}")

    # exclusions that no longer fit the sources
    stale += [(number, f"cover point {key} of {file} not found")
              for (file, key), number in list(cover_rules.items()) + list(unit_rules.items())
              if number not in used]
    # a point of a unit rule that a top-level run now hits no longer needs it
    report += [f"exclusion {args.exclude}:{number} is no longer needed: {key} is hit in the "
               f"top-level runs" for (file, key), number in unit_rules.items()
               if any(top_count for (f, _, n), (top_count, _) in covers.items() if (f, n) == (file, key))]
    stale += [(number, f"{spans[number][0]}:{spans[number][1]}-{spans[number][2]} holds no point")
              for number in spans if number not in used]
    report += [f"exclusion {args.exclude}:{number} matches nothing: {why}" for number, why in sorted(stale)]
    report += [f"no data (build or run failed): {path}" for path in missing]
    notes = [line.strip() for line in open(args.notes)] if args.notes else []
    report += [line for line in notes if line]
    report.append(f"runs: {len(args.top)} top-level, {len(args.unit)} unit")

    failures = []
    if not count_lines:
        failures.append("no RTL line was measured")
    if percent(hit, count_lines) < args.min or percent(bhit, count_branches) < args.min:
        failures.append(f"lines {percent(hit, count_lines):.1f}% and branches "
                        f"{percent(bhit, count_branches):.1f}% in total, under {args.min:g}%")
    for unit in sorted(units):
        uhit, ulines, ubhit, ubranches, _ = units[unit]
        if percent(uhit, ulines) < args.min or percent(ubhit, ubranches) < args.min:
            failures.append(f"{unit} at lines {percent(uhit, ulines):.1f}% and branches "
                            f"{percent(ubhit, ubranches):.1f}%, under {args.min:g}%")
    if not covers:
        failures.append("the testbenches hold no cover points")
    if not args.top:
        failures.append("no top-level run")
    if unhit:
        failures.append(f"{len(unhit)} cover points not hit in the top-level runs")
    if stale:
        failures.append(f"{len(stale)} exclusions match nothing")
    if missing:
        failures.append(f"{len(missing)} runs gave no data")
    report.append("coverage: " + ("; ".join(failures) if failures else
                                  f"lines {percent(hit, count_lines):.1f}%, "
                                  f"branches {percent(bhit, count_branches):.1f}%"))

    open(os.path.join(args.out, "report.txt"), "w").write("\n".join(report) + "\n")
    print("\n".join(report))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
