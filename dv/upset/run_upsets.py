#!/usr/bin/env python3
"""Single-upset campaign on mt_conc: force and release one flop copy at a time in pass B of a top-level test."""

import argparse
import concurrent.futures
import random
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
sys.path.insert(0, str(REPO / "dv"))
sys.dont_write_bytecode = True
import run_top_test  # noqa: E402

TB_LIST = REPO / "dv" / "tb" / "upset" / "mt_upset_tb.f"
RTL_LIST = REPO / "rtl" / "mt_conc.f"
TOP = "mt_upset_tb"


def define(name):
    text = (REPO / "rtl" / "include" / "mt_defs.vh").read_text()
    return int(re.search(rf"^`define {name}\s+(\d+)", text, re.MULTILINE).group(1))


SLOT = define("MT_SLOT_CYCLES")
LATENCY = define("MT_L")

# Crossings from one injection to the next in a shared simulation, crossings at
# the start of each such slot that the injection cycle is drawn from, and
# crossings of wrong words allowed before the output must be right again
SPACING = 12
DRAW = 2
RECOVERY = 2
# An injection is judged again in a later simulation when the previous one
# left events this close to the end of its window
TAINT = 3
# The events that mean a wrong, missing or unexpected output
OUTPUT_EVENTS = ("bad", "hold", "missing", "extra", "xstrobe", "read")
# Scoreboard lines of a wrong I2C read, and of frames, which the monitor sees itself
READ_MISMATCH = re.compile(r"^MISMATCH .*: I2C read of [0-9a-f]+ at cycle (\d+): expected")
FRAME_MISMATCH = re.compile(r"^MISMATCH .*: (frame at cycle|no frame at cycle|unexpected frame at cycle) ")
UPSET_CONFIG_COUNT = 0x1D


class Failure(Exception):
    pass


def read_targets(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        unit, kind, instance, register, bit, width = line.split()
        rows.append({"unit": unit, "kind": kind, "instance": instance, "register": register,
                     "bit": int(bit), "width": int(width)})
    return rows


def quiet_region(stim):
    """First and last injection cycle, in the longest stretch without register access or reset."""
    busy = []
    end = None
    for line in stim.read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] in ("i2c_write", "i2c_read"):
            busy.append(int(words[1]))
        elif words[0] == "reset":
            busy.extend((int(words[1]), int(words[2])))
        elif words[0] == "end":
            end = int(words[1])
    if end is None or not busy:
        raise Failure("stimulus has no register access or no end")
    marks = sorted(busy) + [end]
    start, stop = max(zip(marks, marks[1:]), key=lambda pair: pair[1] - pair[0])
    # Leave the commit that precedes the quiet time, and the frames of the last
    # register access, well behind
    return start + LATENCY + 20 * SLOT, stop - 2 * LATENCY


def live_region(stim, expected):
    """From the first expected frame to the read of the upset counters at the end.

    The reference model does not count upsets, so the run stops before the
    testbench reads UPSET_CONFIG_COUNT.
    """
    first = None
    for line in expected.read_text().splitlines():
        words = line.split()
        if words and words[0] == "frame":
            first = int(words[1])
            break
    stop = None
    for line in stim.read_text().splitlines():
        words = line.split()
        if stop is None and words and (words[0] == "end" or
                                       (words[0] == "i2c_read" and int(words[2]) == UPSET_CONFIG_COUNT)):
            stop = int(words[1])
    if first is None or stop is None or stop - first < 4 * LATENCY:
        raise Failure("no stretch of frames to inject in")
    return first, stop


def hier(target):
    return f"u_tb.g_dut.u_dut.{target['instance']}.{target['register']}"


def write_list(folder, targets, cycles, check_from, finish_at):
    lines = [f"localparam int UPSETS = {len(targets)};",
             f"longint check_from = {check_from};",
             f"longint finish_at = {finish_at};",
             "longint upset_at [UPSETS] = '{" + ", ".join(str(c) for c in cycles) + "};",
             "", "task automatic flip(int index);", "  case (index)"]
    for index, target in enumerate(targets):
        width = target["width"]
        lines.append(f"    {index}: begin")
        lines.append(f"      held = 1024'({hier(target)}) ^ (1024'd1 << {target['bit']});")
        lines.append(f"      force {hier(target)} = held[{width - 1}:0];")
        lines.append("    end")
    lines += ["    default: $fatal(1, \"no injection %0d\", index);", "  endcase", "endtask", "",
              "task automatic unflip(int index);", "  case (index)"]
    for index, target in enumerate(targets):
        lines.append(f"    {index}: release {hier(target)};")
    lines += ["    default: $fatal(1, \"no injection %0d\", index);", "  endcase", "endtask", ""]
    (folder / "mt_upset_list.svh").write_text("\n".join(lines))


