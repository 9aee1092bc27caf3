from dataclasses import replace
from types import SimpleNamespace

import pytest

from bench import deserialize, header
from mtmodel.aligner import align, follows
from mtmodel.constants import FCMD_IDLE, FCMD_IN_LINK_RESET
from mtmodel.registers import RESET_CONFIG

CODES = (1, 2, 3, 4)
ZERO = (0,) * 12
LINK_0 = replace(RESET_CONFIG, link_enable=1)


def run(link_words, config=RESET_CONFIG, commands=None, crossings=None, missing=(), lock_n=None, restarts=None):
    """link_words[j] lists the deserializer words of link j, one per crossing; other links send 0.

    The first crossing is the first token after reset. Crossings in missing come
    without a strobe, so their words are taken as zero. lock_n maps a crossing to
    the LOCK_N in force from it on, and restarts to the links that restart onto a
    new stream on it.
    """
    count = max(len(words) for words in link_words.values())
    history = [ZERO, ZERO]
    valid = [False, False]
    tokens = []
    for n in range(count):
        if lock_n and n in lock_n:
            config = replace(config, lock_n=lock_n[n])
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


def test_tag_order():
    assert follows(1, 0) and follows(0, 7) and follows(0, 3)
    assert not follows(0, 2) and not follows(5, 5) and not follows(4, 2)


@pytest.mark.parametrize("offset", [0, 1, 17, 31])
def test_lock_within_lock_n_plus_two(offset):
    # Clean from crossing 3 with tag 5. Crossing 3 cannot qualify (the word before it is
    # empty, tag 0), crossings 4, 5 and 6 do, so the run reaches LOCK_N = 3 on crossing 6.
    result = run({0: clean(12, 3, 5, offset)})
    assert first_locked(result) == 3 + 3
    assert first_locked(result) - 3 + 1 <= 3 + 2
    assert all(flags & 1 for flags in result.locked[6:])
    # delivered from the lock crossing on, at this offset
    assert result.codes[6, 0:4].tolist() == list(CODES)
    assert result.codes[5, 0:4].tolist() == [0, 0, 0, 0]
    assert result.delivering[6] & 1


@pytest.mark.parametrize("lock_n", [1, 2, 7])
def test_lock_n(lock_n):
    config = replace(RESET_CONFIG, lock_n=lock_n)
    result = run({3: clean(16, 2, 6, 9)}, config)
    # first qualifying crossing is 3, so the run reaches LOCK_N on crossing 2 + LOCK_N
    assert first_locked(result, 3) == 2 + lock_n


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


def test_lowest_offset_wins():
    # The same clean headers seen at offsets 4 and 20 on two links; each locks to its own.
    result = run({0: clean(10, 0, 2, 20), 1: clean(10, 0, 2, 4)})
    assert first_locked(result, 0) == first_locked(result, 1)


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
    # LOCK_N 7 until the steady runs have died out, then the low LOCK_N from crossing 4
    word = rotate(STEADY, offset)
    missing = set(range(12, 12 + gap))
    result = run({0: [word] * 40}, replace(RESET_CONFIG, lock_n=7, link_enable=1),
                 missing=missing, lock_n={4: lock_n})
    assert not any(flags & 1 for flags in result.locked)
    assert result.codes.sum() == 0


@pytest.mark.parametrize("lock_n", range(1, 8))
@pytest.mark.parametrize("offset", [0, 1, 9, 31])
def test_clean_link_after_reset_locks_at_first_allowed(lock_n, offset):
    # Clean from the first token on, tag 1 after the reset's zero word. Offset 0
    # qualifies from crossing 1, but the search counts only from crossing 2,
    # the first whose three words were all captured, for every offset alike.
    result = run({0: clean(16, 0, 1, offset)}, replace(RESET_CONFIG, lock_n=lock_n))
    assert first_locked(result) == 2 + lock_n - 1
    assert first_locked(result) + 1 <= lock_n + 2


@pytest.mark.parametrize("lock_n", [1, 2, 4])
@pytest.mark.parametrize("offset", [0, 23])
def test_clean_link_after_missing_strobe_locks_at_first_allowed(lock_n, offset):
    # Zero words until crossing 10, clean from 10 on, and no strobe on 10
    # Offset 0 qualifies again from 12, but the search counts from 13 at every offset
    result = run({0: clean(24, 10, 2, offset)}, replace(RESET_CONFIG, lock_n=lock_n), missing={10})
    assert first_locked(result) == 13 + lock_n - 1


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
    assert locked <= config.lock_n + 1
    assert not result.tag_mismatch[locked:].any()
    assert not result.link_error[locked:].any()
    # Under TAG_OFFSET 7 the two offsets lie 8 apart, except where only one of
    # n - 7 and n - 15 has wrapped (crossings 7 to 14), and 3564 is 4 modulo 8.
    result = run({0: deserialize(aligned, 0)}, replace(config, tag_offset=7))
    assert first_locked(result) < 7
    assert result.tag_mismatch[first_locked(result):].tolist() == [7 <= n <= 14 for n in
                                                                   range(first_locked(result), 20)]


# A copy of the header in the payload: link 4 with its word boundary at offset 6, and
# cell 16's code 0x40 | (n mod 8) << 3 | m, whose bits 6:3 are the marker and tag n mod 8.
# At offset 2 the word's bits 31:28 are those four bits, a header that follows like the
# true one at offset 6.
COPY_LINK = 4
COPY_ONLY = replace(RESET_CONFIG, link_enable=1 << COPY_LINK)


