# Deadlines of urgent stream jobs whose last beat is taken just before them
import cocotb
import pytest

import irb_image
import irb_regs as regs
import top_bench
from test_deadline_cut import planned_offset, sync, unconverged_job
from test_stream_timing import LastBeatHold, held_probe
from top_bench import Bench, code_table, ts_diff, ts_later, ts_offset

TESTS = ("queued_last_beat_sweep", "idle_last_beat_sweep")

KNOWN = {"queued_last_beat_sweep": "a dispatched stream job whose held last beat is taken at D + 2 or D + 3 ends "
                                   "with MISSING_PACKET in the cycle after that beat, before D + 5"}

# C64[142,71] on both builds keeps every point short
CODES = {"small": "c64_142_small", "large": "c64_142_large"}

# Deadlines of the second job after the first job's STOP_TS. The second job's last beat is taken a few
# cycles after that stop and its go follows, so the first twenty cycles are taken one by one.
DENSE = range(-4, 21)
SPARSE = (24, 32, 48, 64, 100, 200, 400, 800, 1500)

# Last beat first offered this many cycles before the deadline, on an idle context 1
OFFER_BEFORE = range(0, 13)

# Far enough out for the descriptor fetch and all but the last beat
IDLE_AHEAD = 800

# Fixed read latency and no back-pressure, so a pair's timing after its doorbell repeats exactly
READ_LATENCY = 8
FIRST_ITER = 1
SECOND_ITER = 3
IDLE_ITER = 2

LIMIT = top_bench.URGENT_LIMIT
PASSED = top_bench.job_model.DEADLINE_PASSED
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


def deadline_outcome(writebacks=None):
    """A stream job with deadline D against the outcomes that the specification allows for the cycle L of its
    last beat's handshake, and against the Latency rule.

    With L before D the job decodes or is cut with its STOP_TS not after D, or ends with DEADLINE_PASSED
    (DETAIL 2) at D. With L at D or D + 1 it ends with DEADLINE_PASSED (DETAIL 2) in cycle L + 1. A last beat
    not taken by D + 1 ends the job with MISSING_PACKET (DETAIL 2). `writebacks` are the planned W_t from the
    job's first row.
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

        if record.error == PASSED and record.detail == top_bench.job_model.DEADLINE_PASSED_LOADED:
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
                         f"MISSING_PACKET with {stamps}, expected all equal and D + {earliest} to D + {LIMIT}")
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


async def stream_pair(bench, table, label, deadline_at=None):
    """Two urgent stream jobs for one doorbell, the second's packet sent behind the first's, so its last
    beat waits while the first decodes. The second's deadline is `deadline_at` cycles after the doorbell."""
    await sync(bench)
    posted = bench.now
    deadline = 0 if deadline_at is None else (posted + deadline_at) % 2**32
    first = unconverged_job(bench, f"{label}: first job", table, FIRST_ITER, queue="urgent", from_stream=True)
    second = unconverged_job(bench, f"{label}: second job", table, SECOND_ITER, queue="urgent", from_stream=True,
                             deadline=deadline)
    return first, second, posted


