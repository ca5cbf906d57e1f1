# Deadline cuts of the second of two decodes on one context, its deadline swept over the first job's stop
import cocotb
import pytest
from cocotb.triggers import FallingEdge, Timer

import irb_image
import irb_regs as regs
import top_bench
from top_bench import Bench, code_table, ts_diff, ts_later
from irbmodel.params import NM

TESTS = ("urgent_pair_cut", "bulk_pair_cut")

KNOWN = {}

CODES = {"small": "c64_142_small", "large": "c64_378_large"}

# Deadlines of the second job after the first job's STOP_TS. The large build takes fewer points, because
# each one runs a 378-symbol iteration.
SWEEP = {"small": (1, 2, 3, 4, 5, 8, 16, 40, 100, 250, 500),
         "large": (1, 2, 3, 5, 8, 40, 250, 500)}

# Deadlines after the second job's go. Its first row comes LAUNCH_AFTER_GO + START_LAT after the go
# (microarchitecture specification, Urgent start path), so the go is placed that far before the START_TS of
# the uncut reference. A go in the cycle after the start gives the first row one cycle later, and the ports
# do not show which of the two the reference had, so a deadline in the placed go's own cycle may end either
# way: with DEADLINE_PASSED at the deadline, or cut by it.
GO_POINTS = (0, 1, 2, 4)
LAUNCH_AFTER_GO = 7

# Fixed read latency and no back-pressure, so a pair's timing after its doorbell repeats exactly
READ_LATENCY = 8
EBN0 = 0.5
FIRST_ITER = 1
SECOND_ITER = 3

# The requirements allow an urgent job to overrun its deadline by its output write-back only
OVERRUN_LIMIT = top_bench.URGENT_LIMIT

PASSED = top_bench.job_model.DEADLINE_PASSED
PASSED_LOADED = top_bench.job_model.DEADLINE_PASSED_LOADED


async def sync(bench):
    """Moves to just after a falling edge, where the monitor's cycle count has already advanced."""
    await FallingEdge(bench.dut.i_clk)
    await Timer(1, unit="ps")


async def pair_bench(dut, seed):
    bench = Bench(dut, seed)
    bench.check_end_ts = True
    bench.collect_limit = 60_000
    await bench.start(busy=0.0)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    await bench.configure(urgent_log2=5)
    name = CODES[bench.build]
    load = bench.load_job(f"load {name} into slot 0", 0, irb_image.read_hex(name))
    await bench.run_jobs([load])
    assert not bench.failures, "code table did not load:\n" + "\n".join(bench.failures)
    return bench, code_table(name)


def unconverged_job(bench, label, table, max_iter, **options):
    """A decode job on slot 0 whose frame the model does not decode within max_iter iterations, so that
    its timing is that of its plan."""
    for _ in range(20):
        job = bench.decode_job(label, table, 0, EBN0, max_iter, offsets=(0, 0), **options)
        if not job.model.converged:
            return job
    raise AssertionError(f"{label}: every frame converges within {max_iter} iterations")


async def pair_jobs(bench, table, queue, label, deadline_at=None):
    """A one-iteration job and a three-iteration job behind it, for one doorbell. The second job's deadline
    is `deadline_at` cycles after the doorbell, or none."""
    await sync(bench)
    posted = bench.now
    deadline = 0 if deadline_at is None else (posted + deadline_at) % 2**32
    first = unconverged_job(bench, f"{label}: first job", table, FIRST_ITER, queue=queue)
    second = unconverged_job(bench, f"{label}: second job", table, SECOND_ITER, queue=queue, deadline=deadline)
    return first, second, posted


async def run_pair(bench, first, second):
    await bench.post([first, second])
    await bench.collect()
    await bench.check_all([first, second])

    # Exactly one record per job
    extra = await bench.read_records()
    if extra:
        bench.fail(f"{len(extra)} records after both jobs of the pair retired: {extra[0]}")

    # The second job must wait for the first one with its samples in
    loaded = bench.monitor.last_read_cycle(second.words[4], second.words[4] + second.words[5])
    if first.record is not None and (loaded is None or not ts_later(first.record.stop, loaded)):
        bench.fail(f"{second}: samples in by cycle {loaded}, not before the first job's STOP_TS "
                   f"{first.record.stop}")


def planned_offset(bench, job, table):
    """The pipeline offset whose plan gives the uncut job's STOP_TS - START_TS."""
    record = job.record
    span = ts_diff(record.stop, record.start)
    for offset in range(bench.pipes):
        if top_bench.job_model.last_writebacks(table, bench.pipes, record.iterations, offset)[-1] == span:
            return offset
    raise AssertionError(f"{job}: STOP_TS - START_TS is {span}, which no pipeline offset of the planner gives")


def stop_by_deadline(deadline):
    def check(bench, job):
        record = job.record
        bench.expect(job, not ts_later(record.stop, deadline),
                     f"STOP_TS {record.stop} is {ts_diff(record.stop, deadline)} cycles after the deadline {deadline}")
    return check


