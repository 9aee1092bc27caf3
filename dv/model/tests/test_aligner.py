from dataclasses import replace
from types import SimpleNamespace

import pytest

from bench import deserialize, header
from mtmodel.aligner import align, follows
from mtmodel.constants import FCMD_IDLE, FCMD_IN_LINK_RESET
from mtmodel.registers import RESET_CONFIG

# With these codes no offset but the header's has a marker whose tag can follow, so on a
# clean link only the header ever qualifies
CODES = (1, 2, 3, 4)
ZERO = (0,) * 12
LINK_0 = replace(RESET_CONFIG, link_enable=1)


def run(link_words, config=RESET_CONFIG, commands=None, crossings=None, missing=(), restarts=None):
    """link_words[j] lists the deserializer words of link j, one per crossing; other links send 0.

    The first crossing is the first token after reset. Crossings in missing come
    without a strobe, so their words are taken as zero. restarts maps a crossing to
    the links that restart onto a new stream on it.
    """
    count = max(len(words) for words in link_words.values())
    history = [ZERO, ZERO]
    valid = [False, False]
    tokens = []
    for n in range(count):
        strobe = n not in missing
        words = tuple(link_words.get(j, [0] * count)[n] if strobe else 0 for j in range(12))
        tokens.append(
            SimpleNamespace(
                words=words,
                previous=history[-1],
                before_previous=history[-2],
                missing_strobe=not strobe,
                previous_valid=valid[-1],
                before_previous_valid=valid[-2],
                config=config,
                command=(commands or {}).get(n, FCMD_IDLE),
                crossing=crossings[n] if crossings else n,
                restart=(restarts or {}).get(n, 0),
            )
        )
        history.append(words)
        valid.append(strobe)
    return align(tokens)


def clean(count, start, first_tag, offset, dead_from=None):
    """Aligned headers from crossing start on, tags counting up from first_tag."""
    aligned = []
    for n in range(count):
        if n < start or (dead_from is not None and n >= dead_from):
            aligned.append(0)
        else:
            aligned.append(header(first_tag + n - start, CODES))
    return deserialize(aligned, offset)


def first_locked(result, link=0):
    return next(n for n, flags in enumerate(result.locked) if flags >> link & 1)


def locked_on(result, link=0):
    return [n for n, flags in enumerate(result.locked) if flags >> link & 1]


def test_tag_order():
    assert follows(1, 0) and follows(0, 7) and follows(0, 3)
    assert not follows(0, 2) and not follows(5, 5) and not follows(4, 2)


@pytest.mark.parametrize("offset", [0, 1, 17, 31])
def test_lock_on_third_quiet_crossing(offset):
    # Clean from crossing 3 with tag 5. Crossing 3 cannot qualify (the word before it is
    # empty, tag 0), crossings 4, 5 and 6 do and are quiet, so LOCK_N 3 locks on 6.
    result = run({0: clean(12, 3, 5, offset)})
    assert first_locked(result) == 6
    assert all(flags & 1 for flags in result.locked[6:])
    # delivered from the lock crossing on, at this offset
    assert result.codes[6, 0:4].tolist() == list(CODES)
    assert result.codes[5, 0:4].tolist() == [0, 0, 0, 0]
    assert result.delivering[6] & 1


@pytest.mark.parametrize("lock_n", [1, 2, 3, 7])
def test_lock_n(lock_n):
    config = replace(RESET_CONFIG, lock_n=lock_n)
    result = run({3: clean(16, 2, 6, 9)}, config)
    # Qualifies from crossing 3 with run c - 2 on c, and 3, 4, 5 are quiet, so the lock
    # comes on 5 or once the run reaches LOCK_N
    assert first_locked(result, 3) == 2 + max(lock_n, 3)


def test_first_crossing_may_qualify():
    # Tag 1 follows the empty word's tag 0, so crossing 3 already qualifies: lock on 5
    result = run({0: clean(10, 3, 1, 0)})
    assert first_locked(result) == 5


def test_pedestal_never_locks():
    word = header(2, (9, 9, 9, 9))
    result = run({0: [word] * 60})
    assert not any(flags & 1 for flags in result.locked)
    assert result.link_error.all()
    assert result.codes.sum() == 0


