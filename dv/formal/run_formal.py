#!/usr/bin/env python3
"""Run every proof of dv/formal and print one line each: name, result, depth."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", ".."))

# Longest first, so the workers finish close together
PROOFS = [
    "payload_buffer_order",
    "strobe_ports",
    "payload_buffer_order_queue",
    "link_lock",
    "payload_buffer",
    "field_place_payload",
    "payload_buffer_rows",
    "voter_readers",
    "link_lock_steady",
    "strobe_tokens",
    "cfg_check_fields",
    "field_place_tag",
    "time_base_tokens",
    "flip_tmr",
    "flip_dice",
    "flip_reset_sync",
]

# Structural check of the elaborated block, run beside the proofs once for each parameter set
VOTER_CHECK = "voter_readers"

# Voted registers whose copies the flip proofs disturb
FLIP_COPIES = {
    "mt_tmr_reg": "[WIDTH-1:0] ",
    "mt_dice_bit": "",
}


def write_flip_copy(module, width, folder):
    """Copy of a voted register with one fault input per copy XORed into that copy's next value.

    The product file is not touched. Each edit must match exactly once, so a
    change of the RTL stops the proof instead of weakening it.
    """
    with open(os.path.join(ROOT, "rtl", module + ".v")) as handle:
        text = handle.read()
    edits = [(rf"^module {module} #\(", f"module {module}_flip #(")]
    edits.append((r"^(\s*)input  wire\s+clk,\n",
                  r"\g<0>" + "".join(f"\\1input  wire {width}fault_{c},\n" for c in "abc")))
    for copy in "abc":
        edits.append((rf"(copy_{copy}_reg <= )RESET_VALUE;", rf"\1RESET_VALUE ^ fault_{copy};"))
        edits.append((rf"(copy_{copy}_reg <= )copy_{copy}_next;", rf"\1copy_{copy}_next ^ fault_{copy};"))
    for pattern, replacement in edits:
        text, count = re.subn(pattern, replacement, text, flags=re.M)
        if count != 1:
            raise SystemExit(f"flip copy of {module}: '{pattern}' matched {count} times")
    with open(os.path.join(folder, module + "_flip.v"), "w") as handle:
        handle.write(text)


def write_reset_sync_flip(folder):
    """Copy of mt_reset_sync with one fault input per chain flop XORed into the value it loads.

    Only the clocked loads are disturbed. While rst_n_async is low every flop is
    held clear, so a flip there does not last.
    """
    module = "mt_reset_sync"
    with open(os.path.join(ROOT, "rtl", module + ".v")) as handle:
        text = handle.read()
    ports = "".join(f"\\1input  wire fault_{c}_{stage},\n" for c in "abc" for stage in ("meta", "sync"))
    edits = [(rf"^module {module} \(", f"module {module}_flip (")]
    edits.append((r"^(\s*)input  wire\s+clk,\n", r"\g<0>" + ports))
    for copy in "abc":
        edits.append((rf"(chain_{copy}_meta_reg <= )1'b1;", rf"\g<1>1'b1 ^ fault_{copy}_meta;"))
        edits.append((rf"(chain_{copy}_sync_reg <= )chain_{copy}_meta_reg;",
                      rf"\1chain_{copy}_meta_reg ^ fault_{copy}_sync;"))
    for pattern, replacement in edits:
        text, count = re.subn(pattern, replacement, text, flags=re.M)
        if count != 1:
            raise SystemExit(f"flip copy of {module}: '{pattern}' matched {count} times")
    with open(os.path.join(folder, module + "_flip.v"), "w") as handle:
        handle.write(text)


def descendants(root):
    """Process ids below root; the engines of sby start sessions of their own."""
    children = {}
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                with open(f"/proc/{entry}/stat") as handle:
                    parent = int(handle.read().rsplit(")", 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                continue
            children.setdefault(parent, []).append(int(entry))
    found, stack = [], [root]
    while stack:
        for child in children.get(stack.pop(), []):
            found.append(child)
            stack.append(child)
    return found


def stop_tree(root):
    for pid in [root] + descendants(root):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def proof_depth(sby_text):
    mode = re.search(r"^mode\s+(\w+)", sby_text, re.M).group(1)
    depth = re.search(r"^depth\s+(\d+)", sby_text, re.M)
    return mode, int(depth.group(1)) if depth else None


def run_voter_check(work, timeout, name, parameters):
    """Elaborate the block at one parameter set, flatten all but the voted cells, and check the readers
    of every copy flop and of every mismatch output."""
    log_path = os.path.join(work, name + ".log")
    json_path = os.path.join(work, name + ".json")
    overrides = "".join(f" -G {parameter}" for parameter in parameters)
    script = (f"read_slang --keep-hierarchy -I rtl/include -f rtl/mt_conc.f --top mt_conc{overrides}; "
              f"hierarchy -top mt_conc; proc; opt_clean; flatten; opt_clean; write_json {json_path}")
    with open(log_path, "w") as log:
        for command in (["yosys", "-q", "-p", script],
                        [sys.executable, os.path.join(HERE, "check_voters.py"), json_path]):
            try:
                done = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT, timeout=timeout)
            except subprocess.TimeoutExpired:
                return "TIMEOUT", f"stopped after {timeout} s", log_path
            if done.returncode != 0:
                return "FAIL", "see the log", log_path
    with open(log_path) as handle:
        lines = handle.read().strip().splitlines()
    return "PASS", lines[-1] if lines else "no summary", log_path


def run_proof(name, work, timeout):
    """Result word and detail of one proof; anything but a pass or a found failure is an error."""
    with open(os.path.join(HERE, name + ".sby")) as handle:
        sby_text = handle.read()
    mode, depth = proof_depth(sby_text)
    log_path = os.path.join(work, name + ".log")
    with open(log_path, "w") as log:
        process = subprocess.Popen(["sby", "-f", os.path.join("dv", "formal", name + ".sby")],
                                   cwd=work, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            stop_tree(process.pid)
            process.wait()
            return "TIMEOUT", f"stopped after {timeout} s", log_path
    status_path = os.path.join(work, "dv", "formal", name, "status")
    status = open(status_path).read().split()[0] if os.path.exists(status_path) else "ERROR"
    if status == "PASS":
        detail = "proved" if mode == "prove" else f"bounded, depth {depth}"
        return "PASS", detail, log_path
    if status == "FAIL":
        with open(log_path) as handle:
            step = re.search(r"failed assertion .* step (\d+)", handle.read())
        where = f" at step {step.group(1)}" if step else ""
        return "FAIL", f"counterexample{where}, trace in dv/formal/{name}/engine_0", log_path
    return status, "undecided", log_path


def timed(function, *arguments):
    start = time.monotonic()
    return function(*arguments), time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--voter-set", action="append", default=[], metavar="NAME:PARAMETERS",
                        help="a parameter set of the voter check, such as 'small:MAX_LINKS=4 BUF_DEPTH=4'")
    parser.add_argument("proofs", nargs="*", default=PROOFS)
    options = parser.parse_args()

    voter_sets = {}
    for entry in options.voter_set:
        set_name, _, parameters = entry.partition(":")
        well_formed = re.fullmatch(r"\w+", set_name) and all(
            re.fullmatch(r"\w+=\w+", parameter) for parameter in parameters.split())
        if not well_formed:
            raise SystemExit(f"bad voter set '{entry}'")
        voter_sets[f"{VOTER_CHECK}_{set_name}"] = parameters.split()
    if VOTER_CHECK in options.proofs and not voter_sets:
        raise SystemExit("the voter check needs at least one --voter-set")

    # A proof file left out of the list would never run
    unlisted = sorted(set(name[:-len(".sby")] for name in os.listdir(HERE) if name.endswith(".sby")) - set(PROOFS))
    unknown = sorted(set(options.proofs) - set(PROOFS))
    if unknown:
        raise SystemExit(f"no such proof: {' '.join(unknown)}")
    if unlisted:
        raise SystemExit(f"proofs not in the list: {' '.join(unlisted)}")

    work = os.path.abspath(options.build)
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(os.path.join(work, "gen"))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    shutil.copytree(HERE, os.path.join(work, "dv", "formal"),
                    ignore=shutil.ignore_patterns("__pycache__", "*.py"))
    shutil.copytree(os.path.join(ROOT, "dv", "checkers"), os.path.join(work, "dv", "checkers"))
    for module, width in FLIP_COPIES.items():
        write_flip_copy(module, width, os.path.join(work, "gen"))
    write_reset_sync_flip(os.path.join(work, "gen"))

    names = []
    for name in options.proofs:
        names.extend(voter_sets if name == VOTER_CHECK else [name])

    start = time.monotonic()
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        runs = [pool.submit(timed, run_voter_check, work, options.timeout, name, voter_sets[name])
                if name in voter_sets else
                pool.submit(timed, run_proof, name, work, options.timeout) for name in names]
        for name, run in zip(names, runs):
            (result, detail, log_path), seconds = run.result()
            print(f"{name:24s} {result:8s} {seconds:4.0f} s  {detail} ({log_path})", flush=True)
            if result != "PASS":
                failed += 1
    print(f"{len(names) - failed} of {len(names)} proofs and checks passed "
          f"in {time.monotonic() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
