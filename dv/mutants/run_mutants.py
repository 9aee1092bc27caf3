#!/usr/bin/env python3
"""Run the mutant table: each row on its own copy of the tree, against its own test."""

import argparse
import concurrent.futures
import hashlib
import os
import shutil
import signal
import subprocess
import sys
import threading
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
    """Exit status and CPU seconds of a command and its children. The status is None
    when its whole process group was stopped at the time-out."""
    process = subprocess.Popen(command, start_new_session=True, **options)
    expired = threading.Event()

    def stop():
        expired.set()
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass

    timer = threading.Timer(timeout, stop) if timeout else None
    if timer:
        timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        if timer:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    seconds = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), seconds


def make_target(test):
    if test == "tb_aligner":
        return "test-aligner"
    if os.path.exists(os.path.join(ROOT, "dv", "tb", "blocks", f"{test}.f")):
        return f"block-{test}"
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


def run_test(folder, test, timeout, make, first_error=False):
    """Build, then run one test in a copy: its outcome (pass, fail, build_failure, timeout
    or error) and CPU seconds."""
    out = os.path.join(folder, "out")
    log = os.path.join(folder, "run.log")
    base = [make, "--no-print-directory", "-C", folder, f"BUILD={out}"]
    with open(log, "w") as handle:
        status, build_seconds = run_group(base + [f"mutant-build-{test}"], None, stdout=handle,
                                          stderr=subprocess.STDOUT)
        if status != 0:
            return "build_failure", build_seconds
        # A mutated copy ends its run at the first error it reports. That changes no
        # verdict, because an error alone fails the test.
        stop = ["STOP_AT_FIRST_ERROR=1"] if first_error else []
        status, seconds = run_group(base + stop + [make_target(test)], timeout, stdout=handle,
                                    stderr=subprocess.STDOUT)
        seconds += build_seconds
        if status is None:
            return "timeout", seconds
    results = os.path.join(out, "results.txt")
    if not os.path.exists(results):
        return "error", seconds
    with open(results) as handle:
        verdicts = [line.split()[0] for line in handle if line.split()[1:2] == [test]]
    if verdicts == ["PASS"]:
        return "pass", seconds
    if verdicts == ["FAIL"]:
        return "fail", seconds
    return "error", seconds


def prove_equivalent(folder, row, timeout):
    """Run the row's equivalence proof, if it has one: True only on a full proof, and
    its CPU seconds."""
    proof = os.path.join(HERE, "equivalent", f"{row['id']}.sby")
    if not os.path.exists(proof):
        return False, 0.0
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
        status, seconds = run_group(["sby", "-f", f"{row['id']}.sby"], timeout, cwd=work, stdout=handle,
                                    stderr=subprocess.STDOUT)
    return status == 0, seconds


def run_row(row, build, timeout, make):
    folder = os.path.join(build, row["id"])
    start = time.monotonic()
    copy_tree(folder)
    seconds = 0.0
    if not apply_row(folder, row):
        outcome = "gone"
    else:
        outcome, seconds = run_test(folder, row["test"], timeout, make, first_error=True)
        outcome = {"pass": "survived", "fail": "killed"}.get(outcome, outcome)
        if outcome == "survived":
            proved, proof_seconds = prove_equivalent(folder, row, timeout)
            seconds += proof_seconds
            if proved:
                outcome = "equivalent"
    return outcome, time.monotonic() - start, seconds


def run_unmutated(test, build, timeout, make):
    folder = os.path.join(build, "unmutated", test)
    start = time.monotonic()
    copy_tree(folder)
    outcome, seconds = run_test(folder, test, timeout, make)
    return outcome, time.monotonic() - start, seconds


def fingerprint(root):
    """SHA-256 over the names and contents of every file that a copy of the tree takes."""
    digest = hashlib.sha256()
    for name in COPIED:
        source = os.path.join(root, name)
        if os.path.isfile(source):
            files = [source]
        else:
            files = []
            for folder, folders, names in os.walk(source):
                folders[:] = [entry for entry in folders if entry not in ("__pycache__", ".pytest_cache")]
                files.extend(os.path.join(folder, entry) for entry in names)
        for path in sorted(files):
            digest.update(os.path.relpath(path, root).encode() + b"\0")
            with open(path, "rb") as handle:
                digest.update(handle.read())
            digest.update(b"\0")
    return digest.hexdigest()


def passed_in_make_test(results, sources, command):
    """Tests whose simulator run make test recorded as passed, with the same command on the
    same files as now. The sources file names the fingerprint of the tree and the record,
    test and command of each such run, and make test writes it only when the tree stayed
    the same from start to end."""
    if not (results and sources and os.path.exists(results) and os.path.exists(sources)):
        return {}
    with open(sources) as handle:
        lines = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    if not lines or lines[0] != ["sources", fingerprint(ROOT)]:
        return {}
    with open(results) as handle:
        verdicts = [line.split()[:2] for line in handle if len(line.split()) >= 2]
    passed = {}
    for fields in lines[1:]:
        if len(fields) != 3:
            continue
        record, test, used = fields
        if used != command.format(test=test):
            continue
        if [verdict for verdict, name in verdicts if name == record] == ["PASS"]:
            passed[test] = record
    return passed


