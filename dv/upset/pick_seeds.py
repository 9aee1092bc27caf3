#!/usr/bin/env python3
"""Seeds of top-level tests whose every packing table enables the upset report and frame CRC fields."""

import argparse
import concurrent.futures
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
REG_CRC_ENABLE = 0x0133
REG_REPORT_ENABLE = 0x0135
ENABLE_BIT = 0x80


def enables(stim):
    """Enable bytes of the CRC and report entries as written, in order, or None where one is never written."""
    written = {REG_CRC_ENABLE: [], REG_REPORT_ENABLE: []}
    for line in stim.read_text().splitlines():
        words = line.split()
        if len(words) == 4 and words[0] == "i2c_write" and int(words[2]) in written:
            written[int(words[2])].append(int(words[3]))
    return written


def both_on(stim):
    """Every table of the run enables both fields: each write of either entry sets its enable."""
    written = enables(stim)
    return all(values and all(value & ENABLE_BIT for value in values) for values in written.values())


def try_seed(options, test, seed):
    folder = Path(options.build).resolve()
    command = [sys.executable, str(REPO / "dv" / "run_top_test.py"), "--test", test, "--seed", str(seed),
               "--sim-cmd", options.sim_cmd, "--until", "pass-a", "--build", str(folder)]
    done = subprocess.run(command, capture_output=True, text=True)
    stim = folder / f"{test}_{seed}" / "stim.txt"
    if done.returncode != 0 or not stim.exists():
        return seed, None
    return seed, both_on(stim)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="+", help="test names, or test:seed to check one seed")
    parser.add_argument("--first", type=int, default=1, help="first seed to try")
    parser.add_argument("--tries", type=int, default=60, help="seeds to try for each test")
    parser.add_argument("--sim-cmd", required=True, help="simulator command template, as run_top_test.py takes")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    options = parser.parse_args()

    missing = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        for word in options.tests:
            test, _, given = word.partition(":")
            seeds = [int(given)] if given else list(range(options.first, options.first + options.tries))
            found = None
            for start in range(0, len(seeds), options.jobs):
                batch = seeds[start:start + options.jobs]
                for seed, good in pool.map(lambda seed: try_seed(options, test, seed), batch):
                    if good and found is None:
                        found = seed
                if found is not None:
                    break
            if found is None:
                missing += 1
                print(f"{test}: no seed of {seeds[0]} to {seeds[-1]} enables both fields in every table", flush=True)
            else:
                print(f"{test}:{found}", flush=True)
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
