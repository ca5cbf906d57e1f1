"""HARQ process records: one 64-bit (GF(64)) or 128-bit (GF(256)) word per symbol."""

from .params import MBITS, MOD_BPSK, QSUM_BITS, SUM_BITS, dims

SUM_MASK = (1 << SUM_BITS) - 1


def record_bits(q):
    return 64 if q == 64 else 128


def count_shift(q):
    return 60 if q == 64 else 80


def sum_layout(q, mod):
    """(number of sums, bits per sum) of a record: m sums of 10 bits for BPSK, D sums of 12 bits for QAM."""
    if mod == MOD_BPSK:
        return MBITS[q], SUM_BITS
    return dims(q, mod), QSUM_BITS


def pack_record(q, sums, count, mod=MOD_BPSK):
    width = sum_layout(q, mod)[1]
    word = 0
    for i in range(sum_layout(q, mod)[0]):
        word |= (int(sums[i]) & ((1 << width) - 1)) << (width * i)
    return word | (int(count) & 0xF) << count_shift(q)


def unpack_record(q, word, mod=MOD_BPSK):
    count, width = sum_layout(q, mod)
    sums = []
    for i in range(count):
        raw = (word >> (width * i)) & ((1 << width) - 1)
        sums.append(raw - (1 << width) if raw >> (width - 1) else raw)
    return sums, (word >> count_shift(q)) & 0xF


def pack_process(q, sums, counts, mod=MOD_BPSK):
    return [pack_record(q, s, c, mod) for s, c in zip(sums, counts)]


def unpack_process(q, words, mod=MOD_BPSK):
    records = [unpack_record(q, word, mod) for word in words]
    return [sums for sums, _ in records], [count for _, count in records]


class ModulationStates:
    """The on-chip modulation state of every HARQ process, None while unknown."""

    def __init__(self, processes=16):
        self.state = [None] * processes

    def base_written(self, proc):
        self.state[proc] = None

    def write_back(self, proc, mod, ok=True):
        """A write-back that completed (ok) or failed with WRITE DETAIL 2."""
        self.state[proc] = mod if ok else None

    def conflicts(self, proc, mod):
        """HARQ_COMBINE with mod fails with FIELD DETAIL 9."""
        return self.state[proc] is not None and self.state[proc] != mod


def process_bytes(q, words):
    """Little-endian memory image of a process."""
    size = record_bits(q) // 8
    return b"".join(word.to_bytes(size, "little") for word in words)


def process_words(q, image):
    size = record_bits(q) // 8
    return [int.from_bytes(image[i:i + size], "little") for i in range(0, len(image), size)]