def read_seconds(path):
    """Expected wall seconds of each test, for the order of the runs."""
    return {test: float(seconds) for test, seconds in read_pairs(path).items()}


def schedule(rows, tests, reused, expected, args, build, report):
    """Run the unmutated tests and the rows, the longest expected first, jobs at a time. A
    row waits until its test has passed unmutated. When an unmutated test fails, no new
    run starts. The outcome of every test and row, by name."""
    unknown = max(expected.values(), default=0.0) + 1.0
    ready = [("unmutated", test) for test in tests if test not in reused]
    waiting = {test: [] for test in tests}
    for row in rows:
        if row["test"] in reused:
            ready.append(("row", row))
        else:
            waiting[row["test"]].append(("row", row))

    def cost(task):
        test = task[1] if task[0] == "unmutated" else task[1]["test"]
        return expected.get(test, unknown)

    def start(task):
        if task[0] == "unmutated":
            return run_unmutated(task[1], build, args.timeout, args.make)
        return run_row(task[1], build, args.timeout, args.make)

    results = {}
    stopped = False
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        while ready or running:
            ready.sort(key=cost, reverse=True)
            while ready and not stopped and len(running) < args.jobs:
                task = ready.pop(0)
                running[pool.submit(start, task)] = task
            if not running:
                break
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind, item = running.pop(future)
                outcome, wall, cpu = future.result()
                if kind == "unmutated":
                    results[item] = (outcome, wall, cpu)
                    report(f"unmutated {item:20} {outcome:13} {wall:5.0f} s {cpu:6.0f} CPU-s")
                    if outcome == "pass":
                        ready.extend(waiting.pop(item))
                    else:
                        stopped = True
                else:
                    results[item["id"]] = (outcome, wall, cpu)
                    report(f"{item['id']} {item['unit']:14} {item['kind']:8} {item['test']:20} "
                           f"{outcome:13} {wall:5.0f} s {cpu:6.0f} CPU-s")
    return results, stopped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", help="units whose rows run")
    parser.add_argument("--build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds a test")
    parser.add_argument("--make", default="make")
    parser.add_argument("--table", default=os.path.join(HERE, "table.tsv"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    parser.add_argument("--seconds", default=os.path.join(HERE, "seconds.tsv"),
                        help="expected wall seconds of each test, longest run first")
    parser.add_argument("--test-results", help="results file of make test")
    parser.add_argument("--test-sources", help="fingerprint and simulator commands of make test")
    parser.add_argument("--unit-command", default="",
                        help="simulator command of a unit testbench, {test} for its name")
    parser.add_argument("--fingerprint", action="store_true",
                        help="print the fingerprint of the files a copy takes and stop")
    args = parser.parse_args()
    if args.fingerprint:
        print(fingerprint(ROOT))
        return 0
    if not args.units or not args.build:
        parser.error("give --units and --build")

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

    # Every test the rows name must pass unmutated, here or in make test
    tests = sorted({row["test"] for row in rows})
    reused = {}
    if args.unit_command:
        reused = passed_in_make_test(args.test_results, args.test_sources, args.unit_command)
        reused = {test: record for test, record in reused.items() if test in tests}
    for test in sorted(reused):
        print(f"unmutated {test:20} pass (make test, {reused[test]})", flush=True)

    def report(line):
        print(line, flush=True)

    results, stopped = schedule(rows, tests, reused, read_seconds(args.seconds), args, build, report)
    if stopped:
        print(f"the unmutated tests do not all pass (logs: {build}/unmutated)")
        return 1

    failed = 0
    report_path = os.path.join(build, "results.tsv")
    with open(report_path, "w") as handle:
        handle.write("id\tunit\tkind\ttest\toutcome\tseconds\tcpu_seconds\n")
        for row in rows:
            outcome, wall, cpu = results[row["id"]]
            if outcome == "survived" and row["id"] in waivers:
                print(f"{row['id']} survived, waived: {waivers[row['id']]}")
            elif outcome not in ("killed", "equivalent"):
                failed += 1
            handle.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{row['test']}\t{outcome}\t"
                         f"{wall:.0f}\t{cpu:.0f}\n")
    outcomes = [results[row["id"]][0] for row in rows]
    cpu_total = sum(cpu for _, _, cpu in results.values())
    print(f"{outcomes.count('killed')} of {len(rows)} killed, {outcomes.count('equivalent')} proved equivalent, "
          f"{failed} neither and not waived, {time.monotonic() - started:.0f} s and {cpu_total:.0f} CPU-s "
          f"(table: {report_path})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
