# The packet of a stream job that ended while its packet was held
import cocotb
import pytest

import irb_image
import irb_regs as regs
import top_bench
from top_bench import ts_later, urgent_bench

TESTS = ("packet_of_expired_job",)

KNOWN = {}

HOLD_WINDOW = 1500


def ts_not_before(a, b):
    return a == b or ts_later(a, b)


@cocotb.test()
async def packet_of_expired_job(dut):
    bench, slots = await urgent_bench(dut, 1401)
    table, slot = slots["c64_142"]
    names = top_bench.BUILD_CODES[bench.build]
    reload_slot = 1
    reload_name = names[reload_slot] if len(names) > reload_slot else names[0]

    # A long bulk decode keeps bank 0 busy, so a load of slot 1 waits, and so do the later jobs on the bank
    long = bench.decode_job("long bulk decode", table, slot, 0.5, 10)
    assert long.model.iterations == 10 and not long.model.converged, "the long bulk frame converges"
    reload = bench.load_job(f"load {reload_name} into slot {reload_slot}", reload_slot,
                            irb_image.read_hex(reload_name))
    await bench.post([long])
    await bench.post_load(reload)

    # Its packet is matched but held behind the load, and its deadline passes first
    now = await bench.read("TIMESTAMP")
    deadline = (now + HOLD_WINDOW) % 2**32
    expired = bench.decode_job("stream job held past its deadline", table, slot, 4.0, 10, queue="urgent",
                               from_stream=True, deadline=deadline)
    expired.expect_error = (regs.const("ERROR_MISSING_PACKET"), regs.const("MISSING_DEADLINE"))
    after = bench.decode_job("stream job after it", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    await bench.submit([expired, after])
    await bench.collect()
    await bench.check_all([long, reload, expired, after])

    record = expired.record
    if record is not None and record.error:
        bench.expect(expired, record.start == record.stop == record.end,
                     f"timestamps {record.start} {record.stop} {record.end} of a job that never decoded")
        bench.expect(expired, ts_not_before(record.end, deadline),
                     f"ended in cycle {record.end}, before its deadline {deadline}")
        if reload.record is not None:
            bench.expect(expired, ts_later(reload.record.start, record.end),
                         f"ended in cycle {record.end}, after the load it waited for started in cycle "
                         f"{reload.record.start}")

    # The whole packet is taken after the deadline and counts as no drop
    packet = expired.in_packet
    if bench.expect(expired, packet is not None, "its packet was never taken"):
        bench.expect(expired, packet.tid == expired.tag and packet.beats == len(expired.packet) // 8,
                     f"took a packet of {packet.beats} beats with TID {packet.tid}")
        bench.expect(expired, ts_not_before(packet.first, deadline),
                     f"the first beat of its packet was taken in cycle {packet.first}, before its deadline "
                     f"{deadline}, while the load held it")
    await bench.expect_register("DROP_COUNT", 0)
    await bench.expect_register("JOB_ERR_COUNT", 1)
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_stream_skip(build, test):
    top_bench.run_top(build, "test_stream_skip", test)
