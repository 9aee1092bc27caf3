"""The campaign's report rule on frames worked out by hand from the specification's examples."""

import binascii
import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))
sys.dont_write_bytecode = True
import run_upsets  # noqa: E402
import stream  # noqa: E402

# The frame of the Frame CRC and Upset report examples: OUT_LINKS 3, header
# at 0, tag at 8, mode at 20, flags at 23, sum at 27, payload at 35 (P 13),
# CRC at 48 and the report at 64
LAYOUT = ["2", "13", "3", "0", "1", "8", "1", "20", "1", "23", "1", "27", "1", "0", "0", "35", "1", "48", "1",
          "64", "1"]
PLAIN = 0xF82064A5 | (0x463B7E49 << 32)
ALIGNER = 0xF82064A5 | (0xDAD47E49 << 32) | (0x4 << 64)

# Data frames at 1000 and 1013 as in the specification, and more every slot
STRETCHES = [(0, None, [974, 987, 1000, 1013, 1026, 1039])]
CONTENTS = {cycle: PLAIN for cycle in STRETCHES[0][2]}
TARGETS = {
    0: {"kind": "mt_dice_bit", "instance": "u_cfg_rad.u_active.u_pack.g_bit[3].u_bit", "mismatch": [0]},
    1: {"kind": "mt_tmr_reg", "instance": "u_time_base.u_phase", "mismatch": [0]},
    2: {"kind": "mt_tmr_reg", "instance": "u_link_aligner.g_link[6].u_lock.u_run_counts", "mismatch": [0]},
    3: {"kind": "mt_tmr_reg", "instance": "u_cfg_rad.u_report_upset", "mismatch": [0]},
    "chain": {"kind": "mt_reset_sync", "instance": "u_reset_sync", "mismatch": [1]},
    "settle": {"kind": "mt_reset_sync", "instance": "u_reset_sync", "mismatch": [0, 1]},
}


def bad(cycle, frame):
    return ("bad", cycle, "0", "0", f"{frame:x}")


def judge(regions, cycles, frames, layout=LAYOUT, stretches=STRETCHES):
    events = [("layout", 900, *layout)] + [bad(cycle, frame) for cycle, frame in frames]
    events += [("upset", cycle + 2, "0", "1") for cycle in cycles]
    targets = [TARGETS[region] for region in regions]
    left, verdicts = run_upsets.check_reports(targets, cycles, 2000, events, CONTENTS, stretches)
    outcomes = []
    for index, verdict in enumerate(verdicts):
        stop = cycles[index + 1] if index + 1 < len(cycles) else 2000
        outcome, note = run_upsets.classify(left, cycles[index], stop)
        outcomes.append(run_upsets.protected_outcome(verdict, outcome, note)[0])
    return outcomes


def test_crc_matches_the_specification_and_crc_hqx():
    assert stream.crc_examples() == []
    rng = random.Random(5)
    for _ in range(100):
        links = rng.randint(1, 14)
        frame = rng.getrandbits(32 * links)
        assert stream.frame_crc(frame, links) == binascii.crc_hqx(frame.to_bytes(4 * links, "big"), 0xFFFF)


def test_report_of_the_example_frame():
    layout = stream.Layout(LAYOUT)
    assert layout.crc_holds(PLAIN)
    assert layout.with_report(PLAIN, 0x4) == ALIGNER


def test_regions_by_hierarchy():
    assert [run_upsets.region_of(TARGETS[region]) for region in range(4)] == [0, 1, 2, 3]
    assert run_upsets.region_of(TARGETS["chain"]) == 1
    assert run_upsets.region_of({"kind": "mt_tmr_reg", "instance": "u_payload_buffer.u_head", "mismatch": [0]}) == 3
    assert run_upsets.region_of({"kind": "mt_tmr_reg", "instance": "u_packer.u_train_left", "mismatch": [0]}) == 3
    assert run_upsets.region_of({"kind": "datapath", "instance": "u_packer", "mismatch": [0]}) is None


