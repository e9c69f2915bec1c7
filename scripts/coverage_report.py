#!/usr/bin/env python3
"""Merge Verilator coverage data and report RTL lines, branches and cover points."""

import argparse
import collections
import os
import re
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
    rules = []
    for number, text in enumerate(open(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        where, _, reason = text.partition(" ")
        if not reason.strip():
            sys.exit(f"{path}:{number}: an exclusion needs a reason")
        file, _, lines = where.partition(":")
        low, _, high = lines.partition("-")
        rules.append((file, int(low) if low else None, int(high or low) if low else None, number))
    return rules


def excluded(rules, file, line, used):
    for rule in rules:
        name, low, high, number = rule
        if name == file and (low is None or low <= line <= high):
            used.add(number)
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--design", required=True, help="data whose points count, not its hits")
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--out", required=True)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    used = set()
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)

    missing = [path for path in [args.design] + args.data if not os.path.exists(path)]
    for path in [p for p in [args.design] + args.data if p not in missing]:
        scale = 0 if path == args.design else 1
        for fields, count in points(path):
            file, kind = fields.get("f", ""), fields.get("t", "")
            if kind in ("user", "covergroup"):
                # one point per source line, summed over every instance
                name = fields.get("o") or fields.get("h", "")
                covers[(file, int(fields["l"]), name)] += count * scale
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
        if excluded(rules, file, line, used):
            files[file][4] += 1
            continue
        files[file][0] += count > 0
        files[file][1] += 1
    for (file, line, _, _), count in branches.items():
        if excluded(rules, file, line, used):
            files[file][4] += 1
            continue
        files[file][2] += count > 0
        files[file][3] += 1

    report = []
    units = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    report.append(f"{'file':44} {'lines':>11}{'':7} {'branches':>11}{'':7} excluded")
    for file in sorted(files):
        hit, total, bhit, btotal, skip = files[file]
        report.append(f"{file:44} {hit:5}/{total:<5} {percent(hit, total):5.1f}% "
                      f"{bhit:5}/{btotal:<5} {percent(bhit, btotal):5.1f}% {skip:5}")
        unit = file.split("/")[1] if file.count("/") > 1 else "top"
        units[unit] = [a + b for a, b in zip(units[unit], files[file])]
    report.append("")
    for unit in sorted(units) + ["total"]:
        hit, total, bhit, btotal, skip = (units[unit] if unit != "total" else
                                          [sum(u[i] for u in units.values()) for i in range(5)])
        report.append(f"{unit:44} {hit:5}/{total:<5} {percent(hit, total):5.1f}% "
                      f"{bhit:5}/{btotal:<5} {percent(bhit, btotal):5.1f}% {skip:5}")
    hit, total, bhit, btotal, _ = [sum(u[i] for u in units.values()) for i in range(5)]

    # what is left, so the tests can be aimed at it
    report.append("")
    for file in sorted(files):
        left = sorted(line for (name, line), count in lines.items()
                      if name == file and not count and not excluded(rules, name, line, set()))
        arms = sorted({f"{line} {arm}" for (name, line, _, arm), count in branches.items()
                       if name == file and not count and not excluded(rules, name, line, set())})
        if left:
            report.append(f"{file} lines not run: {' '.join(map(str, left))}")
        if arms:
            report.append(f"{file} branches not taken: {', '.join(arms)}")

    report.append("")
    unhit = [point for point, count in covers.items()
             if count == 0 and not excluded(rules, point[0], point[1], used)]
    report.append(f"cover points: {len(covers) - len(unhit)} of {len(covers)} hit or excluded")
    for (file, line, name), count in sorted(covers.items()):
        state = "NOT HIT" if (file, line, name) in unhit else "excluded" if not count else "hit"
        report.append(f"  {count:9} {state:8} {file}:{line} {name}")
    stale = [f"{args.exclude}:{rule[3]}" for rule in rules if rule[3] not in used]
    report += [f"exclusion matches nothing: {where}" for where in stale]
    report += [f"no data (build or run failed): {path}" for path in missing]

    failures = []
    if not total:
        failures.append("no RTL line was measured")
    if percent(hit, total) < args.min or percent(bhit, btotal) < args.min:
        failures.append(f"lines {percent(hit, total):.1f}% and branches {percent(bhit, btotal):.1f}%, "
                        f"under {args.min:g}%")
    if not covers:
        failures.append("the testbenches hold no cover points")
    if unhit:
        failures.append(f"{len(unhit)} cover points not hit")
    if missing:
        failures.append(f"{len(missing)} runs gave no data")
    report.append("coverage: " + ("; ".join(failures) if failures else
                                  f"lines {percent(hit, total):.1f}%, branches {percent(bhit, btotal):.1f}%"))

    open(os.path.join(args.out, "report.txt"), "w").write("\n".join(report) + "\n")
    print("\n".join(report))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
