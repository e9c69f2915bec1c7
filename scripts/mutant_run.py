#!/usr/bin/env python3
"""Plant each drawn mutant of the joined units in a copy and run its test."""

import argparse
import csv
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

from mutant_draw import place

TABLE = "dv/mutants/mutants.csv"
JOINED = "dv/mutants/joined.txt"
WORK = "build/mutants"
ACCEPTED = ("waived:", "equivalent:")


def read_table():
    if not os.path.exists(TABLE):
        sys.exit(f"mutants: {TABLE} is missing, so no mutant can run")
    with open(TABLE) as table:
        return list(csv.DictReader(line for line in table if not line.startswith("#")))


def joined_units():
    if not os.path.exists(JOINED):
        sys.exit(f"mutants: {JOINED} is missing")
    units = []
    for line in open(JOINED):
        line = line.split("#", 1)[0].strip()
        if line:
            units.append(line)
    return units


def copy_tree(name, source="."):
    target = f"{WORK}/{name}"
    os.makedirs(target, exist_ok=True)
    subprocess.run(["rsync", "-a", "--delete", "--exclude", "/build", "--exclude", "/.git",
                    f"{source}/", f"{target}/"], check=True)
    return target


def run_test(tree, test):
    """Outcomes of every run of the test in the tree, as {run: outcome}."""
    result = subprocess.run(["make", "-s", "--no-print-directory", "-C", tree, f"mutant-check-{test}"],
                            capture_output=True, text=True)
    outcomes = {}
    for line in result.stdout.splitlines():
        words = line.split()
        if len(words) == 2 and words[1] in ("pass", "fail", "timeout", "build"):
            outcomes[words[0]] = words[1]
    if result.returncode != 0 or not outcomes:
        outcomes["make"] = "build"
    return outcomes


def plant(tree, row):
    """Apply the row's fault in the copy; returns (line used, None) or (None, why not)."""
    path = f"{tree}/{row['file']}"
    if not os.path.exists(path):
        return None, "gone"
    lines = open(path).read().split("\n")
    number, why = place(lines, row)
    if number is None:
        return None, why
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return number, None


def first_check(tree, run):
    """The first error line of a failing run, which names the check that caught the fault."""
    log = f"{tree}/build/mutant/{run}.log"
    if not os.path.exists(log):
        return ""
    with open(log, errors="replace") as text:
        lines = [line for line in text if not line.startswith("#")]
    # A message line comes first, because a test's own summary may mention errors.
    for pattern in (r"^\s*(error|fatal)\b", r"error|fatal|assert|watchdog|TEST FAILED"):
        for line in lines:
            if re.search(pattern, line, re.I):
                return " ".join(line.split())[:160]
    return ""


def judge(row):
    # copies come from the baseline, since the working tree may change meanwhile
    tree = copy_tree(row["id"], f"{WORK}/base")
    number, why = plant(tree, row)
    if number is None:
        return row, why.split(":")[0], why, number
    outcomes = run_test(tree, row["test"])
    for word, verdict in (("fail", "killed"), ("build", "build"), ("timeout", "timeout")):
        runs = [run for run, outcome in outcomes.items() if outcome == word]
        if runs:
            check = first_check(tree, runs[0]) if verdict == "killed" else ""
            return row, verdict, f"{runs[0]}: {check}" if check else runs[0], number
    return row, "survived", "", number


def record(results):
    """Write the run that caught each killed row into the table's caught_by column."""
    caught = {row["id"]: run for row, verdict, run, _ in results if verdict == "killed"}
    text = open(TABLE).read().split("\n")
    header = [line for line in text if line.startswith("#")]
    rows = list(csv.DictReader(line for line in text if line and not line.startswith("#")))
    fields = list(rows[0].keys())
    if "caught_by" not in fields:
        fields.insert(fields.index("status"), "caught_by")
    for row in rows:
        if row["id"] in caught:
            row["caught_by"] = caught[row["id"]]
        else:
            row.setdefault("caught_by", "")
    with open(TABLE, "w", newline="") as out:
        out.write("\n".join(header) + "\n")
        writer = csv.DictWriter(out, fields, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--record", action="store_true",
                        help="write the run that caught each row into the table")
    parser.add_argument("ids", nargs="*", help="only these rows")
    args = parser.parse_args()

    rows = read_table()
    waived = [r["id"] for r in rows if r["status"].startswith("waived:")]
    if len(waived) > 2:
        sys.exit(f"mutants: at most two rows may be waived, the table waives {' '.join(waived)}")
    units = joined_units()
    chosen = [r for r in rows if r["unit"] in units and (not args.ids or r["id"] in args.ids)]
    left_out = sorted({r["unit"] for r in rows} - set(units))
    print(f"mutants: {len(chosen)} of {len(rows)} rows, from joined units: {' '.join(units) or 'none'}")
    if left_out:
        print(f"mutants: not joined yet, so not run: {' '.join(left_out)}")
    if not chosen:
        sys.exit("mutants: no row to run")

    # every test must pass on the unchanged tree, or a kill means nothing
    base = copy_tree("base")
    tests = sorted({r["test"] for r in chosen})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = dict(zip(tests, pool.map(lambda test: run_test(base, test), tests)))
    broken = set()
    for test, outcomes in baselines.items():
        bad = [f"{run} {outcome}" for run, outcome in outcomes.items() if outcome != "pass"]
        print(f"baseline {test}: {'pass' if not bad else 'FAILED ' + ', '.join(bad)}")
        if bad:
            broken.add(test)

    judged = [r for r in chosen if r["test"] not in broken]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(judge, judged))
    results += [(r, "baseline", "", None) for r in chosen if r["test"] in broken]
    results.sort(key=lambda result: result[0]["id"])

    failures = 0
    with open(f"{WORK}/results.csv", "w", newline="") as out:
        writer = csv.writer(out, lineterminator="\n")
        writer.writerow(["id", "unit", "kind", "file", "line", "test", "verdict", "run", "status"])
        for row, verdict, run, number in results:
            accepted = row["status"].startswith(ACCEPTED)
            bad = verdict != "killed" and not accepted
            failures += bad
            where = f"{row['file']}:{number or row['line']}"
            print(f"{row['id']:4} {row['unit']:8} {row['kind']:7} {verdict:8} {where:36} {run}"
                  f"{'  (' + row['status'] + ')' if accepted else ''}")
            writer.writerow([row["id"], row["unit"], row["kind"], row["file"], number or row["line"],
                             row["test"], verdict, run, row["status"]])

    for unit in units:
        mine = [v for r, v, _, _ in results if r["unit"] == unit]
        if mine:
            counts = {v: mine.count(v) for v in sorted(set(mine))}
            print(f"{unit}: " + ", ".join(f"{n} {v}" for v, n in counts.items()))
    if args.record:
        record(results)
    print(f"mutants: {sum(v == 'killed' for _, v, _, _ in results)} killed of {len(results)}, "
          f"{failures} neither killed nor waived ({WORK}/results.csv)")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
