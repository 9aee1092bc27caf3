#!/usr/bin/env python3
"""Apply a deliberate test bug to a copy of rtl/ and check that its bound assertion, or the test's
own check, catches it."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "dv" / "tests" / "cases" / "planted_bugs.txt"
RUNNER = REPO / "dv" / "run_top_test.py"


def read_table():
    bugs = {}
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        cells = [cell.strip().replace("\\|", "|") for cell in line.split(" | ")]
        if len(cells) != 6 or len(cells[4].split()) != 2:
            sys.exit(f"{TABLE.name} line {number} not understood: {line}")
        name, path, old, new, test, assertion = cells
        bugs[name] = {"path": path, "old": old, "new": new, "test": test.split()[0],
                      "seed": int(test.split()[1]), "assertion": assertion}
    return bugs


def plant(bug, root):
    """Copy rtl/ under root and change the one line the table names."""
    if root.exists():
        shutil.rmtree(root)
    root.mkdir(parents=True)
    shutil.copytree(REPO / "rtl", root / "rtl")
    target = root / bug["path"]
    lines = target.read_text().splitlines(keepends=True)
    hits = [index for index, line in enumerate(lines) if line.strip() == bug["old"]]
    if len(hits) != 1:
        return f"{bug['path']}: {len(hits)} lines read '{bug['old']}', expected exactly one"
    index = hits[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + bug["new"] + "\n"
    target.write_text("".join(lines))
    return None


def run_unit(options, bug, folder):
    """Run a unit testbench (a test named tb_*) on the copy. Its file list is read with rtl/ taken
    from the copy and everything else from the repository."""
    if not options.sim_cmd:
        print(f"FAIL planted bug {options.bug}: a unit testbench needs --sim-cmd")
        return 1
    listing = REPO / "dv" / "tb" / "units" / f"{bug['test']}.f"
    if not listing.exists():
        print(f"FAIL planted bug {options.bug}: no file list {listing.relative_to(REPO)}")
        return 1
    run = folder / "run"
    run.mkdir(parents=True, exist_ok=True)
    lines = [f"+incdir+{folder / 'copy' / 'rtl' / 'include'}"]
    for line in listing.read_text().splitlines():
        word = line.strip()
        if not word:
            continue
        prefix = "+incdir+" if word.startswith("+incdir+") else ""
        path = word[len(prefix):]
        root = folder / "copy" if path.startswith("rtl/") else REPO
        lines.append(prefix + str(root / path))
    args = run / f"{bug['test']}.f"
    args.write_text("\n".join(lines) + "\n")
    command = options.sim_cmd.format(args=args, top=bug["test"], seed=bug["seed"], plusargs="",
                                     dut_opts="")
    log = run / f"{bug['test']}_{bug['seed']}.log"
    try:
        done = subprocess.run(command, shell=True, cwd=run, capture_output=True, text=True,
                              timeout=options.timeout)
        text = done.stdout + done.stderr
        code = done.returncode
    except subprocess.TimeoutExpired:
        text, code = "time-out\n", 1
    log.write_text(text)
    passed = code == 0 and any(line.startswith(f"PASS {bug['test']}") for line in text.splitlines())
    if bug["assertion"].startswith("check "):
        wanted = bug["assertion"][len("check "):]
        fired = any(f"{bug['test']}: " in line and wanted in line for line in text.splitlines())
    else:
        fired = re.search(r"\b" + re.escape(bug["assertion"]) + r"\b", text)
    if passed:
        print(f"FAIL planted bug {options.bug}: {bug['test']} passed with the bug in place")
        return 1
    if not fired:
        print(f"FAIL planted bug {options.bug}: {bug['test']} failed, but {bug['assertion']} is not in {log}")
        return 1
    print(f"PASS planted bug {options.bug}: {bug['test']} failed and {bug['assertion']} fired")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bug", required=True, help=f"name of a row of {TABLE.relative_to(REPO)}")
    parser.add_argument("--build", default=str(REPO / "build" / "planted"), help="build folder")
    parser.add_argument("--sim", help="passed on to run_top_test.py")
    parser.add_argument("--sim-cmd", help="passed on to run_top_test.py")
    parser.add_argument("--sim-dut-opts", help="passed on to run_top_test.py")
    parser.add_argument("--stim-sim-cmd", help="passed on to run_top_test.py (Verilator runs)")
    parser.add_argument("--verilator-opt", help="passed on to run_top_test.py (Verilator runs)")
    parser.add_argument("--build-jobs", help="passed on to run_top_test.py (Verilator runs)")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for each step of the test")
    options = parser.parse_args()

    bugs = read_table()
    if options.bug not in bugs:
        sys.exit(f"no planted bug named {options.bug}; the table has {', '.join(bugs)}")
    bug = bugs[options.bug]
    folder = Path(options.build).resolve() / options.bug
    problem = plant(bug, folder / "copy")
    if problem:
        print(f"FAIL planted bug {options.bug}: {problem}")
        return 1

    if bug["test"].startswith("tb_"):
        return run_unit(options, bug, folder)

    command = [sys.executable, RUNNER, "--test", bug["test"], "--seed", str(bug["seed"]),
               "--build", folder / "run", "--rtl-root", folder / "copy", "--timeout", str(options.timeout)]
    for flag in ("sim", "sim_cmd", "sim_dut_opts", "stim_sim_cmd", "verilator_opt", "build_jobs"):
        if getattr(options, flag) is not None:
            command.append(f"--{flag.replace('_', '-')}={getattr(options, flag)}")
    done = subprocess.run([str(word) for word in command], capture_output=True, text=True)
    print(done.stdout + done.stderr, end="")

    # The bug must be caught in pass B, by the named assertion, or with "check TEXT" by a mismatch
    # that the test itself reports and whose message holds TEXT.
    log = folder / "run" / f"{bug['test']}_{bug['seed']}" / "pass_b.log"
    text = log.read_text(errors="replace") if log.exists() else ""
    if bug["assertion"].startswith("check "):
        wanted = bug["assertion"][len("check "):]
        fired = any(line.startswith(f"MISMATCH test {bug['test']}: ") and wanted in line
                    for line in text.splitlines())
    else:
        fired = re.search(r"\." + re.escape(bug["assertion"]) + r"\b", text)
    if done.returncode == 0:
        print(f"FAIL planted bug {options.bug}: {bug['test']} passed with the bug in place")
        return 1
    if not fired:
        print(f"FAIL planted bug {options.bug}: {bug['test']} failed, but {bug['assertion']} is not in {log}")
        return 1
    print(f"PASS planted bug {options.bug}: {bug['test']} failed and {bug['assertion']} fired")
    return 0


if __name__ == "__main__":
    sys.exit(main())
