"""Stimulus file reader."""

import re
from dataclasses import dataclass, field

from .constants import CELLS, I2C_DELAY, IN_LINKS, PARAMETERS, REPORT_REGIONS, REPORT_TIME


class ModelError(Exception):
    """The stimulus is malformed, or its outcome is left open by the specification."""

    def __init__(self, record, reason):
        self.record = record
        self.reason = reason
        where = f"line {record.line}: '{record.text}': " if record is not None else ""
        super().__init__(where + reason)


@dataclass
class Record:
    line: int
    text: str
    kind: str
    cycle: int
    values: tuple = ()


@dataclass
class Stimulus:
    parameters: dict
    resets: list = field(default_factory=list)
    strobes: dict = field(default_factory=dict)
    writes: dict = field(default_factory=dict)
    reads: list = field(default_factory=list)
    upsets: dict = field(default_factory=dict)
    # Map bits flipped in a queued record, by the cycle of its token's start
    map_flips: dict = field(default_factory=dict)
    map_flip_records: dict = field(default_factory=dict)
    map_flips_taken: set = field(default_factory=set)
    end: Record = None

    @property
    def max_links(self):
        return self.parameters["MAX_LINKS"]


_DECIMAL = re.compile(r"0|[1-9][0-9]*")
_HEX = re.compile(r"(0[xX])?[0-9a-fA-F]+")


def _decimal(record, text, what):
    # Refuse leading zeros so that a hex number written without 0x cannot pass as decimal.
    if text.lower().startswith("0x") and _HEX.fullmatch(text):
        return int(text, 16)
    if not _DECIMAL.fullmatch(text):
        raise ModelError(record, f"{what} '{text}' is not a decimal number (use 0x for hex)")
    return int(text)


def _hex(record, text, what, bits):
    if not _HEX.fullmatch(text):
        raise ModelError(record, f"{what} '{text}' is not a hex number")
    value = int(text, 16)
    if value >> bits:
        raise ModelError(record, f"{what} '{text}' is wider than {bits} bits")
    return value


def _arity(record, words, count):
    if len(words) != count:
        raise ModelError(record, f"'{record.kind}' takes {count - 1} values, not {len(words) - 1}")


def parse(lines):
    parameters = {name: default for name, (default, _, _) in PARAMETERS.items()}
    stimulus = Stimulus(parameters)
    last_cycle = -1
    for number, raw in enumerate(lines, start=1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        words = text.split()
        record = Record(number, text, words[0], -1)
        if stimulus.end is not None:
            raise ModelError(record, "record after 'end'")

        if record.kind == "param":
            _arity(record, words, 3)
            name = words[1]
            if name not in PARAMETERS:
                raise ModelError(record, f"unknown parameter {name}")
            value = _decimal(record, words[2], name)
            _, low, high = PARAMETERS[name]
            if not low <= value <= high:
                raise ModelError(record, f"{name} {value} is outside {low} to {high}")
            if last_cycle >= 0:
                raise ModelError(record, "parameters must come before the first timed record")
            parameters[name] = value
            continue

        if record.kind == "reset":
            _arity(record, words, 3)
            first = _decimal(record, words[1], "C0")
            after = _decimal(record, words[2], "C1")
            if after <= first:
                raise ModelError(record, "reset needs C1 > C0")
            record.cycle = first
            record.values = (first, after)
            stimulus.resets.append(record)
        elif record.kind == "strobe":
            _arity(record, words, 3 + IN_LINKS)
            record.cycle = _decimal(record, words[1], "cycle")
            fcmd = _hex(record, words[2], "FCMD", 8)
            data = tuple(_hex(record, word, f"W{j}", 32) for j, word in enumerate(words[3:]))
            record.values = (fcmd, data)
            if record.cycle in stimulus.strobes:
                raise ModelError(record, "two strobes in one cycle")
            stimulus.strobes[record.cycle] = record
        elif record.kind == "i2c_write":
            _arity(record, words, 4)
            record.cycle = _decimal(record, words[1], "cycle")
            address = _decimal(record, words[2], "ADDR")
            data = _decimal(record, words[3], "DATA")
            if address > 0xFFFF or data > 0xFF:
                raise ModelError(record, "ADDR or DATA out of range")
            record.values = (address, data)
            present = record.cycle + I2C_DELAY
            if present in stimulus.writes:
                raise ModelError(record, "two I2C bytes presented in one cycle")
            stimulus.writes[present] = record
        elif record.kind == "i2c_read":
            _arity(record, words, 3)
            record.cycle = _decimal(record, words[1], "cycle")
            address = _decimal(record, words[2], "ADDR")
            if address > 0xFFFF:
                raise ModelError(record, "ADDR out of range")
            record.values = (address, words[2])
            stimulus.reads.append(record)
        elif record.kind == "upset":
            if len(words) != 4:
                _arity(record, words, 3)
            record.cycle = _decimal(record, words[1], "cycle")
            region = _decimal(record, words[2], "R")
            if region >= REPORT_REGIONS:
                raise ModelError(record, f"region {region} is outside 0 to {REPORT_REGIONS - 1}")
            chain = len(words) == 4
            if chain and (words[3] != "chain" or region != REPORT_TIME):
                raise ModelError(record, "only 'upset C 1 chain' takes a fourth word")
            record.values = (region, chain)
            stimulus.upsets.setdefault(record.cycle, []).append(record)
        elif record.kind == "record_map":
            _arity(record, words, 3)
            record.cycle = _decimal(record, words[1], "cycle")
            cell = _decimal(record, words[2], "BIT")
            if cell >= CELLS:
                raise ModelError(record, f"map bit {cell} is outside 0 to {CELLS - 1}")
            flips = stimulus.map_flips.setdefault(record.cycle, [])
            if cell in flips:
                raise ModelError(record, f"map bit {cell} flipped twice")
            flips.append(cell)
            stimulus.map_flip_records.setdefault(record.cycle, record)
        elif record.kind == "end":
            _arity(record, words, 2)
            record.cycle = _decimal(record, words[1], "cycle")
            stimulus.end = record
        else:
            raise ModelError(record, f"unknown record '{record.kind}'")

        if record.cycle < last_cycle:
            raise ModelError(record, "records are not in cycle order")
        last_cycle = record.cycle

    if stimulus.end is None:
        raise ModelError(None, "stimulus has no 'end' record")
    return stimulus
