# Cycle rules of stream jobs at their deadline and after a sample-stage failure
import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiResp

import irb_regs as regs
import top_bench
from top_bench import ts_diff, ts_later, urgent_bench

TESTS = ("last_beat_at_deadline", "queued_job_at_deadline", "sample_stage_failure_timestamps",
         "short_packet_timestamps")

KNOWN = {}

# A failed stream job's timestamps follow its packet's TLAST handshake by this many cycles
AFTER_TLAST = 2

# Deadlines far enough out for the descriptor fetch and all but the last beat of a packet
DEADLINE_AHEAD = 3000


def error(name, detail):
    return (regs.const(f"ERROR_{name}"), detail)


class LastBeatHold:
    """Holds a packet's last beat off the port, with TVALID low, until release()."""

    def __init__(self, bench, job):
        self.bench = bench
        self.beats = len(job.packet) // 8
        self.accepted = 0
        self.held = True
        bench.set_stream_gaps(0.0)
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.bench.dut
        while self.held:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
                self.accepted += 1

            # The source loads its next beat at the coming edge, so the pause must be set in this cycle
            if self.held and self.accepted >= self.beats - 1:
                self.bench.source.pause = True

    async def wait_rest(self, limit=20_000):
        await self.bench.wait_until(lambda: self.accepted >= self.beats - 1, limit, "all but the last beat")

    async def release_at(self, cycle):
        """Lets the last beat go at the falling edge where the monitor reads `cycle`."""
        if self.bench.now >= cycle:
            raise AssertionError(f"release planned for cycle {cycle}, but the bench is at cycle {self.bench.now}")
        await self.bench.wait_until(lambda: self.bench.now >= cycle, cycle - self.bench.now + 2,
                                    f"cycle {cycle}")
        self.held = False
        self.bench.source.pause = False
        return self.bench.now


async def held_probe(bench, table, slot, iterations):
    """Runs a stream job with no deadline whose last beat is held and released on an idle context 1, and
    gives the job and the cycle of the release, from which the last beat's offer and handshake are timed."""
    probe = bench.decode_job("probe without a deadline", table, slot, 4.0, iterations, queue="urgent",
                             from_stream=True)
    probe.send = False
    await bench.post([probe])
    hold = LastBeatHold(bench, probe)
    await bench.send_packet(probe)
    await hold.wait_rest()
    await bench.cycles(50)
    released = await hold.release_at(bench.now + 2)
    await bench.collect()
    return probe, released


def tlast_timestamps(first, last):
    """A check that the job's three timestamps are equal and `first` to `last` cycles after its packet's
    TLAST handshake, and that the whole packet was taken."""
    def check(bench, job):
        record, packet = job.record, job.in_packet
        if not bench.expect(job, packet is not None, "its packet was never taken through TLAST"):
            return
        after = ts_diff(record.start, packet.last)
        window = f"{first}" if first == last else f"{first} to {last}"
        bench.expect(job, record.start == record.stop == record.end and first <= after <= last,
                     f"timestamps {record.start}/{record.stop}/{record.end}, {after} cycles after the TLAST "
                     f"handshake in cycle {packet.last}, expected all equal and {window} cycles after it")
        bench.expect(job, packet.beats == len(job.packet) // 8,
                     f"{packet.beats} beats of its {len(job.packet) // 8}-beat packet taken")
    return check


# A stream job that fails in its sample stage ends two cycles after its packet's TLAST handshake
check_tlast_timestamps = tlast_timestamps(AFTER_TLAST, AFTER_TLAST)


def check_deadline_end(bench, job):
    """A dispatched stream job whose last beat missed D + 1 ends once, not before D + 1, and its whole
    packet is still taken. The specification's floor of D + 5 for a job that its sample engine ends is held in
    test_stream_deadline.py, not here."""
    record, packet = job.record, job.in_packet
    bench.expect(job, record.start == record.stop == record.end, f"timestamps {record.start}/{record.stop}/"
                 f"{record.end} differ")
    bench.expect(job, not ts_later((job.deadline + 1) % 2**32, record.end),
                 f"ended in cycle {record.end}, before D + 1 = {job.deadline + 1}")
    if bench.expect(job, packet is not None, "its packet was never taken through TLAST"):
        bench.expect(job, packet.beats == len(job.packet) // 8,
                     f"{packet.beats} beats of its {len(job.packet) // 8}-beat packet taken")


def check_end_after_beat(bench, job):
    """A last beat taken at D or D + 1 ends the job with DEADLINE_PASSED (DETAIL 2) in the next cycle, with no
    output."""
    record, packet = job.record, job.in_packet
    if bench.expect(job, packet is not None, "its last beat was never taken"):
        want = (packet.last + 1) % 2**32
        bench.expect(job, record.start == record.stop == record.end == want,
                     f"timestamps {record.start}/{record.stop}/{record.end}, expected all in cycle {want}, the "
                     f"cycle after its last beat")
    bench.check_stream_passed(job)


