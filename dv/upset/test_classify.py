"""Outcome classes of the upset runner on made-up monitor logs."""

import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_upsets  # noqa: E402
from run_upsets import SLOT, classify  # noqa: E402


def test_masked_and_counted():
    assert classify([], 100, 300)[0] == "masked"
    assert classify([("upset", 102, "1", "0")], 100, 300)[0] == "detected_counted"
    # a pulse outside the window belongs to another injection
    assert classify([("upset", 99, "1", "0")], 100, 300)[0] == "masked"


def test_wrong_words():
    assert classify([("bad", 170, "0", "0001")], 100, 300)[0] == "propagated"
    assert classify([("hold", 171, "0", "0001")], 100, 300)[0] == "propagated"
    assert classify([("read", 171, "0")], 100, 300)[0] == "propagated"
    flagged = [("bad", 170, "1", "0001"), ("bad", 170 + SLOT, "1", "0001")]
    assert classify(flagged, 100, 300)[0] == "detected_flagged"


def test_hang():
    assert classify([("missing", 170)], 100, 300)[0] == "hang"
    assert classify([("extra", 170)], 100, 300)[0] == "hang"
    three = [("bad", 170 + k * SLOT, "1", "0001") for k in range(3)]
    assert classify(three, 100, 300)[0] == "hang"
    # unflagged wrong words decide before the missing frame
    assert classify([("bad", 160, "0", "0001"), ("missing", 170)], 100, 300)[0] == "propagated"


def simulation(tmp_path, cycles, finish, lines, single=False, sim_log=""):
    options = SimpleNamespace(build=str(tmp_path), single=single)
    run = run_upsets.Simulation(options, 0, [{}] * len(cycles), cycles, 0, finish, tmp_path)
    run.folder = tmp_path
    (tmp_path / "sim.log").write_text(sim_log)
    log = tmp_path / "upsets.log"
    log.write_text("\n".join(lines) + "\n")
    return run.judge(log)


def test_judge_windows(tmp_path):
    cycles = [1000, 1200, 1400]
    lines = ["start 0 3", "inject 0 1000", "inject 1 1200", "inject 2 1400",
             "bad 1070 1 0001", "missing 1190", "upset 1402 0 1", "done 1600"]
    results, done = simulation(tmp_path, cycles, 1600, lines)
    assert done
    assert results[0][0] == "hang"
    # the second injection follows events at the end of the first window
    assert results[1] is None
    assert results[2][0] == "detected_counted"


def test_judge_refuses(tmp_path):
    lines = ["start 0 1", "bad 900 0 0001", "inject 0 1000", "done 1200"]
    results, _ = simulation(tmp_path, [1000], 1200, lines)
    assert results[0][0] == "error"
    results, done = simulation(tmp_path, [1000], 1200, ["start 0 1", "inject 0 1000"])
    assert not done and results[0][0] == "error"
    blind = "MISMATCH test t: frame at cycle 1070 (crossing 3), link 0: expected 0, got 1\n"
    results, _ = simulation(tmp_path, [1000], 1200, ["inject 0 1000", "done 1200"], sim_log=blind)
    assert results[0][0] == "error"


def test_judge_reads(tmp_path):
    read = "MISMATCH test t: I2C read of 0013 at cycle 1100: expected 02, got 03\n"
    results, _ = simulation(tmp_path, [1000], 1200, ["inject 0 1000", "done 1200"], single=True, sim_log=read)
    assert results[0][0] == "propagated"
    other = "MISMATCH test t: stimulus differs from pass A at its line 9\n"
    results, _ = simulation(tmp_path, [1000], 1200, ["inject 0 1000", "done 1200"], single=True, sim_log=other)
    assert results[0][0] == "error"
