# Deadlines of urgent stream jobs whose last beat is taken just before or just after them
import cocotb
import pytest

import irb_image
import irb_regs as regs
import top_bench
from test_deadline_cut import planned_offset, sync, unconverged_job
from test_stream_timing import LastBeatHold, held_probe
from top_bench import Bench, code_table, ts_diff, ts_later, ts_offset

TESTS = ("queued_last_beat_sweep", "idle_last_beat_sweep")

KNOWN = {}

# C64[142,71] on both builds keeps every point short
CODES = {"small": "c64_142_small", "large": "c64_142_large"}

# Every sweep must take a last beat at each of these cycles after D, on either side of the D + 1 limit
AIMED = range(-1, 4)

# Deadlines of the second job after the first job's STOP_TS. The second job's last beat is taken a few
# cycles after that stop and its go follows, so the first twenty cycles are taken one by one.
DENSE = range(-4, 21)
SPARSE = (24, 32, 48, 64, 100, 200, 400, 800, 1500)

# Cycles after D of the held last beat behind a first job from memory
MEMORY_AIMS = range(-2, 6)

# Last beat held and first offered this many cycles after the deadline, on an idle context 1
OFFER_AT = range(-12, 7)

# A beat offered from D + 4 on may wait for the end of its job, which the specification leaves open
TAKEN_AT_ONCE = 3

# Last beat of a packet sent without gaps taken this many cycles after the deadline, on an idle context 1
GAPLESS_AT = AIMED

# Far enough out for the descriptor fetch and all but the last beat
IDLE_AHEAD = 800

# Fixed read latency and no back-pressure, so a pair's timing after its doorbell repeats exactly
READ_LATENCY = 8
FIRST_ITER = 1
SECOND_ITER = 3
IDLE_ITER = 2

LIMIT = top_bench.URGENT_LIMIT
PASSED = top_bench.job_model.DEADLINE_PASSED
PASSED_LOADED = top_bench.job_model.DEADLINE_PASSED_LOADED
MISSING = regs.const("ERROR_MISSING_PACKET")
MISSING_DEADLINE = regs.const("MISSING_DEADLINE")

# A dispatched stream job is ended by its sample engine no earlier than D + 5
ENGINE_END = 5


async def stream_bench(dut, seed):
    bench = Bench(dut, seed)
    bench.check_end_ts = True
    bench.collect_limit = 60_000
    await bench.start(busy=0.0)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    bench.set_stream_gaps(0.0)
    await bench.configure(urgent_log2=5)
    name = CODES[bench.build]
    load = bench.load_job(f"load {name} into slot 0", 0, irb_image.read_hex(name))
    await bench.run_jobs([load])
    assert not bench.failures, "code table did not load:\n" + "\n".join(bench.failures)
    return bench, code_table(name)


def nothing_written(bench, job):
    addr, length = job.dst
    written = bench.monitor.first_write_cycle(addr, addr + length)
    bench.expect(job, written is None, f"ended with an error but wrote its output in cycle {written}")
    bench.expect(job, job.record.words[1] & 0xFFFF == 0 and job.record.words[2] == 0,
                 f"status words 0x{job.record.words[1]:08x} 0x{job.record.words[2]:08x} with an error")


def expected_error(taken_at):
    """The error and detail of a stream job whose last beat is taken at D + taken_at and whose go cannot come
    by D. A beat taken before D leaves the choice between a decode, a cut and DEADLINE_PASSED open."""
    if taken_at >= 2:
        return (MISSING, MISSING_DEADLINE)
    if taken_at >= 0:
        return (PASSED, PASSED_LOADED)
    return (0, None)


