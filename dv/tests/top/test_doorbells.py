# Doorbell writes refused while a ring keeps 16 unfetched doorbells
import cocotb
import pytest
from cocotbext.axi import AxiResp

import irb_regs as regs
import top_bench
from top_bench import Bench, Job, descriptor

TESTS = ("doorbell_log_full",)

KNOWN = {}

LOG_DEPTH = 16
INVALID_TYPE = 0


def invalid_job(bench, label, queue):
    """A job of TYPE 0, which completes with JOB_TYPE and needs no table."""
    tag = bench.rng.randrange(256)
    job = Job("invalid", label, 0, tag, descriptor("invalid", 0, tag, type=INVALID_TYPE), queue=queue)
    job.expect_error = (regs.const("ERROR_JOB_TYPE"), INVALID_TYPE)
    return job


async def expect_err(bench, mask, what):
    err = await bench.read("ERR")
    if err != mask:
        bench.fail(f"{what}: ERR reads {err:#x}, expected {mask:#x}")
    await bench.write("ERR", err)


async def refused_doorbell(bench, job, tail_name, tail, previous):
    """Rings the doorbell of an entry already written, which must be refused and post nothing."""
    seq = await bench.read("SEQ")
    resp = await bench.axil.write(regs.reg(tail_name), tail.to_bytes(4, "little"))
    if resp.resp != AxiResp.SLVERR:
        bench.fail(f"{job}: doorbell with {LOG_DEPTH} kept answered {resp.resp.name}, expected SLVERR")
    await expect_err(bench, regs.const("ERR_RING_FULL_MASK"), f"{job}: refused doorbell")
    await bench.expect_register("SEQ", seq)
    await bench.expect_register(tail_name, previous)


async def fill_log(bench, queue):
    """Sixteen doorbell writes of one entry each, none fetched, then one more that is refused."""
    jobs = []
    for number in range(LOG_DEPTH):
        job = invalid_job(bench, f"{queue} doorbell {number + 1}", queue)
        await bench.post([job])
        jobs.append(job)

    # Rewriting the current TAIL posts nothing, so it is accepted with the log full
    tail_name = "URG_TAIL" if queue == "urgent" else "BULK_TAIL"
    tail = bench.urg_tail if queue == "urgent" else bench.bulk_tail
    seq = await bench.read("SEQ")
    await bench.write(tail_name, tail)
    await bench.expect_register("SEQ", seq)

    extra = invalid_job(bench, f"{queue} doorbell past the log", queue)
    bench.place(extra)
    await refused_doorbell(bench, extra, tail_name, bench.urg_tail if queue == "urgent" else bench.bulk_tail, tail)
    return jobs, extra


@cocotb.test()
async def doorbell_log_full(dut):
    bench = Bench(dut, 1301)
    await bench.start()
    await bench.configure(bulk_log2=6, cpl_log2=7, enable=False, urgent_log2=6)

    # The bulk ring's log fills, and the urgent ring still takes its own sixteen
    bulk, bulk_extra = await fill_log(bench, "bulk")
    await bench.write("BULK_LOAD", 1, refused=True)
    await expect_err(bench, regs.const("ERR_RING_FULL_MASK"), "BULK_LOAD with the bulk log full")
    await bench.expect_register("BULK_TAIL", LOG_DEPTH)
    urgent, urgent_extra = await fill_log(bench, "urgent")
    await bench.expect_register("SEQ", 2 * LOG_DEPTH)
    status = await bench.read("STATUS")
    if regs.get("STATUS_LOADS", status):
        bench.fail(f"STATUS {status:#x} shows a load after a refused BULK_LOAD")

    # Fetching frees the logs, and the refused doorbells are written again
    await bench.write("CTRL", 1)
    await bench.collect(2 * LOG_DEPTH)
    retries = (("BULK_TAIL", bench.bulk_tail, bulk_extra), ("URG_TAIL", bench.urg_tail, urgent_extra))
    for tail_name, tail, job in retries:
        await bench.write(tail_name, tail)
        bench.seq = (bench.seq + 1) & 0xFFFF
        job.seq = bench.seq
    await bench.collect()
    await bench.expect_register("SEQ", 2 * LOG_DEPTH + 2)
    await bench.expect_register("BULK_HEAD", LOG_DEPTH + 1)
    await bench.expect_register("URG_HEAD", LOG_DEPTH + 1)

    jobs = bulk + [bulk_extra] + urgent + [urgent_extra]
    for job in jobs:
        bench.check_job(job)
    await bench.expect_register("JOB_ERR_COUNT", len(jobs))
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_doorbells(build, test):
    top_bench.run_top(build, "test_doorbells", test)
