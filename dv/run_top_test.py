#!/usr/bin/env python3
"""Run a top-level test of mt_conc: stimulus pass, reference model, checking pass."""

import argparse
import concurrent.futures
import fcntl
import hashlib
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TB_LIST = REPO / "dv" / "tb" / "top" / "mt_conc_tb.f"
RTL_LIST = REPO / "rtl" / "mt_conc.f"
MODEL_DIR = REPO / "dv" / "model"
CASES = REPO / "dv" / "tests" / "cases" / "top_tests.txt"
COVERAGE_CONFIG = REPO / "dv" / "coverage" / "hardened_cell_off.vlt"
VERILATOR_CONFIG = REPO / "dv" / "verilator.vlt"
TOP = "mt_conc_tb"
DEFAULTS = {"MAX_LINKS": 13, "ACC_W": 16, "BUF_DEPTH": 12}

# Verilator flow, used when no command template is given. Large output files
# (--output-split) mean fewer compiles, each of which loads the header of the
# whole flattened testbench first.
VERILATOR_BUILD = [
    "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-WIDTH",
    "--x-assign", "unique", "--x-initial", "unique", "--output-groups", "8", "--output-split", "150000",
    str(VERILATOR_CONFIG),
]


def verilator_make_flags(optimize):
    """Compiler settings of the generated C++.

    The block's configuration bank becomes single C++ functions of several
    megabytes, which g++ 12 could not compile in 24 GB of memory. clang++ takes
    seconds and little memory on them, so it is used wherever it is installed.
    """
    flags = f"OPT_FAST={optimize} OPT_SLOW=-O0"
    compiler = os.environ.get("MT_VERILATOR_CXX") or next(
        (name for name in ("clang++", "clang++-19", "clang++-14") if shutil.which(name)), "")
    if compiler:
        flags += f" CXX={compiler} LINK={compiler} CFG_CXXFLAGS_COROUTINES=-std=gnu++20"
    return ["-MAKEFLAGS", flags]
ERROR_LINE = re.compile(r"^(%Error|%Fatal|ERROR|FATAL|Error|Fatal)\b|Assertion failed|MISMATCH")


class Failure(Exception):
    pass


def read_file_list(path, seen=None, root=REPO):
    """Sources and options of a file list, with every path made absolute."""
    seen = seen or set()
    if path in seen:
        raise Failure(f"file list {path} includes itself")
    seen.add(path)
    entries = []
    words = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        words.extend(shlex.split(line))

    def locate(name):
        for base in (root, path.parent):
            candidate = (base / name).resolve()
            if candidate.exists():
                return candidate
        raise Failure(f"{path.name}: cannot find {name}")

    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F"):
            entries.extend(read_file_list(locate(words[index + 1]), seen, root))
            index += 2
            continue
        if word.startswith("+incdir+"):
            dirs = [str(locate(d)) for d in word[len("+incdir+"):].split("+") if d]
            entries.append("+incdir+" + "+".join(dirs))
        elif word.startswith("-I") and len(word) > 2:
            entries.append("+incdir+" + str(locate(word[2:])))
        elif word in ("-I", "-y", "-v"):
            entries.append(("+incdir+" if word == "-I" else word + " ") + str(locate(words[index + 1])))
            index += 1
        elif word.startswith(("+", "-")):
            entries.append(word)
        else:
            entries.append(str(locate(word)))
        index += 1
    return entries


def sources_of(entries):
    files = []
    for entry in entries:
        if entry.startswith("+incdir+"):
            for folder in entry[len("+incdir+"):].split("+"):
                files.extend(p for p in Path(folder).glob("*") if p.suffix in (".vh", ".svh", ".v", ".sv"))
        elif not entry.startswith(("+", "-")):
            files.append(Path(entry))
    return files


# CPU seconds (user and system) of the processes that this thread ran and
# waited for, by step: build, stimulus, model and check
spent = threading.local()


