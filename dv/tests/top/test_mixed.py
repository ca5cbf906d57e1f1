# Random mixed urgent and bulk traffic on fixed seeds
import cocotb
import pytest

import top_bench
from top_bench import ts_diff, ts_later, urgent_bench

TESTS = ("random_mixed_run", "urgent_spacing_run")

KNOWN = {}

SEEDS = {"small": 1101, "large": 1102}
JOBS = 16

# First row of an urgent GF(64) job after its core go, on an idle context or behind a flushed bulk job
START_AFTER_GO = {"small": 39, "large": 39}

# The core's go follows the last input beat's handshake by the engine's 6 or 7 cycles and two more
GO_AFTER_LAST_BEAT = 9

# Resume launch of a bulk job after an urgent stop past its first iteration, and the flush after a go
RESUME_AFTER_STOP = 5
FLUSH_AFTER_GO = 3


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
    bench, slots = await urgent_bench(dut, SEEDS[top_bench.os.environ["IRB_BUILD"]])

    # Read back-pressure and stream gaps only, because the latency targets assume AW, W and TREADY free
    bench.set_read_traffic(0.3)
    bench.set_stream_gaps(0.25)
    jobs = []
    for n in range(JOBS):
        now = await bench.read("TIMESTAMP")
        job = make_job(bench, slots, n, now)
        jobs.append(job)
        await bench.submit([job])
        await bench.cycles(bench.rng.randrange(0, 1500))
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
        total = ts_diff(out, ready)
        bench.expect(job, total <= bound, f"{total} cycles from its last sample read to its last output, bound "
                     f"{bound} with {len(spans)} urgent jobs")
        lines.append(f"{job}  {record.iterations}  {len(spans)}  {total}  {bound}")
    bench.log.info("\n%s", "\n".join(lines))
    return lines


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_mixed(build, test):
    top_bench.run_top(build, "test_mixed", test)
