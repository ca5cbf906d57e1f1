# Register map, doorbell rules, interrupt coalescing and the idle input stream
import cocotb
import pytest
from cocotb.triggers import FallingEdge
from cocotbext.axi import AxiResp, AxiStreamFrame

import irb_image
import irb_regs as regs
import top_bench
from top_bench import BULK_BASE, Bench, load_codes

TESTS = ("register_rules", "irq_coalescing", "input_stream_idle")


async def expect_err(bench, mask):
    err = await bench.read("ERR")
    if err != mask:
        bench.fail(f"ERR reads {err:#x}, expected {mask:#x}")
    await bench.write("ERR", err)


@cocotb.test()
async def register_rules(dut):
    bench = Bench(dut, 501)
    await bench.start()
    await bench.check_identity()
    version = await bench.read("VERSION")
    if (regs.get("VERSION_MAJOR", version), regs.get("VERSION_MINOR", version)) != (1, 1):
        bench.fail(f"VERSION reads {version:#010x}, expected release 1.1")
    bad_index = regs.const("ERR_BAD_INDEX_MASK")

    # HARQ process bases: reset value, then the used bits written back
    for process in range(16):
        await bench.expect_register(0x100 + 4 * process, 0)
    await bench.write(0x100 + 4 * 5, 0x12345678)
    await bench.expect_register(0x100 + 4 * 5, 0x12345678 & regs.const("HARQ_BASE_MASK"))
    await bench.write(0x100 + 4 * 5, 0)

    # Read-only, unmapped and partial writes
    await bench.write("ID", 0)
    await bench.expect_register("ID", regs.const("ID_VALUE"))
    await bench.expect_register(0x7FC, 0)
    await bench.write(0x7FC, 0x1234)
    resp = await bench.axil.write(regs.reg("IRQ_THRESH"), b"\x05\x00")
    if resp.resp != AxiResp.SLVERR:
        bench.fail(f"partial WSTRB write answered {resp.resp}")
    await bench.expect_register("IRQ_THRESH", 0)
    await expect_err(bench, regs.const("ERR_BAD_ACCESS_MASK"))

    # Doorbells and sizes against an unconfigured ring
    await bench.write("BULK_TAIL", 1, refused=True)
    await expect_err(bench, bad_index)
    await bench.write("BULK_LOAD", 0, refused=True)
    await expect_err(bench, bad_index)
    for size in (1, 13):
        await bench.write("BULK_SIZE", size, refused=True)
        await expect_err(bench, bad_index)
    await bench.configure(bulk_log2=2, cpl_log2=3, enable=False)
    await bench.write("BULK_TAIL", 4, refused=True)
    await bench.write("CPL_HEAD", 8, refused=True)
    await expect_err(bench, bad_index)
    await bench.write("BULK_TAIL", 0)
    await bench.expect_register("SEQ", 0)

    # Four loads pending with CTRL.EN clear, then a fifth is refused
    name = top_bench.BUILD_CODES[bench.build][0]
    words = irb_image.read_hex(name)
    table = top_bench.code_table(name)
    loads = [bench.load_job(f"pending load {n}", n, words) for n in range(2)]
    for job in loads:
        await bench.post_load(job)
    encode = bench.encode_job("encode queued behind the loads", table, 1)
    await bench.post([encode])
    await bench.expect_register("SEQ", 3)

    # The ring of four holds three posted entries, so the next load finds it full
    resp = await bench.axil.write(regs.reg("BULK_LOAD"), (2).to_bytes(4, "little"))
    if resp.resp != AxiResp.SLVERR:
        bench.fail(f"BULK_LOAD into a full ring answered {resp.resp}")
    await expect_err(bench, regs.const("ERR_RING_FULL_MASK"))
    status = await bench.read("STATUS")
    if regs.get("STATUS_LOADS", status) != 2:
        bench.fail(f"STATUS.LOADS is {regs.get('STATUS_LOADS', status)} with two loads posted")

    # Configuration is refused while enabled
    await bench.write("CTRL", 1)
    await bench.write("BULK_BASE", BULK_BASE + 0x1000, refused=True)
    await expect_err(bench, regs.const("ERR_CFG_BUSY_MASK"))
    await bench.collect()
    await bench.expect_register("SLOTS", 0x3 | (0x3 << 4 if table.q == 256 else 0))

    # Four pending loads, the fifth refused
    await bench.write("CTRL", 0)
    await bench.cycles(50)
    await bench.write("BULK_SIZE", 4)
    bench.bulk_size = 16
    bench.bulk_tail = 0
    bench.clients.append((BULK_BASE, BULK_BASE + 64 * bench.bulk_size, 0))
    loads = [bench.load_job(f"pending load {n} of four", n, words) for n in range(4)]
    for job in loads:
        await bench.post_load(job)
    resp = await bench.axil.write(regs.reg("BULK_LOAD"), (0).to_bytes(4, "little"))
    if resp.resp != AxiResp.SLVERR:
        bench.fail(f"a fifth BULK_LOAD answered {resp.resp}")
    await expect_err(bench, regs.const("ERR_LOAD_REFUSED_MASK"))
    await bench.expect_register("STATUS", 4 << regs.const("STATUS_LOADS_SHIFT"))
    await bench.write("CTRL", 1)
    await bench.collect()
    await bench.expect_register("SEQ", 7)
    for job in bench.done:
        bench.check_job(job)
    bench.finish()


