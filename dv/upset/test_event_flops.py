"""Injection cycles, flop groups and batch verdicts of the event-flop runs."""

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))
import event_flops  # noqa: E402
import events  # noqa: E402
import run_upsets  # noqa: E402
from mtmodel import constants as k  # noqa: E402


def test_points_inside_spans_and_apart():
    spans = [(100, 165), (300, 310), (400, 402)]
    for seed in range(20):
        cycles = event_flops.points(spans, 5, random.Random(seed))
        assert cycles == sorted(cycles)
        assert all(b - a >= 5 for a, b in zip(cycles, cycles[1:]))
        assert all(any(low <= c < high for low, high in spans) for c in cycles)
        assert any(c >= 400 for c in cycles)
        assert len([c for c in cycles if c < 165]) >= 7


def test_points_alone_spacing():
    cycles = event_flops.points([(0, 1000), (1010, 1020)], 156, random.Random(3))
    assert all(b - a >= 156 for a, b in zip(cycles, cycles[1:]))
    assert len(cycles) >= 5


def test_batch_with_a_wrong_word_is_judged_again():
    clean = [("detected_counted", ""), ("masked", "")]
    assert event_flops.settle(True, clean) == clean
    flagged = [("detected_counted", ""), ("detected_flagged", "2 events")]
    assert event_flops.settle(True, flagged) == [None, None]
    assert event_flops.settle(True, [("error", "no log")]) == [None]
    # an injection alone keeps its verdict, a tainted one is judged again
    assert event_flops.settle(False, [("propagated", "x"), None]) == [("propagated", "x"), None]


def test_groups_file(tmp_path):
    cases = tmp_path / "groups.txt"
    cases.write_text("# comment\n"
                     "count train_count alone out_link_reset:15,threshold_shrink_p:48:commit u_packer\\.u_train_left\n")
    group, = event_flops.read_groups(cases)
    assert group["tests"] == [("out_link_reset", 15, "train_count"), ("threshold_shrink_p", 48, "commit")]
    targets = run_upsets.read_targets_text(["u_packer mt_tmr_reg u_packer.u_train_left copy_a_reg 0 8",
                                            "u_packer mt_tmr_reg u_packer.u_train_left_x copy_a_reg 0 8"])
    assert len(event_flops.members(group, targets)) == 1
    cases.write_text("count train_count sometimes out_link_reset:15 u_packer\n")
    with pytest.raises(run_upsets.Failure):
        event_flops.read_groups(cases)


def test_groups_of_the_campaign_match_flops():
    """Every pattern of the cases file names a register of the design's hardened cells."""
    groups = event_flops.read_groups(event_flops.HERE.parent / "tests" / "cases" / "upset_events.txt")
    assert {g["kind"] for g in groups} <= {"relock", "crossing_reset", "training", "train_count", "lock_change",
                                            "commit"}
    assert any(p.pattern == r"u_packer\.u_train_left" for g in groups for p in g["patterns"])


class Token:
    def __init__(self, cycle, command=0, count=0):
        self.cycle = cycle
        self.command = command
        self.config = type("Config", (), {"train_count": count})()


def test_count_spans():
    slot = k.SLOT_CYCLES
    tokens = [Token(n * slot) for n in range(10)]
    tokens[2] = Token(2 * slot, k.FCMD_OUT_LINK_RESET, 3)
    load = k.GROUP_CYCLES["pack"] + 1
    # three training crossings: the count holds 2, then 1, then 0
    assert events._count_spans(tokens) == [(2 * slot + load, 4 * slot + load)]
    tokens[2] = Token(2 * slot, k.FCMD_OUT_LINK_RESET, 1)
    assert events._count_spans(tokens) == []
