# Urgent jobs from the input stream and from memory
import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiResp

import irb_regs as regs
import top_bench
from top_bench import load_codes, ts_diff, ts_later, urgent_bench

TESTS = ("stream_job", "urgent_from_memory", "second_packet_during_first_iteration", "back_to_back_urgent_latency",
         "missing_packet", "wrong_tag_and_extra_packet", "short_and_long_packet", "reset_mid_packet",
         "harq_read_error_mid_packet", "stale_packet_while_head_job_waits", "sample_error_after_core_start",
         "quiesce_with_unfetched_urgent_descriptor")

KNOWN = {}

HARQ_ERROR_LATENCY = 200


def error(name, detail):
    return (regs.const(f"ERROR_{name}"), detail)


def same_timestamps(bench, job):
    record = job.record
    bench.expect(job, record.start == record.stop == record.end,
                 f"timestamps {record.start} {record.stop} {record.end} of a job that failed before decoding")


async def expect_count(bench, name, allowed):
    seen = await bench.read(name)
    if seen not in allowed:
        bench.fail(f"{name} reads {seen}, expected {' or '.join(str(a) for a in allowed)}")
    return seen


@cocotb.test()
async def stream_job(dut):
    bench, slots = await urgent_bench(dut, 701)
    table, slot = slots["c64_142"]
    bench.set_stream_gaps(0.3)

    # The job waits for its packet with STREAM_WAIT set
    first = bench.decode_job("stream to memory", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    first.send = False
    await bench.post([first])
    await bench.cycles(400)
    status = await bench.read("STATUS")
    if not regs.get("STATUS_STREAM_WAIT", status) or not regs.get("STATUS_BUSY", status):
        bench.fail(f"STATUS {status:#x} while a stream job waits for its packet")
    await bench.send_packet(first)
    await bench.collect()

    second = bench.decode_job("stream to stream", table, slot, 3.0, 10, queue="urgent", from_stream=True,
                              to_stream=True)
    await bench.run_jobs([second])
    await bench.check_all([first])
    for job in (first, second):
        figures = bench.urgent_figures(job)
        bench.log.info("%s: %s", job, figures)
    await bench.expect_register("DROP_COUNT", 0)
    await bench.expect_register("STATUS", 0)
    bench.finish()


@cocotb.test()
async def urgent_from_memory(dut):
    bench, slots = await urgent_bench(dut, 702)
    table, slot = slots["c64_142"]
    jobs = [bench.decode_job("urgent from memory to memory", table, slot, 4.0, 10, queue="urgent"),
            bench.decode_job("urgent from memory to stream", table, slot, 2.5, 10, queue="urgent", to_stream=True)]
    for job in jobs:
        await bench.run_jobs([job])
    for job in jobs:
        bench.log.info("%s: %s", job, bench.urgent_figures(job))
    bench.finish()


@cocotb.test()
async def second_packet_during_first_iteration(dut):
    bench, slots = await urgent_bench(dut, 703)
    table, slot = slots["c64_142"]
    cost = top_bench.job_model.iteration_cost(table, bench.pipes)
    first = bench.decode_job("first urgent packet", table, slot, 1.0, 4, queue="urgent", from_stream=True)
    second = bench.decode_job("second urgent packet", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    assert not first.model.converged and first.model.iterations == 4, "the first frame converges"

    # Both packets go back to back, so the second one arrives while the first job decodes
    await bench.run_jobs([first, second])
    if first.record and second.record and second.in_packet:
        bench.expect(second, ts_diff(second.in_packet.first, first.record.start) < cost,
                     f"first beat accepted {ts_diff(second.in_packet.first, first.record.start)} cycles after the "
                     "first job started, so not during its first iteration")
        bench.expect(second, ts_later_or_equal(second.record.start, first.record.stop),
                     f"started in cycle {second.record.start} before the first job stopped in {first.record.stop}")
    for job in (first, second):
        bench.urgent_figures(job)
    bench.finish()


def ts_later_or_equal(a, b):
    return a == b or top_bench.ts_later(a, b)


@cocotb.test()
async def back_to_back_urgent_latency(dut):
    bench, slots = await urgent_bench(dut, 704)
    table, slot = slots["c64_142"]
    cost = top_bench.job_model.iteration_cost(table, bench.pipes)
    row_lat = top_bench.job_model.row_latency(table)
    jobs = [bench.decode_job(f"urgent packet {n}", table, slot, 1.0, 3, queue="urgent", from_stream=True,
                             to_stream=bool(n % 2)) for n in range(3)]
    await bench.run_jobs(jobs)

    # Each last beat waits for the job before it to stop, and that wait is the bound's Q
    previous = None
    for job in jobs:
        figures = bench.urgent_figures(job)
        if figures is None:
            continue
        packet = job.in_packet
        held = ts_diff(packet.last, packet.offered)
        queued = 0
        if previous is not None and top_bench.ts_later(previous.record.stop, packet.offered):
            queued = ts_diff(previous.record.stop, packet.offered)
        bound = top_bench.job_model.latency_bound(job.record.iterations, cost, cost, row_lat, queued=queued)
        total = ts_diff(figures["out"], packet.offered)
        bench.log.info("%s: held %d, Q %d, total %d, bound %d", job, held, queued, total, bound)
        bench.expect(job, total <= bound, f"{total} cycles from the last beat offered to the last output, bound {bound}")
        previous = job
    last = jobs[-1]
    if last.in_packet is not None:
        bench.expect(last, last.in_packet.last != last.in_packet.offered, "the third packet's last beat was not held")
    bench.finish()


@cocotb.test()
async def missing_packet(dut):
    bench, slots = await urgent_bench(dut, 705)
    table, slot = slots["c64_142"]
    jobs = [bench.decode_job(f"stream job {n}", table, slot, 4.0, 10, queue="urgent", from_stream=True)
            for n in range(3)]
    jobs[0].send = False
    jobs[0].expect_error = error("MISSING_PACKET", regs.const("MISSING_SKIPPED"))
    await bench.run_jobs(jobs)
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


@cocotb.test()
async def wrong_tag_and_extra_packet(dut):
    bench, slots = await urgent_bench(dut, 706)
    table, slot = slots["c64_142"]
    bench.set_stream_gaps(0.2)

    # A packet whose tag no queued job has is dropped before the job's own
    first = bench.decode_job("job behind a wrong tag", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    first.send = False
    await bench.post([first])
    await bench.send_packet(None, data=first.packet, tid=0x11)
    await bench.send_packet(first)
    await bench.collect()
    await expect_count(bench, "DROP_COUNT", (1,))

    # A second copy of a packet whose job has ended is dropped too
    second = bench.decode_job("job behind an extra packet", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    second.send = False
    await bench.post([second])
    await bench.send_packet(None, data=first.packet, tid=first.tag)
    await bench.send_packet(second)
    await bench.collect()
    await expect_count(bench, "DROP_COUNT", (2,))
    await bench.write("DROP_COUNT", 0)
    await bench.expect_register("DROP_COUNT", 0)
    await bench.check_all([first, second])
    bench.finish()


@cocotb.test()
async def short_and_long_packet(dut):
    bench, slots = await urgent_bench(dut, 707)
    table, slot = slots["c64_142"]
    short = bench.decode_job("short packet", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    long = bench.decode_job("long packet", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    after = bench.decode_job("packet after them", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    short.packet = short.packet[:-8]
    long.packet = long.packet + bytes(range(16))
    short.expect_error = error("STREAM_LENGTH", regs.const("STREAM_SHORT"))
    long.expect_error = error("STREAM_LENGTH", regs.const("STREAM_LONG"))
    for job in (short, long):
        job.checks.append(same_timestamps)
    await bench.run_jobs([short, long, after])

    # The long packet's extra beats are consumed through TLAST and are no drop
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


@cocotb.test()
async def reset_mid_packet(dut):
    bench, slots = await urgent_bench(dut, 708)
    table, slot = slots["c64_142"]
    bench.set_stream_gaps(0.5)
    cut = bench.decode_job("job cut by reset", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    await bench.submit([cut])
    beats = len(cut.packet) // 8
    await bench.wait_until(lambda: bench.monitor.in_beats >= beats // 2, 20_000, "half of the packet accepted")

    # A read of URG_SIZE is held across the end of reset and must be taken in the first cycle
    def hold_read():
        dut.s_axil_araddr.value = regs.reg("URG_SIZE")
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1

    await bench.reset(cycles=3, before_release=hold_read)
    bench.source.clear()
    await ReadOnly()
    if not int(dut.s_axil_arready.value):
        bench.fail("s_axil_arready low in the first cycle after reset")
    await FallingEdge(dut.i_clk)
    dut.s_axil_arvalid.value = 0
    rdata = None
    for _ in range(20):
        await ReadOnly()
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            rdata = int(dut.s_axil_rdata.value)
            break
        await FallingEdge(dut.i_clk)

    # The beat is taken into the master's queue at the next rising edge, and it must not answer its next read
    await FallingEdge(dut.i_clk)
    bench.axil.read_if.r_channel.clear()
    if rdata != 0:
        bench.fail(f"URG_SIZE read in the first cycle after reset returned {rdata}, expected 0")

    # The source finishes the old packet, which waits until a job is queued and is then dropped
    await bench.configure(urgent_log2=5)
    slots = await load_codes(bench)
    table, slot = slots["c64_142"]
    rest = cut.packet[8 * bench.monitor.beats_at_reset:]
    await bench.send_packet(None, data=rest, tid=cut.tag)
    await bench.cycles(300)
    if bench.monitor.in_packets:
        bench.fail("the rest of the old packet was accepted with no stream job queued")
    after = [bench.decode_job(f"stream job {n} after reset", table, slot, 4.0, 10, queue="urgent",
                              from_stream=True) for n in range(2)]
    await bench.run_jobs(after)
    await expect_count(bench, "DROP_COUNT", (1,))
    bench.finish()


@cocotb.test()
async def harq_read_error_mid_packet(dut):
    bench, slots = await urgent_bench(dut, 709)
    table, slot = slots["c64_142"]
    bench.set_stream_gaps(0.2)
    base = bench.harq_process(table)
    await bench.set_harq_base(2, base)
    saved = bench.harq_state[base]
    size = len(top_bench.job_model.harq_image(table, *saved[1]))
    region = bench.mem.faults.add(base, size, AxiResp.SLVERR, writes=False)

    failing = bench.decode_job("combine with an unreadable process", table, slot, 4.0, 10, queue="urgent",
                               from_stream=True, harq=(2, True))
    failing.expect_error = error("READ", regs.const("READ_HARQ"))
    failing.checks.append(same_timestamps)
    bench.harq_state[base] = saved
    after = bench.decode_job("stream job after it", table, slot, 4.0, 10, queue="urgent", from_stream=True)

    # Slow reads keep the packet offered at the port from before the fetch until well after it, so the
    # packet is matched to its job before the stored record's error ends that job
    bench.mem.set_latency(HARQ_ERROR_LATENCY, HARQ_ERROR_LATENCY)
    await bench.submit([failing, after])
    await bench.wait_until(lambda: int(dut.s_axis_tvalid.value), 1_000, "the first beat of the packet offered")
    offered = bench.now
    await bench.wait_until(lambda: bench.monitor.last_read_cycle(base, base + size) is not None, 20_000,
                           "the read of the unreadable process")
    bench.mem.set_latency(2, 30)
    await bench.collect()
    bench.mem.faults.remove(region)
    await bench.check_all([failing, after])

    # The packet waited at the port from before the fetch, and the process was read after it
    fetched = bench.fetch_cycle(failing)
    requested = bench.monitor.first_ar_cycle(base, base + size)
    bench.log.info("packet offered in cycle %d, descriptor read in cycle %s, process requested in cycle %s",
                   offered, fetched, requested)
    if fetched is None or requested is None or not offered < fetched < requested:
        bench.fail(f"first beat offered in cycle {offered}, descriptor read in cycle {fetched} and the process "
                   f"requested in cycle {requested}, so the packet did not wait at the port while its job was queued")

    # Every beat is taken, and only once the read of the process has failed
    packet = failing.in_packet
    if packet is None or packet.beats != len(failing.packet) // 8:
        bench.fail(f"the failed job's packet was not consumed through TLAST ({packet})")
    elif requested is not None and packet.first <= requested + HARQ_ERROR_LATENCY // 2:
        bench.fail(f"the failed job's packet was taken from cycle {packet.first}, before the read of its process "
                   f"requested in cycle {requested} could have returned")

    # The rest of the dead job's packet belongs to it and is no drop
    await expect_count(bench, "DROP_COUNT", (0,))
    bench.finish()


@cocotb.test()
async def stale_packet_while_head_job_waits(dut):
    bench, slots = await urgent_bench(dut, 710)
    table, slot = slots["c64_142"]
    bench.set_stream_gaps(0.2)

    # A reset cuts a packet, so its source sends the rest with the old tag afterwards
    cut = bench.decode_job("job cut by reset", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    await bench.submit([cut])
    beats = len(cut.packet) // 8
    await bench.wait_until(lambda: bench.monitor.in_beats >= beats // 2, 20_000, "half of the packet accepted")
    await bench.reset()
    bench.source.clear()
    stale = cut.packet[8 * bench.monitor.beats_at_reset:]
    await bench.configure(urgent_log2=5)
    slots = await load_codes(bench)
    table, slot = slots["c64_142"]

    # Two memory jobs fill both halves of context 1's sample buffer, so the stream job behind them waits
    decoding = bench.decode_job("long urgent job", table, slot, 0.5, 10, queue="urgent")
    ready = bench.decode_job("urgent job ready behind it", table, slot, 4.0, 10, queue="urgent")
    waiting = bench.decode_job("stream job waiting for a buffer half", table, slot, 4.0, 10, queue="urgent",
                               from_stream=True)
    assert decoding.model.iterations == 10 and not decoding.model.converged, "the long urgent frame converges"
    waiting.send = False
    await bench.post([decoding, ready, waiting])
    src, length = ready.words[4], ready.words[5]
    await bench.wait_until(lambda: bench.monitor.last_read_cycle(src, src + length) is not None, 20_000,
                           "the second job's sample reads")
    await bench.cycles(50)
    status = await bench.read("STATUS")
    if not regs.get("STATUS_STREAM_WAIT", status):
        bench.fail(f"STATUS {status:#x} while the stream job waits for its packet")

    # The stale packet matches no queued job and is dropped while the head job still waits
    await bench.send_packet(None, data=stale, tid=cut.tag)
    await bench.send_packet(waiting)
    await bench.collect()
    await bench.check_all([decoding, ready, waiting])
    dropped = next((packet for packet in bench.monitor.in_packets if packet.tid == cut.tag), None)
    if dropped is None:
        bench.fail("the stale packet was never taken")
    elif decoding.record is not None:
        bench.expect(decoding, ts_later_or_equal(decoding.record.stop, dropped.last),
                     f"the stale packet's last beat was taken in cycle {dropped.last}, only after this job "
                     f"stopped in cycle {decoding.record.stop}, so it waited for a sample buffer half")
    if waiting.in_packet is not None and decoding.record is not None:
        bench.expect(waiting, ts_later_or_equal(waiting.in_packet.first, decoding.record.stop),
                     f"its first beat was taken in cycle {waiting.in_packet.first}, before the job in its buffer "
                     f"half stopped in cycle {decoding.record.stop}")
    await expect_count(bench, "DROP_COUNT", (1,))
    bench.finish()


@cocotb.test()
async def sample_error_after_core_start(dut):
    bench, slots = await urgent_bench(dut, 711)
    table, slot = slots["c64_142"]

    # Each failing job is followed by an urgent job that must decode, so a failure never holds context 1
    def good(label):
        return bench.decode_job(label, table, slot, 4.0, 10, queue="urgent", from_stream=True, to_stream=True)

    # A read error on the last sample beat of a memory job
    unreadable = bench.decode_job("urgent job with its last sample beat unreadable", table, slot, 4.0, 10,
                                  queue="urgent")
    unreadable.expect_error = error("READ", regs.const("READ_SAMPLES"))
    unreadable.checks.append(same_timestamps)
    src, length = unreadable.words[4], unreadable.words[5]
    region = bench.mem.faults.add(src + length - 1, 1, AxiResp.SLVERR, writes=False)
    jobs = [unreadable, good("stream job after the read error")]
    await bench.run_jobs(jobs)
    bench.mem.faults.remove(region)
    await expect_count(bench, "RD_ERR_COUNT", (1,))

    # A packet short by one beat
    short = bench.decode_job("short packet", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    short.packet = short.packet[:-8]
    short.expect_error = error("STREAM_LENGTH", regs.const("STREAM_SHORT"))
    short.checks.append(same_timestamps)
    after_short = good("stream job after the short packet")
    await bench.run_jobs([short, after_short])

    # A deadline that passes while the packet trickles in
    bench.set_stream_gaps(0.9)
    now = await bench.read("TIMESTAMP")
    late = bench.decode_job("packet past its deadline", table, slot, 4.0, 10, queue="urgent", from_stream=True,
                            deadline=(now + 800) % 2**32)
    late.send = False
    await bench.post([late])
    late.expect_error = error("MISSING_PACKET", regs.const("MISSING_DEADLINE"))
    late.checks.append(same_timestamps)
    await bench.send_packet(late)
    await bench.collect()
    bench.log.info("late packet: %d packets taken in all, %d beats of the next one, TREADY seen in %d cycles, "
                   "record taken in cycle %d, deadline %d", len(bench.monitor.in_packets), bench.monitor.in_beats,
                   bench.monitor.tready_seen, bench.now, late.deadline)
    bench.set_stream_gaps(0.0)
    after_late = good("stream job after the late packet")
    await bench.run_jobs([after_late])
    await bench.check_all([late])
    if late.record is not None and late.in_packet is not None:
        bench.expect(late, ts_later(late.in_packet.last, late.deadline),
                     f"its last beat was taken in cycle {late.in_packet.last}, before its deadline {late.deadline}")
    for job in (jobs[1], after_short, after_late):
        bench.urgent_figures(job)
    bench.finish()


@cocotb.test()
async def quiesce_with_unfetched_urgent_descriptor(dut):
    bench, slots = await urgent_bench(dut, 712)
    table, slot = slots["c64_142"]

    # A stream job is queued, then fetching stops with a second urgent job posted and not fetched
    queued = bench.decode_job("queued stream job", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    queued.send = False
    await bench.post([queued])
    await bench.wait_until(lambda: bench.monitor.last_read_cycle(bench.ring_entry(queued.index, "urgent"),
                                                                 bench.ring_entry(queued.index, "urgent") + 32)
                           is not None, 5_000, "the stream job's descriptor fetch")
    await bench.write("CTRL", 0)
    unfetched = bench.decode_job("urgent job posted with fetching stopped", table, slot, 4.0, 10, queue="urgent")
    await bench.post([unfetched])

    # The queued job still gets its packet, and the block goes quiet
    await bench.send_packet(queued)
    await bench.collect(count=1, limit=20_000)
    for _ in range(20):
        status = await bench.read("STATUS")
        if not regs.get("STATUS_BUSY", status):
            break
        await bench.cycles(200)
    else:
        bench.fail(f"STATUS reads {status:#x} long after the queued stream job retired")
    await bench.expect_register("URG_HEAD", unfetched.index)

    # Fetching again runs the posted job
    await bench.write("CTRL", 1)
    await bench.collect()
    await bench.check_all([queued, unfetched])
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_stream(build, test):
    top_bench.run_top(build, "test_stream", test)
