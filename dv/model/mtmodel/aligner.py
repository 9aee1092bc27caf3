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


def leaders(search, lock_n):
    """Offset each searching link locks to, by crossing, link and search length t (1 to 7), or -1.

    search holds the offsets that qualify on counted crossings. Run m of an offset is reached
    when it qualified on the last m of them; a search t crossings old holds runs of at most t,
    so its highest run is the longest run reached up to t, and the link locks only when exactly
    one offset has reached it and it is at least LOCK_N.
    """
    count = len(search)
    reached = search.copy()
    top = np.zeros((count, k.IN_LINKS), dtype=np.int64)
    sole = np.full((count, k.IN_LINKS), -1, dtype=np.int64)
    found = np.full((count, k.IN_LINKS, k.RUN_MAX + 1), -1, dtype=np.int64)
    for length in range(1, k.RUN_MAX + 1):
        if length > 1:
            reached[length - 1:] &= search[:max(count - length + 1, 0)]
            reached[:length - 1] = 0
        some = reached != 0
        single = some & ((reached & (reached - np.uint64(1))) == 0)
        position = np.frexp(reached.astype(np.float64))[1] - 1
        top = np.where(some, length, top)
        sole = np.where(some, np.where(single, position, -1), sole)
        found[:, :, length] = np.where(top >= lock_n[:, None], sole, -1)
    return found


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
    lock_n = np.array([token.config.lock_n for token in tokens], dtype=np.int64)
    found = leaders(search, lock_n).tolist()
    masks = masks.tolist()

    locked = [False] * k.IN_LINKS
    offset = [0] * k.IN_LINKS
    loss = [0] * k.IN_LINKS
    search_start = [0] * k.IN_LINKS
    offsets = np.zeros((count, k.IN_LINKS), dtype=np.uint64)
    locked_flags = []
    delivering = []
    link_error = np.zeros(count, dtype=bool)

    for n, token in enumerate(tokens):
        config = token.config
        if token.command == k.FCMD_IN_LINK_RESET:
            locked = [False] * k.IN_LINKS
            search_start = [n] * k.IN_LINKS
        for j in range(k.IN_LINKS):
            if getattr(token, "restart", 0) >> j & 1:
                locked[j] = False
                search_start[j] = n
        flags = 0
        deliver = 0
        for j in range(k.IN_LINKS):
            mask = masks[n][j]
            if locked[j]:
                if mask >> offset[j] & 1:
                    loss[j] = 0
                else:
                    loss[j] += 1
                    if loss[j] >= config.loss_n:
                        locked[j] = False
                        search_start[j] = n + 1
            else:
                leader = found[n][j][min(n - search_start[j] + 1, k.RUN_MAX)]
                if leader >= 0:
                    locked[j] = True
                    offset[j] = leader
                    loss[j] = 0
            enabled = config.link_enable >> j & 1
            if locked[j]:
                flags |= 1 << j
                if enabled and mask >> offset[j] & 1 and not _flagged(token, j, offset[j]):
                    deliver |= 1 << j
            if enabled and not deliver >> j & 1:
                link_error[n] = True
            offsets[n, j] = offset[j]
        locked_flags.append(flags)
        delivering.append(deliver)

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