def test_each_link_locks_at_its_own_offset():
    # The same clean headers seen at offsets 20 and 4 on two links, counted and quiet from 2
    result = run({0: clean(10, 0, 2, 20), 1: clean(10, 0, 2, 4)})
    assert first_locked(result, 0) == first_locked(result, 1) == 4
    assert result.codes[4, 0:8].tolist() == list(CODES) * 2


def test_loss_after_loss_n():
    # Clean from crossing 2 with tags equal to the crossing numbers; tag 2 does not follow
    # the empty word, so crossings 3, 4, 5 qualify and the link locks on 5. Dead from 10.
    result = run({0: clean(20, 2, 2, 3, dead_from=10)}, LINK_0)
    assert first_locked(result) == 5
    # LOSS_N = 4: failures on 10, 11, 12 keep the lock, the fourth on 13 drops it
    assert [result.locked[n] & 1 for n in range(9, 15)] == [1, 1, 1, 1, 0, 0]
    # flagged from the first bad crossing, with zero codes
    assert not result.link_error[9]
    assert result.link_error[10] and result.link_error[11]
    assert result.codes[10, 0:4].tolist() == [0, 0, 0, 0]


def test_single_bad_crossing_keeps_lock():
    words = clean(20, 0, 0, 0)
    words[8] = header(7, CODES)  # wrong tag on crossing 8 only
    result = run({0: words}, LINK_0)
    assert all(result.locked[n] & 1 for n in range(4, 20))
    # crossing 8 fails, and crossing 9 fails too because its tag does not follow tag 7
    assert result.link_error[8] and result.link_error[9]
    assert not result.link_error[7] and not result.link_error[10]


def test_input_link_reset_restarts_search():
    result = run({0: clean(16, 0, 0, 0)}, LINK_0, commands={8: FCMD_IN_LINK_RESET})
    assert result.locked[7] & 1
    # crossing 8 is the first of the new search, so it locks on crossing 10
    assert [result.locked[n] & 1 for n in range(8, 12)] == [0, 0, 1, 1]
    assert result.link_error[8] and result.link_error[9] and not result.link_error[10]


def test_disabled_link_locks_but_stays_quiet():
    config = replace(RESET_CONFIG, link_enable=0x001)
    result = run({0: clean(10, 0, 0, 0), 5: clean(10, 0, 0, 0)}, config)
    assert result.locked[9] == 0b100001
    assert result.delivering[9] == 0b000001
    assert result.codes[9, 20:24].tolist() == [0, 0, 0, 0]
    assert not result.link_error[9]


def test_tag_check_and_offset():
    # Lock from tag 0 on crossing 0; the local crossing numbers run 4 ahead of the tags.
    words = clean(12, 0, 0, 0)
    result = run({0: words}, LINK_0, crossings=[n + 4 for n in range(12)])
    assert result.tag_mismatch[5] and result.link_error[5]
    assert result.codes[5, 0:4].tolist() == list(CODES)
    # TAG_OFFSET 4: expected tag ((n - 4) mod 3564) mod 8 matches again
    config = replace(RESET_CONFIG, link_enable=1, tag_offset=4)
    result = run({0: words}, config, crossings=[n + 4 for n in range(12)])
    assert first_locked(result) == 4
    assert not result.tag_mismatch[4:].any()
    assert not result.link_error[4:].any()


def test_tag_wrap_of_front_end():
    # Front-end counter 3561, 3562, 3563, 0, 1: tags 1, 2, 3, 0, 1 still qualify.
    aligned = [header(tag, CODES) for tag in (1, 2, 3, 0, 1, 2, 3, 4)]
    result = run({0: deserialize(aligned, 0)}, replace(RESET_CONFIG, lock_n=4))
    # the search counts from crossing 2, so the run reaches 4 on crossing 5
    assert first_locked(result) == 5


# Steady marker and tag 1 at offset 0, and that word seen at a bit slip
STEADY = header(1, (0x55, 0x2A, 0x7F, 0x01))


def rotate(word, offset):
    return ((word << offset) | (word >> (32 - offset))) & 0xFFFFFFFF if offset else word