@cocotb.test()
async def irq_coalescing(dut):
    bench = Bench(dut, 502)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)
    table, slot = next(iter(slots.values()))
    await bench.write("IRQ_THRESH", 4)

    async def records_written(count):
        for _ in range(200):
            if await bench.read("CPL_TAIL") == (bench.cpl_head + count) % bench.cpl_size:
                return True
            await bench.cycles(100)
        bench.fail(f"{count} records not written")
        return False

    # Three records stay below the threshold
    jobs = [bench.encode_job(f"encode {n}", table, slot, E=30) for n in range(3)]
    await bench.post(jobs)
    await records_written(3)
    await bench.cycles(500)
    if int(dut.o_irq.value):
        bench.fail("o_irq high with three records and IRQ_THRESH 4")
    await bench.expect_register("IRQ_COUNT", 3)

    # The fourth raises it
    jobs.append(bench.encode_job("encode 3", table, slot, E=30))
    await bench.post(jobs[3:])
    if not await bench.wait_irq(20_000):
        bench.fail("o_irq low after the fourth record")
    await bench.expect_register("IRQ_COUNT", 4)
    await bench.write("IRQ_ACK", 2)
    await bench.cycles(2)
    if int(dut.o_irq.value):
        bench.fail("o_irq high with two records left and IRQ_THRESH 4")
    await bench.expect_register("IRQ_COUNT", 2)

    # The timer counts from the acknowledgement while records are left
    timer = 1000
    await bench.write("IRQ_TIMER", timer)
    await bench.write("IRQ_ACK", 0)
    acked = bench.monitor.cycle
    while not int(dut.o_irq.value) and bench.monitor.cycle < acked + 3 * timer:
        await FallingEdge(dut.i_clk)
    rise = bench.monitor.cycle - acked

    # The acknowledgement's own B handshake lands a few cycles after the write is accepted
    if not timer - 10 <= rise <= timer + 10:
        bench.fail(f"o_irq rose {rise} cycles after IRQ_ACK with IRQ_TIMER {timer}")
    await bench.write("IRQ_ACK", 100)
    await bench.expect_register("IRQ_COUNT", 0)
    await bench.cycles(2 * timer)
    if int(dut.o_irq.value):
        bench.fail("o_irq high with no records left")
    for record in await bench.read_records():
        bench.retire(record)
    bench.settle_outputs(jobs)
    for job in jobs:
        bench.check_job(job)
    bench.finish()


@cocotb.test()
async def input_stream_idle(dut):
    bench = Bench(dut, 503)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)

    # A packet waits on the stream the whole time, and no job is there to take it
    await bench.source.send(AxiStreamFrame(bytes(range(64)), tid=3))
    jobs = []
    for shape, (table, slot) in slots.items():
        jobs.append(bench.decode_job(f"{table.name} decode beside the stream", table, slot, 4.0, 10))
        jobs.append(bench.encode_job(f"{table.name} encode beside the stream", table, slot))
    await bench.run_jobs(jobs)
    if not int(dut.s_axis_tvalid.value):
        bench.fail("the stream source stopped offering its packet")
    if bench.monitor.tready_seen:
        bench.fail(f"s_axis_tready was high in {bench.monitor.tready_seen} cycles")
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, {}))
def test_host(build, test):
    top_bench.run_top(build, "test_host", test)
