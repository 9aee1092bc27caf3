"""Threshold-sum records read back from frames, for the confinement check of unprotected flops."""

CROSSINGS = 3564
POINTER_NONE = 0x1FF
MODE_THRESHOLD = 1

# Frame fields, in the order of the packing table
HEADER, TAG, MODE, FLAGS, SUM, POINTER, PAYLOAD, CRC, REPORT = range(9)
FIELD_WIDTHS = (8, 12, 3, 4, 8, 9, None, 16, 4)
FIELD_NAMES = ("header", "crossing tag", "mode", "error flags", "module sum", "record pointer", "payload",
               "frame CRC", "upset report")
FRAME_BITS = 14 * 32
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
CRC_BITS = 16

# Record layout
CROSSING_BITS = 12
COUNT_BITS = 6
EMPTY_BITS = 69
CODE_BITS = 7
TRUNCATED_BIT = 18
MAP_FIRST = 21
CELLS = 48
FLAG_TRUNCATION = 2


class Layout:
    """Packing table as the upset monitor logs it: mode, capacity, links, then start and enable of each field."""

    def __init__(self, words):
        self.words = tuple(words)
        self.mode = int(words[0])
        self.cap = int(words[1])
        self.links = int(words[2])
        self.start = [int(word) for word in words[3::2]]
        self.enable = [word == "1" for word in words[4::2]]
        if len(self.start) != len(FIELD_WIDTHS) or len(self.enable) != len(FIELD_WIDTHS):
            raise ValueError("layout line not understood: " + " ".join(words))

    def width(self, kind):
        return self.cap if kind == PAYLOAD else FIELD_WIDTHS[kind]

    def mask(self, kind):
        return ((1 << self.width(kind)) - 1) << self.start[kind]

    def value(self, frame, kind):
        return (frame & self.mask(kind)) >> self.start[kind]

    def outside(self):
        """Frame bits that no enabled field covers (idle bits)."""
        covered = 0
        for kind in range(len(FIELD_WIDTHS)):
            if self.enable[kind]:
                covered |= self.mask(kind)
        return ((1 << FRAME_BITS) - 1) & ~covered

    def crc(self, frame):
        """CRC of a frame's enabled links, its own field taken as 0."""
        return frame_crc(frame & ~self.mask(CRC), self.links)

    def crc_holds(self, frame):
        """The frame's enabled CRC field matches its enabled links."""
        return self.enable[CRC] and self.value(frame, CRC) == self.crc(frame)

    def with_report(self, frame, bits):
        """The frame with its report field set to bits and, where enabled, its CRC field made again."""
        frame = (frame & ~self.mask(REPORT)) | (bits << self.start[REPORT])
        if self.enable[CRC]:
            frame = (frame & ~self.mask(CRC)) | (self.crc(frame) << self.start[CRC])
        return frame


def frame_crc(frame, links):
    """CRC-16 of frame bits 32 links - 1 down to 0, one bit at a time."""
    crc = CRC_INIT
    for bit in range(32 * links - 1, -1, -1):
        feedback = (crc >> (CRC_BITS - 1)) ^ ((frame >> bit) & 1)
        crc = (crc << 1) & ((1 << CRC_BITS) - 1)
        if feedback:
            crc ^= CRC_POLY
    return crc


def crc_examples():
    """The worked frames of the specification, as (what, got, want) for each one that fails."""
    report_at = 64
    plain = 0xF82064A5 | (0x00007E49 << 32)
    cases = [("two-link frame", frame_crc(plain, 2), 0xF3FC),
             ("three-link frame, no report", frame_crc(plain, 3), 0x463B),
             ("three-link frame, aligner report", frame_crc(plain | (1 << (report_at + 2)), 3), 0xDAD4)]
    return [case for case in cases if case[1] != case[2]]


def bits_value(bits, first, width):
    return sum(bit << k for k, bit in enumerate(bits[first:first + width]))


