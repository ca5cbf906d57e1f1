# Encode jobs: rate-matched bits against the model, codewords checked with galois
import cocotb
import numpy as np
import pytest

import irb_image
import top_bench
from irbmodel.params import MBITS
from top_bench import Bench, load_codes, unpack_symbols

TESTS = ("rate_matching",)


def buffer_columns(n, k, m, S, Pn):
    return list(range(k - S)) + list(range(k, n - Pn))


def recover(job):
    """Codeword symbols from the written bits, None where no transmission carried them."""
    table = job.table
    S, Pn, rv, E = job.params
    columns = buffer_columns(table.n, table.k, table.m, S, Pn)
    start = rv * len(columns) // 4
    symbols = unpack_symbols(job.out_bytes_seen, E, MBITS[table.q])
    codeword = [None] * table.n
    for col in range(table.k - S, table.k):
        codeword[col] = 0
    clashes = 0
    for t, sym in enumerate(symbols):
        col = columns[(start + t) % len(columns)]
        if codeword[col] is not None and codeword[col] != sym:
            clashes += 1
        codeword[col] = sym
    return codeword, clashes


def galois_check(words, codeword):
    """H v^T = 0, and the parity from a solve of H_p p = H_i i equals the written parity."""
    H = irb_image.parity_matrix(words)
    field = type(H)
    m, n = H.shape
    k = n - m
    v = field(codeword)
    problems = []
    weight = int(np.count_nonzero(H @ v))
    if weight:
        problems.append(f"H v^T has {weight} nonzero rows")
    parity = np.linalg.solve(H[:, k:], H[:, :k] @ v[:k])
    if not np.array_equal(parity, v[k:]):
        wrong = int(np.count_nonzero(parity != v[k:]))
        problems.append(f"{wrong} parity symbols differ from the field-matrix solve")
    return problems


def make_check(words, reference=None):
    """A record check on the written bits; `reference` is the job whose full codeword covers this one."""

    def check(bench, job):
        addr, length = job.dst
        job.out_bytes_seen = bench.mem.read(addr, length)
        codeword, clashes = recover(job)
        bench.expect(job, clashes == 0, f"{clashes} repeated symbols differ from their first transmission")
        wrong = sum(1 for c, i in zip(codeword, job.info) if c is not None and c != i)
        bench.expect(job, wrong == 0, f"{wrong} systematic symbols differ from the information symbols")
        if None not in codeword:
            job.codeword = codeword
            for problem in galois_check(words, codeword):
                bench.fail(f"{job}: {problem}")
        elif reference is not None:
            full = getattr(reference, "codeword", None)
            if bench.expect(job, full is not None, f"reference job {reference} gave no checked codeword"):
                wrong = sum(1 for c, f in zip(codeword, full) if c is not None and c != f)
                bench.expect(job, wrong == 0, f"{wrong} symbols differ from the reference codeword")
        else:
            bench.fail(f"{job}: not every symbol transmitted and no reference job")

    return check


@cocotb.test()
async def rate_matching(dut):
    bench = Bench(dut, 201)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)
    plan = top_bench.cases("top_jobs.json")["encode"]
    jobs = []
    for shape, (table, slot) in slots.items():
        words = irb_image.read_hex(table.name)
        for n, case in enumerate(plan[shape]):
            S, Pn, rv = case["S"], case["Pn"], case["rv"]
            label = f"{table.name} encode {n} S {S} Pn {Pn} rv {rv} E {case['E']}"
            job = bench.encode_job(label, table, slot, S=S, Pn=Pn, rv=rv, E=case["E"])
            ncb = table.k - S + table.m - Pn
            reference = None
            if Pn or job.params[3] < ncb:
                reference = bench.encode_job(f"{label}, reference with E = buffer", table, slot, S=S,
                                             info=job.info, E=table.k - S + table.m)
                reference.checks.append(make_check(words))
                jobs.append(reference)
            job.checks.append(make_check(words, reference))
            jobs.append(job)
    await bench.run_jobs(jobs, batch=6)
    bench.finish()


@pytest.mark.parametrize("test", TESTS)
@pytest.mark.parametrize("build", top_bench.BUILDS)
def test_encode(build, test):
    top_bench.run_top(build, "test_encode", test)
