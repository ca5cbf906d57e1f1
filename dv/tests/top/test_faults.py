# AXI error responses per client, a full completion ring, and reset in mid-traffic
import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiResp

import irb_image
import irb_regs as regs
import top_bench
from top_bench import BEAT, CPL_BASE, Bench, load_codes

TESTS = ("read_errors", "write_errors", "completion_write_error", "full_completion_ring", "reset_mid_traffic")

READ = regs.const("ERROR_READ")
WRITE = regs.const("ERROR_WRITE")


def first_code(slots):
    return next(iter(slots.values()))


def read_bursts_in(bench, regions):
    """Read bursts that touched an error region, as the memory answered them."""
    count = 0
    for _, _, addr, beats in bench.monitor.ar_log:
        if any(addr < region.end and region.start < addr + BEAT * beats for region in regions):
            count += 1
    return count



@cocotb.test()
async def read_errors(dut):
    bench = Bench(dut, 401)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)
    table, slot = first_code(slots)
    faults = bench.mem.faults
    regions = []
    jobs = []
    responses = [AxiResp.SLVERR, AxiResp.DECERR]

    def good(label):
        jobs.append(bench.encode_job(label, table, slot))

    # Descriptor fetch: the error beats cover exactly one entry
    for n, resp in enumerate(responses):
        job = bench.encode_job(f"descriptor read {resp.name}", table, slot)
        job.expect_error = (READ, regs.const("READ_DESCRIPTOR"))
        job.dst = None
        job.fault = (resp, "descriptor")
        jobs.append(job)
        good(f"encode after descriptor {resp.name}")

    # Image, samples and information symbols, one beat in the middle of each buffer
    for n, resp in enumerate(responses):
        load = bench.load_job(f"image read {resp.name}", 3, irb_image.read_hex(table.name),
                              expect_error=(READ, regs.const("READ_IMAGE")))
        regions.append(faults.add(load.words[4] + 512, 1, resp, writes=False))
        jobs.append(load)
        after = bench.encode_job(f"encode on slot 3 after image {resp.name}", table, 3)
        after.expect_error = (regs.const("ERROR_SLOT_INVALID"), 3)
        jobs.append(after)

        decode = bench.decode_job(f"sample read {resp.name}", table, slot, 4.0, 10, to_stream=bool(n))
        decode.expect_error = (READ, regs.const("READ_SAMPLES"))
        regions.append(faults.add(decode.words[4] + decode.words[5] // 2, 1, resp, writes=False))
        jobs.append(decode)
        good(f"encode after samples {resp.name}")

        encode = bench.encode_job(f"information read {resp.name}", table, slot)
        encode.expect_error = (READ, regs.const("READ_INFORMATION"))
        regions.append(faults.add(encode.words[4] + encode.words[5] - 1, 1, resp, writes=False))
        jobs.append(encode)
        good(f"encode after information {resp.name}")

    # One doorbell posts them all, so each job's ring entry is known now
    for n, job in enumerate(jobs):
        if getattr(job, "fault", None):
            entry = bench.ring_entry((bench.bulk_tail + n) % bench.bulk_size)
            regions.append(faults.add(entry, 64, job.fault[0], writes=False))
    await bench.run_jobs(jobs, batch=len(jobs))

    # Failed jobs leave their outputs alone
    for job in jobs:
        if job.expect_error[0] == READ and job.dst is not None:
            addr, length = job.dst
            unchanged = all(bench.mem.read(low, len(data)) == data for low, data in job.guards.items())
            bench.expect(job, unchanged, "bytes around the output written")
    errors = sum(1 for job in jobs if job.expect_error != (0, 0))
    await bench.expect_register("JOB_ERR_COUNT", errors)
    await bench.expect_register("RD_ERR_COUNT", read_bursts_in(bench, regions))
    await bench.write("RD_ERR_COUNT", 0)
    await bench.expect_register("RD_ERR_COUNT", 0)
    await bench.expect_register("WR_ERR_COUNT", 0)
    bench.finish()


@cocotb.test()
async def write_errors(dut):
    bench = Bench(dut, 402)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)
    table, slot = first_code(slots)
    faults = bench.mem.faults
    jobs = []
    for n, resp in enumerate([AxiResp.SLVERR, AxiResp.DECERR]):
        decode = bench.decode_job(f"decode output {resp.name}", table, slot, 5.0, 10)
        decode.expect_error = (WRITE, regs.const("WRITE_OUTPUT"))
        faults.add(decode.dst[0], 1, resp, reads=False)
        jobs.append(decode)
        jobs.append(bench.decode_job(f"decode after output {resp.name}", table, slot, 5.0, 10, to_stream=True))

        encode = bench.encode_job(f"encode output {resp.name}", table, slot)
        encode.expect_error = (WRITE, regs.const("WRITE_OUTPUT"))
        faults.add(encode.dst[0] + encode.dst[1] - 1, 1, resp, reads=False)
        jobs.append(encode)
        jobs.append(bench.encode_job(f"encode after output {resp.name}", table, slot))
    await bench.run_jobs(jobs, batch=len(jobs))

    # A write error may leave part of the output, but never bytes outside it
    for job in jobs:
        if job.expect_error[0] == WRITE:
            unchanged = all(bench.mem.read(low, len(data)) == data for low, data in job.guards.items())
            bench.expect(job, unchanged, "bytes around the output written")
    await bench.expect_register("JOB_ERR_COUNT", 4)
    await bench.expect_register("WR_ERR_COUNT", bench.monitor.error_responses())
    await bench.expect_register("RD_ERR_COUNT", 0)
    bench.finish()


@cocotb.test()
async def completion_write_error(dut):
    bench = Bench(dut, 403)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)
    table, slot = first_code(slots)
    head = bench.cpl_head

    # The next record slot answers SLVERR
    region = bench.mem.faults.add(CPL_BASE + 32 * head, 32, AxiResp.SLVERR, reads=False)
    first = bench.encode_job("encode whose record fails", table, slot)
    await bench.post([first])
    if not await bench.wait_irq(20_000):
        bench.fail("o_irq stayed low after the record write failed")
    status = await bench.read("STATUS")
    err = await bench.read("ERR")
    if not regs.get("STATUS_FATAL", status) or not regs.get("ERR_CPL_WRITE", err):
        bench.fail(f"STATUS {status:#x} and ERR {err:#x} after a failed record write")
    await bench.expect_register("CPL_TAIL", head)

    # Nothing is fetched or written from now on
    fetched = await bench.read("BULK_HEAD")
    bursts = bench.monitor.write_bursts
    later = bench.encode_job("encode after the fatal error", table, slot)
    await bench.post([later])
    await bench.cycles(5000)
    await bench.expect_register("BULK_HEAD", fetched)
    await bench.expect_register("CPL_TAIL", head)
    if bench.monitor.write_bursts != bursts:
        bench.fail(f"{bench.monitor.write_bursts - bursts} write bursts after the fatal error")
    if not int(dut.o_irq.value):
        bench.fail("o_irq fell while STATUS.FATAL is set")
    await bench.write("ERR", 0xFFFFFFFF)
    if not regs.get("STATUS_FATAL", await bench.read("STATUS")):
        bench.fail("STATUS.FATAL cleared without a reset")

    # Only a reset clears it
    bench.mem.faults.remove(region)
    await bench.reset()
    await bench.expect_register("STATUS", 0)
    await bench.expect_register("ERR", 0)
    await bench.configure()
    await load_codes(bench)
    await bench.run_jobs([bench.encode_job("encode after reset", table, slot)])
    bench.finish()