@pytest.mark.parametrize("lock_n", [1, 2])
@pytest.mark.parametrize("offset", [0, 1, 5, 31])
def test_steady_word_after_reset_never_locks(lock_n, offset):
    word = rotate(STEADY, offset)
    result = run({0: [word] * 40}, replace(RESET_CONFIG, lock_n=lock_n, link_enable=1))
    assert not any(flags & 1 for flags in result.locked)
    assert result.link_error.all()
    assert result.codes.sum() == 0


@pytest.mark.parametrize("lock_n", [1, 2])
@pytest.mark.parametrize("offset", [0, 1, 5, 31])
@pytest.mark.parametrize("gap", [1, 2])
def test_steady_word_after_missing_strobe_never_locks(lock_n, offset, gap):
    # The zero words are not valid, so every counted crossing reads three steady words
    word = rotate(STEADY, offset)
    missing = set(range(12, 12 + gap))
    result = run({0: [word] * 40}, replace(RESET_CONFIG, lock_n=lock_n, link_enable=1), missing=missing)
    assert not any(flags & 1 for flags in result.locked)
    assert result.codes.sum() == 0


@pytest.mark.parametrize("lock_n", range(1, 8))
@pytest.mark.parametrize("offset", [0, 1, 9, 31])
def test_clean_link_after_reset_locks_within_the_bound(lock_n, offset):
    # Clean from the first token on (c0 = 0), tag 1 after the reset's zero word. Offset 0
    # qualifies from crossing 1, but the search counts only from crossing 2, the first
    # whose three words were all captured, for every offset alike. The run is c - 1 on c,
    # and 2, 3 and 4 are quiet, so the lock comes on max(LOCK_N, 3) + 1, the last of the
    # max(LOCK_N, 3) + 2 crossings of the bound.
    result = run({0: clean(16, 0, 1, offset)}, replace(RESET_CONFIG, lock_n=lock_n))
    assert first_locked(result) == max(lock_n, 3) + 1


@pytest.mark.parametrize("lock_n", [1, 2, 4])
@pytest.mark.parametrize("offset", [0, 23])
def test_clean_link_after_missing_strobe_locks_within_the_bound(lock_n, offset):
    # Zero words until crossing 10, clean from 10 on, and no strobe on 10, so c0 = 11.
    # Offset 0 qualifies again from 12, but the search counts from 13 at every offset.
    result = run({0: clean(24, 10, 2, offset)}, replace(RESET_CONFIG, lock_n=lock_n), missing={10})
    assert first_locked(result) == 12 + max(lock_n, 3)


@pytest.mark.parametrize("offset", [0, 14])
def test_locked_link_fails_while_the_missing_word_is_in_its_window(offset):
    # LOSS_N 7 keeps the lock. Offset 0 fails on the missing crossing and the
    # next one; a slipped offset also on the one after, whose earlier window
    # still holds the missing word.
    config = replace(RESET_CONFIG, link_enable=1, loss_n=7)
    result = run({0: clean(30, 0, 0, offset)}, config, missing={15})
    assert all(result.locked[n] & 1 for n in range(6, 30))
    failing = [n for n in range(6, 30) if result.link_error[n]]
    assert failing == ([15, 16] if offset == 0 else [15, 16, 17])


def test_tag_offset_above_the_crossing_number():
    # TAG_OFFSET 15 on crossings 0 to 19: the expected tag is ((n - 15) mod 3564) mod 8,
    # 5 on crossing 0, 3 on crossing 14 (3563) and 0 on crossing 15, where the
    # front end's counter wraps. Taking n - 15 modulo 8 alone would give 7 on crossing 14.
    aligned = [header(((n - 15) % 3564) % 8, CODES) for n in range(20)]
    assert [((n - 15) % 3564) % 8 for n in (0, 14, 15)] == [5, 3, 0]
    config = replace(RESET_CONFIG, link_enable=1, tag_offset=15)
    result = run({0: deserialize(aligned, 0)}, config)
    locked = first_locked(result)
    assert locked == 4
    assert not result.tag_mismatch[locked:].any()
    assert not result.link_error[locked:].any()
    # Under TAG_OFFSET 7 the two offsets lie 8 apart, except where only one of
    # n - 7 and n - 15 has wrapped (crossings 7 to 14), and 3564 is 4 modulo 8.
    result = run({0: deserialize(aligned, 0)}, replace(config, tag_offset=7))
    assert first_locked(result) < 7
    assert result.tag_mismatch[first_locked(result):].tolist() == [7 <= n <= 14 for n in
                                                                   range(first_locked(result), 20)]


