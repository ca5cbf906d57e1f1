# Urgent ring driver, table variants and model traces for the corner and row-weight tests
import dataclasses
import sys
from collections import deque

import numpy as np

import irb_regs as regs
import top_bench
from irbmodel.codes import Row, table_image
from irbmodel.decoder import decode
from irbmodel.encoder import encode
from irbmodel.gf import mul_table
from irbmodel.params import MBITS
from irbmodel.ratematch import derate, rate_match, sym_samples
from top_bench import Bench

# The bubble walk replay lives beside the ECN unit test
sys.path.append(str(top_bench.ROOT / "dv" / "tests" / "unit"))
import ecn_rounds  # noqa: E402,F401

URG_BASE = 0x0003_0000
URGENT_CLIENT = 4


class CornerBench(Bench):
    """The top-level bench with the urgent ring and records of both rings."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.urgent = deque()
        self.urg_size = 0
        self.urg_tail = 0

    async def reset(self, cycles=5, before_release=None):
        await super().reset(cycles, before_release)
        self.urgent = deque()
        self.urg_size = 0
        self.urg_tail = 0

    async def configure_urgent(self, log2=4):
        await self.write("URG_BASE", URG_BASE)
        await self.write("URG_SIZE", log2)
        self.urg_size = 1 << log2
        self.urg_tail = 0
        self.clients.append((URG_BASE, URG_BASE + 64 * self.urg_size, URGENT_CLIENT))

    def make_urgent(self, job):
        """Moves a memory-sourced decode job's sample buffer to the urgent read client."""
        src = job.words[4]
        self.clients = [(low, high, URGENT_CLIENT if low == src else client) for low, high, client in self.clients]
        job.urgent = True
        return job

    async def post_urgent(self, jobs):
        for job in jobs:
            index = self.urg_tail
            self.mem.write(URG_BASE + 64 * index, b"".join(w.to_bytes(4, "little") for w in job.words))
            job.index = index
            self.urg_tail = (index + 1) % self.urg_size
            assert len(self.urgent) < self.urg_size - 1, "urgent ring over-committed by the test"
            self.urgent.append(job)
        await self.write("URG_TAIL", self.urg_tail)
        self.seq = (self.seq + 1) & 0xFFFF
        for job in jobs:
            job.seq = self.seq

    async def collect(self, count=None, limit=200_000):
        count = len(self.inflight) + len(self.urgent) if count is None else count
        return await super().collect(count, limit)

    def retire(self, record):
        if record.queue != regs.const("QUEUE_URGENT"):
            super().retire(record)
            return
        if not self.urgent:
            self.fail(f"urgent record with no urgent job outstanding: {record}")
            return
        job = self.urgent.popleft()
        job.record = record
        self.done.append(job)
        self.log.info("%s: %s", job.label, record)
        if record.index != job.index:
            self.fail(f"{job}: urgent record out of ring order, index {record.index}, expected {job.index}")


# Table variants

def variant(table, name, **changes):
    """A committed table with some parameters changed, and its image."""
    changed = dataclasses.replace(table, name=name, **changes)
    return changed, table_image(changed)


# Model traces

def job_samples(bench, job):
    """The signed samples that the job's descriptor points at."""
    E = regs.get("DESC_E", job.words[2])
    data = bench.mem.read(job.words[4], E * MBITS[job.table.q])
    return [b - 256 if b > 127 else b for b in data]


def job_params(job):
    words = job.words
    return (regs.get("DESC_S", words[1]), regs.get("DESC_PN", words[1]), regs.get("DESC_RV", words[0]),
            regs.get("DESC_E", words[2]), regs.get("DESC_MAX_ITER", words[0]))


def trace_job(bench, job, visit):
    """Runs the model on the job's own samples, calling visit at every row write-back."""
    S, Pn, rv, E, max_iter = job_params(job)
    symbols = sym_samples(*derate(job.table, job_samples(bench, job), S, Pn, rv, E))
    result = decode(job.table, symbols, max_iter, trace=visit)
    return result, symbols


# Jobs with samples the test makes itself

def sample_job(bench, label, table, slot, samples, max_iter, S=0, Pn=0, rv=0, E=None):
    """A decode job to memory on the given signed samples, with the model's result."""
    m = MBITS[table.q]
    E = len(samples) // m if E is None else E
    src = bench.alloc(E * m, client=2)
    bench.mem.write(src, top_bench.signed_bytes(samples))
    out_len = -(-(table.k - S) * m // 8)
    dst = bench.alloc(out_len, output=True)
    tag = bench.rng.randrange(256)
    words = top_bench.descriptor("decode", slot, tag, max_iter=max_iter, rv=rv, S=S, Pn=Pn, E=E, src=src,
                                 src_len=E * m, dst=dst)
    job = top_bench.Job("decode", label, slot, tag, words, table=table)
    job.model, job.rows = top_bench.model_decode(table, samples, S, Pn, rv, E, max_iter)
    job.out_bytes = top_bench.pack_symbols(job.model.decisions[:table.k - S], m)
    job.dst = (dst, out_len)
    job.guards = bench.guards(dst, out_len)
    return job


def unsatisfiable_rows(table):
    """The table's rows with the first coefficient of the first row in the order changed, so that no codeword of
    the table satisfies that row and a decode of a clean frame never converges."""
    first = table.rows[0]
    h = first.h[0] % (table.q - 1) + 1
    hinv = mul_table(table.q)[h].index(1)
    changed = Row(first.row, first.cols, (h,) + first.h[1:], (hinv,) + first.hinv[1:])
    return (changed,) + table.rows[1:]


def strong_samples(table, rng, magnitude, noise=4):
    """A codeword of the table with every sample near +-magnitude."""
    info = [int(x) for x in rng.integers(0, table.q, table.k)]
    bits = np.array(rate_match(table, encode(table, info), 0, 0, 0, table.n))
    values = (2 * bits - 1) * magnitude + rng.normal(0, noise, len(bits))
    return [int(v) for v in np.clip(np.round(values), -128, 127)]