def count_cpu(step, usage):
    totals = getattr(spent, "totals", None)
    if totals is not None:
        totals[step] = totals.get(step, 0.0) + usage.ru_utime + usage.ru_stime


def wait_counted(process, step):
    """Reap the process with os.wait4, so that its CPU time and that of everything it waited for is
    counted, and return its exit status."""
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    count_cpu(step, usage)
    return process.returncode


def run(command, log, cwd, timeout, env=None, step="other"):
    with open(log, "w") as out:
        out.write("$ " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
        out.flush()
        try:
            process = subprocess.Popen([str(c) for c in command], cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                       env=env)
        except FileNotFoundError as missing:
            raise Failure(f"cannot run {command[0]}: {missing}")
        timed_out = threading.Event()

        def expire():
            timed_out.set()
            process.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            code = wait_counted(process, step)
        finally:
            timer.cancel()
        if timed_out.is_set():
            raise Failure(f"{log.name}: timed out after {timeout} s")
    return code


def run_until(command, log, cwd, timeout, stop):
    """Like run, but end the process as soon as a line of its output matches the pattern stop.
    Returns the exit status and the matching line, or None where no line matched."""
    with open(log, "w") as out:
        out.write("$ " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
        out.flush()
        try:
            process = subprocess.Popen([str(c) for c in command], cwd=cwd, stdout=subprocess.PIPE,
                                       stderr=subprocess.STDOUT, text=True, errors="replace",
                                       start_new_session=True)
        except FileNotFoundError as missing:
            raise Failure(f"cannot run {command[0]}: {missing}")

        # The simulator runs in a process group of its own, so ending it ends its helpers too
        def end():
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timed_out = threading.Event()

        def expire():
            timed_out.set()
            end()

        timer = threading.Timer(timeout, expire)
        timer.start()
        matched = None
        try:
            for line in process.stdout:
                out.write(line)
                if stop.search(line):
                    matched = line.strip()
                    out.flush()
                    end()
                    break
            process.stdout.close()
            code = wait_counted(process, "check")
        finally:
            timer.cancel()
            end()
        if matched is None and timed_out.is_set():
            raise Failure(f"{log.name}: timed out after {timeout} s")
        if matched is not None:
            out.write(f"-- run ended here by the test runner: the line above matched {stop.pattern}\n")
    return code, matched


def first_error(log):
    lines = log.read_text(errors="replace").splitlines()
    for line in lines:
        if line.startswith("TB RESULT FAIL"):
            return line[len("TB RESULT FAIL "):]
    for line in lines:
        if ERROR_LINE.search(line):
            return line.strip()
    return lines[-1].strip() if lines else "empty log"


def case_name(test, seed, params, sets=None):
    """Folder and result name of a case: the set's name where it has one, else every changed parameter."""
    for name, values in (sets or {}).items():
        if params == values:
            return f"{test}_{seed}" + ("" if values == DEFAULTS else f"_{name}")
    suffix = "".join(f"_{key.lower()}{value}" for key, value in params.items() if value != DEFAULTS[key])
    return f"{test}_{seed}{suffix}"


class Runner:
    def __init__(self, options, test, seed, params):
        self.options = options
        self.test = test
        self.seed = seed
        self.params = params
        self.name = case_name(test, seed, params, options.sets)
        self.folder = Path(options.build).resolve() / self.name
        self.stim = self.folder / "stim.txt"
        self.expected = self.folder / "expected.txt"

    def in_simulator(self):
        """Both passes in the simulator of --stim-sim-cmd, for a case at one of --simulator-sets."""
        return in_simulator_sets(self.options, self.params)

    def args_file(self, with_dut):
        entries = [f"-G{key}={value}" for key, value in self.params.items()]
        entries.append(f"-GWITH_DUT={with_dut}")
        if with_dut:
            root = Path(self.options.rtl_root).resolve() if self.options.rtl_root else REPO
            rtl_list = root / RTL_LIST.relative_to(REPO)
            if not rtl_list.exists():
                raise Failure(f"no {rtl_list}, the block is not there yet")
            entries += read_file_list(rtl_list, root=root)
        tb_list = Path(self.options.tb_list).resolve() if self.options.tb_list else TB_LIST
        entries += read_file_list(tb_list)
        path = self.folder / f"args_{'b' if with_dut else 'a'}.f"
        path.write_text("\n".join(entries) + "\n")
        return path, entries

    def plusargs(self, with_dut):
        words = [f"+test={self.test}", f"+seed={self.seed}", f"+stim={self.stim}"]
        if self.options.lean_bring_up:
            words.append("+lean_bring_up")
        if self.options.stop_at_first_error:
            words.append("+stop_at_first_error")
        if with_dut:
            words.append(f"+expected={self.expected}")
        return words

    def verilator_binary(self, args, entries, with_dut):
        build = VERILATOR_BUILD + verilator_make_flags(self.options.verilator_opt)
        if self.options.coverage and with_dut:
            build += ["--coverage-line", "--coverage-user", str(COVERAGE_CONFIG)]
        key = hashlib.sha1(("\n".join(build + entries)).encode()).hexdigest()[:12]
        objects = Path(self.options.build).resolve() / "obj" / f"verilator_{key}"
        objects.mkdir(parents=True, exist_ok=True)
        binary = objects / f"V{TOP}"
        with open(objects / ".lock", "w") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            newest = max(p.stat().st_mtime for p in sources_of(entries) + [Path(__file__)])
            if not binary.exists() or binary.stat().st_mtime < newest:
                code = run(build + ["--top-module", TOP, "-f", args, "-Mdir", objects, "-j", str(self.options.build_jobs)],
                           self.folder / f"build_{'b' if with_dut else 'a'}.log", self.folder,
                           self.options.timeout, step="build")
                if code != 0 or not binary.exists():
                    raise Failure("Verilator build failed: " +
                                  first_error(self.folder / f"build_{'b' if with_dut else 'a'}.log"))
        return binary

    def simulate(self, with_dut):
        label = "pass B" if with_dut else "pass A"
        args, entries = self.args_file(with_dut)
        log = self.folder / f"pass_{'b' if with_dut else 'a'}.log"
        plusargs = self.plusargs(with_dut)
        template = self.options.sim_cmd
        if self.options.stim_sim_cmd and (not with_dut or self.in_simulator()):
            template = self.options.stim_sim_cmd
        if template:
            dut_options = self.options.sim_dut_opts if with_dut else ""
            command = shlex.split(template.format(args=args, top=TOP, seed=self.seed,
                                                  plusargs=" ".join(plusargs),
                                                  dut_opts=dut_options.format(seed=self.seed)))
        elif self.options.sim == "verilator":
            binary = self.verilator_binary(args, entries, with_dut)
            random_seed = self.seed if self.seed > 0 else 1
            # Keep going past the first failed assertion, so the log names the others too
            command = [binary] + plusargs + [f"+verilator+seed+{random_seed}", "+verilator+rand+reset+2",
                                             "+verilator+error+limit+10"]
            if self.options.coverage and with_dut:
                command.append(f"+verilator+coverage+file+{self.folder / 'coverage.dat'}")
        else:
            raise Failure(f"no command for the simulator '{self.options.sim}': "
                          "give --sim-cmd or set MT_SIM_CMD")
        if with_dut and self.options.stop_when:
            code, matched = run_until(command, log, self.folder, self.options.timeout,
                                      re.compile(self.options.stop_when))
            if matched is not None:
                raise Failure(f"{label}: ended at {matched}")
        else:
            code = run(command, log, self.folder, self.options.timeout, step="check" if with_dut else "stimulus")
        text = log.read_text(errors="replace")
        if code != 0 or "TB RESULT PASS" not in text:
            raise Failure(f"{label}: {first_error(log)}")
        for line in text.splitlines():
            if ERROR_LINE.search(line):
                raise Failure(f"{label}: {line.strip()}")
        return text

    def check_stimulus(self):
        """Format of the stimulus file, as the reference model will read it."""
        last = -1
        ended = False
        for number, line in enumerate(self.stim.read_text().splitlines(), 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if ended:
                raise Failure(f"stimulus line {number}: record after 'end'")
            kind = words[0]
            sizes = {"param": 3, "reset": 3, "strobe": 15, "i2c_write": 4, "i2c_read": 3, "upset": 3, "record_map": 3,
                     "pattern_flip": 4, "end": 2}
            chain = kind == "upset" and words[2:] == ["1", "chain"]
            if kind not in sizes or len(words) != sizes[kind] and not chain:
                raise Failure(f"stimulus line {number} not understood: {line}")
            if kind == "param":
                continue
            at = int(words[1])
            if at < last:
                raise Failure(f"stimulus line {number}: cycle {at} before {last}")
            last = at
            if kind == "strobe" and not all(re.fullmatch(r"[0-9a-f]{8}", w) for w in words[3:]):
                raise Failure(f"stimulus line {number}: a link word is not 8 hex digits")
            ended = kind == "end"
        if not ended:
            raise Failure("stimulus has no 'end' record")

    def reference_model(self):
        if self.options.expected:
            self.expected.write_bytes(Path(self.options.expected).read_bytes())
            return
        if not (MODEL_DIR / "mtmodel").exists():
            raise Failure("no reference model in dv/model")
        env = dict(os.environ, PYTHONPATH=str(MODEL_DIR))
        code = run([sys.executable, "-m", "mtmodel", self.stim, self.expected], self.folder / "model.log",
                   self.folder, self.options.timeout, env, step="model")
        if code != 0 or not self.expected.exists():
            raise Failure(f"reference model: {first_error(self.folder / 'model.log')}")

    def go(self):
        self.folder.mkdir(parents=True, exist_ok=True)
        for stale in (self.stim, self.expected):
            stale.unlink(missing_ok=True)
        self.simulate(with_dut=0)
        self.check_stimulus()
        if self.options.until == "pass-a":
            return "pass A only"
        self.reference_model()
        if self.options.until == "model":
            return "pass A and the model only"
        text = self.simulate(with_dut=1)
        latency = [line for line in text.splitlines() if line.startswith("latency")]
        return "; ".join(latency)


def in_simulator_sets(options, params):
    return any(params == (options.sets or {}).get(name) for name in getattr(options, "simulator_sets", []))


def record(options, verdict, name, folder):
    """One line in the results file of make: PASS or FAIL, top_ and the case name."""
    if not options.results:
        return
    line = f"PASS top_{name}" if verdict else f"FAIL top_{name} (log: {folder})"
    with open(options.results, "a") as results:
        fcntl.flock(results, fcntl.LOCK_EX)
        results.write(line + "\n")


def cpu_note():
    """CPU seconds of the case by step, such as 'CPU 3 s stimulus, 5 s model, 41 s check'."""
    totals = spent.totals
    steps = [step for step in ("build", "stimulus", "model", "check", "other") if step in totals]
    return "CPU " + ", ".join(f"{totals[step]:.0f} s {step}" for step in steps) if steps else "CPU 0 s"


def run_case(options, test, seed, params):
    runner = Runner(options, test, seed, params)
    started = time.time()
    spent.totals = {}
    data = runner.folder / "coverage.dat"
    data.unlink(missing_ok=True)
    (runner.folder / "coverage.dat.failed").unlink(missing_ok=True)
    try:
        note = runner.go()
        record(options, True, runner.name, runner.folder)
        return True, f"PASS {runner.name}", f"{cpu_note()}; {note}", time.time() - started
    except Failure as failure:
        # A failed case keeps its coverage data under another name, out of the merge
        if data.exists():
            data.replace(runner.folder / "coverage.dat.failed")
        record(options, False, runner.name, runner.folder)
        return False, f"FAIL {runner.name}: {failure}", cpu_note(), time.time() - started


def parse_params(words, where):
    params = dict(DEFAULTS)
    for word in words:
        key, equals, value = word.partition("=")
        if not equals or key not in DEFAULTS or not value.isdigit():
            raise Failure(f"{where}: parameter {word} not understood")
        params[key] = int(value)
    return params


def read_cases(path, sets=None):
    """Cases of a list: test, seed and parameters, each at one of the sets where sets are given."""
    cases = []
    names = set()
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#")[0].split()
        if not words:
            continue
        where = f"{path.name} line {number}"
        if len(words) < 2 or not words[1].isdigit():
            raise Failure(f"{where}: no test and seed in: {line}")
        params = parse_params(words[2:], where)
        if sets and params not in sets.values():
            raise Failure(f"{where}: {' '.join(words[2:])} is none of the parameter sets "
                          f"{', '.join(sets)}")
        name = case_name(words[0], int(words[1]), params, sets)
        if name in names:
            raise Failure(f"{where}: case {name} is listed twice")
        names.add(name)
        cases.append((words[0], int(words[1]), params))
    return cases


def read_sets(specs):
    """NAME:PARAMS of --set; the defaults are always a set."""
    sets = {"defaults": dict(DEFAULTS)}
    for spec in specs:
        name, _, words = spec.partition(":")
        sets[name] = parse_params(words.split(), f"--set {spec}")
    return sets


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", help="test name (+test= of the testbench)")
    parser.add_argument("--seed", type=int, help="stimulus seed")
    parser.add_argument("--max-links", type=int, default=DEFAULTS["MAX_LINKS"])
    parser.add_argument("--acc-w", type=int, default=DEFAULTS["ACC_W"])
    parser.add_argument("--buf-depth", type=int, default=DEFAULTS["BUF_DEPTH"])
    parser.add_argument("--sim", default=os.environ.get("MT_SIM", "verilator"),
                        help="simulator name (default $MT_SIM, else verilator)")
    parser.add_argument("--sim-cmd", default=os.environ.get("MT_SIM_CMD", ""),
                        help="command template with {args} {top} {seed} {plusargs} {dut_opts} "
                             "(default $MT_SIM_CMD); Verilator needs none")
    parser.add_argument("--stim-sim-cmd", default="",
                        help="command template for pass A only, so that pass B alone runs in the "
                             "simulator of --sim or --sim-cmd (coverage runs)")
    parser.add_argument("--sim-dut-opts", default=os.environ.get("MT_SIM_DUT_OPTS", ""),
                        help="{dut_opts} of pass B, such as a random start state, {seed} filled in "
                             "(default $MT_SIM_DUT_OPTS)")
    parser.add_argument("--build", default=str(REPO / "build" / "tb"), help="build folder")
    parser.add_argument("--until", choices=["pass-a", "model", "pass-b"], default="pass-b",
                        help="last step to run (default pass-b, the whole test)")
    parser.add_argument("--expected", help="expected file to use instead of the reference model")
    parser.add_argument("--rtl-root", help="folder holding a copy of rtl/ to build in pass B instead of "
                        "the repository's own (planted bugs)")
    parser.add_argument("--tb-list", help="testbench file list to use instead of "
                        f"{TB_LIST.relative_to(REPO)} (the netlist's testbench)")
    parser.add_argument("--coverage", action="store_true", help="Verilator line, branch and cover-point coverage in pass B")
    parser.add_argument("--verilator-opt", default="-O1",
                        help="optimization of the generated C++ of Verilator builds (default -O1)")
    parser.add_argument("--build-jobs", type=int, default=min(4, os.cpu_count() or 2),
                        help="compile jobs of each Verilator build (default 4)")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds for each step")
    parser.add_argument("--all", action="store_true", help="every case of the case list")
    parser.add_argument("--cases", type=Path, default=CASES,
                        help=f"case list of --all (default {CASES.relative_to(REPO)})")
    parser.add_argument("--also", action="append", default=[], metavar="TEST:SEED",
                        help="with --all, a case at the default parameters to run as well, unless the list has it")
    parser.add_argument("--jobs", type=int, default=1, help="cases run at once with --all")
    parser.add_argument("--only", help="with --all, only the cases of these tests (comma-separated)")
    parser.add_argument("--set", action="append", default=[], metavar="NAME:PARAMS",
                        help="with --all, a parameter set such as 'small:MAX_LINKS=4 ACC_W=14 BUF_DEPTH=4'; "
                             "every case must then be at the defaults or at one of the sets")
    parser.add_argument("--results", type=Path, help="append PASS or FAIL top_NAME of every case to this file")
    parser.add_argument("--names", action="store_true", help="with --all, print the folder name of every case and stop")
    parser.add_argument("--coverage-names", action="store_true",
                        help="with --all, print the folder name of every case that leaves coverage data and stop")
    parser.add_argument("--simulator-sets", default="", metavar="NAMES",
                        help="with --all, parameter sets (comma-separated) whose cases run both passes in the "
                             "simulator of --stim-sim-cmd, without coverage")
    parser.add_argument("--lean-bring-up", action="store_true",
                        help="cases that never run the encoder leave its weights at reset (+lean_bring_up)")
    parser.add_argument("--stop-at-first-error", action="store_true",
                        help="end the run at the scoreboard's first mismatch (+stop_at_first_error)")
    parser.add_argument("--stop-when", metavar="REGEX",
                        help="end pass B at the first line of its output that matches REGEX; the case "
                             "then fails (planted bugs)")
    options = parser.parse_args()
    options.sets = read_sets(options.set) if options.set else None
    options.simulator_sets = [name for name in options.simulator_sets.split(",") if name]
    unknown = [name for name in options.simulator_sets if name not in (options.sets or {})]
    if unknown:
        parser.error(f"--simulator-sets: {', '.join(unknown)} is no parameter set of --set")

    if options.all:
        try:
            cases = read_cases(options.cases, options.sets)
        except Failure as failure:
            print(f"FAIL case list: {failure}")
            return 1
        if options.names or options.coverage_names:
            for case in cases:
                if options.names or not in_simulator_sets(options, case[2]):
                    print(case_name(*case, options.sets))
            return 0
        if options.only:
            names = options.only.split(",")
            cases = [case for case in cases if case[0] in names]
            if not cases:
                parser.error(f"no case of {options.only} in {options.cases}")
        for extra in options.also:
            test, _, seed = extra.partition(":")
            case = (test, int(seed), dict(DEFAULTS))
            if case not in cases:
                cases.append(case)
        # The first case of every parameter set goes first, so that the builds of the sets
        # run side by side instead of one after another behind the shared build lock
        firsts = []
        for case in cases:
            if all(case[2] != other[2] for other in firsts):
                firsts.append(case)
        order = firsts + [case for case in cases if case not in firsts]
    elif options.test and options.seed is not None:
        cases = [(options.test, options.seed,
                  {"MAX_LINKS": options.max_links, "ACC_W": options.acc_w, "BUF_DEPTH": options.buf_depth})]
    else:
        parser.error("give --test and --seed, or --all")

    passed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = [pool.submit(run_case, options, *case) for case in (order if options.all else cases)]
        for future in futures:
            ok, line, note, seconds = future.result()
            passed += ok
            print(line, flush=True)
            if options.all:
                print(f"    {seconds:.0f} s {note}", flush=True)
    if options.all:
        print(f"{passed} passed, {len(cases) - passed} failed")
    return 0 if passed == len(cases) else 1


if __name__ == "__main__":
    sys.exit(main())
