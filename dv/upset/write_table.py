#!/usr/bin/env python3
"""Result table of an upset campaign, and its verdict against the target share."""

import argparse
import sys
from collections import Counter, defaultdict

# Protected flops: the upset report in its frames and the flip counted (with
# the field off, no frame changed and the flip counted), or anything else
# changed
CLASSES = ("reported", "field_off", "finding", "error")
GOOD = ("reported", "field_off")
# The ten unprotected flops that must reach the outputs, judged without the report
PROPAGATION_CLASSES = ("masked", "detected_counted", "detected_flagged", "propagated", "hang", "error")
# Unprotected flops: wrong words only in the frames of the crossing in flight
# and the next one (detected when the frame CRC fails in each), one later
# frame of a queued record, or in threshold-sum runs only in the records of
# those two crossings
DATAPATH_CLASSES = ("masked", "detected", "confined", "carried", "records", "finding", "error")
DATAPATH_GOOD = ("masked", "detected", "confined", "carried", "records")
OUTPUT_KIND = "output"


def unfinished(path):
    with open(path) as handle:
        return any(line.startswith("# partial") for line in handle)


def read(path, classes=CLASSES):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            words = line.rstrip("\n").split("\t")
            if len(words) not in (9, 10):
                raise SystemExit(f"{path}: line not understood: {line.strip()}")
            unit, kind, instance, register, bit, outcome, run, cycle, note = words[:9]
            if outcome not in classes:
                raise SystemExit(f"{path}: unknown outcome {outcome}")
            rows.append({"unit": unit, "kind": kind, "flop": f"{instance}.{register}[{bit}]",
                         "outcome": outcome, "run": run, "cycle": cycle, "note": note,
                         "test": words[9].split()[0] if len(words) == 10 else "",
                         "group": words[9] if len(words) == 10 else ""})
    return rows


def table(title, rows, key, classes=CLASSES, good_classes=GOOD):
    counts = defaultdict(Counter)
    for row in rows:
        counts[row[key]][row["outcome"]] += 1
    counts["total"] = sum(counts.values(), Counter())
    header = [title] + list(classes) + ["total", "share"]
    lines = [header]
    for name in sorted(counts, key=lambda name: (name == "total", name)):
        total = sum(counts[name].values())
        good = sum(counts[name][c] for c in good_classes)
        lines.append([name] + [str(counts[name][c]) for c in classes] + [str(total), f"{100 * good / total:.2f}%"])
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
    parser.add_argument("--runs", help="file listing every run, by class")
    parser.add_argument("--by-test", action="store_true", help="tables by test and by event instead of by cell")
    parser.add_argument("--datapath", action="store_true",
                        help="unprotected flops: confinement of the wrong words to their crossings")
    parser.add_argument("--partial", action="store_true",
                        help="tables of a campaign that has not finished, which still fails")
    args = parser.parse_args()
    if unfinished(args.results) and not args.partial:
        print(f"FAIL {args.results}: the campaign has not finished")
        return 1
    if args.datapath:
        return datapath(args)
    if args.expect_propagated:
        return propagation(args)

    rows = read(args.results)
    if not rows:
        print("FAIL no injection results")
        return 1
    good = sum(row["outcome"] in GOOD for row in rows)
    errors = sum(row["outcome"] == "error" for row in rows)
    share = 100 * good / len(rows)
    print(table("unit", rows, "unit"))
    print()
    if args.by_test:
        print(table("test", rows, "test"))
        print()
        print(table("event and flops", rows, "group"))
    else:
        print(table("cell", rows, "kind"))
    print()
    two = sum(row["outcome"] == "reported" and " and " in row["note"] for row in rows)
    print(f"{good} of {len(rows)} runs ({share:.2f}%) were counted in their own counter and reported in their own region and "
          f"frame, with every other bit right ({two} of them in two frames)")
    quiet = sum(row["outcome"] == "field_off" for row in rows)
    if quiet:
        print(f"{quiet} of them fell in frames with the report field off, where no frame changed")
    listed = [row for row in rows if row["outcome"] not in GOOD]
    if listed:
        print()
        print("findings and runs without a verdict:")
        for row in listed:
            print(f"  {row['outcome']:<8} {row['flop']:<60} {row['run']} cycle {row['cycle']}  {row['note']}")

    if args.listing:
        write_listing(args.listing, rows)
    if args.runs:
        write_runs(args.runs, rows)

    if errors:
        print(f"FAIL {errors} runs could not be classified")
        return 1
    if args.partial and unfinished(args.results):
        print(f"FAIL the campaign has not finished, share {share:.2f}% of the {len(rows)} runs judged so far")
        return 1
    if share < args.target:
        print(f"FAIL share {share:.2f}% below {args.target}%")
        return 1
    print(f"PASS share {share:.2f}%, target {args.target}%")
    return 0


