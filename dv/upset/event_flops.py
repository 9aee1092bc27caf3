#!/usr/bin/env python3
"""Upsets inside events: every flop of a unit's event-handling registers, flipped while the unit handles the event."""

import argparse
import concurrent.futures
import random
import re
import sys
import time
from collections import Counter
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.dont_write_bytecode = True
import events  # noqa: E402
import run_upsets as runner  # noqa: E402

SLOT = runner.SLOT
LATENCY = runner.LATENCY
CLEAN = ("reported", "field_off")


def read_groups(path):
    """Lines of group, event, spacing, tests (test:seed[:event],...) and instance patterns (a,b,...)."""
    groups = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#")[0].split()
        if not words:
            continue
        if len(words) != 5:
            raise runner.Failure(f"{path}:{number}: expected group, event, spacing, tests and instances")
        name, kind, spacing, tests, patterns = words
        if spacing not in ("alone", "batch"):
            raise runner.Failure(f"{path}:{number}: spacing is alone or batch, not {spacing}")
        pairs = []
        for word in tests.split(","):
            test, seed, *own = word.split(":")
            pairs.append((test, int(seed), own[0] if own else kind))
        groups.append({"name": name, "kind": kind, "spacing": spacing, "tests": pairs,
                       "patterns": [re.compile(p) for p in patterns.split(",")]})
    return groups


def members(group, targets):
    chosen = [t for t in targets if any(p.fullmatch(t["instance"]) for p in group["patterns"])]
    for pattern in group["patterns"]:
        if not any(pattern.fullmatch(t["instance"]) for t in targets):
            raise runner.Failure(f"group {group['name']}: no protected flop under {pattern.pattern}")
    return chosen


def reference(options):
    """Stimulus and expected file of a test, kept from an earlier run with --reuse."""
    folder = Path(options.build).resolve() / "reference" / f"{options.test}_{options.seed}"
    if options.reuse and (folder / "stim.txt").exists() and (folder / "expected.txt").exists():
        return folder
    return runner.reference(options)


def points(spans, gap, rng):
    """Injection cycles inside the spans, at least gap apart, each drawn from its own stretch of gap cycles."""
    cycles = []
    for low, high in sorted(spans):
        start = max(low, cycles[-1] + gap) if cycles else low
        while start < high:
            cycle = start + rng.randrange(min(gap, high - start))
            if cycles and cycle - cycles[-1] < gap:
                cycle = cycles[-1] + gap
            if cycle >= high:
                break
            cycles.append(cycle)
            start = cycle + gap
    return cycles


class Run:
    """One simulation of a test with its injections, and where their verdicts go."""

    def __init__(self, options, number, test, group, kind, targets, cycles, reference):
        local = argparse.Namespace(**vars(options))
        local.test, local.seed, local.single = test["name"], test["seed"], True
        finish = min(test["stop"], cycles[-1] + LATENCY + runner.EVENT_TAIL * SLOT)
        self.group = group
        self.kind = kind
        self.test = test
        self.targets = targets
        self.cycles = cycles
        self.simulation = runner.Simulation(local, number, targets, cycles, test["first"], finish, reference)

    def run(self):
        return self.simulation.run()


def plan(options, groups, targets):
    rng = random.Random(options.sample_seed)
    tests = {}
    runs = []
    number = 0
    for group in groups:
        flops = members(group, targets)
        rng.shuffle(flops)
        gap = runner.SPACING * SLOT if group["spacing"] == "alone" else options.gap
        slots = []
        for test, seed, kind in group["tests"]:
            key = (test, seed)
            if key not in tests:
                local = argparse.Namespace(**vars(options))
                local.test, local.seed, local.single = test, seed, True
                folder = reference(local)
                first, stop = runner.live_region(folder / "stim.txt", folder / "expected.txt")
                spans = events.usable_spans(events.event_spans(folder / "stim.txt"), first,
                                            stop - LATENCY - 4 * SLOT)
                tests[key] = {"name": test, "seed": seed, "first": first, "stop": stop, "spans": spans,
                              "folder": folder}
            spans = tests[key]["spans"].get(kind)
            if spans is None:
                raise runner.Failure(f"group {group['name']}: no event kind {kind}")
            if not spans:
                raise runner.Failure(f"group {group['name']}: the model sees no {kind} event in {test}")
            room = len(points(spans, gap, random.Random(0)))
            if not room:
                raise runner.Failure(f"group {group['name']}: no injection cycle fits in {test}")
            slots.append((tests[key], kind, room))

        # The tests take turns, each simulation as full as its events allow
        turn = 0
        while flops:
            test, kind, room = slots[turn % len(slots)]
            turn += 1
            cycles = points(test["spans"][kind], gap, rng)
            count = min(len(cycles), len(flops))
            picked = sorted(rng.sample(range(len(cycles)), count))
            chosen, flops = flops[:count], flops[count:]
            runs.append(Run(options, number, test, group, kind, chosen, [cycles[n] for n in picked], test["folder"]))
            number += 1
        total = sum(len(r.targets) for r in runs if r.group is group)
        print(f"{group['name']}: {total} flops, events in "
              + ", ".join(f"{test}:{seed} ({kind})" for test, seed, kind in group["tests"])
              + f", {sum(1 for r in runs if r.group is group)} simulations ({group['spacing']})", flush=True)
    return runs, number


