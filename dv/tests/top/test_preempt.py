# Urgent jobs preempting bulk decoding at every phase of the bulk job
import cocotb
import pytest

import top_bench
from top_bench import ts_diff, urgent_bench
from irbmodel.params import NM, T_ROW

TESTS = ("urgent_every_phase", "preempt_near_convergence", "urgent_output_during_bulk_writes",
         "switch_from_longer_rows")

KNOWN = {}

# Fixed read latency and no back-pressure, so a job's timing after its doorbell repeats exactly
READ_LATENCY = 8


class Timeline:
    """Where a bulk job is, by the planner, from its record's START_TS."""

    def __init__(self, table, pipes, iterations, offset=0):
        timing = top_bench.job_model.plan(table, pipes, offset, iterations,
                                          top_bench.job_model.row_latency(table), T_ROW[table.q])
        self.issue = [cycle for rows in timing.issue for cycle in rows]
        self.first_issue = timing.first_issue
        self.t_row = T_ROW[table.q]

    def phase(self, bulk, cycle):
        record = bulk.record
        at = ts_diff(cycle, record.start) if not top_bench.ts_later(record.start, cycle) else -1
        if at < 0:
            return "loading"
        if at > self.issue[-1]:
            if top_bench.ts_later(record.stop, cycle):
                return "drain"
            return "packing" if ts_diff(cycle, record.stop) <= 64 else "after"
        if any(abs(at - first) <= 2 * self.t_row for first in self.first_issue[1:]):
            return "iteration boundary"
        return "first iteration" if at < self.first_issue[1] else "mid-iteration"

    def issued_before(self, bulk, cycle):
        at = ts_diff(cycle, bulk.record.start)
        return sum(1 for issue in self.issue if issue < at)


async def post_and_time(bench, jobs):
    await bench.post(jobs)
    return bench.now


async def calibrate(bench, bulk, urgent):
    """Offsets of a bulk job's START_TS and STOP_TS after its doorbell, and of an urgent start after its send."""
    posted = await post_and_time(bench, [bulk])
    await bench.collect()
    urgent.send = False
    await bench.post([urgent])
    await bench.cycles(200)
    sent = bench.now
    await bench.send_packet(urgent)
    await bench.collect()
    await bench.check_all([bulk, urgent])
    assert bulk.record and urgent.record, "calibration jobs did not complete"
    return ts_diff(bulk.record.start, posted), ts_diff(bulk.record.stop, posted), ts_diff(urgent.record.start, sent)


async def preempt(bench, bulk, urgent, urgent_at, send_delay):
    """Posts the bulk job and sends the urgent packet so that the urgent job should start `urgent_at` cycles
    after the bulk doorbell. The urgent descriptor is posted first and waits for its packet."""
    urgent.send = False
    await bench.post([urgent])
    await bench.cycles(200)
    lead = urgent_at - send_delay
    if lead < 0:
        await bench.send_packet(urgent)
        await bench.cycles(-lead)
        await bench.post([bulk])
    else:
        posted = await post_and_time(bench, [bulk])
        await bench.wait_until(lambda: ts_diff(bench.now, posted) >= lead, lead + 10, "send time")
        await bench.send_packet(urgent)
    await bench.collect()


async def calibrate_held(bench, bulk, urgent):
    """Offsets of a bulk job's START_TS and STOP_TS after its doorbell, and of an urgent START_TS after the
    release of its held packet."""
    posted = await post_and_time(bench, [bulk])
    await bench.collect()
    urgent.send = False
    await bench.post([urgent])
    await bench.send_held(urgent)
    await bench.cycles(50)
    released = bench.now
    bench.release_packet()
    await bench.collect()
    await bench.check_all([bulk, urgent])
    assert bulk.record and urgent.record, "calibration jobs did not complete"
    return (ts_diff(bulk.record.start, posted), ts_diff(bulk.record.stop, posted),
            ts_diff(urgent.record.start, released))


async def preempt_held(bench, bulk, urgent, urgent_at, release_delay):
    """Sends all of the urgent packet but its last beats before the bulk doorbell, and releases them so that the
    urgent job should start `urgent_at` cycles after the doorbell. The bulk job's loading then never waits for
    the urgent samples, so its timing is that of the calibration."""
    urgent.send = False
    await bench.post([urgent])
    await bench.send_held(urgent)
    lead = urgent_at - release_delay
    assert lead >= 0, f"the release would come {-lead} cycles before the bulk doorbell"
    posted = await post_and_time(bench, [bulk])
    await bench.wait_until(lambda: ts_diff(bench.now, posted) >= lead, lead + 10, "release time")
    bench.release_packet()
    await bench.collect()