def write_listing(path, rows):
    """Every run that was not masked, one tab-separated line each."""
    with open(path, "w") as out:
        for row in rows:
            if row["outcome"] != "masked":
                out.write(f"{row['outcome']}\t{row['flop']}\t{row['run']}\t{row['cycle']}\t{row['note']}\n")


def propagation(args):
    """Unprotected flops that must show wrong words in some run."""
    rows = read(args.results, PROPAGATION_CLASSES)
    if not rows:
        print("FAIL no injection results")
        return 1
    print(table("unit", rows, "unit", PROPAGATION_CLASSES, ()))
    print()
    listed = [row for row in rows if row["outcome"] not in ("masked", "detected_counted")]
    if listed:
        print("runs with an output effect or no verdict:")
        for row in listed:
            print(f"  {row['outcome']:<17} {row['flop']:<60} {row['run']} cycle {row['cycle']}  {row['note']}")
    errors = sum(row["outcome"] == "error" for row in rows)
    seen = sum(row["outcome"] in ("propagated", "hang", "detected_flagged") for row in rows)
    if errors or not seen:
        print(f"FAIL unprotected flops: {seen} runs with an output effect, {errors} without verdict")
        return 1
    print(f"PASS unprotected flops: {seen} of {len(rows)} runs changed the output")
    return 0


def write_runs(path, rows):
    """Every run, class by class, with its flop, cycle and event."""
    with open(path, "w") as out:
        for outcome in CLASSES:
            chosen = [row for row in rows if row["outcome"] == outcome]
            out.write(f"# {outcome}: {len(chosen)} runs\n")
            for row in chosen:
                out.write(f"{outcome}\t{row['flop']}\t{row['run']}\t{row['cycle']}\t{row['group']}\t{row['note']}\n")


def datapath(args):
    rows = read(args.results, DATAPATH_CLASSES)
    if not rows:
        print("FAIL no injection results")
        return 1
    print(table("unit", rows, "unit", DATAPATH_CLASSES, DATAPATH_GOOD))
    print()
    output = [row for row in rows if row["kind"] == OUTPUT_KIND]
    if output:
        print(table("flops", rows, "kind", DATAPATH_CLASSES, DATAPATH_GOOD))
        print()
    counts = Counter(row["outcome"] for row in rows)
    effect = counts["detected"] + counts["confined"] + counts["carried"] + counts["records"] + counts["finding"]
    print(f"{len(rows)} runs: {counts['masked']} masked, {counts['detected']} detected by the frame CRC, "
          f"{counts['confined']} confined to the frames of the crossing "
          f"in flight and the next, {counts['carried']} with one later frame of a queued record, "
          f"{counts['records']} confined to the records of those crossings, "
          f"{counts['finding']} findings, {counts['error']} without verdict")
    listed = [row for row in rows if row["outcome"] in ("carried", "records", "finding", "error")]
    if listed:
        print()
        print("runs beyond the crossing in flight and the next, or without verdict:")
        for row in listed:
            print(f"  {row['outcome']:<8} {row['flop']:<60} {row['run']} cycle {row['cycle']}  {row['note']}")
    if args.listing:
        write_listing(args.listing, rows)
    if counts["error"]:
        print(f"FAIL {counts['error']} runs could not be classified")
        return 1
    if not effect:
        print("FAIL no run changed the output, so the monitor is not shown to see wrong words")
        return 1
    if counts["finding"]:
        print(f"FAIL {counts['finding']} runs spoil frames beyond the crossing in flight and the next")
        return 1
    if output and not any(row["outcome"] == "detected" for row in output):
        print(f"FAIL none of the {len(output)} output register flips was caught by the frame CRC")
        return 1
    print(f"PASS every wrong word of {effect} runs lies in its allowed frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