def alone(options, run, index, number):
    """A run of one injection of a batch, at its own cycle."""
    single = Run.__new__(Run)
    single.group, single.kind, single.test = run.group, run.kind, run.test
    single.targets, single.cycles = [run.targets[index]], [run.cycles[index]]
    finish = min(run.test["stop"], run.cycles[index] + LATENCY + runner.EVENT_TAIL * SLOT)
    single.simulation = runner.Simulation(run.simulation.options, number, single.targets, single.cycles,
                                          run.test["first"], finish, run.test["folder"])
    return single


def settle(batch, verdicts):
    """The verdicts a run gives, None for each injection to be judged again alone.

    A batch is judged injection by injection only when no output changed in
    it, because a wrong word may show up in the window of a later injection
    than the one that caused it.
    """
    clean = all(v is not None and v[0] in CLEAN for v in verdicts)
    if batch and not clean:
        return [None] * len(verdicts)
    return list(verdicts)


def write(path, results, partial):
    with open(path, "w") as out:
        out.write("# unit kind instance register bit outcome simulation cycle note group\n")
        if partial:
            out.write("# partial: the campaign has not finished\n")
        for run, index, outcome, note in sorted(results, key=lambda r: (r[0].group["name"], r[0].cycles[r[1]])):
            target = run.targets[index]
            label = f"{run.test['name']} {run.kind} {run.group['name']}"
            out.write("\t".join([target["unit"], target["kind"], target["instance"], target["register"],
                                 str(target["bit"]), outcome, run.simulation.folder.name,
                                 str(run.cycles[index]), note, label]) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="flop list of list_flops.py")
    parser.add_argument("--groups", required=True, help="cases file of flop groups and their events")
    parser.add_argument("--only", action="append", default=[], help="run only this group; may be given again")
    parser.add_argument("--sample-seed", type=int, default=1)
    parser.add_argument("--gap", type=int, default=3, help="cycles between the injections of a batch")
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim-cmd", required=True, help="simulator command template, as run_top_test.py takes")
    parser.add_argument("--sim-dut-opts", default="")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--rounds", type=int, default=3, help="rounds for injections judged again alone")
    parser.add_argument("--reuse", action="store_true",
                        help="judge again from the logs of finished simulations with the same injections")
    parser.add_argument("--out", required=True, help="result file, one line per injection")
    parser.add_argument("--plan", action="store_true", help="print the simulations and stop")
    options = parser.parse_args()

    started = time.time()
    runner.check_crc()
    groups = read_groups(options.groups)
    if options.only:
        groups = [g for g in groups if g["name"] in options.only]
        if not groups:
            raise runner.Failure("no group of that name")
    runs, number = plan(options, groups, runner.read_targets(options.list))
    print(f"{len(runs)} simulations, {sum(len(r.targets) for r in runs)} injections, "
          f"{options.jobs} at a time", flush=True)
    if options.plan:
        for run in runs:
            print(f"  {run.simulation.folder.name}: {run.group['name']} in {run.test['name']} ({run.kind}), "
                  f"{len(run.targets)} injections, cycles {run.cycles[0]} to {run.cycles[-1]}, "
                  f"to {run.simulation.finish_at}")
        return 0

    results = []
    pending = runs
    for round_number in range(options.rounds + 1):
        if not pending:
            break
        again = []
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
            futures = {pool.submit(run.run): run for run in pending}
            for future in concurrent.futures.as_completed(futures):
                run = futures[future]
                verdicts, done = future.result()
                batch = run.group["spacing"] == "batch" and len(run.targets) > 1
                settled = settle(batch, verdicts)
                print(f"  {run.simulation.folder.name}: {run.group['name']} in {run.test['name']}, "
                      f"{len(run.targets)} injections in {run.simulation.seconds:.0f} s, "
                      f"{run.simulation.scoreboard} scoreboard mismatches, "
                      + ", ".join(f"{n} {c}" for c, n in sorted(Counter(v[0] for v in verdicts if v).items()))
                      + (", judged again alone" if None in settled else ""), flush=True)
                for index, verdict in enumerate(settled):
                    if verdict is None:
                        if round_number == options.rounds:
                            verdict = ("error", f"not judged alone in {options.rounds} rounds")
                        else:
                            again.append(alone(options, run, index, number))
                            number += 1
                            continue
                    outcome, note = verdict
                    note = (note + "; " if note else "") + (f"batch of {len(run.targets)}" if batch else "alone")
                    results.append((run, index, outcome, note))
                write(options.out, results, True)
        pending = again
        if pending:
            print(f"round {round_number + 2}: {len(pending)} injections judged again alone", flush=True)

    write(options.out, results, False)
    print(f"{len(results)} injections judged in {time.time() - started:.0f} s, results in {options.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