def copy_cell(n, mantissa=5, marker=True):
    return (0x40 if marker else 0) | (n % 8) << 3 | mantissa


def copy_word(n, broken=()):
    return header(n, (copy_cell(n, marker=n not in broken), 0, 0, 0))


def copy_link(count, broken=()):
    return {COPY_LINK: deserialize([copy_word(n, broken) for n in range(count)], 6)}


@pytest.mark.parametrize("lock_n", [1, 3, 7])
def test_header_copy_that_follows_never_locks(lock_n):
    # Offsets 2 and 6 qualify on every crossing from 2 on, so their runs tie at every count
    result = run(copy_link(60), replace(COPY_ONLY, lock_n=lock_n))
    assert not any(flags >> COPY_LINK & 1 for flags in result.locked)
    assert result.link_error.all()
    assert result.codes.sum() == 0
    assert not result.tag_mismatch.any()


@pytest.mark.parametrize("lock_n, broken, locks", [(3, 10, 10), (3, 4, 4), (1, 6, 6), (7, 10, 10),
                                                   (7, 5, 8), (1, 2, 2), (3, 2, 4)])
def test_broken_copy_lets_the_true_header_lead(lock_n, broken, locks):
    # Cell 16 without its top bit on one crossing: the copy fails there alone, and the true
    # header at offset 6 leads from then on. Lock bound: the first crossing from
    # LOCK_N + 1 on at which the copy has not qualified on every crossing of the search.
    result = run(copy_link(30, (broken,)), replace(COPY_ONLY, lock_n=lock_n))
    assert [n for n in range(30) if result.locked[n] >> COPY_LINK & 1] == list(range(locks, 30))
    assert locks == max(lock_n + 1, broken)
    assert result.link_error.tolist() == [n < locks for n in range(30)]
    assert not result.tag_mismatch.any()
    cells = result.codes[:, 16:20].tolist()
    for n in range(30):
        expected = [copy_cell(n, marker=n != broken), 0, 0, 0] if n >= locks else [0, 0, 0, 0]
        assert cells[n] == expected, n


def test_offset_zero_has_no_head_start():
    # Offset 0 qualifies on crossing 1, where tag 1 follows tag 0, but prev2 is the reset's
    # word, so nothing is counted before crossing 2
    result = run({0: clean(8, 0, 0, 0)}, replace(RESET_CONFIG, lock_n=1, link_enable=1))
    assert [flags & 1 for flags in result.locked[:4]] == [0, 0, 1, 1]
    assert result.link_error.tolist()[:4] == [True, True, False, False]
    assert result.codes[1, 0:4].tolist() == [0, 0, 0, 0]
    assert result.codes[2, 0:4].tolist() == list(CODES)


@pytest.mark.parametrize("lock_n", [1, 3])
@pytest.mark.parametrize("offset", [0, 13])
def test_restart_onto_new_stream_counts_from_its_third_crossing(lock_n, offset):
    # Link 0 restarts on crossing 10, link 1 runs on. On 10 prev and prev2 of link 0 are not
    # valid and on 11 prev2 is not, so its search counts from 12 whatever offset 0 sees on 11.
    config = replace(RESET_CONFIG, lock_n=lock_n, link_enable=0b11)
    words = clean(24, 0, 0, offset)
    result = run({0: words, 1: words}, config, restarts={10: 0b01})
    link_0 = [flags & 1 for flags in result.locked]
    link_1 = [flags >> 1 & 1 for flags in result.locked]
    assert link_0[lock_n + 1:10] == [1] * (9 - lock_n)
    assert link_0[10:11 + lock_n] == [0] * (1 + lock_n)
    assert link_0[11 + lock_n:] == [1] * (13 - lock_n)
    assert link_1[lock_n + 1:] == [1] * (23 - lock_n)
    assert [n for n in range(lock_n + 1, 24) if result.link_error[n]] == list(range(10, 11 + lock_n))


def test_restart_of_a_searching_link():
    # LOCK_N 7 would lock on 8; a restart on 6 drops the run of 5 and counts again from 8
    config = replace(RESET_CONFIG, lock_n=7, link_enable=1)
    result = run({0: clean(24, 0, 0, 0)}, config, restarts={6: 1})
    assert first_locked(result) == 14
    assert all(result.locked[n] & 1 for n in range(14, 24))


@pytest.mark.parametrize("lock_n", [1, 3])
def test_input_link_reset_counts_its_own_crossing(lock_n):
    config = replace(RESET_CONFIG, lock_n=lock_n, link_enable=1)
    result = run({0: clean(20, 0, 0, 0)}, config, commands={8: FCMD_IN_LINK_RESET})
    locked = [flags & 1 for flags in result.locked]
    # crossing 8 is counted, so LOCK_N 1 locks again on 8 itself
    assert locked[7:8 + lock_n] == [1] + [0] * (lock_n - 1) + [1]
    assert [n for n in range(lock_n + 1, 20) if result.link_error[n]] == list(range(8, 7 + lock_n))


def test_input_link_reset_next_to_a_missing_word():
    # No strobe on 7: the reset on 8 clears the runs, but 8 and 9 hold the missing word,
    # so the search counts from 10
    config = replace(RESET_CONFIG, lock_n=1, link_enable=1)
    result = run({0: clean(20, 0, 0, 0)}, config, commands={8: FCMD_IN_LINK_RESET}, missing={7})
    assert [flags & 1 for flags in result.locked[6:12]] == [1, 1, 0, 0, 1, 1]