@cocotb.test()
async def queued_last_beat_sweep(dut):
    """The second of two urgent stream jobs, its last beat held while the first decodes, with its deadline
    swept over the first job's stop."""
    bench, table = await stream_bench(dut, 1601)

    # Reference pair without a deadline
    first, second, posted = await stream_pair(bench, table, "reference")
    await bench.submit([first, second])
    await bench.collect()
    await bench.check_all([first, second])
    assert first.record is not None and second.record is not None, "the reference pair did not complete"
    assert second.in_packet is not None, "the reference second job's packet was not taken"
    assert second.record.iterations == SECOND_ITER, f"reference second job: {second.record}"
    stop_at = ts_diff(first.record.stop, posted)
    last_at = ts_diff(second.in_packet.last, posted)
    offset = planned_offset(bench, second, table)
    writebacks = top_bench.job_model.last_writebacks(table, bench.pipes, SECOND_ITER, offset)
    bench.log.info("reference: first STOP_TS %d, second job's last beat offered %d and taken %d, START_TS %d "
                   "cycles after the doorbell, offset %d, W_t %s", stop_at,
                   ts_diff(second.in_packet.offered, posted), last_at, ts_diff(second.record.start, posted),
                   offset, writebacks)
    bench.expect(second, ts_later(second.in_packet.last, second.in_packet.offered),
                 "the reference second job's last beat was not held")

    lines = []
    taken_at = set()
    cuts = int(second.record.cut) + int(first.record.cut)
    for delta in list(DENSE) + list(SPARSE):
        first, second, posted = await stream_pair(bench, table, f"deadline at first STOP_TS {delta:+d}",
                                                  stop_at + delta)
        second.expect_error = (0, None)
        second.checks.append(deadline_outcome(writebacks))
        failed = len(bench.failures)
        await bench.submit([first, second])
        await bench.collect()
        await bench.check_all([first, second])

        # The stimulus: the first job's stop where the reference had it, and the last beat held past it
        if first.record is not None:
            seen = ts_diff(first.record.stop, posted)
            bench.expect(first, seen == stop_at, f"STOP_TS {seen} cycles after the doorbell, the reference "
                         f"{stop_at}, so the deadline does not fall where the point puts it")
        packet = second.in_packet
        if packet is not None and first.record is not None:
            bench.expect(second, ts_later(first.record.stop, packet.offered),
                         f"last beat offered in cycle {packet.offered}, after the first job's STOP_TS "
                         f"{first.record.stop}, so it was not held")
        if packet is not None:
            taken_at.add(ts_offset(packet.last, second.deadline))
        for job in (first, second):
            if job.record is not None:
                cuts += job.record.cut
        lines.append(outcome_line(f"{delta:+d}", second, second.deadline,
                                  f"{len(bench.failures) - failed}"))

    # The stimulus: last beats taken just before D, at D and at D + 1
    unreached = sorted({-1, 0, 1} - taken_at)
    if unreached:
        bench.fail(f"no point has its last beat taken at D {', '.join(f'{at:+d}' for at in unreached)}")

    write_report(bench, "queued", "D - first STOP_TS  failures  last beat offered  taken  outcome  iterations  "
                 "START_TS  STOP_TS  END_TS (cycles after D)", lines)
    await bench.expect_register("CUT_COUNT", cuts)
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


@cocotb.test()
async def idle_last_beat_sweep(dut):
    """A stream job on an idle context 1, its last beat first offered 0 to 12 cycles before its deadline."""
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
    for before in OFFER_BEFORE:
        deadline = (bench.now + IDLE_AHEAD) % 2**32
        job = unconverged_job(bench, f"last beat offered at D - {before}", table, IDLE_ITER, queue="urgent",
                              from_stream=True, deadline=deadline)
        job.send = False
        job.expect_error = (0, None)
        job.checks.append(deadline_outcome())
        failed = len(bench.failures)
        await bench.post([job])
        hold = LastBeatHold(bench, job)
        await bench.send_packet(job)
        await hold.wait_rest()
        if not bench.expect(job, bench.now + 20 < deadline, f"all but its last beat in only by cycle "
                            f"{bench.now}, too close to its deadline {deadline}"):
            break
        await hold.release_at(deadline - before - offer_delay)
        await bench.collect()
        await bench.check_all([job])

        # The stimulus: the first offer of the last beat where the point puts it
        if bench.expect(job, job.in_packet is not None, "its packet was never taken"):
            bench.expect(job, job.in_packet.offered == deadline - before,
                         f"last beat first offered in cycle {job.in_packet.offered}, the point needs "
                         f"{deadline - before}")
        if job.record is not None:
            cuts += job.record.cut
        lines.append(outcome_line(f"D - {before}", job, deadline, f"{len(bench.failures) - failed}"))

    write_report(bench, "idle", "offered  failures  last beat offered  taken  outcome  iterations  START_TS  "
                 "STOP_TS  END_TS (cycles after D)", lines)
    await bench.expect_register("CUT_COUNT", cuts)
    await bench.expect_register("DROP_COUNT", 0)
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_stream_deadline(build, test):
    top_bench.run_top(build, "test_stream_deadline", test)
