"""Cycle-level control: reset, time base, fast commands, register writes, commit."""

from dataclasses import dataclass, field

from . import constants as k
from .pattern import PatternMemory, capture, stage, window_place
from .registers import CONFIG_LAYOUT, CONFIG_RESET, CONTROL_LAYOUT, RESET_CONFIG, check_table, decode_config
from .stimulus import ModelError
from .timeline import Counter, FrameCounter, Timeline

ZERO_WORDS = (0,) * k.IN_LINKS

# Cycles after its cause within which a status register or counter may change
STATUS_SLACK = 16
# A read closer than this to a change of its register is refused
READ_MARGIN = 2
# Cycles after a slot-phase jump in which the old and the new phase both stay possible
JUMP_CYCLES = 3
# Cycle of a token at which the packer takes its flags
PACK_FLAGS_CYCLE = 58
# Cycles after an upset within which its counter may count
UPSET_SLACK = 6


@dataclass(eq=False)
class Token:
    cycle: int
    crossing: int
    words: tuple
    previous: tuple
    before_previous: tuple
    command: int
    config: object
    strobe_error: bool = False
    missing_strobe: bool = False
    # Captured at the start of a token with its strobe; never for the words after reset
    previous_valid: bool = False
    before_previous_valid: bool = False
    # Pattern generator: open bits of the captured words, the capture's flags and the links
    # that restart their search on this crossing
    unknown: tuple = (0,) * k.IN_LINKS
    previous_unknown: tuple = (0,) * k.IN_LINKS
    before_previous_unknown: tuple = (0,) * k.IN_LINKS
    generated: object = None
    previous_generated: object = None
    restart: int = 0

    @property
    def frame_cycle(self):
        return self.cycle + k.LATENCY


@dataclass(eq=False)
class Segment:
    start: int
    end: int = None
    tokens: list = field(default_factory=list)
    history: list = field(default_factory=lambda: [ZERO_WORDS, ZERO_WORDS])
    valid: list = field(default_factory=lambda: [False, False])
    unknown: list = field(default_factory=lambda: [ZERO_WORDS, ZERO_WORDS])
    generated: list = field(default_factory=lambda: [None])
    # Entry staged in the slot of each token, for the token after next
    staged: list = field(default_factory=list)
    # (cycle, region bits) of every cycle with a mismatch, in cycle order
    upsets: list = field(default_factory=list)


@dataclass(eq=False)
class Slot:
    token: object
    phase_zero: bool
    phases: list = field(default_factory=list)


