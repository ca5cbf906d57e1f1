# Random mixed urgent and bulk traffic on fixed seeds
import cocotb
import pytest

import top_bench
from irbmodel.planner import JobPlanner
from top_bench import ts_diff, ts_later, urgent_bench

TESTS = ("random_mixed_run", "dense_mixed_run", "urgent_spacing_run", "cut_while_suspended")

KNOWN = {}

SEEDS = {"small": 1101, "large": 1102}

# Jobs posted up to 3,000 cycles apart leave room for bulk jobs to decode between the urgent ones, which
# then preempt them as they run
JOBS = 24
POST_GAP = 3000
PREEMPTIONS = 2

# Posted twice as densely, the urgent jobs queue behind each other and the bulk jobs mostly wait for them
DENSE_JOBS = 16
DENSE_POST_GAP = 1500

# First row of an urgent GF(64) job after its core go, on an idle context or behind a flushed bulk job
START_AFTER_GO = {"small": 39, "large": 39}

# The core's go follows the last input beat's handshake by the engine's 6 or 7 cycles and two more
GO_AFTER_LAST_BEAT = 9

# Resume launch of a bulk job after an urgent stop past its first iteration, and the flush after a go
RESUME_AFTER_STOP = 5
FLUSH_AFTER_GO = 3

# An urgent job that preempts a running bulk job issues its first row exactly this long after its go, plus
# its START_LAT
LAUNCH_AFTER_GO = 7


def pick_code(bench, slots, urgent):
    names = ["c64_142"] if urgent else sorted(slots)
    if urgent and "c256_106" in slots and bench.rng.random() < 0.25:
        names = ["c256_106"]
    return slots[bench.rng.choice(names)]


def make_job(bench, slots, n, now):
    rng = bench.rng
    urgent = rng.random() < 0.4
    table, slot = pick_code(bench, slots, urgent)
    if not urgent and rng.random() < 0.15:
        return bench.encode_job(f"bulk encode {n}", table, slot, E=rng.randrange(40, table.n + 40))
    ebn0 = rng.choice((0.5, 1.5, 2.5, 3.5, 5.0))
    max_iter = rng.randrange(2, 7)

    # Every second bulk decode has a deadline that may cut it, and half the urgent ones a deadline that
    # should not, as a link budget would give
    deadline = 0
    if urgent and rng.random() < 0.5:
        deadline = (now + rng.randrange(12000, 20000)) % 2**32
    elif not urgent:
        bench.bulk_decodes = getattr(bench, "bulk_decodes", 0) + 1
        if bench.bulk_decodes % 2:
            deadline = (now + rng.randrange(1500, 9000)) % 2**32
    kind = "urgent" if urgent else "bulk"
    return bench.decode_job(f"{kind} decode {n}", table, slot, ebn0, max_iter, queue=kind,
                            from_stream=urgent and rng.random() < 0.7, to_stream=rng.random() < 0.4,
                            deadline=deadline)


@cocotb.test()
async def random_mixed_run(dut):
    await random_run(dut, SEEDS[top_bench.os.environ["IRB_BUILD"]], JOBS, POST_GAP, preemptions=PREEMPTIONS)


@cocotb.test()
async def dense_mixed_run(dut):
    await random_run(dut, SEEDS[top_bench.os.environ["IRB_BUILD"]], DENSE_JOBS, DENSE_POST_GAP)