def test_regions_of_the_generator_and_snapshot():
    def tmr(instance):
        return {"kind": "mt_tmr_reg", "instance": instance, "mismatch": [0]}
    assert run_upsets.region_of(tmr("u_pattern_gen.u_valid_a")) == 2
    assert run_upsets.region_of(tmr("u_snapshot.u_run_state")) == 3
    assert run_upsets.region_of(tmr("u_cfg_rad.u_windows.u_served")) == 3
    assert run_upsets.region_of({"kind": "mt_dice_bit", "instance": "u_cfg_rad.u_test_regs.u_crossing_lo.g_bit[0].u_bit",
                                 "mismatch": [0]}) == 0
    run_upsets.check_regions([tmr("u_pattern_gen.u_valid_a"), tmr("u_snapshot.u_frame_age")])
    try:
        run_upsets.check_regions([tmr("u_other.u_state")])
    except run_upsets.Failure as error:
        assert "u_other" in str(error)
    else:
        raise AssertionError("a unit without a region passed")


def test_window_edges():
    assert run_upsets.report_frame(993, STRETCHES) == 1000
    assert run_upsets.report_frame(994, STRETCHES) == 1013
    assert run_upsets.report_frame(1006, STRETCHES) == 1013
    assert run_upsets.report_frame(1007, STRETCHES) == 1026


def test_training_frames_pass_their_window_on():
    assert run_upsets.report_frame(1001, [(0, None, [1000, 1039])]) == 1039


def test_reset_clears_the_report():
    assert run_upsets.report_frame(1005, [(0, 1010, [1000]), (1020, None, [1100])]) is None
    assert run_upsets.settling(1021, [(0, 1010, [1000]), (1020, None, [1100])])
    assert not run_upsets.settling(1022, [(0, 1010, [1000]), (1020, None, [1100])])


def test_flip_reported_in_its_frame():
    assert judge([2], [994], [(1013, ALIGNER)]) == ["reported"]


def test_flip_at_the_window_end():
    assert judge([2], [993], [(1000, ALIGNER)]) == ["reported"]
    assert judge([2], [993], [(1000, ALIGNER), (1013, ALIGNER)]) == ["finding"]
    assert judge([2], [993], [(1013, ALIGNER)]) == ["finding"]


def test_first_flop_of_a_chain_one_cycle_late():
    layout = stream.Layout(LAYOUT)
    assert judge(["chain"], [993], [(1013, layout.with_report(PLAIN, 0x2))]) == ["reported"]
    assert judge(["chain"], [993], [(1000, layout.with_report(PLAIN, 0x2))]) == ["finding"]


def test_first_settle_flop_in_two_cycles():
    layout = stream.Layout(LAYOUT)
    both = [(1000, layout.with_report(PLAIN, 0x2)), (1013, layout.with_report(PLAIN, 0x2))]
    assert judge(["settle"], [993], both) == ["reported"]
    assert judge(["settle"], [993], both[:1]) == ["finding"]
    assert judge(["settle"], [990], both[:1]) == ["reported"]


def test_report_missing_or_late():
    assert judge([2], [994], []) == ["finding"]
    assert judge([2], [994], [(1026, ALIGNER)]) == ["finding"]


def test_wrong_region():
    layout = stream.Layout(LAYOUT)
    assert judge([2], [994], [(1013, layout.with_report(PLAIN, 0x2))]) == ["finding"]
    assert judge([2], [994], [(1013, layout.with_report(PLAIN, 0x6))]) == ["finding"]


def test_crc_not_made_again():
    assert judge([2], [994], [(1013, PLAIN | (0x4 << 64))]) == ["finding"]


def test_another_bit_changed():
    assert judge([2], [994], [(1013, ALIGNER ^ (1 << 40))]) == ["finding"]


def test_two_regions_in_one_frame():
    layout = stream.Layout(LAYOUT)
    assert judge([0, 3], [995, 1001], [(1013, layout.with_report(PLAIN, 0x9))]) == ["reported", "reported"]


def test_not_counted():
    events = [("layout", 900, *LAYOUT), bad(1013, ALIGNER)]
    left, verdicts = run_upsets.check_reports([TARGETS[2]], [994], 2000, events, CONTENTS, STRETCHES)
    outcome, note = run_upsets.classify(left, 994, 2000)
    assert run_upsets.protected_outcome(verdicts[0], outcome, note)[0] == "finding"


def test_field_off_changes_nothing():
    layout = list(LAYOUT)
    layout[-1] = "0"
    assert judge([2], [994], [], layout) == ["field_off"]
    assert judge([2], [994], [(1013, ALIGNER)], layout) == ["finding"]


