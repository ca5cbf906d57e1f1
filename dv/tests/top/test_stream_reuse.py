# Stream jobs that end before the rest of their packet, with their window slot taken by later urgent jobs
from dataclasses import dataclass

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiResp

import irb_regs as regs
import top_bench
from top_bench import ts_diff, ts_later, urgent_bench

KNOWN = {}

# Urgent jobs the block holds, and stream jobs its stream queue holds
WINDOW = 8
STREAM_QUEUE = regs.const("STREAM_QUEUE_DEPTH")

# Far enough out for the descriptor fetch and the first part of the packet
DEADLINE_AHEAD = 1500

# A dispatched stream job that misses its deadline ends at the earliest at D + 5
EARLIEST_END = 5

# A stream job that fails in its sample stage ends two cycles after its packet's TLAST handshake
AFTER_TLAST = 2

# Cycle watchdog for the records of each case
RECORD_LIMIT = 40_000


@dataclass
class Case:
    name: str
    seed: int
    stop: object        # beats accepted before the source stops: a count, or "middle", "before last"
    post: object        # the later jobs: "prefill" before the first job ends, else cycles after its record
    rest_after: int     # cycles from the fetch of the later jobs to the rest of the packet
    later: str          # the later urgent jobs in ring order, S from the stream and M from memory
    reuse_tag: bool = False
    gaps: float = 0.0   # stream gaps after the rest is sent


def error(name, detail):
    return (regs.const(f"ERROR_{name}"), detail)


def stop_beats(case, beats):
    if case.stop == "middle":
        return beats // 2
    if case.stop == "before last":
        return beats - 1
    return case.stop


def fetched_ahead(later, free):
    """How many of the later jobs the urgent ring fetches with `free` window slots, the rest of the packet
    pending. Fetching stops when the stream queue holds four jobs, whatever the type of the next job."""
    stream = 0
    for count, kind in enumerate(later):
        if count == free or stream == STREAM_QUEUE:
            return count
        stream += kind == "S"
    return min(len(later), free)


class MidPacketStop:
    """Lets exactly `count` beats of the next packet through and then holds TVALID low until release()."""

    def __init__(self, bench, count):
        self.bench = bench
        self.count = count
        self.accepted = 0
        self.first = None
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
                if self.first is None:
                    self.first = self.bench.now

            # The source loads its next beat at the coming edge, so the pause must be set in this cycle
            if self.held and self.accepted >= self.count:
                self.bench.source.pause = True

    async def wait(self, limit=20_000):
        await self.bench.wait_until(lambda: self.accepted >= self.count, limit, f"{self.count} beats taken")

    def release(self):
        self.held = False
        self.bench.source.pause = False


def later_jobs(bench, table, slot, case, first):
    jobs = []
    reuse = case.reuse_tag
    for number, kind in enumerate(case.later):
        stream = kind == "S"
        tag = first.tag if stream and reuse else None
        reuse = reuse and not stream
        source = "stream" if stream else "memory"
        job = bench.decode_job(f"{case.name}: later urgent job {number} from {source}", table, slot, 4.0, 10,
                               queue="urgent", from_stream=stream, tag=tag)
        jobs.append(job)
    return jobs


# Record checks

def ends_at_deadline(bench, job):
    """MISSING_PACKET from the sample engine, at D + 5 at the earliest."""
    record = job.record
    earliest = (job.deadline + EARLIEST_END) % 2**32
    bench.expect(job, record.start == record.stop == record.end,
                 f"timestamps {record.start}/{record.stop}/{record.end} differ")
    bench.expect(job, not ts_later(earliest, record.end),
                 f"ended in cycle {record.end}, before D + {EARLIEST_END} = {earliest}")


def ends_queued(bench, job):
    """MISSING_PACKET without a dispatch, at D + 2."""
    record = job.record
    want = (job.deadline + 2) % 2**32
    bench.expect(job, record.start == record.stop == record.end == want,
                 f"timestamps {record.start}/{record.stop}/{record.end}, expected D + 2 = {want}")


