"""Outcome classes of the upset runner on made-up monitor logs."""

import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parent))
import events  # noqa: E402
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
    # every later injection follows events at the end of the first window
    assert results[1] is None
    assert results[2] is None
    # with a clean end to the first window the others are judged
    lines = ["start 0 3", "inject 0 1000", "inject 1 1200", "inject 2 1400",
             "bad 1070 1 0001", "upset 1402 0 1", "done 1600"]
    results, _ = simulation(tmp_path, cycles, 1600, lines)
    assert [r[0] for r in results] == ["detected_flagged", "masked", "detected_counted"]


def test_judge_after_escape(tmp_path):
    # an upset that got out of its window may still be in the block's state,
    # so the next window is judged again even though the first ended clean
    cycles = [1000, 1200, 1400]
    lines = ["start 0 3", "inject 0 1000", "inject 1 1200", "inject 2 1400",
             "bad 1070 0 0001", "done 1600"]
    results, _ = simulation(tmp_path, cycles, 1600, lines)
    assert results[0][0] == "propagated"
    assert results[1] is None and results[2] is None


def test_plan_at():
    targets = run_upsets.read_targets_text(["u_threshold_sel datapath u_threshold_sel partial_reg 43 288",
                                            "u_threshold_sel datapath u_threshold_sel partial_reg 55 288"])
    chosen = run_upsets.pick_flop(targets, "u_threshold_sel.partial_reg[43]")
    assert [t["bit"] for t in chosen] == [43]
    runs = run_upsets.plan_at(chosen, (1000, 9000), 2000, 24)
    assert runs == [(chosen, [2000], 1000 - 20 * SLOT, 2000 + 24 * SLOT + run_upsets.LATENCY + SLOT)]
    try:
        run_upsets.pick_flop(targets, "u_threshold_sel.partial_reg[44]")
        assert False, "a flop outside the list was taken"
    except run_upsets.Failure:
        pass


def test_judge_refuses(tmp_path):
    lines = ["start 0 1", "bad 900 0 0001", "inject 0 1000", "done 1200"]
    results, _ = simulation(tmp_path, [1000], 1200, lines)
    assert results[0][0] == "error"
    results, done = simulation(tmp_path, [1000], 1200, ["start 0 1", "inject 0 1000"])
    assert not done and results[0][0] == "error"
    blind = "MISMATCH test t: frame at cycle 1070 (crossing 3), link 0: expected 0, got 1\n"
    results, _ = simulation(tmp_path, [1000], 1200, ["inject 0 1000", "done 1200"], sim_log=blind)
    assert results[0][0] == "error"
    # the stream check of threshold-sum records follows from wrong frames
    stream = "MISMATCH test t: block stream: record of crossing 5 has 4 cells in its map and a count of 36\n"
    results, _ = simulation(tmp_path, [1000], 1200, ["inject 0 1000", "done 1200"], sim_log=stream)
    assert results[0][0] == "error"
    results, _ = simulation(tmp_path, [1000], 1200, ["inject 0 1000", "bad 1070 0 0001", "done 1200"],
                            sim_log=stream)
    assert results[0][0] == "propagated"


def test_judge_reads(tmp_path):
    read = "MISMATCH test t: I2C read of 0013 at cycle 1100: expected 02, got 03\n"
    results, _ = simulation(tmp_path, [1000], 1200, ["inject 0 1000", "done 1200"], single=True, sim_log=read)
    assert results[0][0] == "propagated"
    other = "MISMATCH test t: stimulus differs from pass A at its line 9\n"
    results, _ = simulation(tmp_path, [1000], 1200, ["inject 0 1000", "done 1200"], single=True, sim_log=other)
    assert results[0][0] == "error"


# Frames every slot from cycle 1000; at the injection at 1100 the frames at
# 1091 (held) to 1169 (link words arriving) are in flight
RECORD_FLOP = {"unit": "u_threshold_sel"}
FRAMES = [1000 + n * SLOT for n in range(40)]


def test_frame_of():
    assert run_upsets.frame_of(FRAMES, ("bad", 1013, "0", "1")) == 1
    # words changed after the strobe belong to the frame before
    assert run_upsets.frame_of(FRAMES, ("hold", 1020, "0", "1")) == 1