def deadline_outcome(writebacks=None):
    """A stream job with deadline D against the outcomes that the specification allows for the cycle L of its
    last beat's handshake, and against the Latency rule.

    With L before D the job decodes or is cut with its STOP_TS not after D, or ends with DEADLINE_PASSED
    (DETAIL 2) at D. With L at D or D + 1 it ends with DEADLINE_PASSED (DETAIL 2) in cycle L + 1. A last beat
    not taken by D + 1 ends the job with MISSING_PACKET (DETAIL 2), from D + 5 on once it is dispatched.
    `writebacks` are the planned W_t from the job's first row.
    """
    def check(bench, job):
        record, packet, deadline = job.record, job.in_packet, job.deadline
        last = packet.last if packet is not None and packet.beats == len(job.packet) // 8 else None
        before = last is not None and ts_later(deadline, last)
        in_time = last is not None and not ts_later(last, (deadline + 1) % 2**32)
        taken = "not taken" if last is None else f"taken at D {ts_offset(last, deadline):+d}"
        job.outcome = "decoded"
        stamps = f"START_TS/STOP_TS/END_TS D {ts_offset(record.start, deadline):+d}/" \
                 f"{ts_offset(record.stop, deadline):+d}/{ts_offset(record.end, deadline):+d}"

        if record.error == PASSED and record.detail == PASSED_LOADED:
            job.outcome = "DEADLINE_PASSED/2"
            bench.check_stream_passed(job)
            nothing_written(bench, job)
            return

        if record.error == MISSING and record.detail == MISSING_DEADLINE:
            job.outcome = "MISSING_PACKET/2"
            bench.expect(job, not in_time, f"MISSING_PACKET with its last beat {taken}, by D + 1")
            dispatched = packet is not None and not ts_later(packet.first, (deadline + 1) % 2**32)
            earliest = ENGINE_END if dispatched else 2
            bench.expect(job, record.start == record.stop == record.end
                         and earliest <= ts_offset(record.stop, deadline) <= LIMIT,
                         f"MISSING_PACKET with its last beat {taken} and {stamps}, expected all equal and "
                         f"D + {earliest} to D + {LIMIT}")
            bench.expect(job, packet is not None and packet.beats == len(job.packet) // 8,
                         "its packet was not taken through TLAST")
            nothing_written(bench, job)
            return

        if record.error:
            job.outcome = regs.ERROR_NAMES.get(record.error, hex(record.error)) + f"/{record.detail}"
            bench.fail(f"{job}: error {job.outcome} with its last beat {taken}, which no rule gives")
            return

        # Decoded, or cut by the core
        job.outcome = "cut" if record.cut else "decoded"
        if not bench.expect(job, before, f"{job.outcome} with its last beat {taken}, where DEADLINE_PASSED at "
                            "the cycle after the beat or MISSING_PACKET applies"):
            return
        bench.expect(job, not ts_later(record.stop, deadline),
                     f"{job.outcome} with its last beat {taken} and STOP_TS at D "
                     f"{ts_offset(record.stop, deadline):+d}, after the deadline")
        bench.expect(job, ts_diff(record.end, record.stop) <= LIMIT,
                     f"END_TS - STOP_TS is {ts_diff(record.end, record.stop)}")
        bench.expect(job, ts_offset(record.end, deadline) <= LIMIT,
                     f"END_TS is {ts_offset(record.end, deadline)} cycles after the deadline")

        # The model at the rows kept
        row_limit = record.rows if record.cut else None
        result, _ = top_bench.model_decode(job.table, job.samples, *job.params, job.max_iter, row_limit=row_limit)
        seen = (record.iterations, record.converged, record.weight, record.rows)
        want = (result.iterations, int(result.converged), result.syndrome_weight, result.rows)
        bench.expect(job, seen == want, f"(iterations, converged, weight, rows) {seen}, the model at the rows "
                     f"kept gives {want}")
        if record.cut:
            bench.expect(job, not result.converged, f"cut after {record.rows} rows, where the model has converged")
        if record.iterations == 0:
            bench.expect(job, record.start == record.stop,
                         f"no iteration with START_TS {record.start} and STOP_TS {record.stop}")
        elif record.cut and writebacks is not None:
            runs = sum(1 for w in writebacks[:job.max_iter] if not ts_later((record.start + w) % 2**32, deadline))
            bench.expect(job, runs == record.iterations,
                         f"START_TS {record.start} and the plan give {runs} iterations by the deadline, the "
                         f"record has {record.iterations}")
        job.out_bytes = top_bench.job_model.info_bytes(job.table, result.decisions, job.params[0])
        bench.check_output(job)
    return check