@cocotb.test()
async def urgent_every_phase(dut):
    bench, slots = await urgent_bench(dut, 801)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    table, slot = slots["c64_142"]
    row_lat = top_bench.job_model.row_latency(table)
    iterations = 3
    timeline = Timeline(table, bench.pipes, iterations)

    def bulk_job(label):
        job = bench.decode_job(label, table, slot, 1.0, iterations)
        assert not job.model.converged, f"{label} converges"
        return job

    def urgent_job(label):
        return bench.decode_job(label, table, slot, 4.0, 10, queue="urgent", from_stream=True, to_stream=True)

    start_at, stop_at, release_delay = await calibrate_held(bench, bulk_job("calibration bulk"),
                                                            urgent_job("calibration urgent"))
    bench.log.info("bulk starts %d and stops %d cycles after its doorbell, urgent starts %d after its release",
                   start_at, stop_at, release_delay)

    # Each phase's target sits in the middle of its window of the planner's timeline for this build
    first = timeline.first_issue
    t_row = T_ROW[table.q]
    targets = {
        "loading": start_at - 60,
        "first iteration": start_at + (first[1] - 2 * t_row) // 2,
        "mid-iteration": start_at + (first[1] + first[2]) // 2,
        "iteration boundary": start_at + first[2],
        "drain": stop_at - row_lat // 2,
        # A go before the bulk job's last write-back would flush its last rows, so packing starts at the stop
        "packing": stop_at + 56,
    }
    pairs = []
    for phase, urgent_at in targets.items():
        bulk = bulk_job(f"bulk preempted in {phase}")
        urgent = urgent_job(f"urgent in {phase}")
        await preempt_held(bench, bulk, urgent, urgent_at, release_delay)
        pairs.append((phase, bulk, urgent))
    await bench.check_all([job for _, bulk, urgent in pairs for job in (bulk, urgent)])

    lines = ["phase  urgent START_TS - bulk START_TS  start latency  output latency"]
    for phase, bulk, urgent in pairs:
        figures = bench.urgent_figures(urgent)
        if bulk.record is None or urgent.record is None or figures is None:
            bench.fail(f"{phase}: no figures")
            continue
        seen = timeline.phase(bulk, urgent.record.start)
        bench.expect(urgent, seen == phase, f"started in the bulk job's {seen} phase, not in {phase}")
        lines.append(f"{phase}  {ts_diff(urgent.record.start, bulk.record.start)}  {figures['start']}  "
                     f"{figures['output']}")
    bench.log.info("\n%s", "\n".join(lines))
    bench.finish()


