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
    "field_place_frame",
    "payload_buffer_order",
    "strobe_ports",
    "payload_buffer_order_queue",
    "link_lock",
    "payload_buffer",
    "field_place_payload",
    "payload_buffer_rows",
    "payload_buffer_whole",
    "voter_readers",
    "link_lock_steady",
    "strobe_tokens",
    "cfg_check_fields",
    "crc_tree",
    "field_place_tag",
    "field_place_mode",
    "time_base_tokens",
    "frame_counters",
    "report_contain",
    "report_stages",
    "flip_report_stages",
    "report_commit",
    "report_window",
    "flip_tmr",
    "flip_dice",
    "flip_reset_sync",
    "snapshot_stop",
    "prediction_check",
]

# Proofs outside CI (make formal-slow): one that takes too long, and report_once, whose traces and
# assertions are a subset of report_commit's
SLOW_PROOFS = [
    "field_crc_frame",
    "report_once",
]

# Runs of hours, outside CI (make formal-long). Each is an sby file with a cover task, which
# must reach its cover statement to show that the start state is not empty, and a bmc task.
LONG_PROOFS = [
    "payload_buffer_order_wrap",
]

# Structural check of the elaborated block, run beside the proofs once for each parameter set
VOTER_CHECK = "voter_readers"

# Voted registers whose copies the flip proofs disturb
FLIP_COPIES = {
    "mt_tmr_reg": "[WIDTH-1:0] ",
    "mt_dice_bit": "",
}


def write_copy(module, name, edits, folder):
    """Edited copy of an RTL module, written to the build folder as name.v.

    The product file is not touched. Each edit must match exactly once, so a
    change of the RTL stops the proof instead of weakening it.
    """
    with open(os.path.join(ROOT, "rtl", module + ".v")) as handle:
        text = handle.read()
    for pattern, replacement in edits:
        text, count = re.subn(pattern, replacement, text, flags=re.M)
        if count != 1:
            raise SystemExit(f"flip copy of {module}: '{pattern}' matched {count} times")
    with open(os.path.join(folder, name + ".v"), "w") as handle:
        handle.write(text)


def voted_flip_edits(module, width):
    """A voted register with one fault input per copy XORed into that copy's next value."""
    edits = [(rf"^module {module} #\(", f"module {module}_flip #(")]
    edits.append((r"^(\s*)input  wire\s+clk,\n",
                  r"\g<0>" + "".join(f"\\1input  wire {width}fault_{c},\n" for c in "abc")))
    for copy in "abc":
        edits.append((rf"(copy_{copy}_reg <= )RESET_VALUE;", rf"\1RESET_VALUE ^ fault_{copy};"))
        edits.append((rf"(copy_{copy}_reg <= )copy_{copy}_next;", rf"\1copy_{copy}_next ^ fault_{copy};"))
    return edits


def reset_sync_flip_edits():
    """mt_reset_sync with one fault input per flop XORed into the value it loads.

    Only the clocked loads are disturbed. While rst_n_async is low every flop is
    held clear, so a flip there does not last.
    """
    module = "mt_reset_sync"
    stages = ("meta", "sync", "first", "second")
    ports = "".join(f"\\1input  wire fault_{c}_{stage},\n" for c in "abc" for stage in stages)
    edits = [(rf"^module {module} \(", f"module {module}_flip (")]
    edits.append((r"^(\s*)input  wire\s+clk,\n", r"\g<0>" + ports))
    for copy in "abc":
        edits.append((rf"(chain_{copy}_meta_reg <= )1'b1;", rf"\g<1>1'b1 ^ fault_{copy}_meta;"))
        edits.append((rf"(chain_{copy}_sync_reg <= )chain_{copy}_meta_reg;",
                      rf"\1chain_{copy}_meta_reg ^ fault_{copy}_sync;"))
        edits.append((rf"(settle_{copy}_first_reg\s*<= )vote;", rf"\1vote ^ fault_{copy}_first;"))
        edits.append((rf"(settle_{copy}_second_reg\s*<= )settle_{copy}_first_reg;",
                      rf"\1settle_{copy}_first_reg ^ fault_{copy}_second;"))
    return edits