def ends_after_tlast(bench, job):
    record, packet = job.record, job.in_packet
    if not bench.expect(job, packet is not None, "its packet was never taken through TLAST"):
        return
    want = packet.last + AFTER_TLAST
    bench.expect(job, record.start == record.stop == record.end == want,
                 f"timestamps {record.start}/{record.stop}/{record.end}, expected {want}, {AFTER_TLAST} cycles "
                 f"after the TLAST handshake in cycle {packet.last}")


def whole_packet(beats):
    def check(bench, job):
        packet = job.in_packet
        if bench.expect(job, packet is not None, "its packet was never taken through TLAST"):
            bench.expect(job, packet.beats == beats, f"{packet.beats} beats taken as its packet, expected {beats}")
    return check


def starts_after(first):
    """Context 1's sample engine takes no job until the ended job's TLAST is in."""
    def check(bench, job):
        record, packet = job.record, first.in_packet
        if record.error or packet is None:
            return
        bench.expect(job, ts_later(record.start, packet.last),
                     f"START_TS {record.start}, not after the TLAST of {first} in cycle {packet.last}")
    return check


def same_timestamps(bench, job):
    record = job.record
    bench.expect(job, record.start == record.stop == record.end,
                 f"timestamps {record.start}/{record.stop}/{record.end} of a job that never decoded")


# Stimulus checks

def expect_fetched(bench, first, jobs, before, after=None):
    """The later jobs took window slots while the rest of the first job's packet was pending."""
    for job in jobs:
        fetched = bench.fetch_cycle(job)
        if not bench.expect(first, fetched is not None and fetched + top_bench.FETCH_MARGIN <= before,
                            f"{job} fetched in cycle {fetched}, not {top_bench.FETCH_MARGIN} cycles before the rest "
                            f"of the packet in cycle {before}"):
            continue
        if after is not None:
            bench.expect(first, ts_later(fetched, after), f"{job} fetched in cycle {fetched}, not after the "
                         f"first job ended in cycle {after}, so the window was not full")


async def wait_fetched(bench, jobs):
    """Waits until the jobs' descriptors have been read and taken into the window."""
    for job in jobs:
        await bench.wait_until(lambda job=job: bench.fetch_cycle(job) is not None, 5_000, f"the fetch of {job}")
    await bench.cycles(top_bench.FETCH_MARGIN)


async def pause(bench, cycles):
    if cycles:
        await bench.cycles(cycles)


async def post_later(bench, first, case, later, records=1):
    """Posts the later jobs before or after the first job's record, takes the records up to that one and waits
    for the fetch of every later job that fits while the rest of the packet is pending. Returns the jobs
    fetched and, of them, those that could only take a window slot once the first job had retired."""
    before = later[:fetched_ahead(case.later, WINDOW - 1)]
    if case.post == "prefill":
        await bench.post(later)
        await wait_fetched(bench, before)
    await bench.collect(count=records, limit=RECORD_LIMIT)
    if case.post != "prefill":
        await pause(bench, case.post)
        await bench.post(later)
        before = []
    ahead = later[:fetched_ahead(case.later, WINDOW)]
    await wait_fetched(bench, ahead)
    waited = ahead[len(before):] if before else []
    for job in waited:
        fetched = bench.fetch_cycle(job)
        bench.log.info("%s fetched in cycle %d, %d cycles after the first job's END_TS", job, fetched,
                       ts_diff(fetched, first.record.end))
    await pause(bench, case.rest_after)
    return ahead, waited


async def stop_first(bench, first, count):
    """Posts the first job and sends its packet up to `count` beats, returning the stop."""
    first.send = False
    await bench.post([first])
    stop = MidPacketStop(bench, count)
    await bench.send_packet(first)
    await stop.wait()
    return stop


async def send_rest(bench, stop, jobs, gaps):
    """The rest of the first packet, then the later jobs' packets in ring order."""
    released = bench.now
    bench.log.info("rest of the packet sent from cycle %d, %d of its beats taken before", released,
                   bench.monitor.in_beats)
    stop.release()
    bench.set_stream_gaps(gaps)
    for job in jobs:
        if job.packet is not None and job.send:
            await bench.send_packet(job)
    return released


