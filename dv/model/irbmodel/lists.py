"""Messages: listed (symbol, value) entries plus a floor."""

from dataclasses import dataclass, field


@dataclass
class Msg:
    entries: list = field(default_factory=list)
    floor: int = 0
    bound: int = None

    def bound_value(self):
        """Inside the check node a list's bound, which is its floor unless an ECN set it."""
        return self.floor if self.bound is None else self.bound

    def __len__(self):
        return len(self.entries)

    def symbols(self):
        return [sym for sym, _ in self.entries]

    def values(self):
        return [val for _, val in self.entries]

    def value_of(self, sym):
        for listed, val in self.entries:
            if listed == sym:
                return val
        return self.floor

    def vector(self, q):
        """Full q-entry vector, every unlisted symbol at the floor."""
        full = [self.floor] * q
        for sym, val in self.entries:
            full[sym] = val
        return full


def empty():
    return Msg([], 0)


def normalize(raw_entries, raw_floor, vmax, top=None):
    """Shift so that the largest value (top) lands on vmax, clipping at zero."""
    if top is None:
        top = max(val for _, val in raw_entries) if raw_entries else raw_floor
    shift = vmax - top
    entries = [(sym, max(val + shift, 0)) for sym, val in raw_entries]
    return Msg(entries, max(raw_floor + shift, 0))


def value_order(entries):
    return sorted(entries, key=lambda entry: (-entry[1], entry[0]))


def mean(msg, q):
    total = sum(val for _, val in msg.entries) + (q - len(msg.entries)) * msg.floor
    return total >> (q.bit_length() - 1)