# A copy of the header in the payload: link 4 with its word boundary at offset 6, and
# cell 16's code 0x40 | (n mod 8) << 3 | 5, whose bits 6:3 are the marker and tag n mod 8.
# At offset 2 the word's bits 31:28 are those four bits, a header that follows like the
# true one at offset 6. Taking the copy's marker away leaves its tag in place, so the copy
# qualifies on exactly the crossings that carry its marker.
#
# Worked through bit by bit for the words below, the only other offset that qualifies is 5:
# its marker is the tag's bit 2 and its tag holds the copy's marker in bit 0. It qualifies
# on a crossing without the copy's marker after one with it, when n mod 8 is 4 to 7, so its
# run is never above 1. Clearing the header's marker (bit 31) changes no other offset.
COPY_LINK = 4
COPY_ONLY = replace(RESET_CONFIG, link_enable=1 << COPY_LINK)
COPY_CELLS = slice(4 * COPY_LINK, 4 * COPY_LINK + 4)
HEADER_OFFSET = 6


def copy_cell(n, marker=True):
    return (0x40 if marker else 0) | (n % 8) << 3 | 5


def copy_aligned(count, no_copy=(), no_marker=(), no_header=()):
    """Aligned words of the copy link: crossings in no_copy lack the copy's marker, those in
    no_marker the header's marker, and those in no_header all four header bits."""
    aligned = []
    for n in range(count):
        word = header(n, (copy_cell(n, marker=n not in no_copy), 0, 0, 0))
        if n in no_marker:
            word &= ~(1 << 31)
        if n in no_header:
            word &= 0x0FFFFFFF
        aligned.append(word)
    return aligned


def copy_link(count, **broken):
    return {COPY_LINK: deserialize(copy_aligned(count, **broken), HEADER_OFFSET)}


def cells(word):
    return [word >> shift & 0x7F for shift in (21, 14, 7, 0)]


def header_cells(aligned, n):
    return cells(aligned[n])


def copy_view_cells(aligned, n):
    """Cells at offset 2: bits 27:0 of the aligned word, then bits 31:28 of the next one."""
    following = aligned[n + 1] if n + 1 < len(aligned) else 0
    return cells((aligned[n] << 4 | following >> 28) & 0xFFFFFFFF)


def assert_searching(result, crossings):
    for n in crossings:
        assert not result.locked[n] >> COPY_LINK & 1, n
        assert result.link_error[n], n
        assert result.codes[n, COPY_CELLS].tolist() == [0, 0, 0, 0], n


def assert_delivering(result, crossings, expected):
    for n in crossings:
        assert result.locked[n] >> COPY_LINK & 1, n
        assert not result.link_error[n], n
        assert result.codes[n, COPY_CELLS].tolist() == expected(n), n


@pytest.mark.parametrize("lock_n", [1, 3, 7])
def test_header_copy_that_follows_never_locks(lock_n):
    # Offsets 2 and 6 qualify on every crossing from 2 on, so their runs tie at every count
    result = run(copy_link(60), replace(COPY_ONLY, lock_n=lock_n))
    assert not any(flags >> COPY_LINK & 1 for flags in result.locked)
    assert result.link_error.all()
    assert result.codes.sum() == 0
    assert not result.tag_mismatch.any()


