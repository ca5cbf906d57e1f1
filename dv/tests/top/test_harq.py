# HARQ retransmissions behind the job that writes their process, and urgent combining
import cocotb
import pytest

import irb_image
import top_bench
from top_bench import BEAT, GUARD, ts_diff, urgent_bench

TESTS = ("retransmission_queued_behind", "urgent_combine_start_latency", "odd_length_write_back")

# GF(64) codes of odd length, whose last HARQ record fills half a beat
ODD_CODES = {"small": "c64_101_small", "large": "c64_w7_large"}
ODD_SLOT = 3

KNOWN = {}


def process_span(bench, table, base):
    image = top_bench.job_model.harq_image(table, *bench.harq_state[base][1])
    return base, base + len(image)


def check_lock(bench, job, span):
    """The retransmission reads its process only after every write of the previous write-back is answered."""
    start, end = span
    monitor = bench.monitor
    reads = [cycle for cycle, _, addr, beats in monitor.ar_log if addr < end and start < addr + BEAT * beats]
    if not bench.expect(job, reads, "never read its HARQ process"):
        return
    first_read = min(reads)
    written = 0
    for (aw_cycle, addr, beats), (b_cycle, *_) in zip(monitor.aw_log, monitor.b_cycles):
        if addr < end and start < addr + BEAT * beats and aw_cycle < first_read:
            written += beats
            bench.expect(job, b_cycle < first_read, f"read its process in cycle {first_read}, while a write-back "
                         f"burst at 0x{addr:08x} was answered only in cycle {b_cycle}")
    need = -(-(end - start) // BEAT)
    bench.expect(job, written >= need, f"read its process after {written} of the {need} beats of the previous "
                 "write-back")


@cocotb.test()
async def retransmission_queued_behind(dut):
    bench, slots = await urgent_bench(dut, 1001)
    table, slot = slots["c64_142"]

    # Slow B responses keep each write-back in flight long after its data has left
    bench.mem.set_pauses(ar=0.2, r=0.2, aw=0.2, w=0.2, b=0.85)
    same_ring = bench.harq_process(table)
    across = bench.harq_process(table)
    await bench.set_harq_base(3, same_ring)
    await bench.set_harq_base(5, across)

    # Within the bulk ring, the retransmission is posted right behind the first transmission
    first = bench.decode_job("first transmission, bulk", table, slot, 0.0, 6, harq=(3, False))
    again = bench.decode_job("retransmission right behind it, bulk", table, slot, 0.0, 6, rv=2, harq=(3, True),
                             info=first.info)
    await bench.post([first, again])

    # Across the rings, the urgent retransmission is posted once the bulk first transmission is dispatched
    bulk = bench.decode_job("first transmission, bulk ring", table, slot, 0.0, 6, harq=(5, False))
    urgent = bench.decode_job("retransmission, urgent ring", table, slot, 0.0, 6, rv=1, harq=(5, True),
                              queue="urgent", info=bulk.info)
    await bench.post([bulk])
    source = bulk.words[4]
    await bench.wait_until(lambda: bench.monitor.last_read_cycle(source, source + bulk.words[5]) is not None,
                           50_000, "the bulk first transmission's sample reads")
    await bench.post([urgent])
    await bench.collect()
    await bench.check_all([first, again, bulk, urgent])
    check_lock(bench, again, process_span(bench, table, same_ring))
    check_lock(bench, urgent, process_span(bench, table, across))
    bench.finish()


@cocotb.test()
async def urgent_combine_start_latency(dut):
    bench, slots = await urgent_bench(dut, 1002)
    table, slot = slots["c64_142"]
    base = bench.harq_process(table)
    await bench.set_harq_base(7, base)
    first = bench.decode_job("first transmission", table, slot, 0.0, 4, harq=(7, False))
    await bench.run_jobs([first])
    urgent = bench.decode_job("urgent retransmission combining from the stream", table, slot, 0.5, 10, rv=1,
                              harq=(7, True), queue="urgent", from_stream=True, info=first.info)
    await bench.run_jobs([urgent])

    figures = bench.urgent_figures(urgent)
    start, end = process_span(bench, table, base)
    reads = [cycle for cycle, rid, addr, beats in bench.monitor.r_log if addr < end and start < addr + BEAT * beats
             and rid == top_bench.regs.const("ARID_URGENT")]
    if bench.expect(urgent, reads, "no urgent read of its HARQ process") and urgent.in_packet is not None:
        bench.expect(urgent, max(reads) < urgent.in_packet.first,
                     f"stream accepted in cycle {urgent.in_packet.first} before its process was in "
                     f"(cycle {max(reads)})")
    if figures is not None:
        bench.log.info("urgent combining job: first row %d cycles after its last beat, process read in %d cycles",
                       figures["start"], ts_diff(max(reads), min(reads)) if reads else -1)
    bench.finish()


@cocotb.test()
async def odd_length_write_back(dut):
    bench, _ = await urgent_bench(dut, 1003)
    name = ODD_CODES[bench.build]
    table = top_bench.code_table(name)
    assert table.q == 64 and table.n % 2, f"{name} is not a GF(64) code of odd length"
    await bench.run_jobs([bench.load_job(f"load {name} into slot {ODD_SLOT}", ODD_SLOT, irb_image.read_hex(name))])

    base = bench.harq_process(table)
    end = base + 8 * table.n
    assert base % BEAT == 0 and end % BEAT == 8
    after = bench.mem.read(end, GUARD)
    await bench.set_harq_base(4, base)

    # The write-back, then retransmissions that read the half beat back and write it again
    first = bench.decode_job("first transmission", table, ODD_SLOT, 0.0, 4, harq=(4, False))
    again = bench.decode_job("retransmission", table, ODD_SLOT, 0.0, 4, rv=2, harq=(4, True), info=first.info)
    await bench.run_jobs([first, again])
    urgent = bench.decode_job("urgent retransmission from the stream", table, ODD_SLOT, 0.5, 4, rv=1,
                              harq=(4, True), queue="urgent", from_stream=True, info=first.info)
    await bench.run_jobs([urgent])

    # The last beat of every write-back carries the last record alone
    last = end - 8
    strobes = [strb for _, addr, strb in bench.monitor.w_beats if addr == last]
    if len(strobes) != 3 or any(strb != 0x00FF for strb in strobes):
        bench.fail(f"write strobes {[hex(s) for s in strobes]} on the beat of the last record, expected three "
                   "write-backs with 0xff")
    if bench.mem.read(end, GUARD) != after:
        bench.fail(f"bytes after the last record at 0x{end:08x} were written")
    reads = [addr for _, _, addr, beats in bench.monitor.r_log if addr <= last < addr + BEAT * beats]
    if len(reads) != 2:
        bench.fail(f"the beat of the last record was read {len(reads)} times, expected once per combining job")
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_harq(build, test):
    top_bench.run_top(build, "test_harq", test)
