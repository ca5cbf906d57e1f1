"""HARQ process records: one 64-bit (GF(64)) or 128-bit (GF(256)) word per symbol."""

from .params import MBITS, SUM_BITS

SUM_MASK = (1 << SUM_BITS) - 1


def record_bits(q):
    return 64 if q == 64 else 128


def count_shift(q):
    return 60 if q == 64 else 80


def pack_record(q, sums, count):
    word = 0
    for i in range(MBITS[q]):
        word |= (int(sums[i]) & SUM_MASK) << (SUM_BITS * i)
    return word | (int(count) & 0xF) << count_shift(q)


def unpack_record(q, word):
    sums = []
    for i in range(MBITS[q]):
        raw = (word >> (SUM_BITS * i)) & SUM_MASK
        sums.append(raw - (1 << SUM_BITS) if raw >> (SUM_BITS - 1) else raw)
    return sums, (word >> count_shift(q)) & 0xF


def pack_process(q, sums, counts):
    return [pack_record(q, s, c) for s, c in zip(sums, counts)]


def unpack_process(q, words):
    records = [unpack_record(q, word) for word in words]
    return [sums for sums, _ in records], [count for _, count in records]


def process_bytes(q, words):
    """Little-endian memory image of a process."""
    size = record_bits(q) // 8
    return b"".join(word.to_bytes(size, "little") for word in words)


def process_words(q, image):
    size = record_bits(q) // 8
    return [int.from_bytes(image[i:i + size], "little") for i in range(0, len(image), size)]