@pytest.mark.parametrize("lock_n", [1, 3, 7])
@pytest.mark.parametrize("into", range(9))
def test_header_error_beside_a_copy_never_locks(lock_n, into):
    # The search counts from 2 and the header fails once, on e = 2 + into. Before e the two
    # runs tie. On e the copy leads alone, on e + 1 the header's run is 1 beside it, both
    # quiet, and on e + 2 the header's run is 2 again, so the quiet count stops at 2 and
    # both runs stay at 2 or more. The copy ends on 20: 20, 21 and 22 are quiet and the
    # header's run is 7, so the link locks to it on 22 at every LOCK_N.
    error = 2 + into
    broken = {"no_marker": {error}, "no_copy": set(range(20, 40))}
    aligned = copy_aligned(40, **broken)
    result = run(copy_link(40, **broken), replace(COPY_ONLY, lock_n=lock_n))
    assert_searching(result, range(22))
    assert_delivering(result, range(22, 40), lambda n: header_cells(aligned, n))
    assert not result.tag_mismatch.any()


@pytest.mark.parametrize("lock_n", [1, 3, 7])
def test_copy_before_the_headers_locks_until_the_header_has_followed_seven(lock_n):
    # No header bits before crossing 17, whose tag 1 follows the empty bits' 0. The copy
    # alone qualifies from 2, so the link locks to it on max(LOCK_N, 3) + 1 and delivers its
    # cells with matching tags. The header's run is 7 on 17 + 6, which drops the lock, and
    # both follow from then on, so the new search never has a quiet crossing.
    start = 17
    aligned = copy_aligned(50, no_header=set(range(start)))
    result = run(copy_link(50, no_header=set(range(start))), replace(COPY_ONLY, lock_n=lock_n))
    locked = max(lock_n, 3) + 1
    assert_searching(result, range(locked))
    assert_delivering(result, range(locked, start + 6), lambda n: copy_view_cells(aligned, n))
    assert_searching(result, range(start + 6, 50))
    assert not result.tag_mismatch.any()


@pytest.mark.parametrize("lock_n", [1, 3, 7])
@pytest.mark.parametrize("broken", [4, 10])
def test_copy_failing_once_never_lets_the_header_lock(lock_n, broken):
    # The same count as a failing header, the other way round: the header leads alone on
    # the copy's failure and the next crossing, and the copy's run is 2 on the one after.
    # On 4 offset 5 also qualifies, with a run of 1.
    result = run(copy_link(40, no_copy={broken}), replace(COPY_ONLY, lock_n=lock_n))
    assert_searching(result, range(40))


@pytest.mark.parametrize("lock_n, copy, locks", [
    (1, {2}, 5), (2, {2}, 5), (3, {2}, 5), (7, {2}, 8),
    (3, {3}, 4), (3, {3, 4}, 7), (7, {5}, 8), (7, {5, 6}, 9),
])
def test_lock_bound_with_another_offset_qualifying(lock_n, copy, locks):
    # Clean headers from 0 and the copy's marker only on the crossings in copy. Without the
    # copy the lock comes on max(LOCK_N, 3) + 1. The copy beside the header on crossing 2
    # makes 2 not quiet, and on two crossings in a row the second of them, so the lock waits
    # for the next three quiet crossings. A copy on one later crossing alone delays nothing.
    no_copy = set(range(30)) - copy
    aligned = copy_aligned(30, no_copy=no_copy)
    result = run(copy_link(30, no_copy=no_copy), replace(COPY_ONLY, lock_n=lock_n))
    assert_searching(result, range(locks))
    assert_delivering(result, range(locks, 30), lambda n: header_cells(aligned, n))


@pytest.mark.parametrize("lock_n", [1, 3, 7])
def test_header_failing_every_third_crossing_beside_a_copy_never_locks(lock_n):
    # Failures on 5, 8, 11 and so on: each gives the copy two quiet crossings, and the
    # header's run is 2 again on the third
    result = run(copy_link(60, no_marker=set(range(5, 60, 3))), replace(COPY_ONLY, lock_n=lock_n))
    assert_searching(result, range(60))