@cocotb.test()
async def full_completion_ring(dut):
    bench = Bench(dut, 404)
    await bench.start()
    await bench.configure(cpl_log2=2)
    slots = await load_codes(bench)
    table, slot = first_code(slots)
    size = bench.cpl_size
    jobs = [bench.encode_job(f"encode {n} into a small ring", table, slot, E=40) for n in range(2 * size)]
    first_record = len(bench.monitor.aw_log)
    await bench.post(jobs)

    # The ring fills up to one free entry and the rest wait
    for _ in range(100):
        status = await bench.read("STATUS")
        if regs.get("STATUS_CPL_FULL", status):
            break
        await bench.cycles(200)
    else:
        bench.fail("STATUS.CPL_FULL never set")
    await bench.cycles(3000)
    tail = await bench.read("CPL_TAIL")
    if (tail + 1) % size != bench.cpl_head:
        bench.fail(f"CPL_TAIL {tail} with CPL_HEAD {bench.cpl_head} on a ring of {size}")
    await bench.expect_register("IRQ_COUNT", size - 1)
    ring_writes = [a for _, a, _ in bench.monitor.aw_log[first_record:] if CPL_BASE <= a < CPL_BASE + 32 * size]
    if len(ring_writes) != size - 1:
        bench.fail(f"{len(ring_writes)} record writes into a full ring of {size}")

    # Freeing one entry at a time lets every record out, in order
    for _ in range(200):
        if not bench.inflight:
            break
        records = await bench.read_records()
        for record in records:
            bench.retire(record)
        if not records:
            await bench.cycles(500)
    if bench.inflight:
        bench.fail(f"{len(bench.inflight)} records never left the full ring")
    bench.settle_outputs(jobs)
    for job in jobs:
        bench.check_job(job)
    bench.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    bench = Bench(dut, 405)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)
    table, slot = first_code(slots)

    # A stream packet is offered throughout, with no stream job to take it
    from cocotbext.axi import AxiStreamFrame
    await bench.source.send(AxiStreamFrame(bytes(range(48)), tid=7))

    jobs = [bench.decode_job(f"decode {n} cut by reset", table, slot, 3.0, 10, to_stream=bool(n % 2))
            for n in range(3)]
    jobs += [bench.encode_job(f"encode {n} cut by reset", table, slot) for n in range(3)]
    await bench.post(jobs)
    writes = bench.monitor.write_bursts
    for _ in range(40_000):
        if bench.monitor.write_bursts >= writes + 3:
            break
        await FallingEdge(dut.i_clk)
    await bench.cycles(bench.rng.randrange(1, 200))
    busy = regs.get("STATUS_BUSY", await bench.read("STATUS"))
    if not busy:
        bench.fail("STATUS.BUSY is 0 when the reset comes, so no traffic was cut")

    # A read and a doorbell write held across the end of reset
    def hold_access():
        dut.s_axil_araddr.value = regs.reg("CPL_SIZE")
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        dut.s_axil_awaddr.value = regs.reg("BULK_TAIL")
        dut.s_axil_awprot.value = 0
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = 1
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_wvalid.value = 1

    await bench.reset(cycles=3, before_release=hold_access)
    await ReadOnly()
    accepted = {name: int(getattr(dut, f"s_axil_{name}ready").value) for name in ("ar", "aw", "w")}
    if accepted != {"ar": 1, "aw": 1, "w": 1}:
        bench.fail(f"ready in the first cycle after reset: {accepted}")
    await FallingEdge(dut.i_clk)
    for name in ("ar", "aw", "w"):
        if accepted[name]:
            getattr(dut, f"s_axil_{name}valid").value = 0
    rdata = bresp = None
    for _ in range(50):
        await ReadOnly()
        for name in ("ar", "aw", "w"):
            if not accepted[name] and int(getattr(dut, f"s_axil_{name}ready").value):
                accepted[name] = 2
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value) and rdata is None:
            rdata = int(dut.s_axil_rdata.value)
        if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value) and bresp is None:
            bresp = int(dut.s_axil_bresp.value)
        await FallingEdge(dut.i_clk)
        for name in ("ar", "aw", "w"):
            if accepted[name] == 2:
                getattr(dut, f"s_axil_{name}valid").value = 0
        if rdata is not None and bresp is not None:
            break
    bench.axil.read_if.r_channel.clear()
    bench.axil.write_if.b_channel.clear()
    if rdata != 0:
        bench.fail(f"CPL_SIZE read in the first cycle after reset returned {rdata}, expected its reset value 0")
    if bresp != AxiResp.SLVERR:
        bench.fail(f"doorbell write in the first cycle after reset answered {bresp}, expected SLVERR")

    # Every register is back at its reset value
    await bench.check_identity()
    expected = {"CTRL": 0, "STATUS": 0, "ERR": regs.const("ERR_BAD_INDEX_MASK"), "SEQ": 0, "SLOTS": 0}
    for name in ("BULK_BASE", "BULK_SIZE", "BULK_HEAD", "BULK_TAIL", "URG_BASE", "URG_SIZE", "URG_HEAD",
                 "URG_TAIL", "CPL_BASE", "CPL_SIZE", "CPL_HEAD", "CPL_TAIL", "IRQ_THRESH", "IRQ_TIMER",
                 "IRQ_COUNT", "DROP_COUNT", "JOB_ERR_COUNT", "RD_ERR_COUNT", "WR_ERR_COUNT", "CUT_COUNT"):
        expected[name] = 0
    for name, value in expected.items():
        await bench.expect_register(name, value)
    for p in range(16):
        await bench.expect_register(0x100 + 4 * p, 0)
    if int(dut.o_irq.value):
        bench.fail("o_irq high after reset")

    # The block starts over cleanly
    await bench.write("ERR", regs.const("ERR_BAD_INDEX_MASK"))
    await bench.configure()
    slots = await load_codes(bench)
    table, slot = first_code(slots)
    jobs = [bench.decode_job("decode after reset", table, slot, 3.0, 10, to_stream=True),
            bench.encode_job("encode after reset", table, slot)]
    await bench.run_jobs(jobs)
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, {}))
def test_faults(build, test):
    top_bench.run_top(build, "test_faults", test)
