#!/usr/bin/env python3
"""Antecedent hits of the bound checkers' implications, added over simulation logs."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
ASSERTION = re.compile(r"^\s*(\w+)\s*:\s*\n\s*assert property\s*\((.*?)\)\s*(?:else|;)", re.M | re.S)
PROPERTY = re.compile(r"property\s+(\w+);(.*?)endproperty", re.S)
COVER = re.compile(r"`MT_ANTECEDENT\(\s*(\w+)\s*,\s*(\w+)\s*,")
HITS = re.compile(r"^antecedent (\w+)\.(\w+) (\d+)\s*$")


def read_checkers(folder):
    """Assertions of every checker, each marked as an implication or not, and the antecedent covers."""
    assertions = {}
    covers = set()
    for path in sorted(folder.glob("*.sv")):
        text = path.read_text()
        properties = dict((name, body) for name, body in PROPERTY.findall(text))
        for name, body in ASSERTION.findall(text):
            body = properties.get(body.strip(), body)
            assertions[(path.stem, name)] = "|->" in body or "|=>" in body
        covers |= set(COVER.findall(text))
    return assertions, covers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="+", type=Path, help="simulation logs or folders of them")
    parser.add_argument("--checkers", type=Path, default=REPO / "dv" / "checkers")
    parser.add_argument("--table", type=Path, help="write every antecedent and its hits here")
    parser.add_argument("--exclude", nargs="*", default=["planted", "mutants", "upsets", "gate", "coverage"],
                        help="folders under a folder given whose logs are left out (runs of changed designs)")
    args = parser.parse_args()

    assertions, covers = read_checkers(args.checkers)
    hits = defaultdict(int)
    seen = set()
    logs = 0
    for item in args.logs:
        files = [item]
        if item.is_dir():
            files = sorted(path for path in item.rglob("*.log")
                           if not set(path.relative_to(item).parts[:-1]) & set(args.exclude))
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
    unknown += sorted(covers - set(assertions))
    never_run = sorted(covers - seen)
    never_hit = sorted(key for key in covers & seen if hits[key] == 0)
    hit = len(covers & seen) - len(never_hit)
    implications = sorted(key for key, implication in assertions.items() if implication)
    uncovered = sorted(set(implications) - covers)
    invariants = len(assertions) - len(implications)

    print(f"{len(assertions)} assertions in {args.checkers.name}: {len(implications)} implications, "
          f"{invariants} without an antecedent; {len(covers)} antecedent covers")
    print(f"{logs} logs: {hit} antecedents hit, {len(never_hit)} never hit, {len(never_run)} not in any log")
    for checker, name in never_hit:
        print(f"never hit: {checker}.{name}")
    for checker, name in never_run:
        print(f"not run: {checker}.{name}")
    for checker, name in uncovered:
        print(f"implication without a cover: {checker}.{name}")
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