@pytest.mark.parametrize("lock_n", [1, 3, 7])
@pytest.mark.parametrize("failures, dropped", [({10, 12}, 19), ({10, 11}, 18)])
def test_known_limit_two_header_failures_in_three_crossings_lock_to_the_copy(lock_n, failures, dropped):
    # A header that fails twice within three crossings beside a perfect copy leaves the copy
    # leading alone on 10, 11 and 12 with a run of 7, and the link locks to it on 12. The
    # header follows again from the crossing after its last failure, its run reaches 7 six
    # crossings later and drops the lock, and the two then follow side by side.
    aligned = copy_aligned(40, no_marker=failures)
    result = run(copy_link(40, no_marker=failures), replace(COPY_ONLY, lock_n=lock_n))
    assert_searching(result, range(12))
    assert_delivering(result, range(12, dropped), lambda n: copy_view_cells(aligned, n))
    assert_searching(result, range(dropped, 40))


# Where the copy misses crossing x: on the first counted crossing after reset (a copy that
# starts one crossing late), deep in a tie whose runs are 7 (on 12 offset 5 also qualifies,
# with a run of 1), or on the first crossing after an input link reset, while both have
# followed since 2.
MISSES = {
    "late_copy": (2, {0, 1, 2}, None),
    "tie_12": (12, {12}, None),
    "tie_17": (17, {17}, None),
    "input_link_reset": (17, {17}, {17: FCMD_IN_LINK_RESET}),
}


@pytest.mark.parametrize("lock_n", [1, 2, 3])
@pytest.mark.parametrize("error_after", [1, 2])
@pytest.mark.parametrize("miss", MISSES)
def test_copy_miss_then_header_error_never_locks_to_the_copy(lock_n, error_after, miss):
    # Runs and leader offsets with the header error on x + 2:
    #
    #   crossing      x    x + 1  x + 2  x + 3  x + 4
    #   header        1-7  2-7    0      1      2
    #   copy          0    1      2      3      4
    #   leader        6    6      2      2      none
    #   quiet count   1    2      1      2      0
    #
    # and on x + 1 instead:
    #
    #   crossing      x    x + 1  x + 2  x + 3
    #   header        1-7  0      1      2
    #   copy          0    1      2      3
    #   leader        6    2      2      none
    #   quiet count   1    1      2      0
    #
    # The copy leads two quiet crossings at most, so the link stays unlocked. Both follow
    # until the copy ends on 24, and 24, 25 and 26 are quiet and led by the header, whose
    # run is 7 on 26.
    x, no_copy, commands = MISSES[miss]
    broken = {"no_copy": no_copy | set(range(24, 40)), "no_marker": {x + error_after}}
    aligned = copy_aligned(40, **broken)
    result = run(copy_link(40, **broken), replace(COPY_ONLY, lock_n=lock_n), commands=commands)
    assert_searching(result, range(26))
    assert_delivering(result, range(26, 40), lambda n: header_cells(aligned, n))
    assert result.codes[26, COPY_CELLS].tolist() == [0x15, 0, 0, 0]
    assert not result.tag_mismatch.any()


@pytest.mark.parametrize("lock_n, delay", [(1, 4), (2, 4), (3, 4), (4, 5), (5, 6), (6, 7), (7, 8)])
@pytest.mark.parametrize("first", [0, 10])
def test_lock_bound_without_another_offset(lock_n, delay, first):
    # The copy's marker is never set, so only the header qualifies. The link starts at the
    # first token after reset, or at 10 after zero words and a missing strobe on 9. Either
    # way c0 is first, the search counts from c0 + 2 and the lock comes on
    # c0 + max(LOCK_N, 3) + 1.
    broken = {"no_copy": set(range(30)), "no_header": set(range(first))}
    aligned = copy_aligned(30, **broken)
    words = copy_link(30, **broken)
    words[COPY_LINK][:first] = [0] * first
    missing = {first - 1} if first else ()
    result = run(words, replace(COPY_ONLY, lock_n=lock_n), missing=missing)
    locks = first + delay
    assert_searching(result, range(locks))
    assert_delivering(result, range(locks, 30), lambda n: header_cells(aligned, n))
    assert result.codes[locks, COPY_CELLS].tolist() == [(locks % 8) << 3 | 5, 0, 0, 0]