@cocotb.test()
async def preempt_near_convergence(dut):
    bench, slots = await urgent_bench(dut, 802)
    bench.mem.set_latency(READ_LATENCY, READ_LATENCY)
    table, slot = slots["c64_142"]
    timeline = Timeline(table, bench.pipes, 10)
    start_at, _, send_delay = await calibrate(
        bench, bench.decode_job("calibration bulk", table, slot, 1.0, 3),
        bench.decode_job("calibration urgent", table, slot, 4.0, 10, queue="urgent", from_stream=True))

    # Bulk frames that converge in their second or third iteration
    frames = []
    for ebn0 in (2.0, 2.25, 2.5, 2.75, 3.0, 2.0, 2.25, 2.5, 2.75, 3.0, 2.0, 2.5):
        job = bench.decode_job("candidate", table, slot, ebn0, 10)
        if job.model.converged and job.model.iterations in (2, 3):
            frames.append(job)
    assert len(frames) >= 5, f"only {len(frames)} frames converge in their second or third iteration"

    # The distance is the number of bulk rows still to issue before the converging row when the urgent job
    # takes the issuer, START_LAT before its first row
    start_lat = NM[table.q] + 16
    distances = (0, 1, 3, 12, table.m // 2, table.m - 1)
    achieved = []
    pairs = []
    for distance, bulk in zip(distances, frames):
        bulk.label = f"bulk {distance} rows short of converging"
        urgent = bench.decode_job(f"urgent {distance} rows before the bulk job converges", table, slot, 3.0, 10,
                                  queue="urgent", from_stream=True)
        converging_row = bulk.rows - 1
        urgent_at = start_at + timeline.issue[converging_row - distance] - 1 + start_lat
        await preempt(bench, bulk, urgent, urgent_at, send_delay)
        pairs.append((distance, bulk, urgent))
    await bench.check_all([job for _, bulk, urgent in pairs for job in (bulk, urgent)])

    for distance, bulk, urgent in pairs:
        bench.urgent_figures(urgent)
        if bulk.record and urgent.record:
            short = bulk.rows - 1 - timeline.issued_before(bulk, (urgent.record.start - start_lat) % 2**32)
            achieved.append(short)
            bench.log.info("aimed at %d rows short of converging, preempted %d rows short", distance, short)
    if not any(0 <= short <= 2 for short in achieved) or not any(short >= table.m // 2 for short in achieved):
        bench.fail(f"preemption distances {achieved} miss the rows next to convergence or far from it")
    bench.finish()


@cocotb.test()
async def urgent_output_during_bulk_writes(dut):
    bench, slots = await urgent_bench(dut, 803)
    table, slot = slots["c64_142"]

    # Long bulk encode outputs keep the write queue busy
    encodes = [bench.encode_job(f"long bulk encode {n}", table, slot, E=12000) for n in range(2)]
    await bench.post(encodes)
    outputs = [job.dst for job in encodes]
    await bench.wait_until(lambda: any(bench.monitor.last_write_cycle(a, a + n) for a, n in outputs), 50_000,
                           "bulk encode output")
    urgent = [bench.decode_job(f"urgent to memory during bulk writes {n}", table, slot, 4.0, 10, queue="urgent",
                               from_stream=True) for n in range(2)]
    await bench.submit(urgent)
    await bench.collect()

    # The same against bulk packets on the output stream
    bulk = [bench.decode_job(f"bulk to the stream {n}", table, slot, 6.0, 10, to_stream=True) for n in range(6)]
    late = [bench.decode_job(f"urgent to the stream during bulk packets {n}", table, slot, 4.0, 10, queue="urgent",
                             from_stream=True, to_stream=True) for n in range(2)]
    await bench.submit(bulk)
    await bench.cycles(300)
    await bench.submit(late)
    await bench.collect()
    everything = encodes + urgent + bulk + late
    await bench.check_all(everything)

    # An urgent stop counts when it falls between the first and the last write of a bulk encode output
    overlapped = 0
    for job in urgent:
        figures = bench.urgent_figures(job)
        if figures is None:
            continue
        for addr, length in outputs:
            first = bench.monitor.first_write_cycle(addr, addr + length)
            last = bench.monitor.last_write_cycle(addr, addr + length)
            if first is not None and first < job.record.stop < last:
                overlapped += 1
    for job in late:
        bench.urgent_figures(job)
    if not overlapped:
        bench.fail("no urgent job stopped while bulk encode data was being written")
    bench.finish()


@cocotb.test()
async def switch_from_longer_rows(dut):
    bench, slots = await urgent_bench(dut, 804)
    assert bench.build == "large", "only the large build has rows of two fields"

    # GF(256) rows of weight 8 (L_row 160) are in flight when the GF(64) urgent job of weight 4 (L_row 104) goes
    name = "c256_w8_large"
    long_slot = 3
    await bench.run_jobs([bench.load_job(f"load {name} into slot {long_slot}", long_slot,
                                         top_bench.irb_image.read_hex(name))])
    long_table = top_bench.code_table(name)
    table, slot = slots["c64_142"]
    bulk = bench.decode_job("GF(256) bulk job of row weight 8", long_table, long_slot, 0.5, 4)
    urgent = bench.decode_job("GF(64) urgent job behind it", table, slot, 0.5, 3, queue="urgent",
                              from_stream=True)
    assert not urgent.model.converged, "the urgent frame converges"
    urgent.send = False
    await bench.post([urgent])
    await bench.post([bulk])
    await bench.wait_until(lambda: any(rid == 2 for _, rid, _, _ in bench.monitor.r_log), 20_000,
                           "bulk sample reads")
    await bench.cycles(600)
    await bench.send_packet(urgent)
    await bench.collect()
    await bench.check_all([bulk, urgent])
    figures = bench.urgent_figures(urgent)

    # The flush empties the pipelines, so the urgent job runs exactly as it does alone
    if urgent.record and bulk.record:
        bench.expect(urgent, top_bench.ts_later(urgent.record.start, bulk.record.start),
                     "started before the bulk job, so no longer rows were in flight")
        bench.expect(urgent, top_bench.ts_later(bulk.record.stop, urgent.record.start),
                     "started after the bulk job stopped, so it preempted nothing")
        cost = ts_diff(urgent.record.stop, urgent.record.start)
        planned = [top_bench.job_model.last_writebacks(table, bench.pipes, 3, offset)[-1]
                   for offset in range(bench.pipes)]
        bench.expect(urgent, cost in planned,
                     f"STOP_TS - START_TS is {cost}, the job alone plans one of {sorted(set(planned))}")
        bench.log.info("start latency %s, STOP_TS - START_TS %d, planned %s", figures and figures["start"], cost,
                       sorted(set(planned)))
    bench.finish()


# Only the large build has rows of two fields
PARAMS = (top_bench.test_params(TESTS[:-1], KNOWN)
          + top_bench.test_params(TESTS[-1:], KNOWN, builds=("large",)))


@pytest.mark.parametrize("build,test", PARAMS)
def test_preempt(build, test):
    top_bench.run_top(build, "test_preempt", test)