def test_table_timeline_decides_the_frame():
    off = list(LAYOUT)
    off[-1] = "0"
    tables = run_upsets.timeline([(0, LAYOUT), (1100, off), (1013, off)])
    assert [start for start, _ in tables] == [0, 1013]
    events = [("layout", 900, *LAYOUT), ("layout", 1039, *off), ("upset", 996, "0", "1")]
    _, verdicts = run_upsets.check_reports([TARGETS[2]], [994], 2000, events, CONTENTS, STRETCHES, tables)
    assert verdicts[0][0] == "field_off"
    tables = run_upsets.timeline([(0, LAYOUT), (1026, off)])
    _, verdicts = run_upsets.check_reports([TARGETS[2]], [994], 2000, events, CONTENTS, STRETCHES, tables)
    assert verdicts[0][0] == "finding"


def record(crossing, cells, truncated, codes=None):
    """Record bits, least significant first, with one code per cell (the cell's address unless given)."""
    count = len(cells)
    value = crossing | count << stream.CROSSING_BITS | truncated << stream.TRUNCATED_BIT
    value |= sum(1 << (stream.MAP_FIRST + cell) for cell in cells)
    for slot, cell in enumerate(sorted(cells)):
        value |= (codes[slot] if codes else cell) << (stream.EMPTY_BITS + stream.CODE_BITS * slot)
    return [(value >> bit) & 1 for bit in range(stream.EMPTY_BITS + stream.CODE_BITS * count)]


def test_a_record_cut_for_room_may_grow():
    cut = record(77, [3, 9], 1)
    assert stream.grown(cut, record(77, [3, 9, 20, 41], 0))
    assert stream.grown(cut, record(77, [3, 9, 20], 1))
    # the window ends inside the grown record
    assert stream.grown(cut, record(77, [3, 9, 20, 41], 0)[:stream.EMPTY_BITS + 10])


def test_other_changes_of_a_later_record_are_not_growth():
    cut = record(77, [3, 9], 1)
    assert not stream.grown(record(77, [3, 9], 0), record(77, [3, 9, 20], 0))
    assert not stream.grown(cut, record(78, [3, 9, 20], 0))
    assert not stream.grown(cut, record(77, [3], 1))
    assert not stream.grown(cut, record(77, [2, 9, 20], 0))
    assert not stream.grown(cut, record(77, [3, 9, 20], 0, codes=[3, 8, 20]))
    assert not stream.grown(cut, record(77, [3, 9], 0))
    # count and map that disagree
    seen = record(77, [3, 9, 20], 0)
    seen[stream.MAP_FIRST + 30] = 1
    assert not stream.grown(cut, seen)


# A threshold-sum table: tag at 0, flags at 12, record pointer at 16, payload
# of 200 bits at 32, on 8 links
RECORD_LAYOUT = stream.Layout(["1", "200", "8", "0", "0", "0", "1", "0", "0", "12", "1", "0", "0", "16", "1",
                               "32", "1", "0", "0", "0", "0"])


def record_frame(crossing, bits, truncated):
    """Frame of a crossing that carries one whole record from payload bit 0."""
    payload = sum(bit << k for k, bit in enumerate(bits))
    return crossing | (truncated << stream.FLAG_TRUNCATION) << 12 | 0 << 16 | payload << 32


def spoil(later, flagged):
    """Frames of crossings 10 to 13, each with the record of the crossing before, record 11 as given."""
    records = [record(9, [1], 0), record(10, [2], 0), later, record(12, [], 0)]
    frames = [record_frame(10 + index, bits, flagged and index == 1) for index, bits in enumerate(records)]
    return frames


def test_a_grown_record_and_its_cleared_flag_are_no_finding():
    expected = spoil(record(11, [3, 9], 1), True)
    cycles = [1000 + 13 * index for index in range(4)]
    assert stream.Spoil(expected, expected, RECORD_LAYOUT, cycles).beyond({0}) == []
    grown = spoil(record(11, [3, 9, 20], 0), False)
    assert stream.Spoil(expected, grown, RECORD_LAYOUT, cycles).beyond({0}) == []


def test_a_later_record_cut_or_a_flag_lost_alone_is_a_finding():
    cycles = [1000 + 13 * index for index in range(4)]
    whole = spoil(record(11, [3, 9, 20], 0), False)
    cut = spoil(record(11, [3, 9], 1), True)
    assert stream.Spoil(whole, cut, RECORD_LAYOUT, cycles).beyond({0})
    unflagged = spoil(record(11, [3, 9], 1), False)
    found = stream.Spoil(cut, unflagged, RECORD_LAYOUT, cycles).beyond({0})
    assert found and "truncation flag" in found[0]
