#!/usr/bin/env python3
"""Decide whether a failed run is the listed failure of its test.

A run counts as the listed failure only if it ended by itself with the
testbench's closing line ("TEST FAILED: N errors" by default), every error
message in its log matches the listed pattern, and N equals the number of
those messages that the testbench counts. Messages of bound checkers that a
testbench does not count are named by --checker. A closing line whose count
group does not take part counts 0 errors, so a top-level run that passes its
own checks and fails only by such a checker can be listed. A time-out, a
crash, a checker fault that is counted without a message, or any other error
message makes it a new failure.
"""

import argparse
import re
import sys

# error lines of the two simulators: "ERROR: file:line: text" and
# "[time] %Error: file:line: Assertion failed in scope: text"
ERROR_LINE = re.compile(r"^(ERROR|FATAL): |%(Error|Fatal)(-[A-Z0-9_]+)?: ")
CLOSING = r"TEST FAILED: (\d+) errors"
# the simulator's own stop after the closing line in a coverage build
STOP_LINE = re.compile(r"%Error: .*Verilog \$stop$")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("log", help="log of the run")
    parser.add_argument("pattern", help="regular expression of the listed failure message")
    parser.add_argument("--closing", default=CLOSING,
                        help="closing line of the testbench, with the error count as group 1")
    parser.add_argument("--checker", help="error messages of bound checkers the testbench does not count")
    args = parser.parse_args()

    listed = re.compile(args.pattern)
    closing_line = re.compile(args.closing)
    uncounted = re.compile(args.checker) if args.checker else None
    closing = None
    matched = []
    uncounted_seen = 0
    other = []
    with open(args.log, errors="replace") as log:
        for line in log:
            line = line.rstrip("\n")
            found = closing_line.search(line)
            if found:
                closing = int(found.group(1) or 0)
                continue
            if not ERROR_LINE.search(line) or STOP_LINE.search(line):
                continue
            if not listed.search(line):
                other.append(line)
            elif uncounted and uncounted.search(line):
                uncounted_seen += 1
            else:
                matched.append(line)

    verdict = None
    if closing is None:
        verdict = "the run did not reach its closing line"
    elif other:
        verdict = f"{len(other)} error messages other than the listed one, first: {other[0]}"
    elif not matched and not uncounted_seen:
        verdict = "the listed message is missing"
    elif closing != len(matched):
        verdict = f"{closing} errors counted against {len(matched)} listed messages"

    if verdict:
        print(f"not the listed failure: {verdict}")
        return 1
    print(f"listed failure: {len(matched) + uncounted_seen} messages match '{args.pattern}'")
    return 0


if __name__ == "__main__":
    sys.exit(main())