async def collect_rest(bench):
    """Takes every record, and on a hang says how far the input stream got."""
    try:
        await bench.collect(limit=RECORD_LIMIT)
    except AssertionError:
        monitor, dut = bench.monitor, bench.dut
        packets = ", ".join(f"TID {p.tid} {p.beats} beats {p.first}-{p.last}" for p in monitor.in_packets[-4:])
        bench.log.error("input stream at the hang: last packets %s, %d beats of the next, TVALID %s TREADY %s",
                        packets, monitor.in_beats, dut.s_axis_tvalid.value, dut.s_axis_tready.value)
        raise


# Deadline after the dispatch

async def deadline_case(dut, case):
    """A dispatched stream job whose source stops in mid-packet ends at its deadline, later urgent jobs take
    window slots, and the rest of its packet is consumed before their packets decode."""
    bench, slots = await urgent_bench(dut, case.seed)
    table, slot = slots["c64_142"]
    now = await bench.read("TIMESTAMP")
    first = bench.decode_job(f"{case.name}: stream job cut at its deadline", table, slot, 4.0, 10, queue="urgent",
                             from_stream=True, deadline=(now + DEADLINE_AHEAD) % 2**32)
    beats = len(first.packet) // 8
    first.expect_error = error("MISSING_PACKET", regs.const("MISSING_DEADLINE"))
    first.checks += [ends_at_deadline, whole_packet(beats)]
    later = later_jobs(bench, table, slot, case, first)
    for job in later:
        job.checks.append(starts_after(first))

    count = stop_beats(case, beats)
    stop = await stop_first(bench, first, count)
    bench.expect(first, ts_later(first.deadline, bench.now), f"{count} beats in only by cycle {bench.now}, after "
                 f"its deadline {first.deadline}")
    ahead, waited = await post_later(bench, first, case, later)
    bench.expect(first, bench.monitor.in_beats == count,
                 f"{bench.monitor.in_beats} beats of its packet taken before the rest was sent, the source sent "
                 f"{count}")

    released = await send_rest(bench, stop, later, case.gaps)
    await collect_rest(bench)
    await bench.check_all([first] + later)
    expect_fetched(bench, first, ahead, released)
    if first.record is not None:
        expect_fetched(bench, first, waited, released, after=first.record.end)
        bench.expect(first, ts_later(released, first.record.end),
                     f"ended in cycle {first.record.end}, after the rest of its packet was sent in cycle {released}")
    await bench.expect_register("DROP_COUNT", 0)
    await bench.expect_register("JOB_ERR_COUNT", 1)
    bench.finish()


# Deadline before the dispatch, with the packet matched

async def matched_case(dut, case):
    """Two urgent jobs hold both halves of context 1's sample buffer, so a stream job behind them has its
    packet matched and ends at D + 2 without a dispatch. Its packet then flows, the source stops in
    mid-packet, and later urgent jobs take its window slot before the rest comes."""
    bench, slots = await urgent_bench(dut, case.seed)
    table, slot = slots["c64_142"]
    decoding = bench.decode_job(f"{case.name}: long urgent job", table, slot, 0.5, 10, queue="urgent")
    loaded = bench.decode_job(f"{case.name}: urgent job loaded behind it", table, slot, 4.0, 10, queue="urgent")
    assert decoding.model.iterations == 10 and not decoding.model.converged, "the long urgent frame converges"
    now = await bench.read("TIMESTAMP")
    first = bench.decode_job(f"{case.name}: stream job matched and held", table, slot, 4.0, 10, queue="urgent",
                             from_stream=True, deadline=(now + 2 * DEADLINE_AHEAD) % 2**32)
    beats = len(first.packet) // 8
    first.expect_error = error("MISSING_PACKET", regs.const("MISSING_DEADLINE"))
    first.checks += [ends_queued, whole_packet(beats)]
    later = later_jobs(bench, table, slot, case, first)
    for job in later:
        job.checks.append(starts_after(first))

    first.send = False
    await bench.post([decoding, loaded, first])
    count = stop_beats(case, beats)
    stop = MidPacketStop(bench, count)
    await bench.send_packet(first)
    await bench.wait_until(lambda: int(dut.s_axis_tvalid.value), 2_000, "the first beat offered")
    offered = bench.now
    await stop.wait()
    ahead, waited = await post_later(bench, first, case, later, records=3)

    released = await send_rest(bench, stop, later, case.gaps)
    await collect_rest(bench)
    await bench.check_all([decoding, loaded, first] + later)
    expect_fetched(bench, first, ahead, released)

    # The packet waited at the port from before the deadline, and context 1 was full past D + 2
    bench.expect(first, ts_later(first.deadline, offered), f"first beat offered in cycle {offered}, after the "
                 f"deadline {first.deadline}")
    if decoding.record is not None:
        bench.expect(first, ts_later(decoding.record.stop, (first.deadline + 2) % 2**32),
                     f"the job in the other buffer half stopped in cycle {decoding.record.stop}, before D + 2")
    bench.expect(first, stop.first is not None and not ts_later((first.deadline + 2) % 2**32, stop.first),
                 f"first beat of its packet taken in cycle {stop.first}, before the job ended")
    await bench.expect_register("DROP_COUNT", 0)
    await bench.expect_register("JOB_ERR_COUNT", 1)
    bench.finish()