def classify(events, start, stop):
    """Outcome of one injection from the monitor's events in [start, stop)."""
    inside = [e for e in events if start <= e[1] < stop]
    output = [e for e in inside if e[0] in OUTPUT_EVENTS]
    counted = any(e[0] == "upset" for e in inside)
    note = ""
    if output:
        first, last = output[0][1], output[-1][1]
        unflagged = [e for e in output if e[0] == "read" or (e[0] in ("bad", "hold") and e[2] == "0")]
        lost = [e for e in output if e[0] in ("missing", "extra", "xstrobe")]
        note = f"{len(output)} events, cycles {first} to {last}"
        if unflagged:
            return "propagated", note
        if lost or last - first >= RECOVERY * SLOT:
            return "hang", note
        return "detected_flagged", note
    return ("detected_counted" if counted else "masked"), note


class Simulation:
    def __init__(self, options, number, targets, cycles, check_from, finish_at, reference):
        self.options = options
        self.folder = Path(options.build).resolve() / "runs" / f"sim_{number:04d}"
        self.targets = targets
        self.cycles = cycles
        self.check_from = check_from
        self.finish_at = finish_at
        self.reference = reference
        self.scoreboard = 0

    def run(self):
        self.folder.mkdir(parents=True, exist_ok=True)
        write_list(self.folder, self.targets, self.cycles, self.check_from, self.finish_at)
        entries = run_top_test.read_file_list(RTL_LIST) + run_top_test.read_file_list(TB_LIST)
        entries.append(f"+incdir+{self.folder}")
        args = self.folder / "args.f"
        args.write_text("\n".join(entries) + "\n")
        log = self.folder / "upsets.log"
        log.unlink(missing_ok=True)
        plusargs = [f"+test={self.options.test}", f"+seed={self.options.seed}",
                    f"+stim={self.reference / 'stim.txt'}", f"+expected={self.reference / 'expected.txt'}",
                    f"+upset_log={log}"]
        dut = self.options.sim_dut_opts.format(seed=self.options.seed)
        command = shlex.split(self.options.sim_cmd.format(args=args, top=TOP, seed=self.options.seed,
                                                          plusargs=" ".join(plusargs), dut_opts=dut))
        started = time.time()
        with open(self.folder / "sim.log", "w") as out:
            try:
                subprocess.run(command, cwd=self.folder, stdout=out, stderr=subprocess.STDOUT,
                               timeout=self.options.timeout)
            except subprocess.TimeoutExpired:
                pass
        self.seconds = time.time() - started
        return self.judge(log)

    def judge(self, log):
        """One result per injection; None where this run cannot judge it."""
        if not log.exists():
            return [("error", "simulation left no event log")] * len(self.targets), False
        events = []
        injected = {}
        done = False
        for line in log.read_text().splitlines():
            words = line.split()
            if not words:
                continue
            if words[0] == "inject":
                injected[int(words[1])] = int(words[2])
            elif words[0] == "done":
                done = True
            elif words[0] in OUTPUT_EVENTS + ("upset",):
                events.append((words[0], int(words[1])) + tuple(words[2:]))
        results = []
        before = [e for e in events if e[0] in OUTPUT_EVENTS and e[1] < self.cycles[0]]
        before += [e for e in events if e[0] == "upset" and e[1] < self.cycles[0]]
        if before:
            note = f"{before[0][0]} at cycle {before[0][1]}, before the first injection"
            return [("error", note)] * len(self.targets), done
        if not done:
            return [("error", "simulation did not reach its end")] * len(self.targets), False
        # The testbench's own scoreboard must agree that something went wrong
        sim_log = (self.folder / "sim.log").read_text(errors="replace").splitlines()
        mismatches = [line for line in sim_log if line.startswith("MISMATCH")]
        self.scoreboard = len(mismatches)
        frames = [line for line in mismatches if FRAME_MISMATCH.match(line)]
        if frames and not any(e[0] in OUTPUT_EVENTS for e in events):
            note = f"{len(frames)} scoreboard mismatches of frames, no event in the monitor"
            return [("error", note)] * len(self.targets), done
        # Register reads fall inside the windows of single runs only
        for line in mismatches:
            match = READ_MISMATCH.match(line)
            if match and self.options.single:
                events.append(("read", int(match.group(1)), "0"))
            elif not FRAME_MISMATCH.match(line):
                return [("error", "scoreboard: " + line[:120])] * len(self.targets), done
        if self.options.single and len(mismatches) >= 30:
            return [("error", "scoreboard stopped listing mismatches")] * len(self.targets), done
        events.sort(key=lambda event: event[1])
        tainted = False
        for index in range(len(self.targets)):
            if injected.get(index) != self.cycles[index]:
                results.append(("error", "injection not made at its cycle"))
                continue
            stop = self.cycles[index + 1] if index + 1 < len(self.cycles) else self.finish_at
            if tainted:
                results.append(None)
                tainted = False
                continue
            outcome, note = classify(events, self.cycles[index], stop)
            results.append((outcome, note))
            tainted = any(e[1] >= stop - TAINT * SLOT for e in events
                          if self.cycles[index] <= e[1] < stop and e[0] in OUTPUT_EVENTS)
        return results, done


