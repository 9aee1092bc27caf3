"""Input link aligner: offset search, lock and loss, cells, link error and tag check."""

from dataclasses import dataclass

import numpy as np

from . import constants as k
from .pattern import takes_flagged

WORD_MASK = np.uint64(0xFFFFFFFF)
ALL_OFFSETS = np.uint64((1 << k.OFFSETS) - 1)
OFFSET_ZERO = np.uint64(1)
CHUNK = 2048


@dataclass
class Alignment:
    codes: np.ndarray        # [N, 48] charge codes delivered
    link_error: np.ndarray   # [N] frame link error flag
    tag_mismatch: np.ndarray  # [N] a delivering link had the wrong tag
    locked: list             # [N] lock flags after the crossing, bit j for link j
    delivering: list         # [N] delivering links, bit j for link j


def follows(tag, before):
    return (tag == (before + 1) % 8) | ((tag == 0) & (before == 3))


def qualify(before_previous, previous, current):
    """Bit k of each [N, 12] result: offset k qualifies on that crossing."""
    shifts = np.arange(k.OFFSETS, dtype=np.uint64)
    weights = np.left_shift(np.uint64(1), shifts)
    masks = np.zeros(current.shape, dtype=np.uint64)
    for first in range(0, len(current), CHUNK):
        rows = slice(first, first + CHUNK)
        now = ((previous[rows] << np.uint64(32)) | current[rows])[..., None] >> shifts
        then = ((before_previous[rows] << np.uint64(32)) | previous[rows])[..., None] >> shifts
        marker = (now >> np.uint64(31)) & np.uint64(1)
        tag = (now >> np.uint64(28)) & np.uint64(7)
        tag_before = (then >> np.uint64(28)) & np.uint64(7)
        hit = (marker == 1) & follows(tag, tag_before)
        masks[rows] = (hit * weights).sum(axis=-1, dtype=np.uint64)
    return masks


def valid_words(tokens):
    """Valid bits of cur, prev and prev2 at each crossing's lock decision, [N, 12] each.

    A restart onto a new stream on crossing n makes that link's words captured before n not
    valid, which are prev and prev2 on n and prev2 on n + 1.
    """
    count = len(tokens)
    current = np.array([not token.missing_strobe for token in tokens], dtype=bool)
    previous = np.array([token.previous_valid for token in tokens], dtype=bool)
    before = np.array([token.before_previous_valid for token in tokens], dtype=bool)
    restart = np.array([getattr(token, "restart", 0) for token in tokens], dtype=np.int64).reshape(count)
    restarted = ((restart[:, None] >> np.arange(k.IN_LINKS)) & 1).astype(bool)
    earlier = np.zeros_like(restarted)
    earlier[1:] = restarted[:-1]
    current = np.broadcast_to(current[:, None], restarted.shape)
    previous = previous[:, None] & ~restarted
    before = before[:, None] & ~restarted & ~earlier
    return current, previous, before


def valid_offsets(current, previous, before):
    """Offsets whose words, now and one crossing earlier, are all valid.

    Offset 0 reads cur and follows prev, the others read {prev, cur} and follow
    {prev2, prev}.
    """
    return np.where(current & previous & before, ALL_OFFSETS,
                    np.where(current & previous, OFFSET_ZERO, np.uint64(0))).astype(np.uint64)


def reached(search):
    """Offsets whose run counter is m or more, for m = 1 to 7, each [N, 12].

    search holds the offsets that qualify on counted crossings, so an offset's run is the
    number of crossings in a row, up to 7, on which it qualified.
    """
    count = len(search)
    runs = [search]
    for length in range(2, k.RUN_MAX + 1):
        longer = np.zeros_like(search)
        longer[length - 1:] = runs[-1][length - 1:] & search[:count - length + 1]
        runs.append(longer)
    return runs


def _single(masks):
    return (masks != 0) & ((masks & (masks - np.uint64(1))) == 0)


def _position(masks):
    return np.frexp(masks.astype(np.float64))[1] - 1


def leads(search):
    """Quiet crossings by crossing and link, as if no reset, restart or drop cleared the runs.

    Each entry is -1 on a crossing that is not quiet, else 8 x leader + the leader's run. The
    first result is for the crossing right after the runs were cleared, where the runs are 1
    at most and exactly one offset must qualify. The second is for any later crossing, where
    exactly one offset must have a run of 2 or more, or none has and exactly one qualifies.
    The third holds the offsets with a run of 7.
    """
    runs = reached(search)
    first, second = runs[0], runs[1]
    top = np.zeros(search.shape, dtype=np.int64)
    for length, masks in enumerate(runs, 1):
        top = np.where(masks != 0, length, top)
    alone = np.where(_single(first), _position(first) * 8 + 1, -1)
    pair = second != 0
    later = np.where(pair, np.where(_single(second), _position(second) * 8 + top, -1), alone)
    return alone, later, runs[-1]


def _words(tokens, words, unknown, fill):
    known = np.array([getattr(token, words) for token in tokens], dtype=np.uint64).reshape(len(tokens), k.IN_LINKS)
    if fill is None:
        return known
    hidden = np.array([getattr(token, unknown) for token in tokens], dtype=np.uint64).reshape(len(tokens), k.IN_LINKS)
    return known | (hidden & np.uint64(fill))