# The source never sends the rest and goes on with the next job's packet

async def never_case(dut, case):
    """The source gives up the first job's packet in mid-packet and sends the next job's packet instead.

    The block reads TID on the first beat only, so those beats are the rest of the first packet through their
    TLAST: consumed, not dropped, and never the next job's samples. That job ends with MISSING_PACKET
    (DETAIL 1) when the packet after it comes, and every other job decodes."""
    bench, slots = await urgent_bench(dut, case.seed)
    table, slot = slots["c64_142"]
    now = await bench.read("TIMESTAMP")
    first = bench.decode_job(f"{case.name}: stream job cut at its deadline", table, slot, 4.0, 10, queue="urgent",
                             from_stream=True, deadline=(now + DEADLINE_AHEAD) % 2**32)
    count = stop_beats(case, len(first.packet) // 8)
    later = later_jobs(bench, table, slot, case, first)
    lost = next(job for job in later if job.packet is not None)
    lost.send = False
    lost.expect_error = error("MISSING_PACKET", regs.const("MISSING_SKIPPED"))
    lost.checks.append(same_timestamps)
    first.expect_error = error("MISSING_PACKET", regs.const("MISSING_DEADLINE"))
    first.checks += [ends_at_deadline, whole_packet(count + len(lost.packet) // 8)]
    for job in later:
        job.checks.append(starts_after(first))

    # One packet: the head of the first job's, then the whole of the next stream job's with its own TID
    head = first.packet[:8 * count]
    first.packet = head + lost.packet
    first.send = False
    await bench.post([first])
    stop = MidPacketStop(bench, count)
    await bench.send_packet(first, tid=[first.tag] * len(head) + [lost.tag] * len(lost.packet))
    await stop.wait()
    ahead, waited = await post_later(bench, first, case, later)

    released = await send_rest(bench, stop, later, case.gaps)
    await collect_rest(bench)
    await bench.check_all([first] + later)
    expect_fetched(bench, first, ahead, released)
    if first.record is not None:
        expect_fetched(bench, first, waited, released, after=first.record.end)
    packet = first.in_packet
    if lost.record is not None and packet is not None:
        bench.expect(lost, ts_later(lost.record.end, packet.last),
                     f"ended in cycle {lost.record.end}, before the TLAST of its beats in cycle {packet.last}")
    await bench.expect_register("DROP_COUNT", 0)
    await bench.expect_register("JOB_ERR_COUNT", 2)
    bench.finish()


# HARQ read error

async def harq_case(dut, case):
    """A combining stream job whose stored record cannot be read drains its packet, and the source stops in
    mid-packet. The job ends only at its TLAST, so it keeps its window slot, no record is written meanwhile
    and the later urgent jobs decode once the rest has come."""
    bench, slots = await urgent_bench(dut, case.seed)
    table, slot = slots["c64_142"]
    proc = 3
    base = bench.harq_process(table)
    await bench.set_harq_base(proc, base)
    saved = bench.harq_state[base]
    size = len(top_bench.job_model.harq_image(table, *saved[1]))
    region = bench.mem.faults.add(base, size, AxiResp.SLVERR, writes=False)
    first = bench.decode_job(f"{case.name}: stream job with an unreadable process", table, slot, 4.0, 10,
                             queue="urgent", from_stream=True, harq=(proc, True))
    bench.harq_state[base] = saved
    beats = len(first.packet) // 8
    first.expect_error = error("READ", regs.const("READ_HARQ"))
    first.checks += [ends_after_tlast, whole_packet(beats)]
    later = later_jobs(bench, table, slot, case, first)
    for job in later:
        job.checks.append(starts_after(first))

    stop = await stop_first(bench, first, stop_beats(case, beats))
    failed_read = bench.monitor.last_read_cycle(base, base + size)
    bench.expect(first, failed_read is not None and failed_read < stop.first,
                 f"first beat of its packet taken in cycle {stop.first}, the read of its process returned in cycle "
                 f"{failed_read}")
    await bench.post(later)
    ahead = later[:fetched_ahead(case.later, WINDOW - 1)]
    await wait_fetched(bench, ahead)
    await pause(bench, case.rest_after)

    # Records are written in ring order and the first job ends at its TLAST, so none is written yet
    tail = await bench.read("CPL_TAIL")
    bench.expect(first, tail == bench.cpl_head, f"CPL_TAIL moved to {tail} from {bench.cpl_head} while the rest of "
                 f"its packet was held")
    released = await send_rest(bench, stop, later, case.gaps)
    await collect_rest(bench)
    bench.mem.faults.remove(region)
    await bench.check_all([first] + later)
    expect_fetched(bench, first, ahead, released)
    await bench.expect_register("DROP_COUNT", 0)
    await bench.expect_register("JOB_ERR_COUNT", 1)
    bench.finish()


# Cases: where the source stops, when the later jobs are posted, how long the rest waits, the later jobs
CASES = {
    deadline_case: (
        Case("deadline_first_beat", 1601, 1, 0, 0, "SSSSSSSS"),
        Case("deadline_middle_full_window", 1602, "middle", "prefill", 0, "MMMMSSSS"),
        Case("deadline_before_last_full_window", 1603, "before last", "prefill", 1500, "SSSMMMMS", gaps=0.2),
        Case("deadline_middle_full_window_memory_last", 1607, "middle", "prefill", 0, "SSSMMMMM"),
        Case("deadline_middle_free_slot", 1604, "middle", "prefill", 0, "MMMSS"),
        Case("deadline_middle_late_post_same_tag", 1605, "middle", 800, 300, "MMMMSSSS", reuse_tag=True),
        Case("deadline_ten_beats_alternating", 1606, 10, 0, 3000, "SMSMSMSM", gaps=0.2),
    ),
    matched_case: (
        Case("matched_middle", 1631, "middle", 0, 0, "MMMMSSSS"),
        Case("matched_first_beat", 1632, 1, 600, 1000, "SMMMMSSS", gaps=0.2),
    ),
    never_case: (
        Case("never_middle", 1611, "middle", 0, 200, "SSSS"),
        Case("never_before_last_full_window", 1612, "before last", "prefill", 0, "MMMMSSSS", gaps=0.2),
        Case("never_first_beat_same_tag", 1613, 1, 400, 0, "SSSMMM", reuse_tag=True),
    ),
    harq_case: (
        Case("harq_first_beat", 1621, 1, "prefill", 500, "SSSSSSSS"),
        Case("harq_middle_full_window", 1622, "middle", "prefill", 2000, "MMMMSSSS", gaps=0.2),
    ),
}


def case_test(run, case):
    async def test(dut):
        await run(dut, case)
    test.__doc__ = run.__doc__
    return cocotb.test(name=case.name)(test)


for run, cases in CASES.items():
    for case in cases:
        globals()[case.name] = case_test(run, case)

TESTS = tuple(case.name for cases in CASES.values() for case in cases)


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_stream_reuse(build, test):
    top_bench.run_top(build, "test_stream_reuse", test)