def grown(wanted, seen):
    """The seen record is the wanted one, which was cut for room, with more of its cells.

    A flip that shortens an earlier record leaves more room in the queue, so a
    later record that the expected stream cuts may keep more cells, or all of
    them without its truncation flag. It keeps its crossing and error flags,
    the wanted cells are the lowest of its map with their codes in their
    slots, and its count, map and length agree. Either record may be cut off
    by the end of the window, so only the bits that both show are compared.
    """
    header = MAP_FIRST + CELLS
    if len(wanted) < header or len(seen) < header or not wanted[TRUNCATED_BIT]:
        return False
    if wanted[:CROSSING_BITS] != seen[:CROSSING_BITS] or wanted[19:MAP_FIRST] != seen[19:MAP_FIRST]:
        return False
    kept = bits_value(wanted, CROSSING_BITS, COUNT_BITS)
    count = bits_value(seen, CROSSING_BITS, COUNT_BITS)
    wanted_map = bits_value(wanted, MAP_FIRST, CELLS)
    seen_map = bits_value(seen, MAP_FIRST, CELLS)
    if count <= kept or bin(seen_map).count("1") != count or bin(wanted_map).count("1") != kept:
        return False
    lowest = 0
    for cell in range(CELLS):
        if (seen_map >> cell) & 1 and bin(lowest).count("1") < kept:
            lowest |= 1 << cell
    if lowest != wanted_map:
        return False
    codes = min(len(wanted), len(seen), header + CODE_BITS * kept)
    if wanted[header:codes] != seen[header:codes]:
        return False
    return len(seen) <= header + CODE_BITS * count


class Stream:
    """Records read from consecutive frames, from the first frame's record pointer on.

    Record i belongs to crossing first_crossing + i. A frame never carries the
    record of its own crossing or a later one, so once the next record is not
    yet due the rest of the payload must be zero. A record ends where its cell
    count says, or where the next frame's record pointer starts the next one:
    a record whose count disagrees with its length is only spoiled itself, and
    the pointers find the records after it.
    """

    def __init__(self, payloads, crossings, pointers, first_crossing, cap):
        self.records = []
        self.complete = 0
        self.starts = []
        self.dirty = []
        current = None
        length = None
        for index, (payload, crossing, pointer) in enumerate(zip(payloads, crossings, pointers)):
            marked = pointer < cap
            position = pointer if index == 0 else 0
            first = POINTER_NONE
            while position < cap:
                due = (crossing - first_crossing - len(self.records)) % CROSSINGS
                due = 0 < due <= CROSSINGS // 2
                if marked and position == pointer and index > 0:
                    # The pointer closes the record in progress
                    if current is not None:
                        self.records.append(current)
                        self.complete = len(self.records)
                        current = None
                    if not due:
                        self.dirty.append(index)
                        break
                if current is None:
                    if not due:
                        break
                    if marked and position < pointer and index > 0:
                        # Bits ahead of the pointer that no record owns
                        self.dirty.append(index)
                        position = pointer
                        continue
                    current = []
                    length = None
                    if first == POINTER_NONE:
                        first = position
                current.append((payload >> position) & 1)
                position += 1
                if len(current) == CROSSING_BITS + COUNT_BITS:
                    length = EMPTY_BITS + CODE_BITS * bits_value(current, CROSSING_BITS, COUNT_BITS)
                if length is not None and len(current) == length and not (marked and position < pointer):
                    self.records.append(current)
                    self.complete = len(self.records)
                    current = None
            if current is None and payload >> position:
                self.dirty.append(index)
            self.starts.append(first)
        if current is not None:
            self.records.append(current)

    def finished(self, ordinal):
        return ordinal < self.complete


