#!/usr/bin/env python3
"""Antecedent hits of the bound checkers' implications, added over simulation logs."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
LABEL = re.compile(r"^\s*(\w+)\s*:\s*$")
COVER = re.compile(r"`MT_ANTECEDENT\(\s*(\w+)\s*,\s*(\w+)\s*,")
HITS = re.compile(r"^antecedent (\w+)\.(\w+) (\d+)\s*$")


def read_checkers(folder):
    """Assertions and antecedent covers of every checker, in file order."""
    assertions = []
    covers = set()
    for path in sorted(folder.glob("*.sv")):
        lines = path.read_text().splitlines()
        for index, line in enumerate(lines):
            label = LABEL.match(line)
            if label and index + 1 < len(lines) and "assert property" in lines[index + 1]:
                assertions.append((path.stem, label.group(1)))
            cover = COVER.search(line)
            if cover:
                covers.add((cover.group(1), cover.group(2)))
    return assertions, covers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="+", type=Path, help="simulation logs or folders of them")
    parser.add_argument("--checkers", type=Path, default=REPO / "dv" / "checkers")
    parser.add_argument("--table", type=Path, help="write every antecedent and its hits here")
    args = parser.parse_args()

    assertions, covers = read_checkers(args.checkers)
    hits = defaultdict(int)
    seen = set()
    logs = 0
    for item in args.logs:
        files = sorted(item.rglob("*.log")) if item.is_dir() else [item]
        for path in files:
            found = False
            for line in path.read_text(errors="replace").splitlines():
                match = HITS.match(line)
                if match:
                    key = (match.group(1), match.group(2))
                    hits[key] += int(match.group(3))
                    seen.add(key)
                    found = True
            logs += found
    if not seen:
        print("no antecedent counts in the logs given")
        return 1

    unknown = sorted(seen - covers)
    never_run = sorted(covers - seen)
    never_hit = sorted(key for key in covers & seen if hits[key] == 0)
    hit = len(covers & seen) - len(never_hit)
    plain = sorted(set(assertions) - covers)

    print(f"{len(assertions)} assertions in {args.checkers.name}, {len(covers)} with an antecedent cover, "
          f"{len(plain)} without an antecedent")
    print(f"{logs} logs: {hit} antecedents hit, {len(never_hit)} never hit, {len(never_run)} not in any log")
    for checker, name in never_hit:
        print(f"never hit: {checker}.{name}")
    for checker, name in never_run:
        print(f"not run: {checker}.{name}")
    for checker, name in unknown:
        print(f"not in the checkers: {checker}.{name}")
    if args.table:
        with open(args.table, "w") as out:
            for key in sorted(covers | seen):
                count = hits[key] if key in seen else "-"
                out.write(f"{key[0]}.{key[1]} {count}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