def has_unknown(tokens):
    return any(any(getattr(token, "unknown", ())) for token in tokens)


def _flagged(token, j, offset):
    """The link's aligned word takes bits of a generated word that failed its parity or its prediction."""
    current = getattr(token, "generated", None)
    previous = getattr(token, "previous_generated", None)
    high = low = previous_high = previous_low = 0
    slip = previous_slip = 0
    if current is not None:
        high, low, slip = current.fail_high >> j & 1, current.fail_low >> j & 1, current.slip
    if previous is not None:
        previous_high, previous_low = previous.fail_high >> j & 1, previous.fail_low >> j & 1
        previous_slip = previous.slip
    if not (high or low or previous_high or previous_low):
        return False
    return takes_flagged(offset, slip, high, low, previous_slip, previous_high, previous_low)


def align(tokens, fill=None):
    """fill, where given, stands in for the bits of generated words that the specification leaves open."""
    count = len(tokens)
    current = _words(tokens, "words", "unknown", fill)
    previous = _words(tokens, "previous", "previous_unknown", fill)
    before = _words(tokens, "before_previous", "before_previous_unknown", fill)
    masks = qualify(before, previous, current)
    current_valid, previous_valid, before_valid = valid_words(tokens)
    masks &= valid_offsets(current_valid, previous_valid, before_valid)

    # Only crossings with three valid words count, and every other one clears the runs
    counted = current_valid & previous_valid & before_valid
    search = np.where(counted, masks, np.uint64(0)).astype(np.uint64)

    alone, later, full = (result.tolist() for result in leads(search))

    # Links whose runs an input link reset or a restart clears before this crossing qualifies
    cleared = [(1 << k.IN_LINKS) - 1 if token.command == k.FCMD_IN_LINK_RESET else getattr(token, "restart", 0)
               for token in tokens]
    masks = masks.tolist()

    locked = [False] * k.IN_LINKS
    offset = [0] * k.IN_LINKS
    loss = [0] * k.IN_LINKS
    quiet = [0] * k.IN_LINKS
    leader = [0] * k.IN_LINKS
    # Crossings since a reset, a restart or a drop last cleared the runs, this one included.
    # No run is longer, so the runs of leads() are cut to it.
    since = [0] * k.IN_LINKS
    offsets = []
    locked_flags = []
    delivering = []
    link_error = np.zeros(count, dtype=bool)

    for n, token in enumerate(tokens):
        config = token.config
        row, first_leads, later_leads, sevens = masks[n], alone[n], later[n], full[n]
        flags = 0
        deliver = 0
        for j in range(k.IN_LINKS):
            if cleared[n] >> j & 1:
                locked[j] = False
                quiet[j] = 0
                since[j] = 0
            since[j] += 1
            mask = row[j]
            if locked[j]:
                if mask >> offset[j] & 1:
                    loss[j] = 0
                else:
                    loss[j] += 1
                # a second offset that follows for seven crossings beside the lock offset drops it
                beside = since[j] >= k.RUN_MAX and sevens[j] & ~(1 << offset[j])
                if beside or loss[j] >= config.loss_n:
                    locked[j] = False
                    loss[j] = 0
                    since[j] = 0
            else:
                lead = later_leads[j] if since[j] > 1 else first_leads[j]
                if lead < 0:
                    quiet[j] = 0
                else:
                    # another leader starts the count again at 1
                    quiet[j] = min(quiet[j] + 1, 3) if quiet[j] and lead >> 3 == leader[j] else 1
                    leader[j] = lead >> 3
                    if quiet[j] == 3 and min(lead & 7, since[j]) >= config.lock_n:
                        locked[j] = True
                        offset[j] = leader[j]
                        loss[j] = 0
                        quiet[j] = 0
            enabled = config.link_enable >> j & 1
            if locked[j]:
                flags |= 1 << j
                if enabled and mask >> offset[j] & 1 and not _flagged(token, j, offset[j]):
                    deliver |= 1 << j
            if enabled and not deliver >> j & 1:
                link_error[n] = True
        offsets.append(list(offset))
        locked_flags.append(flags)
        delivering.append(deliver)

    offsets = np.array(offsets, dtype=np.uint64).reshape(count, k.IN_LINKS)
    words = ((previous << np.uint64(32)) | current) >> offsets & WORD_MASK
    deliver_bits = np.array(
        [[d >> j & 1 for j in range(k.IN_LINKS)] for d in delivering], dtype=bool
    ).reshape(count, k.IN_LINKS)
    words = np.where(deliver_bits, words, np.uint64(0)).astype(np.int64)

    shifts = np.array([21, 14, 7, 0], dtype=np.int64)
    codes = ((words[..., None] >> shifts) & 0x7F).reshape(count, k.CELLS)

    crossings = np.array([token.crossing for token in tokens], dtype=np.int64)
    tag_offsets = np.array([token.config.tag_offset for token in tokens], dtype=np.int64)
    expected = ((crossings - tag_offsets) % k.CROSSINGS) % 8
    tags = (words >> 28) & 7
    mismatch = (deliver_bits & (tags != expected[:, None])).any(axis=1)
    link_error |= mismatch
    return Alignment(codes, link_error, mismatch, locked_flags, delivering)
