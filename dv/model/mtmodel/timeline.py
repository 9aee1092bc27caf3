"""Register values over time, with the uncertainty the specification leaves."""

import bisect

from .stimulus import ModelError


class Timeline:
    """Changes of one readable value; each change lands somewhere in [first, last]."""

    def __init__(self, name):
        self.name = name
        self.changes = []

    def set(self, first, last, value):
        self.changes.append((first, last, value))

    def clip(self, cycle):
        """A reset in this cycle settles every change still under way."""
        self.changes = [(first, min(last, cycle - 1), value) for first, last, value in self.changes]

    def _span(self, cycle, margin):
        near = [(first, last) for first, last, _ in self.changes
                if first <= cycle + margin and last >= cycle - margin]
        return ", ".join(f"{first} to {last}" for first, last in near)

    def value_at(self, cycle, margin, record, before=None):
        """The value in cycle, where no change may land within margin; changes from before on are left out."""
        prior = None
        possible = []
        for first, last, value in sorted(self.changes, key=lambda change: change[0]):
            if first > cycle + margin or (before is not None and first >= before):
                break
            if last < cycle - margin and not possible:
                prior = value
            else:
                possible.append(value)
        if prior is None and not possible:
            raise ModelError(record, f"{self.name} read before the first reset")
        values = set(possible) | ({prior} if prior is not None else set())
        if len(values) > 1:
            raise ModelError(
                record,
                f"{self.name} changes too close to this read, in cycles {self._span(cycle, margin)} "
                "(the specification does not fix the cycle of the change)",
            )
        return values.pop()


class Counter:
    """An 8-bit saturating event counter with clear and reset."""

    def __init__(self, name, maximum):
        self.name = name
        self.maximum = maximum
        self.events = []
        self.zeros = []

    def event(self, first, last):
        self.events.append((first, last))

    def clear(self, cycle, exact):
        self.zeros.append((cycle, exact))

    def clip(self, cycle):
        self.events = [(first, min(last, cycle - 1)) for first, last in self.events]

    def _count(self, start, exact, cycle, margin):
        low = 0
        unsure = 0
        for first, last in self.events:
            if exact:
                after_zero = first >= start
                before_zero = last < start
            else:
                after_zero = first > start + margin
                before_zero = last < start - margin
            if before_zero or first > cycle + margin:
                continue
            if after_zero and last < cycle - margin:
                low += 1
            else:
                unsure += 1
        return min(low, self.maximum), min(low + unsure, self.maximum)

    def value_at(self, cycle, margin, record):
        zeros = sorted(
            (zero, exact) for zero, exact in self.zeros if zero <= (cycle if exact else cycle + margin)
        )
        if not zeros:
            raise ModelError(record, f"{self.name} read before the first reset")
        start, exact = zeros[-1]
        low, high = self._count(start, exact, cycle, margin)
        if not exact and start >= cycle - margin:
            # The read may see the counter before this clear, too.
            if len(zeros) > 1:
                earlier = self._count(*zeros[-2], cycle, margin)
                low, high = min(low, *earlier), max(high, *earlier)
        if low != high:
            raise ModelError(
                record,
                f"{self.name} may change within {margin} cycles of this read or of a clear "
                "(the specification does not fix the cycle in which it counts)",
            )
        return low


class FrameCounter:
    """A 16-bit saturating frame counter with its clear and the latched high byte."""

    def __init__(self, name, maximum):
        self.name = name
        self.maximum = maximum
        self.counts = []
        self.zeros = []
        self.resets = []
        self.latches = []

    def count(self, cycle):
        bisect.insort(self.counts, cycle)

    def clear(self, cycle):
        self.zeros.append(cycle)

    def reset(self, cycle):
        self.zeros.append(cycle)
        self.resets.append(cycle)

    def value_at(self, cycle, record):
        """The count as a byte taken in cycle sees it."""
        # A clear or reset in cycle z shows from z + 1 on, and a frame counted in z is lost.
        zeros = [zero for zero in self.zeros if zero < cycle]
        if not zeros:
            raise ModelError(record, f"{self.name} read before the first reset")
        start = max(zeros)
        frames = bisect.bisect_left(self.counts, cycle) - bisect.bisect_right(self.counts, start)
        return min(frames, self.maximum)

    def read_low(self, cycle, record):
        value = self.value_at(cycle, record)
        self.latches.append((cycle, value >> 8))
        return value & 0xFF

    def read_high(self, cycle, record):
        resets = [reset for reset in self.resets if reset < cycle]
        if not resets:
            raise ModelError(record, f"{self.name} read before the first reset")
        latched = [(taken, byte) for taken, byte in self.latches if resets[-1] < taken < cycle]
        return max(latched)[1] if latched else 0