@pytest.mark.parametrize("lock_n, delay", [(1, 4), (2, 4), (3, 4), (4, 4), (5, 5), (6, 6), (7, 7)])
@pytest.mark.parametrize("x, no_copy, last_cell", [(2, {0, 1, 2}, 7), (12, {12}, 1)])
def test_new_leader_with_a_run_of_2_starts_the_count_at_1(lock_n, delay, x, no_copy, last_cell):
    # The header leads x and x + 1 beside the copy's run of 1 and is dead from x + 2 on. The
    # copy leads x + 2 with a run of 2 and the count starts again at 1, so the copy's third
    # quiet crossing is x + 4, with a run of 4, and a higher LOCK_N waits for the copy's run:
    #
    #   crossing      x    x + 1  x + 2  x + 3  x + 4  x + 5  x + 6
    #   header        1-7  2-7    0      0      0      0      0
    #   copy          0    1      2      3      4      5      6
    #   quiet count   1    2      1      2      3      3      3
    #
    # Its cells at offset 2 then end in the dead header's marker 0 and tag x + 5.
    broken = {"no_copy": no_copy, "no_marker": set(range(x + 2, 30))}
    aligned = copy_aligned(30, **broken)
    result = run(copy_link(30, **broken), replace(COPY_ONLY, lock_n=lock_n))
    locks = x + delay
    assert_searching(result, range(locks))
    assert_delivering(result, range(locks, 30), lambda n: copy_view_cells(aligned, n))
    if lock_n <= 4:
        assert result.codes[locks, COPY_CELLS].tolist() == [0x50, 0, 0, last_cell]
    assert not result.tag_mismatch.any()


@pytest.mark.parametrize("lock_n", [1, 3])
@pytest.mark.parametrize("into", [0, 1, 3])
def test_search_after_a_loss_with_a_header_error(lock_n, into):
    # Locked to the header on 4, before the copy starts on 8. The header is dead on 10 to 13,
    # so LOSS_N 4 drops the lock on 13 with the copy's run at 6, and the drop clears it. The
    # new search counts from 14 with both following, and the header fails again on 14 + into.
    error = 14 + into
    broken = {"no_copy": set(range(8)), "no_marker": set(range(10, 14)) | {error}}
    aligned = copy_aligned(40, **broken)
    result = run(copy_link(40, **broken), replace(COPY_ONLY, lock_n=lock_n))
    assert_searching(result, range(4))
    assert_delivering(result, range(4, 10), lambda n: header_cells(aligned, n))
    assert [n for n in range(4, 40) if result.locked[n] >> COPY_LINK & 1] == list(range(4, 13))
    assert result.link_error[10:].all()
    assert not result.codes[10:, COPY_CELLS].any()


@pytest.mark.parametrize("lock_n", [1, 3])
@pytest.mark.parametrize("into", [0, 1, 3])
def test_search_after_an_input_link_reset_with_a_header_error(lock_n, into):
    # Locked to the header on 4, the copy starts on 10 and an input link reset on 12 clears
    # every run. Both follow from 12, and the header fails on 12 + into.
    error = 12 + into
    broken = {"no_copy": set(range(10)), "no_marker": {error}}
    aligned = copy_aligned(40, **broken)
    result = run(copy_link(40, **broken), replace(COPY_ONLY, lock_n=lock_n), commands={12: FCMD_IN_LINK_RESET})
    assert_searching(result, range(4))
    assert_delivering(result, range(4, 12), lambda n: header_cells(aligned, n))
    assert_searching(result, range(12, 40))


@pytest.mark.parametrize("lock_n", [3, 7])
@pytest.mark.parametrize("length", [6, 7])
def test_second_follower_drops_the_lock_at_seven(lock_n, length):
    # Locked to the header on max(LOCK_N, 3) + 1. The copy follows from 10 for length
    # crossings: a run of 6 keeps the lock, a run of 7 drops it on 16. The drop clears the
    # header's run as well, so it locks again on 16 + max(LOCK_N, 3).
    no_copy = set(range(30)) - set(range(10, 10 + length))
    aligned = copy_aligned(30, no_copy=no_copy)
    result = run(copy_link(30, no_copy=no_copy), replace(COPY_ONLY, lock_n=lock_n))
    locked = max(lock_n, 3) + 1
    assert_searching(result, range(locked))
    if length == 6:
        assert_delivering(result, range(locked, 30), lambda n: header_cells(aligned, n))
    else:
        relocked = 16 + max(lock_n, 3)
        assert_delivering(result, range(locked, 16), lambda n: header_cells(aligned, n))
        assert_searching(result, range(16, relocked))
        assert_delivering(result, range(relocked, 30), lambda n: header_cells(aligned, n))


