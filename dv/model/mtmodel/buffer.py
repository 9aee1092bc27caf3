"""Threshold-sum records and the payload buffer's bit stream."""

from dataclasses import dataclass, field

import numpy as np

from . import constants as k
from .datapath import energy_codes

CROSSING_BITS = 12
COUNT_SHIFT = 12
TRUNCATION_BIT = 18
LINK_ERROR_BIT = 19
STROBE_ERROR_BIT = 20
MAP_SHIFT = 21
CODE_BITS = 7


@dataclass
class Record:
    bits: int
    length: int
    cells: list
    truncated: bool


def selected_cells(energies, thresholds):
    energies = np.asarray(energies, dtype=np.int64)
    return np.flatnonzero(energies >= np.asarray(thresholds, dtype=np.int64)).tolist()


def threshold_record(crossing, energies, thresholds, link_error, strobe_error, free_bits, map_flips=()):
    """The record of one crossing, cut at a cell boundary when longer than free_bits.

    map_flips are map bits inverted after the count and the length were taken.
    The buffer then finds the map's population count at odds with the count
    field and the length, and cuts the record to the smallest of the three.
    """
    cells = selected_cells(energies, thresholds)
    codes = energy_codes(np.asarray(energies, dtype=np.int64)[cells]).tolist() if cells else []
    room = (free_bits - k.RECORD_EMPTY_BITS) // CODE_BITS
    keep = min(len(cells), room)
    truncated = len(cells) > room
    if map_flips:
        flipped = set(cells).symmetric_difference(map_flips)
        if len(flipped) != len(cells):
            keep = min(keep, len(flipped))
            truncated = True
        cells = sorted(flipped)
    cells = cells[:keep]
    codes = codes[:keep]

    bits = crossing & ((1 << CROSSING_BITS) - 1)
    bits |= len(cells) << COUNT_SHIFT
    bits |= int(truncated) << TRUNCATION_BIT
    bits |= int(bool(link_error)) << LINK_ERROR_BIT
    bits |= int(bool(strobe_error)) << STROBE_ERROR_BIT
    for cell in cells:
        bits |= 1 << (MAP_SHIFT + cell)
    for index, code in enumerate(codes):
        bits |= code << (k.RECORD_EMPTY_BITS + CODE_BITS * index)
    return Record(bits, k.RECORD_EMPTY_BITS + CODE_BITS * len(cells), cells, truncated)


@dataclass
class PayloadBuffer:
    """Queue of stream bits, bit 0 first out, with the queue offsets at which records start."""

    depth: int
    bits: int = 0
    length: int = 0
    starts: list = field(default_factory=list)
    crossings: list = field(default_factory=list)
    started: list = field(default_factory=list)

    def discard(self):
        self.bits = 0
        self.length = 0
        self.starts = []
        self.crossings = []

    def take(self, cap):
        """The next min(O, cap) bits and the record pointer of the frame that takes them.

        started then lists the crossings of the records that start in these bits.
        """
        count = min(self.length, cap)
        payload = self.bits & ((1 << count) - 1)
        pointer = self.starts[0] if self.starts and self.starts[0] < count else k.POINTER_NONE
        self.started = [c for start, c in zip(self.starts, self.crossings) if start < count]
        self.bits >>= count
        self.length -= count
        kept = [(start - count, c) for start, c in zip(self.starts, self.crossings) if start >= count]
        self.starts = [start for start, _ in kept]
        self.crossings = [c for _, c in kept]
        return payload, pointer

    def free(self, cap):
        return self.depth * cap - self.length

    def append(self, record, crossing=None):
        self.starts.append(self.length)
        self.crossings.append(crossing)
        self.bits |= record.bits << self.length
        self.length += record.length


@dataclass
class BufferFrame:
    payload: int = 0
    pointer: int = k.POINTER_NONE
    truncation: bool = False
    record: Record = None
    started: list = field(default_factory=list)


def _table_changed(before, after):
    return before.payload_cap != after.payload_cap or tuple(before.fields) != tuple(after.fields)


def buffer_frames(tokens, energies, link_error, training, depth, map_flips=None, taken=None):
    """Per token: the buffer's payload, record pointer and truncation flag for its frame.

    tokens are those of one stretch out of reset, so the buffer starts empty and
    no truncation flag is owed.
    """
    buffer = PayloadBuffer(depth)
    frames = []
    previous = None
    owed = False
    for n, token in enumerate(tokens):
        config = token.config
        threshold = config.mode == k.MODE_THRESHOLD
        changed = previous is not None and config is not previous
        was_threshold = previous is not None and previous.mode == k.MODE_THRESHOLD
        leaving = changed and was_threshold and not threshold
        new_table = changed and was_threshold and threshold and _table_changed(previous, config)
        link_reset = token.command == k.FCMD_OUT_LINK_RESET

        # events that empty the queue before this frame takes its bits
        if leaving or new_table or link_reset:
            owed = owed or buffer.length > 0
            buffer.discard()

        frame = BufferFrame()
        if training[n]:
            # the record of a training crossing is discarded instead of appended
            owed = owed or threshold
        else:
            frame.truncation = owed
            owed = False
            if threshold:
                frame.payload, frame.pointer = buffer.take(config.payload_cap)
                frame.started = buffer.started
                record = threshold_record(
                    token.crossing,
                    energies[n],
                    config.thresholds,
                    link_error[n],
                    token.strobe_error,
                    buffer.free(config.payload_cap),
                    (map_flips or {}).get(token.cycle, ()),
                )
                if taken is not None and map_flips and token.cycle in map_flips:
                    taken.add(token.cycle)
                buffer.append(record, token.crossing)
                frame.record = record
                frame.truncation = frame.truncation or record.truncated
        frames.append(frame)
        previous = config
    return frames