class Control:
    def __init__(self, stimulus):
        self.stimulus = stimulus
        self.max_links = stimulus.max_links
        self.end = stimulus.end.cycle
        self.segments = []
        self.notes = []
        self.timelines = {}
        for address in list(CONFIG_LAYOUT) + list(CONTROL_LAYOUT):
            self.timelines[address] = Timeline(f"register 0x{address:04X}")
        for address, name in (
            (k.REG_COMMIT_STATUS, "COMMIT_STATUS"),
            (k.REG_CHECK_STATUS, "CHECK_STATUS"),
            (k.REG_LINK_LOCKED_LO, "LINK_LOCKED_LO"),
            (k.REG_LINK_LOCKED_HI, "LINK_LOCKED_HI"),
            (k.REG_ORBIT_COUNT, "ORBIT_COUNT"),
            (k.REG_TIME_STATUS, "TIME_STATUS"),
        ):
            self.timelines[address] = Timeline(name)
        self.counters = [Counter(name, k.COUNTER_MAX) for name in k.COUNTER_NAMES]
        self.frame_counters = [FrameCounter(name, k.FRAME_COUNTER_MAX) for name in k.FRAME_COUNTER_NAMES]
        self.active = self._active_cycles()
        self.segment = None
        self.memory = PatternMemory()
        self.control_values = {address: 0 for address in CONTROL_LAYOUT}
        self.timelines[k.REG_PATTERN_STATUS] = Timeline("PATTERN_STATUS")
        # SNAPSHOT_CTRL writes as applied: (cycle, data, settings, record)
        self.snapshot_writes = []
        # Pattern window reads by the cycle in which they use the memory port, and their bytes
        self.window_reads = {}
        for record in stimulus.reads:
            if k.PATTERN_WINDOW <= record.values[0] <= k.PATTERN_WINDOW_END:
                row_cycle = record.cycle + k.I2C_DELAY - k.WINDOW_ROW_LEAD
                self.window_reads.setdefault(row_cycle, []).append(record)
        self.window_values = {}
        self.busy = []

    # Reset

    def _active_cycles(self):
        """Per cycle, whether the core is out of reset (None before the first reset)."""
        horizon = self.end + k.I2C_DELAY + 2
        low = bytearray(horizon)
        for record in self.stimulus.resets:
            first, after = record.values
            for cycle in range(first, min(after, horizon)):
                low[cycle] = 1
        active = [None] * horizon
        seen = False
        for cycle in range(horizon):
            if low[cycle]:
                seen = True
            if seen:
                recent = low[max(cycle - 2, 0):cycle + 1]
                active[cycle] = not any(recent)
        return active

    def _enter_reset(self, cycle):
        # A reset inside a byte write's read-modify-write leaves the byte and its parity open
        for first, place in self.busy:
            if first <= cycle < first + k.PATTERN_WRITE_CYCLES:
                self.memory.spoil(*place)
                self.notes.append(f"reset in cycle {cycle} cuts the pattern write of cycle {first}")
        self.busy = []
        if self.segment is not None:
            self.segment.end = cycle
            self.segment = None
        self.pending = []
        for timeline in self.timelines.values():
            timeline.clip(cycle)
        for counter in self.counters:
            counter.clip(cycle)
        for address, timeline in self.timelines.items():
            if address in CONFIG_LAYOUT:
                timeline.set(cycle, cycle, CONFIG_RESET[address])
            elif address == k.REG_CHECK_STATUS:
                timeline.set(cycle, cycle, check_table(CONFIG_RESET, self.max_links))
            else:
                timeline.set(cycle, cycle, 0)
        for counter in self.counters:
            counter.clear(cycle, True)
        for counter in self.frame_counters:
            counter.reset(cycle)

    def _leave_reset(self, cycle):
        self.segment = Segment(cycle)
        self.segments.append(self.segment)
        self.phase = 0
        self.locked = False
        self.jump = None
        self.slot = None
        self.slot_history = []
        self.skip_crossing = False
        self.last_crossing = None
        self.orbit = 0
        self.shadow = dict(CONFIG_RESET)
        self.target = 0
        self.check = check_table(self.shadow, self.max_links)
        self.configuration = RESET_CONFIG
        self.generation = 0
        self.armed = False
        self.window_start = None
        self.sticky = 0
        self.pending = []
        self.last_apply = None
        self.pattern_config = RESET_CONFIG
        self.pattern_switch = None
        self.restart_next = 0
        self.pattern_refused = 0
        self.control_values = {address: 0 for address in CONTROL_LAYOUT}

    # Time base

    def _count(self, index, cycle, slack=STATUS_SLACK):
        last = cycle + slack
        if self.segment.end is not None:
            last = min(last, self.segment.end - 1)
        self.counters[index].event(cycle, last)

    def _lock(self, cycle, record):
        self.locked = True
        self.jump = (cycle, self.phase)
        self.phase = 0
        self.slot = Slot(None, True)
        self.slot_history = []
        self.timelines[k.REG_TIME_STATUS].set(cycle, cycle + STATUS_SLACK, 1)

    def _close_slot(self):
        slot = self.slot
        single = slot.phases[0] if len(slot.phases) == 1 and not slot.phase_zero else None
        self.slot_history = (self.slot_history + [single])[-3:]

    def _stray_strobe(self, cycle, record, phase):
        slot = self.slot
        relock = (
            not slot.phase_zero
            and not slot.phases
            and len(self.slot_history) == 3
            and all(single == phase for single in self.slot_history)
        )
        self._count(0, cycle)
        if not relock:
            slot.phases.append(phase)
            if slot.token is not None:
                slot.token.strobe_error = True
            return

        # Tokens from cycle 58 on have had their flags taken by the packer
        for token in reversed(self.segment.tokens):
            position = cycle - token.cycle
            if position > k.LATENCY:
                break
            if position < PACK_FLAGS_CYCLE:
                token.strobe_error = True
        self.jump = (cycle, phase)
        self.phase = 0
        self.slot = Slot(None, True)
        self.slot_history = []
        self.skip_crossing = phase >= 7
        self.notes.append(f"relock at cycle {cycle}, strobe {'early' if phase >= 7 else 'late'} by "
                          f"{k.SLOT_CYCLES - phase if phase >= 7 else phase} cycles")

    def _start_token(self, cycle, record):
        segment = self.segment
        first = not segment.tokens
        if record is None:
            words, fcmd = ZERO_WORDS, k.FCMD_IDLE
            self._count(0, cycle)
        else:
            fcmd, words = record.values
        command = fcmd
        if fcmd not in k.FCMD_CODES:
            command = k.FCMD_IDLE
            self._count(1, cycle)

        if first:
            crossing = 0
        else:
            step = 2 if self.skip_crossing else 1
            crossing = (self.last_crossing + step) % k.CROSSINGS
        self.skip_crossing = False
        if command == k.FCMD_CROSSING_RESET:
            if not first and self.last_crossing != k.CROSSINGS - 1:
                self._count(2, cycle)
            crossing = 0
        self.last_crossing = crossing

        orbit = self.orbit
        if command == k.FCMD_ORBIT_RESET:
            orbit = 0
        elif crossing == 0 and not first:
            orbit = (orbit + 1) % k.ORBITS
        if orbit != self.orbit or first:
            self.timelines[k.REG_ORBIT_COUNT].set(cycle, cycle + STATUS_SLACK, orbit)
        self.orbit = orbit

        restart = self.restart_next
        self.restart_next = 0
        if self.armed:
            latched = crossing == self.armed_target
            if latched:
                self._fire(cycle)

        # The capture takes the pattern group in force before this token's copy
        source = self.pattern_config.pattern_source
        generated = None
        unknown = ZERO_WORDS
        if record is not None and source:
            staged = segment.staged
            generated = capture(source, self.pattern_config.pattern_slip, crossing,
                                staged[-2] if len(staged) > 1 else None, staged[-1] if staged else None)
            words = tuple(generated.words[j] if source >> j & 1 else words[j] for j in range(k.IN_LINKS))
            unknown = generated.unknown
            if (generated.fail_high | generated.fail_low) & source:
                self._count(k.COUNTER_GEN_ERROR, cycle + k.GEN_COUNT_CYCLE, 0)

        token = Token(
            cycle=cycle,
            crossing=crossing,
            words=words,
            previous=segment.history[-1],
            before_previous=segment.history[-2],
            command=command,
            config=self.configuration,
            strobe_error=record is None,
            missing_strobe=record is None,
            previous_valid=segment.valid[-1],
            before_previous_valid=segment.valid[-2],
            unknown=unknown,
            previous_unknown=segment.unknown[-1],
            before_previous_unknown=segment.unknown[-2],
            generated=generated,
            previous_generated=segment.generated[-1],
            restart=restart,
        )
        segment.history.append(words)
        segment.valid.append(record is not None)
        segment.unknown.append(unknown)
        segment.generated.append(generated)
        segment.staged.append(stage(self.memory, self.configuration, crossing, record))
        segment.tokens.append(token)
        self.slot = Slot(token, record is not None)

    # Commit

    def _status(self):
        value = self.sticky
        if self.armed:
            value |= 1 << k.STATUS_ARMED
        if self.window_start is not None:
            value |= 1 << k.STATUS_WINDOW
        return value

    def _log_status(self, cycle):
        self.timelines[k.REG_COMMIT_STATUS].set(cycle, cycle + STATUS_SLACK, self._status())

    def _fire(self, cycle):
        if self.last_apply is not None and cycle - self.last_apply[0] <= READ_MARGIN:
            raise ModelError(
                self.last_apply[1],
                f"write lands within {READ_MARGIN} cycles of the commit decision in cycle {cycle}",
            )
        self.armed = False
        if check_table(self.shadow, self.max_links):
            self.sticky |= 1 << k.STATUS_REJECTED_CHECK
        else:
            self.generation += 1
            old = self.configuration
            self.configuration = decode_config(self.shadow, self.generation)
            new = self.configuration
            changed = old.pattern_source ^ new.pattern_source
            if old.pattern_slip != new.pattern_slip:
                changed |= new.pattern_source
            self.restart_next = changed
            self.pattern_switch = (cycle + k.PATTERN_COPY_CYCLE, new)
            self.window_start = cycle
            self.notes.append(f"commit {self.generation} on crossing {self.armed_target} at cycle {cycle}")
        self._log_status(cycle)

    def _window_open(self, cycle):
        return self.window_start is not None and cycle <= self.window_start + k.WINDOW_LAST

    def _commit_control(self, cycle, data):
        if data & k.COMMIT_CANCEL:
            if self.armed:
                self.armed = False
                self.sticky |= 1 << k.STATUS_CANCELLED
        elif data & k.COMMIT_ARM:
            self.sticky = 0
            self.armed = False
            if self.target >= k.CROSSINGS:
                self.sticky |= 1 << k.STATUS_REJECTED_TARGET
            else:
                self.armed = True
                self.armed_target = self.target
        self._log_status(cycle)

    # Register writes

    def _allowed(self, cycle, phase):
        return k.WRITE_PHASE_FIRST <= phase <= k.WRITE_PHASE_LAST and not self._window_open(cycle)

    def _apply(self, cycle, record):
        address, data = record.values
        self.last_apply = (cycle, record)
        if address in CONFIG_LAYOUT:
            mask, _ = CONFIG_LAYOUT[address]
            self.shadow[address] = data & mask
            self.timelines[address].set(cycle, cycle, data & mask)
            check = check_table(self.shadow, self.max_links)
            if check != self.check:
                self.check = check
                self.timelines[k.REG_CHECK_STATUS].set(cycle, cycle + STATUS_SLACK, check)
        elif address in CONTROL_LAYOUT:
            value = data & CONTROL_LAYOUT[address]
            self.control_values[address] = value
            self.timelines[address].set(cycle, cycle, value)
            low = self.timelines[k.REG_COMMIT_TARGET_LO].changes[-1][2]
            high = self.timelines[k.REG_COMMIT_TARGET_HI].changes[-1][2]
            self.target = low | (high << 8)
        elif address == k.REG_COMMIT_CTRL:
            self._commit_control(cycle, data)
        elif address == k.REG_COUNTER_CLEAR:
            for bit, counter in enumerate(self.counters):
                if data >> bit & 1:
                    counter.clear(cycle, False)
            if data >> k.CLEAR_PATTERN_REFUSED & 1 and self.pattern_refused:
                self.pattern_refused = 0
                self._pattern_status(cycle)
        elif address == k.REG_SNAPSHOT_CTRL:
            self.snapshot_writes.append((cycle, data, dict(self.control_values), record))
        elif k.PATTERN_WINDOW <= address <= k.PATTERN_WINDOW_END:
            self._window_write(cycle, address, data, record)
        elif address == k.REG_FRAME_COUNTER_CLEAR:
            for bit, counter in enumerate(self.frame_counters):
                if data >> bit & 1:
                    counter.clear(cycle)

    def _writes(self, cycle):
        if not self.pending:
            return
        allowed = self._allowed(cycle, self.phase)
        if self.jump is not None and 0 <= cycle - self.jump[0] < JUMP_CYCLES:
            jump_cycle, old_phase = self.jump
            old = (old_phase + cycle - jump_cycle) % k.SLOT_CYCLES
            if self._allowed(cycle, old) != allowed:
                raise ModelError(
                    self.pending[0],
                    f"write waits across the slot-phase jump of cycle {jump_cycle} (lock or relock); "
                    "whether it lands before or after the jump is open",
                )
        if allowed:
            for record in self.pending:
                self._apply(cycle, record)
            self.pending = []

    # Pattern memory window

    def _owned(self):
        return self.pattern_config.pattern_source != 0

    def _pattern_status(self, cycle):
        value = (int(self._owned()) << k.PATTERN_STATUS_OWNED) | (self.pattern_refused << k.PATTERN_STATUS_REFUSED)
        self.timelines[k.REG_PATTERN_STATUS].set(cycle, cycle + STATUS_SLACK, value)

    def _refuse_window(self, cycle):
        if not self.pattern_refused:
            self.pattern_refused = 1
            self._pattern_status(cycle)

    def _window_write(self, cycle, address, data, record):
        place = window_place(address)
        if place is None:
            return
        if self._owned():
            self._refuse_window(cycle)
            self.notes.append(f"pattern window write of cycle {record.cycle} refused")
            return
        entry, word, byte = place
        self.memory.write(entry, word, byte, data)
        self.busy = [(first, where) for first, where in self.busy if first + k.PATTERN_WRITE_CYCLES > cycle]
        self.busy.append((cycle, place))

    def _window_read(self, cycle, record):
        place = window_place(record.values[0])

        # An unmapped byte reads 0 whoever owns the memory and whatever the port is doing
        if place is None:
            self.window_values[id(record)] = 0
            return

        for first, _ in self.busy:
            if first <= cycle < first + k.PATTERN_WRITE_CYCLES:
                raise ModelError(record, f"pattern window read meets the write of cycle {first} on the memory "
                                         "port (the specification gives no order)")
        if self._owned():
            self._refuse_window(cycle)
            self.window_values[id(record)] = 0
            self.notes.append(f"pattern window read of cycle {record.cycle} refused")
            return
        entry, word, byte = place
        value = self.memory.bytes[entry][word][byte]
        if value is None:
            raise ModelError(record, f"reads byte {byte} of word {word} of pattern entry {entry}, which was never "
                                     "written since power-up (or a reset cut its write)")
        self.window_values[id(record)] = value

    def _flip(self, cycle, record):
        row, bit = record.values
        staged = self.segment.staged[-1] if self.segment is not None and self.segment.staged else None
        slot = self.segment.tokens[-1] if self.segment is not None and self.segment.tokens else None
        if staged is not None and staged.owned and slot.cycle < cycle:
            entry = staged.number % slot.config.pattern_entries
            if row in self.memory.entry_rows(entry):
                raise ModelError(record, f"flip of a row of entry {entry} inside the slot that reads it "
                                         "(the specification does not fix the cycle of the read)")
        self.memory.flip(row, bit)
        self.notes.append(f"pattern memory row {row} bit {bit} flipped in cycle {cycle}")

    # Upsets

    def _upsets(self, cycle, records):
        # A synchronizer chain's mismatch in the first cycles after reset is ignored
        if cycle - self.segment.start < k.RESET_SETTLE:
            ignored = [record for record in records if record.values[1]]
            if ignored:
                self.notes.append(f"synchronizer chain mismatch at cycle {cycle}, in the settle window, ignored")
            records = [record for record in records if not record.values[1]]
            if not records:
                return
        regions = 0
        for record in records:
            regions |= 1 << record.values[0]
        self.segment.upsets.append((cycle, regions))
        # One count per cycle and counter, however many cells disagree
        if regions & 1 << k.REPORT_CONFIG:
            self._count(k.COUNTER_UPSET_CONFIG, cycle, UPSET_SLACK)
        if regions & ~(1 << k.REPORT_CONFIG):
            self._count(k.COUNTER_UPSET_CONTROL, cycle, UPSET_SLACK)

    # Main loop

    def run(self):
        strobes = self.stimulus.strobes
        writes = self.stimulus.writes
        upsets = self.stimulus.upsets
        flips = self.stimulus.flips
        active = self.active
        was_active = False
        for cycle in range(self.end + 1):
            state = active[cycle]
            if not state and cycle in upsets:
                kept = [record for record in upsets[cycle] if state is None or not record.values[1]]
                if kept:
                    where = "before the first reset" if state is None else "while the core is in reset"
                    raise ModelError(kept[0], f"upset {where}; keep upsets out of reset")
                self.notes.append(f"synchronizer chain mismatch at cycle {cycle}, in reset, ignored")
            if not state:
                for record in flips.get(cycle, ()):
                    self.memory.flip(*record.values)
            if state is None:
                if cycle in strobes:
                    self.notes.append(f"strobe at cycle {cycle} before the first reset ignored")
                if cycle in writes:
                    self._outside_reset(writes[cycle])
                continue
            if not state:
                if was_active or cycle == 0 or active[cycle - 1] is None:
                    self._enter_reset(cycle)
                if cycle in writes:
                    self._outside_reset(writes[cycle])
                was_active = False
                continue
            if not was_active:
                self._leave_reset(cycle)
                was_active = True
            for record in flips.get(cycle, ()):
                self._flip(cycle, record)
            self._cycle(cycle, strobes.get(cycle), writes.get(cycle))
            if cycle in upsets:
                self._upsets(cycle, upsets[cycle])
        if self.segment is not None:
            self.segment.end = self.end + 1
        return self

    def _outside_reset(self, record):
        self.notes.append(f"I2C byte of cycle {record.cycle} reaches the core in reset, ignored")

    def _cycle(self, cycle, strobe, write):
        if self.pattern_switch is not None and cycle == self.pattern_switch[0]:
            owned = self._owned()
            self.pattern_config = self.pattern_switch[1]
            self.pattern_switch = None
            if owned != self._owned():
                self._pattern_status(cycle)
        for record in self.window_reads.get(cycle, ()):
            self._window_read(cycle, record)

        phase = self.phase
        if self.locked:
            if phase == 0:
                self._close_slot()
                self._start_token(cycle, strobe)
            elif strobe is not None:
                self._stray_strobe(cycle, strobe, phase)
        elif strobe is not None:
            self._lock(cycle, strobe)

        if self.window_start is not None and cycle == self.window_start + k.GROUP_CYCLES["pack"]:
            self.window_start = None
            self.sticky |= 1 << k.STATUS_DONE
            self._log_status(cycle)

        if write is not None:
            states = [self.active[c] for c in range(max(write.cycle, 0), cycle + 1)]
            if None in states:
                raise ModelError(write, "I2C byte begins before the first reset")
            if not all(states):
                # The reset idled the target between the byte's last bit and its presentation.
                self.notes.append(f"I2C byte of cycle {write.cycle} meets a reset before cycle {cycle}, dropped")
                write = None
        if write is not None:
            if self.pending:
                raise ModelError(write, "second register write while one is still held")
            self.pending.append(write)
        self._writes(cycle)

        self.phase = (self.phase + 1) % k.SLOT_CYCLES