@cocotb.test()
async def last_beat_at_deadline(dut):
    """A last beat accepted when TIMESTAMP reads D or D + 1 ends the job with DEADLINE_PASSED in the next
    cycle, and one offered at D + 2 ends it with MISSING_PACKET."""
    bench, slots = await urgent_bench(dut, 1501)
    table, slot = slots["c64_142"]

    # Cycles from the release of a held last beat to its handshake, on an idle context 1
    probe, released = await held_probe(bench, table, slot, 2)
    if probe.in_packet is None:
        bench.fail("the probe's packet was never taken")
        bench.finish()

    # Monitor cycles count as TIMESTAMP does, which check_output holds every END_TS to
    accepted = probe.in_packet.last - released
    delays = {0: accepted, 1: accepted, 2: probe.in_packet.offered - released}
    bench.log.info("last beat offered %d and accepted %d cycles after its release", delays[2], accepted)

    jobs = [probe]
    for offset, name in ((0, "accepted at D"), (1, "accepted at D + 1"), (2, "offered at D + 2")):
        now = await bench.read("TIMESTAMP")
        deadline = (now + DEADLINE_AHEAD) % 2**32
        job = bench.decode_job(f"last beat {name}", table, slot, 4.0, 2, queue="urgent", from_stream=True,
                               deadline=deadline)
        job.send = False
        await bench.post([job])
        hold = LastBeatHold(bench, job)
        await bench.send_packet(job)
        await hold.wait_rest()
        if not bench.expect(job, bench.now + 20 < deadline, f"all but its last beat in only by cycle "
                            f"{bench.now}, too close to its deadline {deadline}"):
            break

        # The release lands the handshake, or for offset 2 the first offer, in cycle D + offset
        await hold.release_at(deadline + offset - delays[offset])
        await bench.collect()
        packet = job.in_packet
        if offset < 2:
            job.expect_error = error("DEADLINE_PASSED", top_bench.job_model.DEADLINE_PASSED_LOADED)
            job.checks.append(check_end_after_beat)
            if bench.expect(job, packet is not None, "its last beat was never taken"):
                bench.expect(job, packet.last == deadline + offset,
                             f"last beat taken in cycle {packet.last}, the stimulus needs D + {offset} = "
                             f"{deadline + offset}")
        else:
            job.expect_error = error("MISSING_PACKET", regs.const("MISSING_DEADLINE"))
            job.checks.append(check_deadline_end)
            if bench.expect(job, packet is not None, "its last beat was never taken"):
                bench.expect(job, packet.offered == deadline + 2,
                             f"last beat first offered in cycle {packet.offered}, the stimulus needs D + 2 = "
                             f"{deadline + 2}")
        jobs.append(job)

    await bench.check_all(jobs)
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