def expect_taken(bench, job, at, what="taken"):
    """The stimulus: the job's last beat taken (or first offered) at D + at."""
    packet = job.in_packet
    if not bench.expect(job, packet is not None, "its packet was never taken"):
        return False
    cycle = packet.last if what == "taken" else packet.offered
    return bench.expect(job, cycle == (job.deadline + at) % 2**32,
                        f"last beat {what} at D {ts_offset(cycle, job.deadline):+d}, the point needs D {at:+d}")


def outcome_line(name, job, deadline, extra=""):
    record, packet = job.record, job.in_packet
    if record is None:
        return f"{name}  {extra}  no record"

    def at(cycle):
        return "-" if cycle is None else f"{ts_offset(cycle, deadline):+d}"

    offered = at(packet.offered) if packet is not None else "-"
    last = at(packet.last) if packet is not None else "-"
    return (f"{name}  {extra}  {offered}  {last}  {getattr(job, 'outcome', '?')}  {record.iterations}  "
            f"{at(record.start)}  {at(record.stop)}  {at(record.end)}")


def write_report(bench, case, header, lines):
    report = "\n".join([header] + lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_stream_deadline_{case}_{bench.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)


def unreached(bench, what, taken_at):
    missed = sorted(set(AIMED) - taken_at)
    if missed:
        bench.fail(f"{what}: no point has its last beat taken at D {', '.join(f'{at:+d}' for at in missed)}")


async def stream_pair(bench, table, label, first_stream, deadline_at=None):
    """Two urgent jobs for one doorbell, the second a stream job whose packet is sent at once, so its last
    beat waits while the first decodes. The second's deadline is `deadline_at` cycles after the doorbell."""
    await sync(bench)
    posted = bench.now
    deadline = 0 if deadline_at is None else (posted + deadline_at) % 2**32
    first = unconverged_job(bench, f"{label}: first job", table, FIRST_ITER, queue="urgent",
                            from_stream=first_stream)
    second = unconverged_job(bench, f"{label}: second job", table, SECOND_ITER, queue="urgent", from_stream=True,
                             deadline=deadline)
    return first, second, posted


async def held_reference(bench, table, source, first_stream):
    """The pair without a deadline: the first job's STOP_TS after the doorbell, the cycles from that stop to
    the handshake of the second job's held last beat, and the second job's planned W_t."""
    first, second, posted = await stream_pair(bench, table, f"reference, first job from {source}", first_stream)
    await bench.submit([first, second])
    await bench.collect()
    await bench.check_all([first, second])
    assert first.record is not None and second.record is not None, f"the {source} reference pair did not complete"
    assert second.in_packet is not None, f"the {source} reference second job's packet was not taken"
    assert second.record.iterations == SECOND_ITER, f"{source} reference second job: {second.record}"
    stop_at = ts_diff(first.record.stop, posted)
    held = ts_diff(second.in_packet.last, first.record.stop)
    offset = planned_offset(bench, second, table)
    writebacks = top_bench.job_model.last_writebacks(table, bench.pipes, SECOND_ITER, offset)
    bench.log.info("%s reference: first STOP_TS %d, second job's last beat offered %d and taken %d, START_TS %d "
                   "cycles after the doorbell, offset %d, W_t %s", source, stop_at,
                   ts_diff(second.in_packet.offered, posted), stop_at + held,
                   ts_diff(second.record.start, posted), offset, writebacks)
    bench.expect(second, ts_later(second.in_packet.last, second.in_packet.offered),
                 f"the {source} reference second job's last beat was not held")
    return stop_at, held, writebacks, int(first.record.cut) + int(second.record.cut)


@cocotb.test()
async def queued_last_beat_sweep(dut):
    """The second of two urgent jobs, a stream job whose last beat is held while the first decodes, with its
    deadline swept over the first job's stop. The first job takes its samples from the stream, and then from
    memory."""
    bench, table = await stream_bench(dut, 1601)

    lines = []
    cuts = 0
    for source, first_stream in (("stream", True), ("memory", False)):
        stop_at, held, writebacks, reference_cuts = await held_reference(bench, table, source, first_stream)
        cuts += reference_cuts

        # A deadline delta after the first STOP_TS aims the held last beat at D + held - delta
        if first_stream:
            deltas = list(DENSE) + list(SPARSE)
        else:
            deltas = [held - aim for aim in MEMORY_AIMS]
        taken_at = set()
        for delta in deltas:
            aim = held - delta
            first, second, posted = await stream_pair(bench, table, f"first job from {source}, deadline at its "
                                                      f"STOP_TS {delta:+d}", first_stream, stop_at + delta)
            second.expect_error = expected_error(aim)
            second.checks.append(deadline_outcome(writebacks))
            failed = len(bench.failures)
            await bench.submit([first, second])
            await bench.collect()
            await bench.check_all([first, second])

            # The stimulus: the first job's stop where the reference had it, the last beat held past it and,
            # near D + 1, taken where the point aims it
            if first.record is not None:
                seen = ts_diff(first.record.stop, posted)
                bench.expect(first, seen == stop_at, f"STOP_TS {seen} cycles after the doorbell, the reference "
                             f"{stop_at}, so the deadline does not fall where the point puts it")
            packet = second.in_packet
            if packet is not None and first.record is not None:
                bench.expect(second, ts_later(first.record.stop, packet.offered),
                             f"last beat offered in cycle {packet.offered}, after the first job's STOP_TS "
                             f"{first.record.stop}, so it was not held")
            if aim in AIMED:
                expect_taken(bench, second, aim)
            if packet is not None:
                taken_at.add(ts_offset(packet.last, second.deadline))
            for job in (first, second):
                if job.record is not None:
                    cuts += job.record.cut
            lines.append(outcome_line(f"{source}  {delta:+d}", second, second.deadline,
                                      f"{len(bench.failures) - failed}"))
        unreached(bench, f"first job from {source}", taken_at)

    write_report(bench, "queued", "first job  D - first STOP_TS  failures  last beat offered  taken  outcome  "
                 "iterations  START_TS  STOP_TS  END_TS (cycles after D)", lines)
    await bench.expect_register("CUT_COUNT", cuts)
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


async def send_gapless(bench, job, cycle):
    """Starts the job's packet at the falling edge where the monitor reads `cycle`, with no gap between its
    beats, and gives that cycle."""
    if bench.now + 1 >= cycle:
        raise AssertionError(f"packet start planned for cycle {cycle}, but the bench is at cycle {bench.now}")
    bench.source.pause = True
    await bench.send_packet(job)
    await bench.wait_until(lambda: bench.now >= cycle, cycle - bench.now + 2, f"cycle {cycle}")
    bench.source.pause = False
    return bench.now


async def gapless_probe(bench, table):
    """Runs a stream job with no deadline on an idle context 1, its packet sent without gaps once the job is
    in the stream queue, and gives the job and the cycle of the packet's start."""
    probe = unconverged_job(bench, "probe without gaps or deadline", table, IDLE_ITER, queue="urgent",
                            from_stream=True)
    probe.send = False
    await bench.post([probe])
    started = await send_gapless(bench, probe, bench.now + IDLE_AHEAD // 2)
    await bench.collect()
    return probe, started


@cocotb.test()
async def idle_last_beat_sweep(dut):
    """A stream job on an idle context 1, its last beat held and first offered from 12 cycles before its
    deadline to 6 cycles after it, and its packet sent without gaps with the last beat taken from D - 1 to
    D + 3."""
    bench, table = await stream_bench(dut, 1602)

    # Cycles from the release of the held last beat to its offer and handshake
    probe, released = await held_probe(bench, table, 0, IDLE_ITER)
    await bench.check_all([probe])
    assert probe.in_packet is not None, "the probe's packet was never taken"
    offer_delay = probe.in_packet.offered - released
    bench.log.info("last beat offered %d and taken %d cycles after its release", offer_delay,
                   probe.in_packet.last - released)

    lines = []
    cuts = 0
    for at in OFFER_AT:
        deadline = (bench.now + IDLE_AHEAD) % 2**32
        job = unconverged_job(bench, f"last beat held and offered at D {at:+d}", table, IDLE_ITER, queue="urgent",
                              from_stream=True, deadline=deadline)
        job.send = False
        job.expect_error = expected_error(at)
        job.checks.append(deadline_outcome())
        failed = len(bench.failures)
        await bench.post([job])
        hold = LastBeatHold(bench, job)
        await bench.send_packet(job)
        await hold.wait_rest()
        if not bench.expect(job, bench.now + 20 < deadline, f"all but its last beat in only by cycle "
                            f"{bench.now}, too close to its deadline {deadline}"):
            break
        await hold.release_at(deadline + at - offer_delay)
        await bench.collect()
        await bench.check_all([job])

        # The stimulus: the first offer of the last beat where the point puts it, and the handshake with it
        # while the job can still take it
        if expect_taken(bench, job, at, "offered") and at <= TAKEN_AT_ONCE:
            expect_taken(bench, job, at)
        if job.record is not None:
            cuts += job.record.cut
        lines.append(outcome_line(f"held  {at:+d}", job, deadline, f"{len(bench.failures) - failed}"))

    # Cycles from the start of a packet without gaps to its first and last handshake
    probe, started = await gapless_probe(bench, table)
    await bench.check_all([probe])
    assert probe.in_packet is not None, "the gapless probe's packet was never taken"
    delays = tuple(cycle - started for cycle in (probe.in_packet.first, probe.in_packet.offered,
                                                 probe.in_packet.last))
    last_delay = delays[2]
    bench.log.info("packet without gaps: first beat taken, last beat offered and taken %d, %d and %d cycles "
                   "after its start", *delays)

    for at in GAPLESS_AT:
        await sync(bench)
        deadline = (bench.now + IDLE_AHEAD) % 2**32
        job = unconverged_job(bench, f"packet without gaps, last beat taken at D {at:+d}", table, IDLE_ITER,
                              queue="urgent", from_stream=True, deadline=deadline)
        job.send = False
        job.expect_error = expected_error(at)
        job.checks.append(deadline_outcome())
        failed = len(bench.failures)
        await bench.post([job])
        started = await send_gapless(bench, job, deadline + at - last_delay)
        await bench.collect()
        await bench.check_all([job])

        # The stimulus: the job in the stream queue before its packet starts, its packet taken as the probe's
        # was, and so its first beats well before D and its last beat at D + at
        fetched = bench.fetch_cycle(job)
        bench.expect(job, fetched is not None and fetched + top_bench.FETCH_MARGIN < started,
                     f"descriptor read in cycle {fetched}, too close to its packet's start in cycle {started}")
        if expect_taken(bench, job, at):
            packet = job.in_packet
            seen = tuple(cycle - started for cycle in (packet.first, packet.offered, packet.last))
            bench.expect(job, seen == delays and ts_later(deadline, packet.first),
                         f"first beat taken, last beat offered and taken {seen} cycles after the packet's start "
                         f"in cycle {started}, where the probe's took {delays}")
        if job.record is not None:
            cuts += job.record.cut
        lines.append(outcome_line(f"gapless  {at:+d}", job, deadline, f"{len(bench.failures) - failed}"))

    write_report(bench, "idle", "last beat  D +  failures  offered  taken  outcome  iterations  START_TS  "
                 "STOP_TS  END_TS (cycles after D)", lines)
    await bench.expect_register("CUT_COUNT", cuts)
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_stream_deadline(build, test):
    top_bench.run_top(build, "test_stream_deadline", test)