async def random_run(dut, seed, count, gap, preemptions=0):
    bench, slots = await urgent_bench(dut, seed)

    # Read back-pressure and stream gaps only, because the latency targets assume AW, W and TREADY free
    bench.set_read_traffic(0.3)
    bench.set_stream_gaps(0.25)
    jobs = []
    for n in range(count):
        now = await bench.read("TIMESTAMP")
        job = make_job(bench, slots, n, now)
        jobs.append(job)
        await bench.submit([job])
        await bench.cycles(bench.rng.randrange(0, gap))
        if len(bench.inflight) > 12 or len(bench.urgent_inflight) > 12:
            await bench.collect(count=4)
    await bench.collect()
    await bench.check_all(jobs)

    # Every urgent job against its latency targets, and stream jobs against the bound T
    previous = None
    lines = ["job  iterations  start  output  Q  T  bound"]
    for job in (job for job in jobs if job.queue == "urgent"):
        figures = bench.urgent_figures(job, previous)
        if figures is None:
            previous = job
            continue
        table = job.table
        line = f"{job}  {job.record.iterations}  {figures['start']}  {figures['output']}"
        if job.in_packet is not None:
            packet = job.in_packet
            queued = 0
            if previous is not None and previous.record and ts_later(previous.record.stop, packet.offered):
                queued = ts_diff(previous.record.stop, packet.offered)
            cost = top_bench.job_model.iteration_cost(table, bench.pipes)
            bound = top_bench.job_model.latency_bound(job.record.iterations, cost, cost,
                                                      top_bench.job_model.row_latency(table), queued=queued)
            total = ts_diff(figures["out"], packet.offered)
            bench.expect(job, total <= bound, f"{total} cycles from its last beat offered to its last output, "
                         f"bound {bound}")
            line += f"  {queued}  {total}  {bound}"
        lines.append(line)
        previous = job
    bench.log.info("\n%s", "\n".join(lines))
    check_bulk_bounds(bench, jobs)
    preempted = sum(1 for _, urgent_count in check_bulk_spans(bench, jobs) if urgent_count)
    if preempted < preemptions:
        bench.fail(f"{preempted} bulk decodes preempted as they ran, the run needs {preemptions}")

    # Every job with a deadline, against the rules of waiting and cut jobs that check_all applied
    lines = ["job  deadline  outcome  START_TS  STOP_TS  STOP_TS - deadline"]
    for job in (job for job in jobs if job.deadline and job.record is not None):
        record = job.record
        outcome = ("DEADLINE_PASSED" if record.error == top_bench.job_model.DEADLINE_PASSED
                   else "cut" if record.cut else "decoded")
        lines.append(f"{job}  {job.deadline}  {outcome}  {record.start}  {record.stop}  "
                     f"{top_bench.ts_diff(record.stop, job.deadline) if ts_later(record.stop, job.deadline) else 0}")
    bench.log.info("\n%s", "\n".join(lines))
    errors = sum(1 for job in jobs if job.record is not None and job.record.error)
    cuts = sum(1 for job in jobs if job.record is not None and job.record.cut)
    await bench.expect_register("JOB_ERR_COUNT", errors)
    await bench.expect_register("CUT_COUNT", cuts)
    if not any(job.deadline for job in jobs):
        bench.fail("the run has no job with a deadline")
    kinds = {(job.kind, job.queue) for job in jobs}
    assert {("decode", "urgent"), ("decode", "bulk")} <= kinds, f"the run lacks a job kind: {kinds}"
    bench.finish()


