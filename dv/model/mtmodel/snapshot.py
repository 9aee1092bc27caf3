"""Snapshot buffer: runs, triggers, entries and the window, replayed over the whole stimulus."""

from dataclasses import dataclass

from . import constants as k
from .stimulus import ModelError
from .timeline import Timeline

# Cycles after its cause within which a snapshot status register may change
SNAPSHOT_SLACK = 4
# A window read whose row is read this close to an arm, stop or end of a run is refused
ARMED_MARGIN = 1

STATUS_NAMES = {
    k.REG_SNAPSHOT_STATUS: "SNAPSHOT_STATUS",
    k.REG_SNAPSHOT_TRIGGER_ENTRY: "SNAPSHOT_TRIGGER_ENTRY",
    k.REG_SNAPSHOT_VALID: "SNAPSHOT_VALID",
    k.REG_SNAPSHOT_NEXT: "SNAPSHOT_NEXT",
    k.REG_SNAPSHOT_TRIG_CROSSING_LO: "SNAPSHOT_TRIG_CROSSING_LO",
    k.REG_SNAPSHOT_TRIG_CROSSING_HI: "SNAPSHOT_TRIG_CROSSING_HI",
}


@dataclass
class Entry:
    """One crossing of one source: first and last row cycles, its 128 bytes (None where open), its
    crossing number and the trigger kinds it meets (bit per SNAPSHOT_TRIGGER kind but the crossing)."""

    source: int
    start: int
    end: int
    data: list
    crossing: int
    kinds: int


def _put(data, first, value, count, unknown=0):
    for index in range(count):
        lane = 0xFF << (8 * index)
        data[first + index] = None if unknown & lane else (value >> (8 * index)) & 0xFF


def input_entry(token, delivering):
    data = [0] * k.SNAPSHOT_ENTRY_BYTES
    for j in range(k.IN_LINKS):
        _put(data, 4 * j, token.words[j], 4, token.unknown[j])
    _put(data, 56, token.crossing, 2)
    data[58] = int(not token.missing_strobe)
    generated = token.generated
    if generated is not None:
        _put(data, 59, generated.parity_fail, 2)
        _put(data, 61, generated.predict_fail, 2)
    kinds = 0
    if token.config.link_enable & ~delivering & ((1 << k.IN_LINKS) - 1):
        kinds |= 1 << k.TRIGGER_LINK
    return Entry(k.SNAPSHOT_SOURCE_INPUT, token.cycle + k.SNAPSHOT_INPUT_FIRST, token.cycle + k.SNAPSHOT_INPUT_END,
                 data, token.crossing, kinds)


def output_entry(token, words, training, flags):
    data = [0] * k.SNAPSHOT_ENTRY_BYTES
    for link, word in enumerate(words):
        _put(data, 4 * link, word, 4)
    _put(data, 56, token.crossing, 2)
    kinds = 0
    if training:
        data[58] = 1
    else:
        data[58] = flags << 1
        kinds = flags << k.TRIGGER_FLAG_FIRST
    frame = token.frame_cycle
    return Entry(k.SNAPSHOT_SOURCE_OUTPUT, frame + k.SNAPSHOT_OUTPUT_FIRST, frame + k.SNAPSHOT_OUTPUT_END,
                 data, token.crossing, kinds)


