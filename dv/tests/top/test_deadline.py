# Deadlines of waiting, suspended and running decode jobs in both contexts
import cocotb
import pytest
from cocotb.triggers import FallingEdge, Timer

import irb_regs as regs
import top_bench
from top_bench import Bench, ts_diff, ts_later, urgent_bench
from irbmodel.params import NM

TESTS = ("suspended_job_deadline", "deadline_at_decision_point", "bulk_waits_past_deadline",
         "urgent_waits_past_deadline", "deadline_at_dispatch", "deadline_in_sample_stage", "deadline_at_go",
         "deadline_mid_read_then_next_job")

KNOWN = {}

PASSED = (top_bench.job_model.DEADLINE_PASSED, top_bench.job_model.DEADLINE_PASSED_WAITING)

# The dispatch comes up to a column sweep ahead of the first sample request, and the coarse sweep steps back
# over that in SWEEP_STEP cycles before the boundary is found cycle by cycle
SWEEP_BACK = 400
SWEEP_STEP = 16

READ_LATENCY = 8

# The requirements allow a deadline to be overrun by the output write-back only
OVERRUN_LIMIT = 64


async def sync(bench):
    """Moves to just after a falling edge, where the monitor's cycle count has already advanced."""
    await FallingEdge(bench.dut.i_clk)
    await Timer(1, unit="ps")


def expect_decision(writebacks, start_lat, outcomes, target):
    """The deadline decision against the record's own START_TS.

    Iteration t runs exactly when START_TS + W_t is not later than the deadline. A job cut before its first
    iteration has its START_TS at the cut, which must be the first cycle in which a launch in the next cycle
    would pass the deadline, or later if the job could not launch earlier. `outcomes` collects the deadline
    minus START_TS + W_t of the target iteration.
    """
    def check(bench, job):
        record = job.record
        deadline = job.deadline
        if record.iterations == 0:
            late = ts_diff(record.start + 1 + start_lat + writebacks[0], deadline)
            bench.expect(job, 0 < late < 2**31, f"cut before its first iteration in cycle {record.start}, where a "
                         f"launch in the next cycle still fits the deadline {deadline}")
            bench.expect(job, (record.cut, record.rows) == (1, 0), f"(cut, rows) {(record.cut, record.rows)} "
                         "with zero iterations")
            return
        runs = sum(1 for w in writebacks[:job.max_iter] if not top_bench.ts_later(record.start + w, deadline))
        seen = (record.cut, record.iterations, record.rows)
        want = (int(runs < job.max_iter), runs, runs * job.table.m)
        bench.expect(job, seen == want, f"(cut, iterations, rows) {seen}, the deadline {deadline} and START_TS "
                     f"{record.start} give {want}")
        planned = (record.start + writebacks[target - 1]) % 2**32
        margin = -ts_diff(planned, deadline) if top_bench.ts_later(planned, deadline) else ts_diff(deadline, planned)
        outcomes.append((job.label, margin))
    return check