# Voted registers of the configuration unit whose copies flip_report_stages disturbs, with the
# WIDTH each has in mt_cfg_rad
CFG_RAD_FLIP_STAGES = (
    ("u_config_block", "CONFIG_BLOCKS"),
    ("u_config_upset", "1"),
    ("u_control_upset", "1"),
    ("u_region_upset", "LATE_REGIONS"),
    ("u_report_upset", "REGIONS"),
)


def cfg_rad_flip_edits():
    """mt_cfg_rad whose own voted registers are mt_tmr_reg_flip, each fed by three undriven fault wires.

    The copy keeps the module's name and ports, so the harness instantiates it like the product, and
    the sby file cuts the fault wires to free values. The sub-units are not touched. Each register
    must have the WIDTH of the table.
    """
    edits = []
    for instance, parameter in CFG_RAD_FLIP_STAGES:
        wires = "".join(f"\\1wire [{parameter}-1:0] fault_{instance[2:]}_{c};\n" for c in "abc")
        faults = "".join(f"\\3.fault_{c} (fault_{instance[2:]}_{c}),\n" for c in "abc")
        edits.append((rf"^( *)mt_tmr_reg( #\(\n *\.WIDTH\({parameter}\)\n *\) {instance} \(\n)( *)",
                      rf"{wires}\1mt_tmr_reg_flip\2{faults}\3"))
    return edits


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


def bmc_steps(log_text, passed, depth):
    """Last step whose check finished, from the engine's progress lines, or None."""
    if passed:
        return depth - 1
    # ABC's bmc3 prints a line when a frame is done; its number is the step
    done = [int(step) for step in re.findall(r"engine_\d+: +(\d+) \+ : Var =", log_text)]
    if done:
        return max(done)
    # smtbmc says which step it begins, so the one before it is done
    begun = [int(step) for step in re.findall(r"Checking assertions in step (\d+)", log_text)]
    if begun:
        return max(begun) - 1
    # btormc sums up each bound once all properties are done at it
    bounds = [int(step) for step in re.findall(r"bad state properties at bound k = (\d+)", log_text)]
    if bounds:
        return max(bounds)
    return None


