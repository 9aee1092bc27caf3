#!/usr/bin/env python3
"""Summarize synthesis timing of the block by unit."""

import argparse
import re
import sys

ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(?:, from (\S+))?$")
START_RE = re.compile(r"^Startpoint (\S+), ")
STEP_RE = re.compile(r"^\s+-?[0-9.]+\s+-?[0-9.]+\s+[\^v]\s")
SUMMARY_KEYS = ("cells", "registers", "area", "worst slack", "total negative slack")


def fail(message):
    print(f"error: {message}")
    sys.exit(1)


def unit_of(name):
    """Unit instance of a flattened endpoint or startpoint name."""
    head = re.split(r"[./]", name, maxsplit=1)[0]
    if head.startswith("u_"):
        return head
    return "ports"


def read_summary(path):
    summary = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            for key in SUMMARY_KEYS:
                if line.startswith(key + " "):
                    summary[key] = line[len(key):].strip()
    missing = [key for key in SUMMARY_KEYS if key not in summary]
    if missing:
        fail(f"{path}: no line for {', '.join(missing)}")
    return summary


def read_endpoints(path):
    endpoints = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("#") or not line.strip():
                continue
            match = ENDPOINT_RE.match(line)
            if not match:
                fail(f"{path}:{number}: line not understood: {line[:100]}")
            endpoints.append((match.group(1), float(match.group(2)), match.group(3) or "-"))
    if not endpoints:
        fail(f"{path}: no endpoints")
    return endpoints


def read_paths(path):
    """Map endpoint -> (startpoint, number of cells on the path)."""
    paths = {}
    endpoint = None
    start = None
    steps = 0
    with open(path) as handle:
        for line in handle:
            if line.startswith("Endpoint "):
                match = ENDPOINT_RE.match(line.rstrip("\n"))
                if not match:
                    fail(f"{path}: endpoint line not understood: {line[:100]}")
                endpoint, start, steps = match.group(1), None, 0
                continue
            match = START_RE.match(line)
            if match:
                start = match.group(1)
                continue
            if STEP_RE.match(line):
                steps += 1
            elif "slack" in line and endpoint is not None:
                if start is None:
                    fail(f"{path}: path to {endpoint} has no startpoint")
                # The first step is the launching flop itself
                paths[endpoint] = (start, max(steps - 1, 0))
                endpoint = None
    if not paths:
        fail(f"{path}: no full paths")
    return paths


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--summary", required=True)
    parser.add_argument("--endpoints", required=True)
    parser.add_argument("--paths", required=True)
    parser.add_argument("--stage", action="append", default=[], metavar="NAME=REGEX",
                        help="also give the worst slack of the endpoints whose names match REGEX; "
                             "fails if none does")
    args = parser.parse_args()

    summary = read_summary(args.summary)
    endpoints = read_endpoints(args.endpoints)
    paths = read_paths(args.paths)

    # The endpoint list must hold the worst slack of the summary
    try:
        summary_worst = float(summary["worst slack"])
    except ValueError:
        fail(f"{args.summary}: worst slack is not a number: {summary['worst slack']}")
    listed_worst = min(slack for _, slack, _ in endpoints)
    if abs(listed_worst - summary_worst) > 0.01:
        fail(f"worst endpoint {listed_worst} differs from the summary's {summary_worst}")

    units = {}
    for name, slack, start in endpoints:
        entry = units.setdefault(unit_of(name), {"count": 0, "failing": 0, "worst": None})
        entry["count"] += 1
        if slack < 0:
            entry["failing"] += 1
        if entry["worst"] is None or slack < entry["worst"][1]:
            entry["worst"] = (name, slack, start)

    print("Synthesis summary")
    for key in SUMMARY_KEYS:
        print(f"  {key:<22} {summary[key]}")
    print()
    print(f"{'unit':<16} {'endpoints':>9} {'failing':>8} {'worst ps':>9}  worst path")
    for unit, entry in sorted(units.items(), key=lambda item: item[1]["worst"][1]):
        name, slack, start = entry["worst"]
        levels = f", {paths[name][1]} cells" if name in paths else ""
        print(f"{unit:<16} {entry['count']:>9} {entry['failing']:>8} {slack:>9.1f}  {start} -> {name}{levels}")

    for stage in args.stage:
        label, _, pattern = stage.partition("=")
        chosen = [entry for entry in endpoints if re.search(pattern, entry[0])]
        if not chosen:
            fail(f"no endpoint of the {label} stage matches {pattern}")
        name, slack, start = min(chosen, key=lambda entry: entry[1])
        levels = f", {paths[name][1]} cells" if name in paths else ""
        print()
        print(f"{label}: {len(chosen)} endpoints, worst {slack:.1f} ps, {start} -> {name}{levels}")

    failing = sum(entry["failing"] for entry in units.values())
    print()
    print(f"{len(endpoints)} endpoints, {failing} with negative setup slack")
    if failing:
        print("FAIL setup timing")
        sys.exit(1)
    print("PASS setup timing")


if __name__ == "__main__":
    main()