@cocotb.test()
async def suspended_job_deadline(dut):
    bench, slots = await urgent_bench(dut, 901)
    table, slot = slots["c64_142"]
    cost = top_bench.job_model.iteration_cost(table, bench.pipes)

    # The bulk job's deadline falls in its second iteration, long before the urgent job ends
    urgent = bench.decode_job("long urgent job", table, slot, 0.5, 10, queue="urgent", from_stream=True)
    assert urgent.model.iterations == 10 and not urgent.model.converged, "the urgent frame converges"
    urgent.send = False
    await bench.post([urgent])
    now = await bench.read("TIMESTAMP")
    bulk = bench.decode_job("suspended bulk job", table, slot, 0.5, 10, deadline=(now + 400 + cost + cost // 2) % 2**32)
    bulk.checks.append(lambda b, j: b.expect(j, j.record.cut == 1, "not cut by its deadline"))
    await bench.post([bulk])
    await bench.wait_until(lambda: any(rid == 2 for _, rid, _, _ in bench.monitor.r_log), 20_000,
                           "bulk sample reads")
    await bench.cycles(200)
    await bench.send_packet(urgent)
    await bench.collect()
    await bench.check_all([bulk, urgent])
    bench.urgent_figures(urgent)

    if bulk.record is not None and urgent.record is not None:
        record = bulk.record
        bench.expect(bulk, top_bench.ts_later(urgent.record.stop, bulk.deadline),
                     "the urgent job ended before the bulk deadline, so the bulk job was not suspended across it")
        overrun = ts_diff(record.end, bulk.deadline) if top_bench.ts_later(record.end, bulk.deadline) else 0
        bench.log.info("bulk job cut after %d rows, END_TS %d cycles after its deadline", record.rows, overrun)
        bench.expect(bulk, overrun <= OVERRUN_LIMIT, f"output ended {overrun} cycles after the deadline")
    await bench.expect_register("CUT_COUNT", 1)
    bench.finish()


async def calibrate_bulk(bench, table, slot, iterations):
    job = bench.decode_job("bulk calibration", table, slot, 0.5, iterations)
    await sync(bench)
    posted = bench.now
    await bench.post([job])
    await bench.collect()
    await bench.check_all([job])
    return job, posted


async def calibrate_urgent(bench, table, slot, iterations, wait):
    job = bench.decode_job("urgent calibration", table, slot, 0.5, iterations, queue="urgent", from_stream=True)
    job.send = False
    await sync(bench)
    posted = bench.now
    await bench.post([job])
    await bench.wait_until(lambda: bench.now >= posted + wait, wait + 10, "send time")
    await bench.send_packet(job)
    await bench.collect()
    await bench.check_all([job])
    return job, posted


def planned_offset(bench, job, table):
    """The pipeline offset whose plan gives the calibration job's STOP_TS - START_TS."""
    record = job.record
    assert record is not None and not record.converged, f"{job} did not run to max iterations"
    cost = ts_diff(record.stop, record.start)
    for offset in range(bench.pipes):
        if top_bench.job_model.last_writebacks(table, bench.pipes, record.iterations, offset)[-1] == cost:
            return offset
    raise AssertionError(f"{job}: STOP_TS - START_TS is {cost}, which no pipeline offset of the planner gives")


@cocotb.test()
async def deadline_at_decision_point(dut):
    bench, slots = await urgent_bench(dut, 902)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    table, slot = slots["c64_142"]
    wait = 200
    start_lat = NM[table.q] + 16
    outcomes = {"bulk": [], "urgent": []}
    lines = ["context  iteration  deadline - predicted W_t  START_TS  iterations  rows  cut"]

    for context in ("bulk", "urgent"):
        if context == "bulk":
            reference, posted = await calibrate_bulk(bench, table, slot, 3)
        else:
            reference, posted = await calibrate_urgent(bench, table, slot, 3, wait)
        start_at = ts_diff(reference.record.start, posted)
        offset = planned_offset(bench, reference, table)
        writebacks = top_bench.job_model.last_writebacks(table, bench.pipes, 3, offset)

        for iteration in (1, 2):
            for delta in (-1, 0, 1):
                await sync(bench)
                posted = bench.now
                deadline = (posted + start_at + writebacks[iteration - 1] + delta) % 2**32
                label = f"{context} deadline {delta:+d} at W_{iteration}"
                job = bench.decode_job(label, table, slot, 0.5, iteration + 1, queue=context,
                                       from_stream=context == "urgent", deadline=deadline)
                assert not job.model.converged, f"{label}: the frame converges"
                job.checks.append(expect_decision(writebacks, start_lat, outcomes[context], iteration))
                job.send = False
                await bench.post([job])
                if context == "urgent":
                    await bench.wait_until(lambda: bench.now >= posted + wait, wait + 10, "send time")
                    await bench.send_packet(job)
                await bench.collect()
                await bench.check_all([job])
                if job.record is not None:
                    lines.append(f"{context}  {iteration}  {delta:+d}  {job.record.start}  {job.record.iterations}  "
                                 f"{job.record.rows}  {job.record.cut}")

    # The stimulus must put a deadline exactly at a planned write-back and one cycle before it in each context
    for context, seen in outcomes.items():
        margins = {margin for _, margin in seen}
        if not {0, -1} <= margins:
            bench.fail(f"{context}: deadlines minus the last planned write-back were {sorted(margins)}, "
                       "which misses 0 or -1")
    bench.log.info("\n%s", "\n".join(lines))
    cuts = await bench.read("CUT_COUNT")
    if cuts != 12:
        bench.fail(f"CUT_COUNT reads {cuts}, expected 12")
    if regs.get("STATUS_BUSY", await bench.read("STATUS")):
        bench.fail("STATUS.BUSY set after every job retired")
    bench.finish()


def ends_waiting(job):
    job.expect_error = PASSED
    job.checks.append(Bench.check_waiting_end)
    return job


def fetched_before_deadline(bench, job):
    fetched = bench.fetch_cycle(job)
    bench.expect(job, fetched is not None and ts_later(job.deadline, fetched + top_bench.FETCH_MARGIN),
                 f"descriptor read in cycle {fetched}, not before the deadline {job.deadline}, so the test does not "
                 "reach a fetched job waiting for its dispatch")


@cocotb.test()
async def bulk_waits_past_deadline(dut):
    bench, slots = await urgent_bench(dut, 903)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    table, slot = slots["c64_142"]
    cost = top_bench.job_model.iteration_cost(table, bench.pipes)

    # The job right behind the long one may load its samples and wait to start, or wait for its dispatch, and
    # either way its deadline must end it in time. The one behind it cannot be dispatched before the long job
    # stops, and its earlier deadline ends it while it waits.
    long = bench.decode_job("long bulk job", table, slot, 0.5, 12)
    assert not long.model.converged, "the long frame converges"
    await bench.post([long])
    now = await bench.read("TIMESTAMP")
    first = bench.decode_job("bulk job behind the long one", table, slot, 3.0, 10, deadline=(now + 5 * cost) % 2**32)
    second = ends_waiting(bench.decode_job("bulk job waiting for its dispatch, earlier deadline", table, slot, 3.0,
                                           10, to_stream=True, deadline=(now + 2 * cost) % 2**32))
    after = bench.decode_job("bulk job behind them", table, slot, 3.0, 10)
    jobs = [long, first, second, after]
    await bench.post(jobs[1:])
    await bench.collect()
    await bench.check_all(jobs)

    for job in (first, second):
        fetched_before_deadline(bench, job)
        if long.record is not None:
            bench.expect(job, ts_later(long.record.stop, job.deadline),
                         f"the long job stopped in cycle {long.record.stop}, before the deadline {job.deadline}")
    if first.record is not None:
        await bench.expect_register("JOB_ERR_COUNT", 1 + (first.record.error != 0))
        await bench.expect_register("CUT_COUNT", first.record.cut)
    bench.finish()


@cocotb.test()
async def urgent_waits_past_deadline(dut):
    bench, slots = await urgent_bench(dut, 904)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    table, slot = slots["c64_142"]
    cost = top_bench.job_model.iteration_cost(table, bench.pipes)

    # Memory-source jobs behind a ten-iteration stream job, as in the bulk case
    long = bench.decode_job("long urgent stream job", table, slot, 0.5, 10, queue="urgent", from_stream=True)
    assert not long.model.converged, "the long frame converges"
    await bench.submit([long])
    await bench.wait_until(lambda: long.in_packet is not None, 5_000, "the long job's packet")
    now = await bench.read("TIMESTAMP")
    first = bench.decode_job("urgent memory job behind the long one", table, slot, 3.0, 10, queue="urgent",
                             deadline=(now + 4 * cost) % 2**32)
    second = ends_waiting(bench.decode_job("urgent memory job waiting for its dispatch, earlier deadline", table,
                                           slot, 3.0, 10, queue="urgent", deadline=(now + 2 * cost) % 2**32))
    after = bench.decode_job("urgent memory job behind them", table, slot, 3.0, 10, queue="urgent")
    jobs = [long, first, second, after]
    await bench.post(jobs[1:])
    await bench.collect()
    await bench.check_all(jobs)

    for job in (first, second):
        fetched_before_deadline(bench, job)
        if long.record is not None:
            bench.expect(job, ts_later(long.record.stop, job.deadline),
                         f"the long job stopped in cycle {long.record.stop}, before the deadline {job.deadline}")
    bench.urgent_figures(long)
    if first.record is not None:
        await bench.expect_register("JOB_ERR_COUNT", 1 + (first.record.error != 0))
        await bench.expect_register("CUT_COUNT", first.record.cut)
    bench.finish()


async def behind_short_job(bench, table, slot, label, deadline_after=None):
    """A one-iteration bulk job and a bulk job behind it on one doorbell, the second job's deadline
    `deadline_after` cycles after the doorbell's first descriptor write."""
    ahead = bench.decode_job(f"{label}: job ahead", table, slot, 0.5, 1)
    assert not ahead.model.converged, "the job ahead converges"
    await sync(bench)
    posted = bench.now
    deadline = 0 if deadline_after is None else (posted + deadline_after) % 2**32
    job = bench.decode_job(f"{label}: job behind", table, slot, 3.0, 10, deadline=deadline)
    await bench.post([ahead, job])
    await bench.collect()
    await bench.check_all([ahead, job])
    return job, posted


@cocotb.test()
async def deadline_at_dispatch(dut):
    bench, slots = await urgent_bench(dut, 905)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    table, slot = slots["c64_142"]

    # The dispatch is not seen at the ports, so we sweep the deadline over the cycles before the first sample
    # read request of the job behind, which the calibration gives, first coarsely and then cycle by cycle
    reference, posted = await behind_short_job(bench, table, slot, "calibration")
    request = bench.sample_request(reference)
    assert request is not None, "the calibration job read no samples"
    request_at = ts_diff(request, posted)
    outcomes = {}
    lines = ["deadline - first request  outcome  START_TS  STOP_TS  iterations  rows"]

    async def try_deadline(delta):
        job, _ = await behind_short_job(bench, table, slot, f"deadline {delta:+d}", request_at + delta)
        record = job.record
        if record is None:
            return
        read = bench.sample_request(job) is not None
        if read:
            bench.expect(job, record.error == PASSED[0] or (record.cut, record.iterations) == (1, 0),
                         f"read its samples with its deadline {-delta} cycles after the first request but neither "
                         f"ended with DEADLINE_PASSED nor was cut before its first iteration: {record}")
        outcomes[delta] = not read
        name = regs.ERROR_NAMES.get(record.error, hex(record.error)) if record.error else "decoded"
        lines.append(f"{delta:+d}  {'read' if read else 'no read'}, {name}/{record.detail}  {record.start}  "
                     f"{record.stop}  {record.iterations}  {record.rows}")

    for delta in range(-SWEEP_BACK, 3, SWEEP_STEP):
        await try_deadline(delta)
    first_read = min((delta for delta, ended in outcomes.items() if not ended), default=None)
    if first_read is not None:
        for delta in range(first_read - SWEEP_STEP + 1, first_read):
            await try_deadline(delta)
    bench.log.info("\n%s", "\n".join(lines))

    # Deadlines up to the dispatch end the job before it reads, later ones let it read, and the sweep must cross
    # that boundary
    kinds = [outcomes[delta] for delta in sorted(outcomes)]
    if True not in kinds or False not in kinds:
        bench.fail(f"the sweep did not cross the dispatch: (deadline - first request, ended unread) "
                   f"{sorted(outcomes.items())}")
    elif kinds != sorted(kinds, reverse=True):
        bench.fail(f"outcomes are not ordered by the deadline: {sorted(outcomes.items())}")
    else:
        bench.log.info("first deadline that lets the job read: %+d cycles from its first sample request",
                       min(delta for delta, ended in outcomes.items() if not ended))
    bench.finish()


@cocotb.test()
async def deadline_in_sample_stage(dut):
    bench, slots = await urgent_bench(dut, 906)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    table, slot = slots["c64_142"]

    # A lone job on an idle context is dispatched at once, and its deadline passes while its samples load. The
    # Latency rule wants the cut no later than the deadline.
    await sync(bench)
    reference = bench.decode_job("calibration", table, slot, 3.0, 10)
    await bench.post([reference])
    await bench.collect()
    await bench.check_all([reference])
    request = bench.sample_request(reference)
    last = bench.monitor.last_read_cycle(reference.words[4], reference.words[4] + reference.words[5])
    assert request is not None and last is not None, "the calibration job read no samples"
    for share in (0.1, 0.5, 0.9):
        await sync(bench)
        posted = bench.now
        deadline = (posted + ts_diff(request, reference.posted) + int(share * ts_diff(last, request))) % 2**32
        job = bench.decode_job(f"deadline {share:.0%} into the sample reads", table, slot, 3.0, 10, deadline=deadline)
        await bench.post([job])
        await bench.collect()
        await bench.check_all([job])
        read = bench.sample_request(job)
        bench.expect(job, read is not None and ts_later(deadline, read),
                     f"first sample request in cycle {read}, not before the deadline {deadline}")
        if job.record is not None:
            bench.log.info("%s: %s", job, job.record)
    bench.finish()


@cocotb.test()
async def deadline_at_go(dut):
    bench, slots = await urgent_bench(dut, 907)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    table, slot = slots["c64_378" if "c64_378" in slots else "c64_142"]

    # Two transmitted symbols make the sample stage short against the planner's M + 11 cycles, and the
    # deadlines fall just before and after the go, which comes some 40 cycles before the first row
    S, Pn = table.k - 1, table.m - 1
    E = table.k - S + table.m - Pn

    def job_with(label, deadline):
        return bench.decode_job(label, table, slot, 3.0, 10, S=S, Pn=Pn, E=E, deadline=deadline)

    await sync(bench)
    reference = job_with("calibration", 0)
    await bench.post([reference])
    await bench.collect()
    await bench.check_all([reference])
    assert reference.record is not None and reference.record.iterations, "the calibration job did not decode"
    start_at = ts_diff(reference.record.start, reference.posted)
    cut_by_core = 0
    lines = ["deadline - calibrated START_TS  outcome"]
    for delta in range(-60, -20, 4):
        await sync(bench)
        job = job_with(f"deadline {delta:+d} from the first row", (bench.now + start_at + delta) % 2**32)
        await bench.post([job])
        await bench.collect()
        await bench.check_all([job])
        if job.record is not None:
            cut_by_core += not job.record.error and job.record.cut and not job.record.iterations
            lines.append(f"{delta:+d}  {job.record}")
    bench.log.info("\n%s", "\n".join(lines))
    if not cut_by_core:
        bench.fail("no job was cut by the decoder before its first iteration, so no go came just before a deadline")
    bench.finish()


@cocotb.test()
async def deadline_mid_read_then_next_job(dut):
    bench, slots = await urgent_bench(dut, 908)

    # Slow read data, so the deadline finds reads outstanding
    bench.set_read_traffic(0.5, latency=(30, 60))
    table, slot = slots["c64_142"]
    beat = top_bench.BEAT

    def requests(low, high, after):
        return [c for c, _, addr, beats in bench.monitor.ar_log
                if addr < high and low < addr + beat * beats and ts_later(c, after)]

    for n, queue in enumerate(("bulk", "urgent")):
        # A combining job reads its stored record and then its samples, timed here on a process of its own
        reference_base = bench.harq_process(table)
        await bench.set_harq_base(8, reference_base)
        size = len(top_bench.job_model.harq_image(table, *bench.harq_state[reference_base][1]))
        await sync(bench)
        reference = bench.decode_job(f"{queue} calibration", table, slot, 3.0, 10, queue=queue, harq=(8, True))
        await bench.post([reference])
        await bench.collect()
        await bench.check_all([reference])
        record_read = requests(reference_base, reference_base + size, reference.posted)
        sample_read = bench.sample_request(reference)
        last = bench.monitor.last_read_cycle(reference.words[4], reference.words[4] + reference.words[5])
        assert record_read and sample_read is not None and last is not None, "the calibration job read nothing"

        # The deadline falls between the record read and the sample read, then a quarter of the way through the
        # sample reads. The job ends with DEADLINE_PASSED, its process keeps what it held, and the next job on
        # the same process starts from that record.
        points = {"before its sample read": (ts_diff(record_read[0], reference.posted)
                                             + ts_diff(sample_read, record_read[0]) // 2),
                  "a quarter into its sample reads": (ts_diff(sample_read, reference.posted)
                                                      + ts_diff(last, sample_read) // 4)}
        for k, (name, offset) in enumerate(points.items()):
            proc = 9 + 2 * n + k
            base = bench.harq_process(table)
            await bench.set_harq_base(proc, base)
            cleared = bench.harq_state[base]
            await sync(bench)
            deadline = (bench.now + offset) % 2**32
            cut = bench.decode_job(f"{queue} job whose deadline passes {name}", table, slot, 3.0, 10, queue=queue,
                                   harq=(proc, True), deadline=deadline)
            bench.harq_state[base] = cleared
            cut.expect_error = (top_bench.job_model.DEADLINE_PASSED, top_bench.job_model.DEADLINE_PASSED_LOADED)
            following = bench.decode_job(f"{queue} job right behind it on the same process", table, slot, 3.0, 10,
                                         queue=queue, harq=(proc, False))
            await bench.post([cut, following])
            await bench.collect()
            await bench.check_all([cut, following])

            # Requests that irb_dma took before the deadline may still show on AR, so only a sample read that had
            # not begun is held to none at all
            if k == 0:
                seen = requests(cut.words[4], cut.words[4] + cut.words[5], cut.posted)
                bench.expect(cut, not seen, f"sample read requests in cycles {seen}, though its deadline {deadline} "
                             "came before its sample read")
            next_read = bench.sample_request(following)
            writes = [c for c, addr, _ in bench.monitor.aw_log if base <= addr < base + size
                      and ts_later(c, cut.posted) and (next_read is None or ts_later(next_read, c))]
            bench.expect(cut, not writes, f"HARQ process written in cycles {writes}, before the next job's reads")
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_deadline(build, test):
    top_bench.run_top(build, "test_deadline", test)
