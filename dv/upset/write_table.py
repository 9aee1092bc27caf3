#!/usr/bin/env python3
"""Result table of an upset campaign, and its verdict against the target share."""

import argparse
import sys
from collections import Counter, defaultdict

CLASSES = ("masked", "detected_counted", "detected_flagged", "propagated", "hang", "error")
GOOD = ("masked", "detected_counted", "detected_flagged")


def read(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            words = line.rstrip("\n").split("\t")
            unit, kind, instance, register, bit, outcome, run, cycle, note = words
            if outcome not in CLASSES:
                raise SystemExit(f"{path}: unknown outcome {outcome}")
            rows.append({"unit": unit, "kind": kind, "flop": f"{instance}.{register}[{bit}]",
                         "outcome": outcome, "run": run, "cycle": cycle, "note": note})
    return rows


def table(title, rows, key):
    counts = defaultdict(Counter)
    for row in rows:
        counts[row[key]][row["outcome"]] += 1
    header = [title] + list(CLASSES) + ["total", "share"]
    lines = [header]
    for name in sorted(counts):
        total = sum(counts[name].values())
        good = sum(counts[name][c] for c in GOOD)
        lines.append([name] + [str(counts[name][c]) for c in CLASSES] + [str(total), f"{100 * good / total:.2f}%"])
    widths = [max(len(line[i]) for line in lines) for i in range(len(header))]
    rule = " ".join("=" * w for w in widths)
    out = [rule, " ".join(h.ljust(w) for h, w in zip(header, widths)), rule]
    out += [" ".join(c.ljust(w) for c, w in zip(line, widths)) for line in lines[1:]]
    out.append(rule)
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", help="result file of run_upsets.py")
    parser.add_argument("--target", type=float, default=99.5, help="least share in percent")
    parser.add_argument("--expect-propagated", action="store_true",
                        help="unprotected flops: fail unless some run shows a wrong word")
    parser.add_argument("--listing", help="file listing every run that was not masked")
    args = parser.parse_args()

    rows = read(args.results)
    if not rows:
        print("FAIL no injection results")
        return 1
    good = sum(row["outcome"] in GOOD for row in rows)
    errors = sum(row["outcome"] == "error" for row in rows)
    share = 100 * good / len(rows)
    print(table("unit", rows, "unit"))
    print()
    print(table("cell", rows, "kind"))
    print()
    print(f"{good} of {len(rows)} runs ({share:.2f}%) gave no unflagged wrong word and recovered "
          f"within 2 crossings")
    listed = [row for row in rows if row["outcome"] not in ("masked", "detected_counted")]
    if listed:
        print()
        print("runs with an output effect or no verdict:")
        for row in listed:
            print(f"  {row['outcome']:<17} {row['flop']:<60} {row['run']} cycle {row['cycle']}  {row['note']}")

    if args.listing:
        with open(args.listing, "w") as out:
            for row in rows:
                if row["outcome"] != "masked":
                    out.write(f"{row['outcome']}\t{row['flop']}\t{row['run']}\t{row['cycle']}\t{row['note']}\n")

    if args.expect_propagated:
        seen = sum(row["outcome"] in ("propagated", "hang", "detected_flagged") for row in rows)
        if errors or not seen:
            print(f"FAIL unprotected flops: {seen} runs with an output effect, {errors} without verdict")
            return 1
        print(f"PASS unprotected flops: {seen} of {len(rows)} runs changed the output")
        return 0
    if errors:
        print(f"FAIL {errors} runs could not be classified")
        return 1
    if share < args.target:
        print(f"FAIL share {share:.2f}% below {args.target}%")
        return 1
    print(f"PASS share {share:.2f}%, target {args.target}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
