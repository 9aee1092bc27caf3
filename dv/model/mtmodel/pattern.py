"""Pattern generator: its memory, the entries staged two crossings ahead and the words it captures."""

from dataclasses import dataclass

from . import constants as k
from .stimulus import ModelError

WORD_MASK = 0xFFFFFFFF
HEADER_MASK = 0x0FFFFFFF


def parity(value):
    return bin(value).count("1") & 1


def window_place(address):
    """Entry, word and byte of a pattern window address, or None where the window maps nothing."""
    offset = address - k.PATTERN_WINDOW
    entry, within = divmod(offset, k.PATTERN_ENTRY_BYTES)
    if within >= k.PATTERN_WORD_BYTES:
        return None
    word, byte = divmod(within, 4)
    return entry, word, byte


class PatternMemory:
    """The 16 entries as bytes and parity bits; None where the value is not known.

    The memory is not reset, so it starts unknown and keeps its contents through every reset.
    """

    def __init__(self):
        self.bytes = [[[None] * 4 for _ in range(k.IN_LINKS)] for _ in range(k.PATTERN_DEPTH)]
        self.parity = [[None] * k.IN_LINKS for _ in range(k.PATTERN_DEPTH)]

    def word(self, entry, word):
        data = self.bytes[entry][word]
        if None in data:
            return None
        return sum(byte << (8 * index) for index, byte in enumerate(data))

    def write(self, entry, word, byte, value):
        # Read-modify-write: the parity bit is formed from the whole new word
        self.bytes[entry][word][byte] = value
        whole = self.word(entry, word)
        self.parity[entry][word] = None if whole is None else parity(whole)

    def spoil(self, entry, word, byte):
        """A reset inside the read-modify-write leaves the byte and the parity bit open."""
        self.bytes[entry][word][byte] = None
        self.parity[entry][word] = None

    def flip(self, row, bit):
        entry, place = divmod(row, k.PATTERN_ENTRY_ROWS)
        if place < k.PATTERN_PARITY_ROW:
            word = 2 * place + bit // 32
            byte, within = divmod(bit % 32, 8)
            if self.bytes[entry][word][byte] is not None:
                self.bytes[entry][word][byte] ^= 1 << within
        elif place == k.PATTERN_PARITY_ROW and bit < k.IN_LINKS:
            if self.parity[entry][bit] is not None:
                self.parity[entry][bit] ^= 1

    def entry_rows(self, entry):
        first = entry * k.PATTERN_ENTRY_ROWS
        return range(first, first + k.PATTERN_ENTRY_ROWS)


@dataclass
class Staged:
    """An entry read in one slot for crossing `number`; owned is False when the generator did not
    own the memory in that slot, and the words are then zero."""

    number: int
    owned: bool
    words: tuple      # per link: value with its header replaced, or None where the memory word is open
    parity_fail: int  # bit j: word j fails its parity


def tag_of(crossing, tag_offset):
    return ((crossing - tag_offset) % k.CROSSINGS) % 8


def stage(memory, config, crossing, record):
    """The entry the slot of a token with this crossing number reads, for crossing + 2."""
    number = (crossing + k.PATTERN_READ_AHEAD) % k.CROSSINGS

    # A slot without the memory stages zero words, with no parity failure, flagged as predicted wrong
    if not config.pattern_source:
        return Staged(number, False, (0,) * k.IN_LINKS, 0)

    entry = number % config.pattern_entries
    words = []
    failing = 0
    for j in range(k.IN_LINKS):
        value = memory.word(entry, j)
        bit = memory.parity[entry][j]
        if config.pattern_source >> j & 1 and (value is None or bit is None):
            raise ModelError(record, f"link {j} replays word {j} of pattern entry {entry}, which was never "
                                     "written whole since power-up (or a reset cut its write)")
        if value is not None and bit is not None and parity(value) != bit:
            failing |= 1 << j
        if value is not None and config.pattern_header:
            value = (value & HEADER_MASK) | (1 << 31) | (tag_of(number, config.tag_offset) << 28)
        words.append(value)
    return Staged(number, True, tuple(words), failing)


@dataclass
class Capture:
    """What the generator gives one token's capture: per link the word, its open bits, and the
    flags of its high part (bits 31:k, from W(n)) and low part (bits k-1:0, from W(n + 1))."""

    words: tuple
    unknown: tuple
    slip: int
    fail_high: int
    fail_low: int
    parity_fail: int
    predict_fail: int


def capture(source, slip, crossing, current, following):
    """Generated words for the links of source; current and following are the entries staged
    for this crossing and the next one (None when no slot staged them since reset, whose words
    are open)."""
    words = []
    unknown = []
    fail_high = fail_low = parity_fail = predict_fail = 0
    expected = (crossing, (crossing + 1) % k.CROSSINGS)
    parts = []
    for staged, number in zip((current, following), expected):
        wrong = staged is None or not staged.owned or staged.number != number
        parts.append((staged, wrong))
    for j in range(k.IN_LINKS):
        if not source >> j & 1:
            words.append(0)
            unknown.append(0)
            continue
        values = []
        opens = []
        for staged, _ in parts:
            value = None if staged is None else staged.words[j]
            values.append(0 if value is None else value)
            opens.append(WORD_MASK if value is None else 0)
        if slip:
            word = ((values[0] << slip) | (values[1] >> (32 - slip))) & WORD_MASK
            hidden = ((opens[0] << slip) | (opens[1] >> (32 - slip))) & WORD_MASK
        else:
            word, hidden = values[0], opens[0]
        words.append(word & ~hidden & WORD_MASK)
        unknown.append(hidden)
        used = parts if slip else parts[:1]
        for index, (staged, wrong) in enumerate(used):
            parity_bad = staged is not None and staged.owned and staged.parity_fail >> j & 1
            if wrong or parity_bad:
                if index == 0:
                    fail_high |= 1 << j
                else:
                    fail_low |= 1 << j
            if parity_bad:
                parity_fail |= 1 << j
            if wrong:
                predict_fail |= 1 << j
    return Capture(tuple(words), tuple(unknown), slip, fail_high, fail_low, parity_fail, predict_fail)


def takes_flagged(offset, slip, high, low, previous_slip, previous_high, previous_low):
    """Whether the aligned word at this offset takes a bit of a flagged part of cur or prev."""
    if offset == 0:
        return bool(high or (slip and low))
    flagged = high or (offset < slip and low)
    flagged = flagged or (previous_slip and previous_low) or (offset > previous_slip and previous_high)
    return bool(flagged)