class Snapshot:
    def __init__(self, control):
        self.control = control
        self.timelines = {address: Timeline(name) for address, name in STATUS_NAMES.items()}
        self.values = {}
        self.transitions = []
        self.notes = []
        self.runs = 0

    def _clear_run(self):
        self.triggered = False
        self.done = False
        self.read_refused = False
        self.arm_refused = False
        self.entries = {}
        self.next = 0
        self.written = 0
        self.trigger_entry = 0
        self.trigger_crossing = 0
        self.post_count = 0
        self.pending = False

    def _idle(self, cycle):
        self.armed = False
        self._clear_run()
        self.settings = None
        self.armed_at = None
        self._log(cycle, exact=True)

    def _status(self):
        return (int(self.armed) << k.SNAPSHOT_STATUS_ARMED | int(self.triggered) << k.SNAPSHOT_STATUS_TRIGGERED
                | int(self.done) << k.SNAPSHOT_STATUS_DONE | int(self.read_refused) << k.SNAPSHOT_STATUS_READ_REFUSED
                | int(self.arm_refused) << k.SNAPSHOT_STATUS_ARM_REFUSED)

    def _log(self, cycle, exact=False):
        last = cycle if exact else cycle + SNAPSHOT_SLACK
        values = {
            k.REG_SNAPSHOT_STATUS: self._status(),
            k.REG_SNAPSHOT_TRIGGER_ENTRY: self.trigger_entry,
            k.REG_SNAPSHOT_VALID: min(self.written, k.SNAPSHOT_DEPTH),
            k.REG_SNAPSHOT_NEXT: self.next,
            k.REG_SNAPSHOT_TRIG_CROSSING_LO: self.trigger_crossing & 0xFF,
            k.REG_SNAPSHOT_TRIG_CROSSING_HI: self.trigger_crossing >> 8,
        }
        for address, value in values.items():
            timeline = self.timelines[address]
            if not timeline.changes or timeline.changes[-1][2] != value or exact:
                timeline.set(cycle, last, value)

    # Control writes

    def _control(self, cycle, data, settings, record):
        if data >> k.SNAPSHOT_ARM & 1:
            self._arm(cycle, settings)
        # An entry that ends in this cycle was decided before the write, so the next one takes it
        if data >> k.SNAPSHOT_TRIGGER_BIT & 1 and self.armed and not self.triggered:
            self.pending = True
        if data >> k.SNAPSHOT_STOP & 1 and self.armed:
            writing = [entry for entry in self.in_run() if entry.start <= cycle < entry.end]
            self.armed = False
            self.done = True
            self.pending = False
            self.transitions.append(cycle)
            if writing and self.written >= k.SNAPSHOT_DEPTH:
                # The cut entry was the oldest of a full ring, so one valid entry fewer is left
                self.entries.pop(self.next, None)
                self.written = k.SNAPSHOT_DEPTH - 1
                self.notes.append(f"snapshot stop in cycle {cycle} cuts the oldest entry of a full ring")
            self.notes.append(f"snapshot stopped in cycle {cycle}, {min(self.written, 16)} entries")
        self._log(cycle)

    def _arm(self, cycle, settings):
        source = settings[k.REG_SNAPSHOT_SOURCE]
        kinds = settings[k.REG_SNAPSHOT_TRIGGER]
        visible = k.TRIGGERS_OUTPUT if source == k.SNAPSHOT_SOURCE_OUTPUT else k.TRIGGERS_INPUT
        if kinds & ~visible:
            self.arm_refused = True
            self.notes.append(f"snapshot arm in cycle {cycle} refused: trigger kinds {kinds:#04x} with source {source}")
            return
        self.runs += 1
        if self.armed:
            self.transitions.append(cycle)
        self.armed = True
        self._clear_run()
        self.armed_at = cycle
        self.settings = {
            "source": source,
            "kinds": kinds,
            "post": settings[k.REG_SNAPSHOT_POST],
            "crossing": settings[k.REG_SNAPSHOT_CROSSING_LO] | settings[k.REG_SNAPSHOT_CROSSING_HI] << 8,
        }
        self.transitions.append(cycle)

    def in_run(self):
        if not self.armed:
            return []
        source = self.settings["source"]
        return [entry for entry in self.segment_entries[source] if entry.start > self.armed_at]

    # Entries

    def _entry(self, entry):
        if not self.armed or entry.source != self.settings["source"] or entry.start <= self.armed_at:
            return
        self.entries[self.next] = entry
        self.written += 1
        met = entry.kinds & self.settings["kinds"]
        if self.settings["kinds"] >> k.TRIGGER_CROSSING & 1 and entry.crossing == self.settings["crossing"]:
            met = True
        if not self.triggered:
            if self.pending or met:
                self.triggered = True
                self.pending = False
                self.trigger_entry = self.next
                self.trigger_crossing = entry.crossing
                self.post_count = 0
                self.notes.append(f"snapshot triggered in cycle {entry.end} by crossing {entry.crossing}, entry {self.next}")
                if self.settings["post"] == 0:
                    self._finish(entry.end)
        else:
            self.post_count += 1
            if self.post_count == self.settings["post"]:
                self._finish(entry.end)
        self.next = (self.next + 1) % k.SNAPSHOT_DEPTH
        self._log(entry.end)

    def _finish(self, cycle):
        self.armed = False
        self.done = True
        self.transitions.append(cycle)
        self.notes.append(f"snapshot done in cycle {cycle}, {min(self.written, 16)} entries")

    # Window

    def _read(self, cycle, record):
        if any(abs(cycle - moment) <= ARMED_MARGIN for moment in self.transitions):
            raise ModelError(record, f"snapshot window read uses the memory in cycle {cycle}, next to an arm, "
                                     "stop or end of a run (the specification does not fix the cycle)")
        if self.armed:
            self.values[id(record)] = 0
            if not self.read_refused:
                self.read_refused = True
                self._log(cycle)
            return
        offset = record.values[0] - k.SNAPSHOT_WINDOW
        index, byte = divmod(offset, k.SNAPSHOT_ENTRY_BYTES)
        entry = self.entries.get(index)
        value = 0 if entry is None else entry.data[byte]
        if value is None:
            raise ModelError(record, f"snapshot byte {byte} of entry {index} holds generated bits that the "
                                     "specification leaves open (staged by no slot since reset, or never written)")
        self.values[id(record)] = value

    def run(self, segments, inputs, outputs, reads):
        """inputs and outputs: the entries of each segment by segment index."""
        self._idle(0)
        writes = list(self.control.snapshot_writes)
        for index, segment in enumerate(segments):
            if index:
                self._idle(segment.start)
            self.segment_entries = {k.SNAPSHOT_SOURCE_INPUT: inputs[index], k.SNAPSHOT_SOURCE_OUTPUT: outputs[index]}
            events = []
            for entry in inputs[index] + outputs[index]:
                if entry.end < segment.end:
                    events.append((entry.end, 0, entry))
            for write in writes:
                if segment.start <= write[0] < segment.end:
                    events.append((write[0], 1, write))
            for record in reads:
                cycle = record.cycle + k.I2C_DELAY - k.WINDOW_ROW_LEAD
                if segment.start <= cycle < segment.end:
                    events.append((cycle, 2, record))
            events.sort(key=lambda event: (event[0], event[1]))
            for cycle, kind, item in events:
                if kind == 0:
                    self._entry(item)
                elif kind == 1:
                    self._control(*item)
                else:
                    self._read(cycle, item)
        return self