def test_offset_zero_has_no_head_start():
    # Offset 0 qualifies on crossing 1, where tag 1 follows tag 0, but prev2 is the reset's
    # word, so nothing is counted before crossing 2, and 2, 3 and 4 must be quiet
    result = run({0: clean(8, 0, 0, 0)}, replace(RESET_CONFIG, lock_n=1, link_enable=1))
    assert [flags & 1 for flags in result.locked[:6]] == [0, 0, 0, 0, 1, 1]
    assert result.link_error.tolist()[:6] == [True] * 4 + [False] * 2
    assert result.codes[3, 0:4].tolist() == [0, 0, 0, 0]
    assert result.codes[4, 0:4].tolist() == list(CODES)


@pytest.mark.parametrize("lock_n", [1, 3])
@pytest.mark.parametrize("offset", [0, 13])
def test_restart_onto_new_stream_counts_from_its_third_crossing(lock_n, offset):
    # Link 0 restarts on crossing 10, link 1 runs on. On 10 prev and prev2 of link 0 are not
    # valid and on 11 prev2 is not, so its search counts from 12 whatever offset 0 sees on 11,
    # and 12, 13 and 14 are quiet.
    config = replace(RESET_CONFIG, lock_n=lock_n, link_enable=0b11)
    words = clean(24, 0, 0, offset)
    result = run({0: words, 1: words}, config, restarts={10: 0b01})
    assert locked_on(result, 0) == list(range(4, 10)) + list(range(14, 24))
    assert locked_on(result, 1) == list(range(4, 24))
    assert [n for n in range(4, 24) if result.link_error[n]] == [10, 11, 12, 13]


def test_restart_of_a_searching_link():
    # LOCK_N 7 would lock on 8; a restart on 6 drops the run of 5 and counts again from 8
    config = replace(RESET_CONFIG, lock_n=7, link_enable=1)
    result = run({0: clean(24, 0, 0, 0)}, config, restarts={6: 1})
    assert first_locked(result) == 14
    assert all(result.locked[n] & 1 for n in range(14, 24))


@pytest.mark.parametrize("lock_n", [1, 3, 7])
def test_input_link_reset_counts_its_own_crossing(lock_n):
    # Locked on max(LOCK_N, 3) + 1. Crossing 10 is counted and quiet with a run of 1, so
    # even LOCK_N 1 locks again on 12, and LOCK_N 7 on 16.
    config = replace(RESET_CONFIG, lock_n=lock_n, link_enable=1)
    result = run({0: clean(24, 0, 0, 0)}, config, commands={10: FCMD_IN_LINK_RESET})
    relocked = 9 + max(lock_n, 3)
    assert locked_on(result) == list(range(max(lock_n, 3) + 1, 10)) + list(range(relocked, 24))
    assert [n for n in range(10, 24) if result.link_error[n]] == list(range(10, relocked))


def test_input_link_reset_clears_the_quiet_count():
    # Crossings 2 and 3 are quiet, and the reset on 4 starts the count again, so even
    # LOCK_N 1 waits for 6
    config = replace(RESET_CONFIG, lock_n=1, link_enable=1)
    result = run({0: clean(12, 0, 0, 0)}, config, commands={4: FCMD_IN_LINK_RESET})
    assert first_locked(result) == 6


def test_input_link_reset_next_to_a_missing_word():
    # No strobe on 7: the reset on 8 clears the runs, but 8 and 9 hold the missing word,
    # so the search counts from 10 and locks on 12
    config = replace(RESET_CONFIG, lock_n=1, link_enable=1)
    result = run({0: clean(20, 0, 0, 0)}, config, commands={8: FCMD_IN_LINK_RESET}, missing={7})
    assert [flags & 1 for flags in result.locked[6:14]] == [1, 1, 0, 0, 0, 0, 1, 1]