def run_long(name, work, timeout, started_at, progress):
    """Cover task, then the bounded task: result word, detail, last step checked and log path.

    progress is called about once a minute with the last step checked so far.
    """
    sby_file = os.path.join("dv", "formal", name + ".sby")
    with open(os.path.join(HERE, name + ".sby")) as handle:
        sby_text = handle.read()
    depth = int(re.search(r"^depth\s+(\d+)", sby_text, re.M).group(1))
    for task in ("cover", "bmc"):
        log_path = os.path.join(work, f"{name}_{task}.log")
        with open(log_path, "w") as log:
            process = subprocess.Popen(["sby", "-f", sby_file, task], cwd=work, stdout=log,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            stopped = False
            while process.poll() is None:
                left = timeout - (time.monotonic() - started_at)
                if left <= 0:
                    stop_tree(process.pid)
                    process.wait()
                    stopped = True
                    break
                try:
                    process.wait(timeout=min(60, left))
                except subprocess.TimeoutExpired:
                    if task == "bmc":
                        with open(log_path) as handle:
                            progress(bmc_steps(handle.read(), False, 0))
        with open(log_path) as handle:
            log_text = handle.read()
        status_path = os.path.join(work, "dv", "formal", f"{name}_{task}", "status")
        status = open(status_path).read().split()[0] if os.path.exists(status_path) else "ERROR"
        if task == "cover":
            if stopped:
                return "TIMEOUT", f"cover not reached after {timeout} s", None, log_path
            if status != "PASS":
                return "ERROR", f"cover statement not reached ({status})", None, log_path
            continue
        steps = bmc_steps(log_text, status == "PASS" and not stopped, depth)
        reached = f"steps 0 to {steps} of 0 to {depth - 1} checked" if steps is not None else \
            "no step reported"
        if stopped:
            return "TIMEOUT", f"undecided, stopped after {timeout} s, {reached}", steps, log_path
        if status == "PASS":
            return "PASS", f"bounded, no failure in {depth} cycles", steps, log_path
        if status == "FAIL":
            step = re.search(r"failed assertion .* step (\d+)", log_text)
            where = f" at step {step.group(1)}" if step else ""
            return "FAIL", f"counterexample{where}, trace in dv/formal/{name}_bmc/engine_0", steps, log_path
        return status, f"undecided, {reached}", steps, log_path


def main_long(options):
    """One long proof after another, each result line printed and written to the result file."""
    work = os.path.abspath(options.build)
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    shutil.copytree(options.rtl, os.path.join(work, "rtl"))
    shutil.copytree(HERE, os.path.join(work, "dv", "formal"),
                    ignore=shutil.ignore_patterns("__pycache__", "*.py"))
    engine = options.engine
    for name in options.proofs:
        sby_path = os.path.join(work, "dv", "formal", name + ".sby")
        with open(sby_path) as handle:
            text = handle.read()
        engines = re.search(r"^\[engines\]\n(.*?)(?=^\[)", text, re.M | re.S)
        line = re.findall(r"^bmc: (.*)$", engines.group(1), re.M) if engines else []
        if len(line) != 1:
            raise SystemExit(f"{name}: no single engine line of the bmc task")
        if engine:
            start = engines.start(1)
            text = text[:start] + engines.group(1).replace(f"bmc: {line[0]}", f"bmc: {engine}") + \
                text[engines.end(1):]
            with open(sby_path, "w") as handle:
                handle.write(text)
        engine = engine or line[0]
    result_path = os.path.abspath(options.result or os.path.join(work, "result.txt"))
    label = f" with {engine}" + (f" on {options.label}" if options.label else "")
    since = time.strftime('%Y-%m-%d %H:%M:%S')
    failed = 0
    lines = []

    def write_running(name, steps, start):
        reached = f", steps 0 to {steps} checked" if steps is not None else ""
        with open(result_path, "w") as handle:
            handle.write("".join(entry + "\n" for entry in lines) +
                         f"{name} running{label} since {since}, pid {os.getpid()}, timeout "
                         f"{options.timeout} s, {time.monotonic() - start:.0f} s so far{reached}\n")

    for name in options.proofs:
        start = time.monotonic()
        write_running(name, None, start)
        result, detail, _, log_path = run_long(name, work, options.timeout, start,
                                               lambda steps: write_running(name, steps, start))
        seconds = time.monotonic() - start
        line = f"{name:24s} {result:8s} {seconds:6.0f} s  {detail}{label} ({log_path})"
        print(line, flush=True)
        lines.append(line)
        if result != "PASS":
            failed += 1
        with open(result_path, "w") as handle:
            handle.write("".join(entry + "\n" for entry in lines))
    return 1 if failed else 0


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
    parser.add_argument("--long", action="store_true",
                        help="run the long bounded proofs, one after the other, instead of the CI set")
    parser.add_argument("--slow", action="store_true", help="run the slow proofs instead of the CI set")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"), help="RTL folder of a long run")
    parser.add_argument("--label", default="", help="name of the RTL in the result lines, such as a commit")
    parser.add_argument("--result", help="file for the result lines of a long run")
    parser.add_argument("--engine", default="", help="engine line for the bmc task of a long run, "
                        "such as 'smtbmc yices', in place of the one in its file")
    parser.add_argument("proofs", nargs="*")
    options = parser.parse_args()

    if options.long:
        options.proofs = options.proofs or LONG_PROOFS
        unknown = sorted(set(options.proofs) - set(LONG_PROOFS))
        if unknown:
            raise SystemExit(f"no such long proof: {' '.join(unknown)}")
        return main_long(options)
    options.proofs = options.proofs or (SLOW_PROOFS if options.slow else PROOFS)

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
    unlisted = sorted(set(name[:-len(".sby")] for name in os.listdir(HERE) if name.endswith(".sby")) -
                      set(PROOFS) - set(SLOW_PROOFS) - set(LONG_PROOFS))
    unknown = sorted(set(options.proofs) - set(PROOFS) - set(SLOW_PROOFS))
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
    gen = os.path.join(work, "gen")
    for module, width in FLIP_COPIES.items():
        write_copy(module, module + "_flip", voted_flip_edits(module, width), gen)
    write_copy("mt_reset_sync", "mt_reset_sync_flip", reset_sync_flip_edits(), gen)
    write_copy("mt_cfg_rad", "mt_cfg_rad_flip", cfg_rad_flip_edits(), gen)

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