def test_datapath_confined():
    judge = run_upsets.datapath_classifier(FRAMES, 0)
    assert judge([], 1100, 1400)[0] == "masked"
    assert judge([("bad", 1143, "0", "1")], 1100, 1400)[0] == "confined"
    two = [("bad", 1143, "0", "1"), ("hold", 1160, "0", "1")]
    assert judge(two, 1100, 1400)[0] == "confined"
    # three crossings, or a crossing not yet in flight, are findings
    three = two + [("bad", 1169, "0", "1")]
    assert judge(three, 1100, 1400)[0] == "finding"
    assert judge([("bad", 1169, "0", "1"), ("bad", 1182, "0", "1")], 1100, 1400)[0] == "confined"
    assert judge([("bad", 1195, "0", "1")], 1100, 1400)[0] == "finding"
    assert judge([("missing", 1143)], 1100, 1400)[0] == "finding"
    # words held after the strobe of the frame just sent
    assert judge([("hold", 1101, "0", "1")], 1100, 1400)[0] == "confined"


def test_datapath_carried():
    later = [("bad", 1143, "0", "1"), ("bad", 1260, "0", "1")]
    assert run_upsets.datapath_classifier(FRAMES, 0)(later, 1100, 1400, RECORD_FLOP)[0] == "finding"
    assert run_upsets.datapath_classifier(FRAMES, 13)(later, 1100, 1400, RECORD_FLOP)[0] == "carried"
    # only one later frame, only within the carry, and only from the record path
    more = later + [("bad", 1273, "0", "1")]
    assert run_upsets.datapath_classifier(FRAMES, 13)(more, 1100, 1400, RECORD_FLOP)[0] == "finding"
    assert run_upsets.datapath_classifier(FRAMES, 5)(later, 1100, 1400, RECORD_FLOP)[0] == "finding"
    assert run_upsets.datapath_classifier(FRAMES, 13)(later, 1100, 1400, {"unit": "u_packer"})[0] == "finding"


def tokens(commands, train_count):
    config = SimpleNamespace(train_count=train_count)
    return [SimpleNamespace(cycle=100 + n * SLOT, frame_cycle=100 + n * SLOT + run_upsets.LATENCY,
                            command=command, config=config) for n, command in enumerate(commands)]


def test_training_spans():
    reset = events.k.FCMD_OUT_LINK_RESET
    line = tokens([0, reset, 0, 0, 0, 0, 0], 3)
    # from the reset token to a slot past the first data frame
    assert events._training_spans(line) == [(line[1].cycle, line[4].frame_cycle + SLOT)]
    # a second reset during training extends the span
    line = tokens([0, reset, 0, reset, 0, 0, 0, 0], 3)
    assert events._training_spans(line) == [(line[1].cycle, line[6].frame_cycle + SLOT)]
    # with TRAIN_COUNT 0 the reset frame is the first data frame
    line = tokens([0, reset, 0], 0)
    assert events._training_spans(line) == [(line[1].cycle, line[1].frame_cycle + SLOT)]


def test_usable_spans():
    spans = {"commit": [(50, 150), (300, 400), (900, 1000)]}
    assert events.usable_spans(spans, 100, 950) == {"commit": [(100, 150), (300, 400), (900, 950)]}
    assert events.usable_spans(spans, 500, 800) == {"commit": []}


def table_verdict(tmp_path, outcomes):
    import write_table
    results = tmp_path / "results.tsv"
    results.write_text("".join(f"u_packer\tdatapath\tu_packer\tlink_data_reg\t{n}\t{outcome}\tsim_0000\t{1000 + n}\t\n"
                               for n, outcome in enumerate(outcomes)))
    return write_table.datapath(SimpleNamespace(results=str(results), listing=None))


def test_datapath_verdict(tmp_path):
    assert table_verdict(tmp_path, ["masked", "confined", "carried"]) == 0
    # a finding, a run without verdict, or no visible effect at all fails
    assert table_verdict(tmp_path, ["masked", "confined", "finding"]) == 1
    assert table_verdict(tmp_path, ["confined", "error"]) == 1
    assert table_verdict(tmp_path, ["masked", "masked"]) == 1