class Spoil:
    """What the block's frames change against the expected ones, read as a record stream.

    expected and block hold the frames from a sync frame, ahead of the
    injection, on. A record counts as changed when its bits differ from the
    expected record of the same crossing, at whatever position it leaves,
    unless it only kept more of the cells that the expected stream cut for
    room (grown), in which case its frame may also lose its truncation flag.
    A frame is listed with every other change outside its payload, and with a
    record pointer or fill that does not match the block's own stream.
    """

    def __init__(self, expected, block, layout, cycles):
        self.error = None
        self.records = {}
        self.frames = {}
        self.crossings = []
        for kind in (TAG, POINTER, PAYLOAD):
            if not layout.enable[kind]:
                self.error = f"no {FIELD_NAMES[kind]} field to read the stream by"
                return
        if layout.mode != MODE_THRESHOLD:
            self.error = f"frames in mode {layout.mode}, not threshold-sum"
            return
        if block[0] != expected[0]:
            self.error = f"sync frame at {cycles[0]} already wrong"
            return

        # Non-payload fields and idle bits. A frame that only loses its
        # truncation flag is judged with the records below.
        idle = layout.outside()
        unflagged = {}
        for index, (want, got) in enumerate(zip(expected, block)):
            for kind in (HEADER, TAG, MODE, FLAGS, SUM, REPORT):
                if kind == FLAGS and layout.enable[kind] and \
                        layout.value(want, kind) ^ layout.value(got, kind) == 1 << FLAG_TRUNCATION and \
                        layout.value(want, kind) >> FLAG_TRUNCATION & 1:
                    unflagged[index] = (f"truncation flag of frame {cycles[index]} cleared, "
                                        f"but its crossing's record did not grow")
                    continue
                if layout.enable[kind] and layout.value(want, kind) != layout.value(got, kind):
                    self.note(index, f"{FIELD_NAMES[kind]} of frame {cycles[index]} is "
                                     f"{layout.value(got, kind):x}, expected {layout.value(want, kind):x}")
            if (want ^ got) & idle:
                self.note(index, f"bits outside the fields of frame {cycles[index]}")
            # A record that moves changes the CRC of its frames, which must
            # still be right for what they carry
            if layout.crc_holds(want) and not layout.crc_holds(got):
                self.note(index, f"frame CRC of frame {cycles[index]} fails")

        # Both streams, read by the expected frames' crossings. The first
        # record's crossing number can run on into the next frame.
        pointer = layout.value(expected[0], POINTER)
        if pointer >= layout.cap:
            self.error = f"sync frame at {cycles[0]} has no record pointer"
            return
        self.crossings = [layout.value(frame, TAG) for frame in expected]
        head = layout.value(expected[0], PAYLOAD) >> pointer
        if len(expected) > 1:
            head |= layout.value(expected[1], PAYLOAD) << (layout.cap - pointer)
        first_crossing = head & ((1 << CROSSING_BITS) - 1)
        want = Stream([layout.value(f, PAYLOAD) for f in expected], self.crossings,
                      [layout.value(f, POINTER) for f in expected], first_crossing, layout.cap)
        got = Stream([layout.value(f, PAYLOAD) for f in block], self.crossings,
                     [layout.value(f, POINTER) for f in block], first_crossing, layout.cap)
        if want.dirty:
            self.error = f"expected stream does not decode at frame {cycles[want.dirty[0]]}"
            return
        for ordinal, record in enumerate(want.records):
            number = bits_value(record, 0, CROSSING_BITS)
            if len(record) >= CROSSING_BITS and number != (first_crossing + ordinal) % CROSSINGS:
                self.error = f"expected stream has the record of crossing {number} out of order"
                return

        # Records, where the window ends inside one only its common part is seen
        self.grown = set()
        for ordinal in range(min(len(want.records), len(got.records))):
            wanted, seen = want.records[ordinal], got.records[ordinal]
            if want.finished(ordinal) and got.finished(ordinal):
                if wanted == seen:
                    continue
            else:
                common = min(len(wanted), len(seen))
                if wanted[:common] == seen[:common]:
                    continue
            if grown(wanted, seen):
                self.grown.add((first_crossing + ordinal) % CROSSINGS)
                continue
            changed = [k for k in range(min(len(wanted), len(seen))) if wanted[k] != seen[k]]
            where = f"bit {changed[0]}" if changed else f"length {len(seen)}, expected {len(wanted)}"
            if changed and changed[0] < CROSSING_BITS and len(seen) >= CROSSING_BITS:
                where += f", the block has the record of crossing {bits_value(seen, 0, CROSSING_BITS)} there"
            self.records[(first_crossing + ordinal) % CROSSINGS] = where

        for index, text in unflagged.items():
            if self.crossings[index] not in self.grown:
                self.note(index, text)

        # Fill and record pointers, from the block's own stream
        for index, frame in enumerate(block):
            if index in got.dirty:
                self.note(index, f"payload bits after the last due record in frame {cycles[index]}")
            if layout.value(frame, POINTER) != got.starts[index]:
                self.note(index, f"record pointer of frame {cycles[index]} is {layout.value(frame, POINTER)}, "
                                 f"the stream gives {got.starts[index]}")

    def note(self, index, text):
        self.frames.setdefault(index, []).append(text)

    def beyond(self, allowed):
        """Changes outside the frames in allowed and the records of their crossings, as one line."""
        if self.error:
            return [self.error]
        spoilable = {self.crossings[index] for index in allowed if index < len(self.crossings)}
        found = [f"record of crossing {crossing} changed ({where})"
                 for crossing, where in sorted(self.records.items()) if crossing not in spoilable]
        for index in sorted(self.frames):
            if index not in allowed:
                found += self.frames[index]
        return found


def differences(expected, block, layout, allowed, cycles):
    """First way in which the block's frames break the record rule for the frames in allowed, or None.

    The frames whose indices are in allowed belong to the two crossings that
    the flip may spoil. Their records may change anywhere in the stream, and
    every field of their own frames may change. Every other record must arrive
    bit for bit or grown, with record pointers that match the block's own
    stream, and every other frame must keep its non-payload fields, but for a
    truncation flag that its grown record no longer needs.
    """
    found = Spoil(expected, block, layout, cycles).beyond(allowed)
    return found[0] if found else None