@cocotb.test()
async def queued_job_at_deadline(dut):
    """A stream job that waits in the stream queue for its packet, or whose packet has been matched while
    the job waits for a sample buffer half, ends in the cycle in which TIMESTAMP reads D + 2."""
    bench, slots = await urgent_bench(dut, 1502)
    table, slot = slots["c64_142"]

    def ends_at(offset):
        def check(bench, job):
            want = (job.deadline + offset) % 2**32
            record = job.record
            bench.expect(job, record.start == record.stop == record.end == want,
                         f"timestamps {record.start}/{record.stop}/{record.end}, expected D + {offset} = {want}")
        return check

    # No packet at all
    now = await bench.read("TIMESTAMP")
    lonely = bench.decode_job("stream job with no packet", table, slot, 4.0, 10, queue="urgent", from_stream=True,
                              deadline=(now + 1500) % 2**32)
    lonely.send = False
    lonely.expect_error = error("MISSING_PACKET", regs.const("MISSING_DEADLINE"))
    lonely.checks.append(ends_at(2))
    await bench.post([lonely])
    await bench.collect()

    # Its packet, sent after the end, is dropped once the next stream job is queued
    after = bench.decode_job("stream job after it", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    await bench.send_packet(None, data=lonely.packet, tid=lonely.tag)
    await bench.run_jobs([after])
    await bench.expect_register("DROP_COUNT", 1)

    # Two memory jobs take both halves of context 1's sample buffer, so the stream job behind them waits
    # with its packet matched
    decoding = bench.decode_job("long urgent job", table, slot, 0.5, 10, queue="urgent")
    loaded = bench.decode_job("urgent job loaded behind it", table, slot, 4.0, 10, queue="urgent")
    assert decoding.model.iterations == 10 and not decoding.model.converged, "the long urgent frame converges"
    now = await bench.read("TIMESTAMP")
    held = bench.decode_job("stream job matched and held", table, slot, 4.0, 10, queue="urgent", from_stream=True,
                            deadline=(now + DEADLINE_AHEAD) % 2**32)
    held.expect_error = error("MISSING_PACKET", regs.const("MISSING_DEADLINE"))
    held.checks.append(ends_at(2))
    await bench.submit([decoding, loaded, held])
    await bench.wait_until(lambda: int(dut.s_axis_tvalid.value), 2_000, "the held job's first beat offered")
    offered = bench.now
    await bench.collect()
    await bench.check_all([lonely, after, decoding, loaded, held])

    # The stimulus: the packet waited at the port from before the deadline, and context 1 was full past it
    bench.expect(held, ts_later(held.deadline, offered), f"first beat offered in cycle {offered}, after the "
                 f"deadline {held.deadline}")
    if decoding.record is not None:
        bench.expect(held, ts_later(decoding.record.stop, (held.deadline + 2) % 2**32),
                     f"the job in the other buffer half stopped in cycle {decoding.record.stop}, before D + 2")
    packet = held.in_packet
    if bench.expect(held, packet is not None, "its packet was never taken"):
        bench.expect(held, not ts_later((held.deadline + 2) % 2**32, packet.first),
                     f"the first beat of its packet was taken in cycle {packet.first}, before the job ended")

    # The matched packet belongs to the ended job and is no drop
    await bench.expect_register("DROP_COUNT", 1)
    bench.finish()


@cocotb.test()
async def sample_stage_failure_timestamps(dut):
    """Stream jobs that fail in their sample stage take their timestamps from the end of their packet."""
    bench, slots = await urgent_bench(dut, 1503)
    table, slot = slots["c64_142"]
    bench.set_stream_gaps(0.5)

    # A packet 24 beats long, whose error comes at its last regular beat
    long = bench.decode_job("packet 24 beats long", table, slot, 4.0, 10, queue="urgent", from_stream=True)
    beats = len(long.packet) // 8
    long.packet = long.packet + bytes(8 * 24)
    long.expect_error = error("STREAM_LENGTH", regs.const("STREAM_LONG"))
    long.checks.append(check_tlast_timestamps)
    after = bench.decode_job("stream job after the long packet", table, slot, 4.0, 10, queue="urgent",
                             from_stream=True)
    await bench.run_jobs([long, after])

    # A stored HARQ record that cannot be read, with the packet waiting at the port
    base = bench.harq_process(table)
    await bench.set_harq_base(3, base)
    saved = bench.harq_state[base]
    size = len(top_bench.job_model.harq_image(table, *saved[1]))
    region = bench.mem.faults.add(base, size, AxiResp.SLVERR, writes=False)
    unreadable = bench.decode_job("combine with an unreadable process", table, slot, 4.0, 10, queue="urgent",
                                  from_stream=True, harq=(3, True))
    unreadable.expect_error = error("READ", regs.const("READ_HARQ"))
    unreadable.checks.append(check_tlast_timestamps)
    bench.harq_state[base] = saved
    after = bench.decode_job("stream job after the read error", table, slot, 4.0, 10, queue="urgent",
                             from_stream=True)
    await bench.run_jobs([unreadable, after])
    bench.mem.faults.remove(region)

    # The stimulus: each packet's drain ran well past the error that ended its job
    if long.in_packet is not None:
        bench.expect(long, long.in_packet.beats == beats + 24, f"{long.in_packet.beats} beats taken")
    failed_read = bench.monitor.last_read_cycle(base, base + size)
    if unreadable.in_packet is not None:
        bench.expect(unreadable, failed_read is not None and failed_read + beats <= unreadable.in_packet.last,
                     f"packet ended in cycle {unreadable.in_packet.last}, the failed record read returned in "
                     f"cycle {failed_read}")
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


# A packet cut short by TLAST ends its job once the sample words already formed are in the core's buffer
SHORT_AFTER_TLAST = (2, 8)
SHORT_BY = (1, 2, 3, 4, 5, 7, 10, 16, 33, 64, 100, 106)


check_short_timestamps = tlast_timestamps(*SHORT_AFTER_TLAST)


@cocotb.test()
async def short_packet_timestamps(dut):
    """Packets cut short by 1 to 106 beats end their jobs two to eight cycles after their TLAST handshake,
    with the stream at full rate and with gaps, and the next stream job decodes normally."""
    bench, slots = await urgent_bench(dut, 1504)
    table, slot = slots["c64_142"]
    for gaps in (0.0, 0.5):
        bench.set_stream_gaps(gaps)
        jobs = []
        for cut in SHORT_BY:
            short = bench.decode_job(f"packet {cut} beats short, stream gaps {gaps}", table, slot, 4.0, 10,
                                     queue="urgent", from_stream=True)
            assert cut < len(short.packet) // 8, "the cut leaves no beat"
            short.packet = short.packet[:-8 * cut]
            short.expect_error = error("STREAM_LENGTH", regs.const("STREAM_SHORT"))
            short.checks.append(check_short_timestamps)
            jobs.append(short)
        jobs.append(bench.decode_job(f"stream job after the short packets, stream gaps {gaps}", table, slot, 4.0,
                                     10, queue="urgent", from_stream=True))
        await bench.run_jobs(jobs)
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_stream_timing(build, test):
    top_bench.run_top(build, "test_stream_timing", test)
