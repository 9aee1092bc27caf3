"""Small stimulus builder for the model tests."""

from types import SimpleNamespace

import mtmodel

# "reset 0 4": rst_n high from cycle 4, so cycle 6 is the first cycle after reset
RESET_LINE = "reset 0 4"
FIRST_CYCLE = 6
MASK = 0xFFFFFFFF


def header(tag, codes=(0, 0, 0, 0)):
    word = (1 << 31) | ((tag & 7) << 28)
    for position, code in enumerate(codes):
        word |= code << (21 - 7 * position)
    return word


def deserialize(aligned, offset):
    """Deserializer words whose word at this offset is aligned[n] for strobe n."""
    words = []
    for n, word in enumerate(aligned):
        following = aligned[n + 1] if n + 1 < len(aligned) else 0
        low = following >> (32 - offset) if offset else 0
        words.append(((word << offset) & MASK) | low)
    return words


class Bench:
    def __init__(self, max_links=13, reset=RESET_LINE):
        self.lines = [f"param MAX_LINKS {max_links}", reset]

    def strobe(self, cycle, words=(0,) * 12, fcmd=0):
        self.lines.append(f"strobe {cycle} {fcmd:02x} " + " ".join(f"{w:08x}" for w in words))

    def write(self, applied, address, data):
        """One byte, timed so that it reaches the register bank in cycle applied."""
        self.lines.append(f"i2c_write {applied - 6} 0x{address:04x} 0x{data:02x}")

    def read(self, taken, address):
        self.lines.append(f"i2c_read {taken - 6} 0x{address:04x}")

    def line(self, text):
        self.lines.append(text)

    def run(self, end):
        self.lines.append(f"end {end}")
        ordered = sorted(self.lines, key=_record_cycle)
        output = mtmodel.run_lines(ordered)
        frames = {}
        reads = {}
        for line in output:
            words = line.split()
            if words[0] == "frame":
                frames[int(words[1])] = [int(w, 16) for w in words[2:]]
            elif words[0] == "read":
                reads[int(words[1]) + 6] = int(words[3], 16)
        return SimpleNamespace(frames=frames, reads=reads, lines=output)


def _record_cycle(line):
    words = line.split()
    if words[0] == "param":
        return -1
    return int(words[1])


def field(words, start, width):
    frame = 0
    for link, word in enumerate(words):
        frame |= word << (32 * link)
    return (frame >> start) & ((1 << width) - 1)


def crossing(words):
    return field(words, 8, 12)


def flags(words):
    return field(words, 23, 4)


LINK_ERROR = 1
ZERO_SUM = 2
STROBE_ERROR = 8


# Lock strobe in cycle 6 (front-end crossing 3563, tag 3); token n starts in 19 + 13n
LOCK_CYCLE = FIRST_CYCLE
CODE = 0x10  # charge value 16 on every cell


def token_cycle(n):
    return LOCK_CYCLE + 13 * (n + 1)


def frame_cycle(n):
    return token_cycle(n) + 64


def front_words(front, code=CODE):
    return (header(front % 3564, (code,) * 4),) * 12


def steady(bench, first, last, skip=(), commands=None):
    """Clean strobes of front-end crossings first..last on their own tokens' cycles."""
    for n in range(first, last + 1):
        if n in skip:
            continue
        if n < 0:
            bench.strobe(LOCK_CYCLE, front_words(3563))
        else:
            bench.strobe(token_cycle(n), front_words(n), (commands or {}).get(n, 0))


# Traffic and configuration a slot at a time


def slot(n, at=5):
    return token_cycle(n) + at


def link_words(front, codes, dead=()):
    return tuple(0 if j in dead else header(front % 3564, codes[4 * j:4 * j + 4]) for j in range(12))


def traffic(bench, last, codes, dead=(), commands=None):
    bench.strobe(LOCK_CYCLE, link_words(3563, codes, dead))
    for n in range(last + 1):
        bench.strobe(token_cycle(n), link_words(n, codes, dead), (commands or {}).get(n, 0))


def program(bench, first, writes, target=None):
    """One write a slot from token first on, then the commit to crossing target."""
    if target is not None:
        writes = list(writes) + [(0x0011, target & 0xFF), (0x0012, target >> 8), (0x0010, 0x01)]
    for number, (address, value) in enumerate(writes):
        bench.write(slot(first + number), address, value)
    return first + len(writes)


def mode(words):
    return field(words, 20, 3)


def payload(words, width=80):
    return field(words, 35, width)


def codes_with(base=0x10, **cells):
    codes = [base] * 48
    for name, code in cells.items():
        codes[int(name[1:])] = code
    return codes