def expect_cut(table, iterations, deadline, writebacks, urgent):
    """The second job of a pair against the rule that an iteration starts only when its planned last
    write-back is not later than the deadline, with `iterations` the count that rule allows from the
    reference's START_TS, and against the model decoding exactly those iterations."""
    def check(bench, job):
        record = job.record
        if record.error:
            return
        stop_by_deadline(deadline)(bench, job)
        if urgent:
            bench.expect(job, not ts_later(record.end, (deadline + OVERRUN_LIMIT) % 2**32),
                         f"END_TS {record.end} is {ts_diff(record.end, deadline)} cycles after the deadline "
                         f"{deadline}")

        cut = iterations < job.max_iter
        result, _ = top_bench.model_decode(table, job.samples, *job.params, job.max_iter,
                                           row_limit=iterations * table.m if cut else None)
        seen = (record.cut, record.iterations, record.converged, record.weight, record.rows)
        want = (int(cut), iterations, int(result.converged), result.syndrome_weight, result.rows)
        bench.expect(job, seen == want, f"(cut, iterations, converged, weight, rows) {seen}, the rule and the "
                     f"model give {want}")
        out = top_bench.job_model.info_bytes(table, result.decisions, job.params[0])
        addr, length = job.dst
        seen_out = bench.mem.read(addr, length)
        bench.expect(job, seen_out == out, "output against the model at the allowed iterations: "
                     + Bench.diff("output", seen_out, out))

        # The rule again from the record's own START_TS
        if record.iterations == 0:
            bench.expect(job, record.start == record.stop,
                         f"cut before its first iteration with START_TS {record.start} and STOP_TS {record.stop}")
        else:
            runs = sum(1 for w in writebacks[:job.max_iter]
                       if not ts_later((record.start + w) % 2**32, deadline))
            bench.expect(job, runs == record.iterations,
                         f"START_TS {record.start} and the plan give {runs} iterations by the deadline, "
                         f"the record has {record.iterations}")
    return check


async def pair_sweep(dut, queue, seed):
    """The second job's deadline swept over the first job's stop on one ring, at fewer points on the large build."""
    bench, table = await pair_bench(dut, seed)
    urgent = queue == "urgent"
    start_lat = NM[table.q] + 16

    # Reference pair without a deadline
    first, second, posted = await pair_jobs(bench, table, queue, "reference")
    await run_pair(bench, first, second)
    assert first.record is not None and second.record is not None, "the reference pair did not complete"
    assert second.record.iterations == SECOND_ITER, f"reference second job: {second.record}"
    stop_at = ts_diff(first.record.stop, posted)
    start_at = ts_diff(second.record.start, posted)
    go_at = start_at - LAUNCH_AFTER_GO - start_lat
    offset = planned_offset(bench, second, table)
    writebacks = top_bench.job_model.last_writebacks(table, bench.pipes, SECOND_ITER, offset)
    bench.log.info("reference: first STOP_TS %d, second go %d and START_TS %d cycles after the doorbell, "
                   "offset %d, W_t %s", stop_at, go_at, start_at, offset, writebacks)

    # Deadlines over the first job's stop and the second job's go, and two that let it run
    points = {}
    for delta in SWEEP[bench.build]:
        points.setdefault(stop_at + delta, []).append(f"stop {delta:+d}")
    for delta in GO_POINTS:
        points.setdefault(go_at + delta, []).append(f"go {delta:+d}")
    points.setdefault(start_at + (writebacks[0] + writebacks[1]) // 2, []).append("between W_1 and W_2")
    points.setdefault(start_at + writebacks[1], []).append("at W_2")

    cuts = 0
    lines = ["point  deadline - first STOP_TS  outcome  START_TS  STOP_TS  END_TS  iterations  failures"]
    for deadline_at, names in sorted(points.items()):
        name = ", ".join(names)
        label = f"{queue} deadline at {name}"
        first, second, posted = await pair_jobs(bench, table, queue, label, deadline_at)
        deadline = second.deadline
        either = deadline == (posted + go_at) % 2**32
        if not ts_later(deadline, (posted + go_at) % 2**32) and not either:
            # The go comes only in a cycle before the deadline
            second.expect_error = (PASSED, PASSED_LOADED)
            second.checks += [Bench.check_waiting_end, stop_by_deadline(deadline)]
        else:
            iterations = sum(1 for w in writebacks if not ts_later((posted + start_at + w) % 2**32, deadline))
            cuts += iterations < SECOND_ITER and not either
            second.checks.append(expect_cut(table, iterations, deadline, writebacks, urgent))
            if either:
                second.checks.append(stop_by_deadline(deadline))
        failed = len(bench.failures)
        await run_pair(bench, first, second)

        if first.record is not None:
            seen = ts_diff(first.record.stop, posted)
            bench.expect(first, seen == stop_at, f"STOP_TS {seen} cycles after the doorbell, the reference "
                         f"{stop_at}, so the deadline does not fall where the point puts it")
        record = second.record
        if record is not None and either:
            cuts += record.cut
        if record is not None:
            outcome = (regs.ERROR_NAMES.get(record.error, hex(record.error)) + f"/{record.detail}"
                       if record.error else "cut" if record.cut else "decoded")
            lines.append(f"{name}  {deadline_at - stop_at:+d}  {outcome}  {record.start}  {record.stop}  "
                         f"{record.end}  {record.iterations}  {len(bench.failures) - failed}")

    report = "\n".join(lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_deadline_cut_{queue}_{bench.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)
    await bench.expect_register("CUT_COUNT", cuts)
    bench.finish()


@cocotb.test()
async def urgent_pair_cut(dut):
    await pair_sweep(dut, "urgent", 1001)


@cocotb.test()
async def bulk_pair_cut(dut):
    await pair_sweep(dut, "bulk", 1002)


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_deadline_cut(build, test):
    top_bench.run_top(build, "test_deadline_cut", test)