def reference(options):
    folder = Path(options.build).resolve() / "reference"
    command = [sys.executable, str(REPO / "dv" / "run_top_test.py"), "--test", options.test,
               "--seed", str(options.seed), "--build", str(folder), "--until", "model",
               "--sim-cmd", options.sim_cmd, "--timeout", str(options.timeout)]
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0:
        raise Failure("stimulus or reference model failed: " + (done.stdout + done.stderr).strip())
    return folder / f"{options.test}_{options.seed}"


def plan(targets, region, seed):
    """Split the targets over simulations and draw each one's injection cycle."""
    rng = random.Random(seed)
    first, last = region
    per_run = (last - first) // (SPACING * SLOT) - 1
    if per_run < 1:
        raise Failure(f"quiet time of {last - first} cycles holds no injection")
    runs = []
    for offset in range(0, len(targets), per_run):
        chunk = targets[offset:offset + per_run]
        cycles = [first + i * SPACING * SLOT + rng.randrange(DRAW * SLOT) for i in range(len(chunk))]
        finish = first + len(chunk) * SPACING * SLOT + LATENCY + SLOT
        runs.append((chunk, cycles, first - 20 * SLOT, finish))
    return runs


def plan_single(targets, region, seed):
    """One simulation per target, injected at a random cycle of the whole run."""
    rng = random.Random(seed)
    first, last = region
    runs = []
    for target in targets:
        cycle = rng.randrange(first, last - LATENCY - 4 * SLOT)
        runs.append(([target], [cycle], first, last))
    return runs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="flop list of list_flops.py")
    parser.add_argument("--sample", type=int, default=0, help="random sample of this size (0: every flop)")
    parser.add_argument("--sample-seed", type=int, default=1)
    parser.add_argument("--repeat", type=int, default=1, help="injections of each flop, at different crossings")
    parser.add_argument("--single", action="store_true",
                        help="one injection per simulation, anywhere from the first frame on, I2C reads checked")
    parser.add_argument("--per-sim", type=int, default=0, help="at most this many injections in one simulation")
    parser.add_argument("--test", default="encoder_long")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim-cmd", required=True, help="simulator command template, as run_top_test.py takes")
    parser.add_argument("--sim-dut-opts", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--rounds", type=int, default=3, help="simulations rounds for injections judged again")
    parser.add_argument("--out", required=True, help="result file, one line per injection")
    options = parser.parse_args()

    targets = read_targets(options.list)
    if options.sample and options.sample < len(targets):
        targets = random.Random(options.sample_seed).sample(targets, options.sample)
    targets = [target for target in targets for _ in range(options.repeat)]
    print(f"{len(targets)} injections from {options.list}, test {options.test} seed {options.seed}", flush=True)

    started = time.time()
    folder = reference(options)
    if options.single:
        region = live_region(folder / "stim.txt", folder / "expected.txt")
    else:
        region = quiet_region(folder / "stim.txt")
    if options.per_sim:
        region = (region[0], min(region[1], region[0] + (options.per_sim + 1) * SPACING * SLOT))

    results = {}
    pending = list(range(len(targets)))
    number = 0
    for round_number in range(options.rounds):
        if not pending:
            break
        draw = plan_single if options.single else plan
        runs = draw([targets[i] for i in pending], region, options.seed * 1000 + round_number)
        order = []
        simulations = []
        for chunk, cycles, check_from, finish in runs:
            simulations.append(Simulation(options, number, chunk, cycles, check_from, finish, folder))
            order.append(pending[:len(chunk)])
            pending = pending[len(chunk):]
            number += 1
        print(f"round {round_number + 1}: {len(simulations)} simulations, "
              f"{max(len(c) for c, *_ in runs)} injections each at most", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
            outcomes = list(pool.map(lambda s: s.run(), simulations))
        for simulation, indices, (verdicts, done) in zip(simulations, order, outcomes):
            print(f"  {simulation.folder.name}: {len(indices)} injections in {simulation.seconds:.0f} s"
                  f", {simulation.scoreboard} scoreboard mismatches{'' if done else ', did not finish'}", flush=True)
            for index, cycle, verdict in zip(indices, simulation.cycles, verdicts):
                if verdict is None:
                    pending.append(index)
                else:
                    results[index] = (simulation.folder.name, cycle) + verdict
    for index in pending:
        results[index] = ("-", -1, "error", f"not judged alone in {options.rounds} rounds")

    with open(options.out, "w") as out:
        out.write("# unit kind instance register bit outcome simulation cycle note\n")
        for index, target in enumerate(targets):
            run, cycle, outcome, note = results[index]
            out.write("\t".join([target["unit"], target["kind"], target["instance"], target["register"],
                                 str(target["bit"]), outcome, run, str(cycle), note]) + "\n")
    print(f"{len(targets)} injections judged in {time.time() - started:.0f} s, results in {options.out}")


if __name__ == "__main__":
    sys.exit(main())
