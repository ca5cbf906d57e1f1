# Random mixed urgent and bulk traffic on fixed seeds
import cocotb
import pytest

import top_bench
from top_bench import ts_diff, ts_later, urgent_bench

TESTS = ("random_mixed_run",)

KNOWN = {}
KNOWN[("large", "random_mixed_run")] = (
    "urgent decodes 1 and 5 issue their first row 170 and 153 cycles after their samples are in, behind bulk rows of "
    "another field (the row latency rule at a job switch is not built), urgent decode 11 (C256[106,53], from memory) "
    "68 cycles after its last sample read, and the run has no bulk job with a deadline (seed 1102)")

SEEDS = {"small": 1101, "large": 1102}
JOBS = 16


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
    deadline = 0
    if not urgent and rng.random() < 0.25:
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
    longest_bulk = max(top_bench.job_model.row_latency(table) for table, _ in slots.values())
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
            first = max(cost, top_bench.job_model.first_iteration_cost(table, bench.pipes, longest_bulk))
            bound = top_bench.job_model.latency_bound(job.record.iterations, cost, first,
                                                      top_bench.job_model.row_latency(table), queued=queued)
            total = ts_diff(figures["out"], packet.offered)
            bench.expect(job, total <= bound, f"{total} cycles from its last beat offered to its last output, "
                         f"bound {bound}")
            line += f"  {queued}  {total}  {bound}"
        lines.append(line)
        previous = job
    bench.log.info("\n%s", "\n".join(lines))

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


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_mixed(build, test):
    top_bench.run_top(build, "test_mixed", test)
