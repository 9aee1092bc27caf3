from itertools import combinations

from mtmodel.constants import FCMD_CODES


def test_codes_of_the_command_table():
    assert FCMD_CODES == {
        0x00: "idle",
        0x0F: "crossing reset",
        0xF0: "orbit reset",
        0x33: "input link reset",
        0xCC: "output link reset",
    }


def test_codes_are_apart():
    # a single bit error is never another command; the closest pairs differ in 4 bits
    distances = [bin(first ^ second).count("1") for first, second in combinations(FCMD_CODES, 2)]
    assert min(distances) >= 3
    assert min(distances) == 4
    assert sorted(distances) == [4] * 8 + [8] * 2
