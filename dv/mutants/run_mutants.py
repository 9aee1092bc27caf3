#!/usr/bin/env python3
"""Run the mutant table: each row on its own copy of the tree, against its own test."""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, HERE)
from draw import read_table  # noqa: E402

COPIED = ["Makefile", "tools", "rtl", "dv"]


def read_pairs(path):
    """id and reason of each line of a tab-separated list, comments skipped."""
    pairs = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                key, reason = line.rstrip("\n").split("\t", 1)
                pairs[key] = reason
    return pairs


def run_group(command, timeout, **options):
    """Exit status of a command, or None when its whole process group was stopped at the time-out."""
    process = subprocess.Popen(command, start_new_session=True, **options)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return None


def make_target(test):
    if test == "tb_aligner":
        return "test-aligner"
    if test.startswith("tb_"):
        return f"unit-{test}"
    if test.startswith("top_"):
        return f"top-{test[len('top_'):]}"
    raise ValueError(f"no make target for test {test}")


def copy_tree(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in COPIED:
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(folder, name),
                            ignore=shutil.ignore_patterns("__pycache__", ".pytest_cache"))
        else:
            shutil.copy2(source, folder)


def apply_row(folder, row):
    """Put the row's new text on its line in the copy; False if the line is gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(hits) != 1:
        return False
    line = lines[hits[0]]
    lines[hits[0]] = line[:len(line) - len(line.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_test(folder, test, timeout, make):
    """Build, then run one test in a copy: pass, fail, build_failure, timeout or error."""
    out = os.path.join(folder, "out")
    log = os.path.join(folder, "run.log")
    base = [make, "--no-print-directory", "-C", folder, f"BUILD={out}"]
    with open(log, "w") as handle:
        built = subprocess.run(base + [f"mutant-build-{test}"], stdout=handle,
                               stderr=subprocess.STDOUT)
        if built.returncode != 0:
            return "build_failure"
        if run_group(base + [make_target(test)], timeout, stdout=handle,
                     stderr=subprocess.STDOUT) is None:
            return "timeout"
    results = os.path.join(out, "results.txt")
    if not os.path.exists(results):
        return "error"
    with open(results) as handle:
        verdicts = [line.split()[0] for line in handle if line.split()[1:2] == [test]]
    if verdicts == ["PASS"]:
        return "pass"
    if verdicts == ["FAIL"]:
        return "fail"
    return "error"


def prove_equivalent(folder, row, timeout):
    """Run the row's equivalence proof, if it has one: True only on a full proof."""
    proof = os.path.join(HERE, "equivalent", f"{row['id']}.sby")
    if not os.path.exists(proof):
        return False
    work = os.path.join(folder, "proof")
    os.makedirs(work)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    for name in os.listdir(os.path.join(HERE, "equivalent")):
        if name.startswith(row["id"] + "_") or name == f"{row['id']}.sby":
            shutil.copy2(os.path.join(HERE, "equivalent", name), work)
    base = os.path.basename(row["file"])
    module = os.path.splitext(base)[0]
    os.makedirs(os.path.join(work, "gold"))
    os.makedirs(os.path.join(work, "gate"))
    shutil.copy2(os.path.join(ROOT, row["file"]), os.path.join(work, "gold", base))
    with open(os.path.join(folder, row["file"])) as handle:
        gate = handle.read().replace(f"module {module} ", f"module {module}_mutant ", 1)
    with open(os.path.join(work, "gate", base), "w") as handle:
        handle.write(gate)
    with open(os.path.join(folder, "proof.log"), "w") as handle:
        status = run_group(["sby", "-f", f"{row['id']}.sby"], timeout, cwd=work, stdout=handle,
                           stderr=subprocess.STDOUT)
    return status == 0


def run_row(row, build, timeout, make):
    folder = os.path.join(build, row["id"])
    start = time.monotonic()
    copy_tree(folder)
    if not apply_row(folder, row):
        outcome = "gone"
    else:
        outcome = run_test(folder, row["test"], timeout, make)
        outcome = {"pass": "survived", "fail": "killed"}.get(outcome, outcome)
        if outcome == "survived" and prove_equivalent(folder, row, timeout):
            outcome = "equivalent"
    return row, outcome, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="units whose rows run")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a test")
    parser.add_argument("--make", default="make")
    parser.add_argument("--table", default=os.path.join(HERE, "table.tsv"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    args = parser.parse_args()

    started = time.monotonic()
    build = os.path.abspath(args.build)
    units = args.units.split()
    rows = [row for row in read_table(args.table) if row["unit"] in units]
    unknown = set(units) - {row["unit"] for row in read_table(args.table)}
    if unknown:
        print(f"no rows drawn for {' '.join(sorted(unknown))}")
        return 1
    waivers = read_pairs(args.waivers)
    if len(waivers) > 2:
        print(f"{len(waivers)} waivers, at most two are allowed")
        return 1

    # Unmutated copy first: every test the rows name must pass as it is
    def run_unmutated(test):
        folder = os.path.join(build, "unmutated", test)
        copy_tree(folder)
        return test, run_test(folder, test, args.timeout, args.make)

    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        unmutated = list(pool.map(run_unmutated, tests))
    for test, outcome in unmutated:
        print(f"unmutated {test}: {outcome}")
    if any(outcome != "pass" for _, outcome in unmutated):
        print(f"the unmutated tests do not all pass (logs: {build}/unmutated)")
        return 1

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = list(pool.map(lambda row: run_row(row, build, args.timeout, args.make), rows))

    failed = 0
    report = os.path.join(build, "results.tsv")
    with open(report, "w") as handle:
        handle.write("id\tunit\tkind\ttest\toutcome\tseconds\n")
        for row, outcome, seconds in done:
            note = ""
            if outcome == "survived" and row["id"] in waivers:
                note = f" (waived: {waivers[row['id']]})"
            elif outcome not in ("killed", "equivalent"):
                failed += 1
            handle.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{row['test']}\t{outcome}\t"
                         f"{seconds:.0f}\n")
            print(f"{row['id']} {row['unit']:13} {row['kind']:8} {row['test']:20} "
                  f"{outcome}{note}")
    killed = sum(1 for _, outcome, _ in done if outcome == "killed")
    equivalent = sum(1 for _, outcome, _ in done if outcome == "equivalent")
    print(f"{killed} of {len(done)} killed, {equivalent} proved equivalent, "
          f"{failed} neither and not waived, "
          f"{time.monotonic() - started:.0f} s (table: {report})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