@cocotb.test()
async def urgent_spacing_run(dut):
    """A bulk job under chains of one-iteration urgent stream jobs, first released as soon as they can go,
    then spaced near the gap below which the resumed bulk job keeps no row."""
    build = top_bench.os.environ["IRB_BUILD"]
    bench, slots = await urgent_bench(dut, SEEDS[build] + 10)
    table, slot = slots["c64_142"]
    model = top_bench.job_model
    smallest = model.progress_gap(table, RESUME_AFTER_STOP, FLUSH_AFTER_GO)
    chains = {"as soon as they can go": [None] * 3, "near the gap": [-1, 0, 1, 3, 6, 10]}
    jobs = []
    gaps = {}
    for name, extras in chains.items():
        bench.np_rng = top_bench.np.random.default_rng(len(jobs))
        bulk = bench.decode_job(f"bulk under urgent jobs {name}", table, slot, 0.0, 12)
        await bench.post([bulk])
        await bench.cycles(2 * table.m * bench.pipes + 1500)
        chain = []
        for n, extra in enumerate(extras):
            urgent = bench.decode_job(f"urgent {n} {name}", table, slot, 0.0, 1, queue="urgent", from_stream=True,
                                      to_stream=True)
            urgent.send = False
            await bench.post([urgent])

            # One packet at a time, because the held beat is counted on the packet being sent
            if chain:
                previous = chain[-1]
                await bench.wait_until(lambda: previous.in_packet is not None, 4 * bench.collect_limit,
                                       f"{previous} packet")
            await bench.send_held(urgent, held=1)
            if chain and extra is not None:
                # The previous job's output ends some 12 to 21 cycles after its stop, 19 cycles for these jobs
                await bench.wait_until(lambda: any(tid == previous.tag for _, _, tid in bench.monitor.out_packets),
                                       4 * bench.collect_limit, f"{previous} output")
                await bench.cycles(max(1, smallest + extra - GO_AFTER_LAST_BEAT - 19))
            bench.release_packet()
            chain.append(urgent)
        await bench.collect()
        await bench.check_all([bulk] + chain)
        jobs += [bulk] + chain

        # Gaps from one urgent stop to the next urgent go, the go placed by the exact start of the next job
        gaps[name] = [ts_diff((after.record.start - START_AFTER_GO[build]) % 2**32, before.record.stop)
                      for before, after in zip(chain, chain[1:]) if before.record and after.record]
    bench.set_stream_gaps(0.0)

    lines = check_bulk_bounds(bench, jobs)
    check_bulk_spans(bench, jobs)
    lines += [f"gaps from an urgent stop to the next go, {name}: {values} (progress gap {smallest})"
              for name, values in gaps.items()]
    near = [gap for gap in gaps["near the gap"] if smallest <= gap <= smallest + 10]
    if not near:
        bench.fail(f"no urgent go came 0 to 10 cycles past the progress gap {smallest}: {gaps['near the gap']}")
    report = "\n".join(lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_spacing_{build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)
    bench.finish()


@cocotb.test()
async def cut_while_suspended(dut):
    """A bulk job that its deadline cuts while two urgent jobs decode back to back is cut in the first cycle
    in which its resume would miss the deadline, and its output leaves from there while they run."""
    build = top_bench.os.environ["IRB_BUILD"]
    bench, slots = await urgent_bench(dut, SEEDS[build] + 30)
    table, slot = slots["c64_142"]
    model = top_bench.job_model
    cost = model.iteration_cost(table, bench.pipes)

    # The deadline comes while the first urgent job decodes, too soon for the rest of the bulk iteration
    wait = 2 * table.m * bench.pipes + 1500
    now = await bench.read("TIMESTAMP")
    bulk = bench.decode_job("bulk job cut while suspended", table, slot, 0.0, 10,
                            deadline=(now + wait + 2 * cost) % 2**32)
    assert bulk.model.iterations == 10 and not bulk.model.converged, "the bulk frame converges"
    await bench.post([bulk])
    await bench.cycles(wait)
    urgent = [bench.decode_job(f"urgent job {n}", table, slot, 0.0, 4, queue="urgent") for n in range(2)]
    assert not any(job.model.converged for job in urgent), "an urgent frame converges"
    await bench.post(urgent)
    await bench.collect()
    await bench.check_all([bulk] + urgent)
    check_bulk_bounds(bench, [bulk] + urgent)

    record, first = bulk.record, urgent[0].record
    if record is None or first is None:
        bench.finish()
        return
    bench.expect(bulk, record.cut and record.rows % table.m and ts_later(first.stop, record.stop),
                 f"cut {record.cut} after {record.rows} rows, STOP_TS {record.stop}: the stimulus needs a cut part "
                 f"way through an iteration while the first urgent job decodes ({first.start} to {first.stop})")

    # The cut comes when a launch at the kept row would write back the rest of its iteration after the deadline
    lengths = [rest_of_iteration(table, bench.pipes, offset, record.rows % table.m) for offset in range(bench.pipes)]
    latest = (bulk.deadline - model.start_latency(table) - min(lengths)) % 2**32
    bench.expect(bulk, not ts_later(record.end, (latest + top_bench.URGENT_LIMIT) % 2**32),
                 f"END_TS {record.end} is {ts_diff(record.end, latest)} cycles after the latest cut {latest}, "
                 f"deadline {bulk.deadline}")
    bench.log.info("deadline %d, latest cut %d, STOP_TS %d, END_TS %d, urgent stops %s", bulk.deadline, latest,
                   record.stop, record.end, [job.record.stop for job in urgent if job.record])
    bench.finish()


def rest_of_iteration(table, pipes, offset, position):
    """W of a launch at `position` on empty pipelines, the last write-back of its iteration from the launch
    row's issue."""
    model = top_bench.job_model
    planner = JobPlanner([row.cols for row in table.rows], pipes, offset, model.row_latency(table),
                         model.T_ROW[table.q])
    planner.position = position
    last_wb, _ = planner.rest_of_iteration(0)
    return last_wb


def check_bulk_bounds(bench, jobs):
    """Every bulk decode job against its bound, with the urgent jobs that decoded during its life."""
    model = top_bench.job_model
    urgent = [job for job in jobs if job.kind == "decode" and job.queue == "urgent" and job.record is not None
              and not job.record.error]
    lines = ["job  iterations  urgent jobs  last read to last output  bound"]
    previous = None
    for job in jobs:
        if job.kind != "decode" or job.queue != "bulk" or job.record is None or job.record.error:
            continue
        record, table = job.record, job.table
        addr = job.words[4]
        ready = bench.monitor.last_read_cycle(addr, addr + job.words[5])
        if not bench.expect(job, ready is not None, "no read of its samples seen"):
            continue
        if previous is not None and ts_later(previous.record.stop, ready):
            ready = previous.record.stop
        previous = job
        if job.to_stream:
            out = job.last_out_cycle
        else:
            last_b = bench.last_b_of(job)
            out = None if last_b is None else last_b + 1
        if not bench.expect(job, out is not None, "no output seen at the ports"):
            continue

        # Urgent jobs that decoded between this job's samples and its stop, each with its go up to 64 cycles
        # before its START_TS
        spans = [ts_diff(other.record.stop, other.record.start) for other in urgent
                 if ts_later(other.record.stop, ready) and ts_later(record.stop, (other.record.start - 64) % 2**32)]
        cost = model.iteration_cost(table, bench.pipes)
        bound = model.bulk_latency_bound(table, record.iterations, spans, cost, cost)

        # A job cut while suspended stops at the cut, which can come after the urgent jobs counted here and up
        # to its deadline, and its output leaves within 64 cycles of that stop
        if record.cut and record.rows % table.m:
            bound = max(bound, ts_diff((job.deadline + top_bench.URGENT_LIMIT) % 2**32, ready))
        total = ts_diff(out, ready)
        bench.expect(job, total <= bound, f"{total} cycles from its last sample read to its last output, bound "
                     f"{bound} with {len(spans)} urgent jobs")
        lines.append(f"{job}  {record.iterations}  {len(spans)}  {total}  {bound}")
    bench.log.info("\n%s", "\n".join(lines))
    return lines


def alone_span(table, pipes, rows):
    """STOP_TS - START_TS of a job that decodes alone and keeps `rows` rows, the largest over the pipeline
    offsets, from the plan of empty pipelines."""
    model = top_bench.job_model
    iterations = -(-rows // table.m)
    last = rows - 1
    spans = []
    for offset in range(pipes):
        timing = model.plan(table, pipes, offset, iterations, model.row_latency(table), model.T_ROW[table.q])
        spans.append(timing.wb[last // table.m][last % table.m] - timing.issue[0][0])
    return max(spans)


def urgent_go(job):
    """The core's go of an urgent job that issued a row, placed from its START_TS."""
    table = job.table
    return (job.record.start - LAUNCH_AFTER_GO - top_bench.job_model.start_latency(table)) % 2**32


def check_bulk_spans(bench, jobs):
    """STOP_TS - START_TS of every bulk decode that ran to its stop, against its plan alone and the
    preemptions by the urgent jobs whose go came while it decoded.

    Each preemption adds at most D = U + START_LAT + L_row, where U runs from the flush, 3 cycles after the
    urgent go, to the resume launch, at most 7 cycles after the urgent STOP_TS. Unlike check_bulk_bounds this
    places the go from the urgent job's own START_TS instead of allowing it 64 cycles, so a bulk job held
    through an urgent job's sample intake shows.
    """
    model = top_bench.job_model
    urgent = [job for job in jobs if job.kind == "decode" and job.queue == "urgent" and job.record is not None
              and not job.record.error]
    lines = ["job  iterations  rows  urgent jobs  STOP_TS - START_TS  alone  bound"]
    results = []
    for job in jobs:
        if job.kind != "decode" or job.queue != "bulk" or job.record is None or job.record.error:
            continue
        record, table = job.record, job.table

        # A cut job can stop while it is suspended, away from a write-back, so only check_bulk_bounds holds it
        if record.cut or not record.rows:
            continue
        alone = alone_span(table, bench.pipes, record.rows)
        delays = []
        for other in urgent:
            span = ts_diff(other.record.stop, other.record.start)
            if other.record.iterations:
                go = urgent_go(other)
                work = span + ts_diff(other.record.start, go) - FLUSH_AFTER_GO + model.RESUME_AFTER_STOP
            else:
                go = other.record.start
                work = model.urgent_work_bound(table, 0)
            if ts_later(record.stop, go) and ts_later((other.record.stop + model.RESUME_AFTER_STOP) % 2**32,
                                                      record.start):
                delays.append(model.preemption_delay(table, work))
        bound = alone + sum(delays)
        total = ts_diff(record.stop, record.start)
        bench.expect(job, total <= bound, f"STOP_TS - START_TS is {total}, bound {bound}: {alone} alone and "
                     f"{len(delays)} preemptions adding {delays}")
        lines.append(f"{job}  {record.iterations}  {record.rows}  {len(delays)}  {total}  {alone}  {bound}")
        results.append((job, len(delays)))
    bench.log.info("\n%s", "\n".join(lines))
    return results


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_mixed(build, test):
    top_bench.run_top(build, "test_mixed", test)
