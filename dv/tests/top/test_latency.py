# Output latency after the stop, from the completion records' timestamps
import cocotb
import pytest

import irb_image
import top_bench
from top_bench import Bench, code_table, load_codes, ts_diff, ts_later, urgent_bench

TESTS = ("output_after_stop", "end_timestamp_at_last_beat")

# The requirements' figure for a ten-iteration C64[142,71] frame, last sample beat to last output beat
FRAME_LIMIT = 7500

# The build's code with the longest rows, as the bulk job in front of the frame
LONGEST_ROWS = {"small": "c64_w6_small", "large": "c256_w8_large"}

# The requirements' limit from the last kept write-back to the last output beat
OUTPUT_LIMIT = 64


@cocotb.test()
async def output_after_stop(dut):
    bench = Bench(dut, 601)

    # No back-pressure on AW, W or the output stream, as the latency targets assume
    await bench.start(busy=0.0)
    await bench.configure()
    slots = await load_codes(bench)
    if bench.build == "large":
        assert "c64_378" in slots, "C64[378,197] is not loaded"
    jobs = []
    for shape, (table, slot) in slots.items():
        for case in top_bench.cases("top_jobs.json")["latency"]:
            bench.np_rng = top_bench.np.random.default_rng(case["seed"])
            label = f"{table.name} Eb/N0 {case['ebn0']} S {case['S']} to {'stream' if case['stream'] else 'memory'}"
            jobs.append(bench.decode_job(label, table, slot, case["ebn0"], case["max_iter"], S=case["S"],
                                         to_stream=case["stream"]))

    # One job at a time, so no job's output waits behind another's
    for job in jobs:
        await bench.run_jobs([job])

    lines = ["job  iterations  converged  END_TS - STOP_TS  last beat - STOP_TS  limit"]
    for job in jobs:
        record = job.record
        if record is None:
            continue
        latency = ts_diff(record.end, record.stop)
        seen = ts_diff(job.last_out_cycle, record.stop) if job.last_out_cycle is not None else None
        lines.append(f"{job}  {record.iterations}  {record.converged}  {latency}  {seen}  {OUTPUT_LIMIT}")
        bench.expect(job, latency <= OUTPUT_LIMIT, f"last output beat {latency} cycles after the stop")
    report = "\n".join(lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_latency_{bench.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)
    bench.finish()


@cocotb.test()
async def end_timestamp_at_last_beat(dut):
    bench = Bench(dut, 602)
    await bench.start()
    bench.check_end_ts = True
    await bench.configure()
    slots = await load_codes(bench)
    table, slot = next(iter(slots.values()))
    jobs = [bench.decode_job("decode to memory", table, slot, 5.0, 10),
            bench.decode_job("decode to the stream", table, slot, 5.0, 10, to_stream=True),
            bench.encode_job("encode", table, slot)]
    for job in jobs:
        await bench.run_jobs([job])
    bench.finish()


def measured_first_cost(bench, job):
    """C_1 as run: the planned cost plus what the job's STOP_TS - START_TS adds to its plan."""
    table = job.table
    record = job.record
    cost = top_bench.job_model.iteration_cost(table, bench.pipes)
    if record.converged or record.iterations == 0:
        return None
    planned = min(top_bench.job_model.last_writebacks(table, bench.pipes, record.iterations, offset)[-1]
                  for offset in range(bench.pipes))
    return cost + ts_diff(record.stop, record.start) - planned


@cocotb.test()
async def urgent_latency(dut):
    bench, slots = await urgent_bench(dut, 603)
    rows = []

    # Each code alone: from the stream to memory and to the stream, and from memory
    for shape, (table, slot) in slots.items():
        for source, sink in (("stream", "memory"), ("stream", "stream"), ("memory", "memory")):
            job = bench.decode_job(f"{table.name} urgent from {source} to {sink}", table, slot, 0.5, 3,
                                   queue="urgent", from_stream=source == "stream", to_stream=sink == "stream")
            await bench.run_jobs([job])
            rows.append((job, None))

    # Two packets back to back, the second one's last beat held while the first decodes
    table, slot = slots["c64_142"]
    pair = [bench.decode_job(f"{table.name} back-to-back urgent {n}", table, slot, 0.5, 3, queue="urgent",
                             from_stream=True) for n in range(2)]
    await bench.run_jobs(pair)
    rows += [(pair[0], None), (pair[1], pair[0])]

    # One urgent job behind a running bulk job of the same code
    bulk = bench.decode_job(f"{table.name} bulk job", table, slot, 0.5, 4)
    urgent = bench.decode_job(f"{table.name} urgent job preempting it", table, slot, 0.5, 3, queue="urgent",
                              from_stream=True)
    urgent.send = False
    await bench.post([urgent])
    await bench.post([bulk])
    await bench.cycles(900)
    await bench.send_packet(urgent)
    await bench.collect()
    await bench.check_all([bulk, urgent])
    rows.append((urgent, None))

    lines = ["job  iterations  start  output  C  C_1  Q  T  bound"]
    for job, previous in rows:
        figures = bench.urgent_figures(job, previous)
        if figures is None:
            continue
        table = job.table
        cost = top_bench.job_model.iteration_cost(table, bench.pipes)
        first = measured_first_cost(bench, job)
        line = f"{job}  {job.record.iterations}  {figures['start']}  {figures['output']}  {cost}  {first}"
        if job.in_packet is not None and first is not None:
            packet = job.in_packet
            held = ts_diff(packet.last, packet.offered)
            total = ts_diff(figures["out"], packet.offered)
            queued = 0
            if previous is not None and top_bench.ts_later(previous.record.stop, packet.offered):
                queued = ts_diff(previous.record.stop, packet.offered)
            bound = top_bench.job_model.latency_bound(job.record.iterations, cost, first,
                                                      top_bench.job_model.row_latency(table), queued=queued)
            bench.expect(job, total <= bound, f"{total} cycles from the last beat offered to the last output, "
                         f"bound {bound}")
            line += f"  {held}  {total}  {bound}"
        lines.append(line)
    report = "\n".join(lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_urgent_{bench.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)
    bench.finish()


def ten_iteration_frame(bench, table, slot, label, to_stream):
    """An urgent C64[142,71] stream job that runs ten iterations without converging."""
    for seed in range(700, 760):
        bench.np_rng = top_bench.np.random.default_rng(seed)
        job = bench.decode_job(label, table, slot, -1.0, 10, queue="urgent", from_stream=True, to_stream=to_stream)
        if not job.model.converged and job.model.iterations == 10:
            return job
    raise AssertionError("no seed from 700 to 759 gives a frame that runs ten iterations without converging")


@cocotb.test()
async def ten_iteration_frame_latency(dut):
    bench, slots = await urgent_bench(dut, 604)
    longest = LONGEST_ROWS[bench.build]
    bulk_slot = len(slots)
    await bench.run_jobs([bench.load_job(f"load {longest} into slot {bulk_slot}", bulk_slot,
                                         irb_image.read_hex(longest))])
    bulk_table = code_table(longest)
    table, slot = slots["c64_142"]
    rows = []

    # Alone, to the stream and to memory
    for to_stream in (True, False):
        sink = "stream" if to_stream else "memory"
        job = ten_iteration_frame(bench, table, slot, f"{table.name} ten iterations alone to {sink}", to_stream)
        await bench.run_jobs([job])
        rows.append((job, None))

    # Behind a bulk job of the build's longest rows, its packet sent once the bulk job decodes
    for to_stream in (True, False):
        sink = "stream" if to_stream else "memory"
        bulk = bench.decode_job(f"{longest} bulk job", bulk_table, bulk_slot, 0.0, 6)
        job = ten_iteration_frame(bench, table, slot, f"{table.name} ten iterations behind {longest} to {sink}",
                                  to_stream)
        job.send = False
        await bench.post([job])
        await bench.post([bulk])
        await bench.cycles(bulk_table.n * 2 + 1500)
        await bench.send_packet(job)
        await bench.collect()
        await bench.check_all([bulk, job])
        if bulk.record is not None and job.record is not None:
            preempted = ts_later(job.record.start, bulk.record.start) and ts_later(bulk.record.stop, job.record.start)
            bench.expect(job, preempted, f"did not preempt the bulk job (bulk START_TS {bulk.record.start:#x} "
                         f"STOP_TS {bulk.record.stop:#x}, urgent START_TS {job.record.start:#x})")
        rows.append((job, bulk))

    lines = ["job  iterations  last beat to last output  limit"]
    for job, _ in rows:
        figures = bench.urgent_figures(job)
        if figures is None or job.in_packet is None:
            bench.expect(job, False, "no latency figures")
            continue
        total = ts_diff(figures["out"], job.in_packet.last)
        bench.expect(job, job.record.iterations == 10, f"{job.record.iterations} iterations, expected 10")
        bench.expect(job, total < FRAME_LIMIT, f"{total} cycles from its last sample beat to its last output beat")
        lines.append(f"{job}  {job.record.iterations}  {total}  {FRAME_LIMIT}")
    report = "\n".join(lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_frame_{bench.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)
    bench.finish()


@cocotb.test()
async def urgent_deadline_launch(dut):
    """Urgent jobs with a deadline that their decode meets but M L_row would not launch as fast as the same
    jobs without one, on an idle context and queued behind another urgent job, from the stream and from
    memory."""
    bench, slots = await urgent_bench(dut, 605)
    lines = ["job  deadline  start"]

    # One code per field, to keep the test's time within CI
    per_field = {}
    for table, slot in slots.values():
        per_field.setdefault(table.q, (table, slot))
    for table, slot in per_field.values():
        cost = top_bench.job_model.iteration_cost(table, bench.pipes)
        row_lat = top_bench.job_model.row_latency(table)

        # Room for the job, one ahead of it and the descriptors and samples of both, under the M L_row
        # of each code
        room = 3 * top_bench.job_model.latency_bound(3, cost, cost, row_lat) + 300
        assert room < table.m * row_lat
        for source in ("stream", "memory"):
            starts = {}
            for with_deadline in (False, True):
                name = f"{table.name} from {source}, deadline {'set' if with_deadline else 'none'}"

                # The deadline is taken again before each run, so that the queued job is not left with
                # what the idle-context run used up
                async def deadline_now():
                    if not with_deadline:
                        return 0
                    return (await bench.read("TIMESTAMP") + room) % 2**32 or 1

                def job_of(label, deadline):
                    return bench.decode_job(label, table, slot, 0.5, 3, queue="urgent", deadline=deadline,
                                            from_stream=source == "stream")

                alone = job_of(f"{name}, idle context", await deadline_now())
                await bench.run_jobs([alone])
                deadline = await deadline_now()
                first, queued = job_of(f"{name}, ahead", deadline), job_of(f"{name}, queued behind it", deadline)
                await bench.run_jobs([first, queued])
                for job, previous in ((alone, None), (queued, first)):
                    figures = bench.urgent_figures(job, previous)
                    if figures is None:
                        bench.expect(job, False, "no latency figures")
                        continue
                    if with_deadline and not bench.expect(job, not job.record.cut,
                                                          f"cut by a deadline {job.deadline} that leaves room "
                                                          f"for its decode ({job.record})"):
                        continue
                    starts[(job.label.rsplit(", ", 1)[1], with_deadline)] = (job, figures["start"])
                    lines.append(f"{job}  {job.deadline}  {figures['start']}")
            for place in ("idle context", "queued behind it"):
                if (place, False) in starts and (place, True) in starts:
                    job, start = starts[(place, True)]
                    _, alone_start = starts[(place, False)]
                    bench.expect(job, start <= alone_start + 1, f"first row {start} cycles after its samples, "
                                 f"{alone_start} without a deadline")
    report = "\n".join(lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_deadline_launch_{bench.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)
    bench.finish()


@cocotb.test()
async def qam_urgent_latency(dut):
    """The urgent start, output and deadline targets on 16- and 64-QAM jobs of every field, from the stream
    and from memory, through the check that every urgent job gets. A 64-QAM frame sent twice over from
    memory brings the most sample beats per symbol, and some jobs carry a deadline that cuts them."""
    from top_bench import QAM16, QAM64, MOD_NAMES, modulations, qam_bench

    bench, slots = await qam_bench(dut, 606, busy=0.0)
    assert not bench.write_pauses
    lines = ["job  iterations  cut  start  output  deadline overrun"]
    jobs = []
    for table, slot in slots.values():
        ncb = table.k + table.m
        for mod in modulations(table.q):
            if mod not in (QAM16, QAM64):
                continue
            name = f"{table.name} {MOD_NAMES[mod]}"
            plan = [("stream", "memory", ncb, 0), ("stream", "stream", ncb, 0), ("memory", "memory", ncb, 0),
                    ("memory", "stream", 2 * ncb, 0), ("stream", "memory", ncb, 1), ("memory", "memory", ncb, 1)]
            for source, sink, E, with_deadline in plan:
                deadline = 0
                if with_deadline:
                    # Room for the samples and about two iterations of a frame that needs more
                    cost = top_bench.job_model.iteration_cost(table, bench.pipes)
                    deadline = (await bench.read("TIMESTAMP") + 400 + 2 * cost) % 2**32 or 1
                job = bench.decode_job(f"{name} urgent from {source} to {sink}, E {E}"
                                       + (", deadline" if deadline else ""), table, slot, 1.0 if deadline else 11.0,
                                       6, E=E, mod=mod, queue="urgent", from_stream=source == "stream",
                                       to_stream=sink == "stream", deadline=deadline)
                if deadline:
                    assert job.model.iterations > 3, f"{job}: decodes within its deadline"
                await bench.run_jobs([job])
                jobs.append(job)

    for job in jobs:
        figures = bench.urgent_figures(job)
        if not bench.expect(job, figures is not None, "no latency figures"):
            continue
        overrun = ts_diff(figures["out"], job.deadline) if job.deadline and ts_later(figures["out"], job.deadline) else 0
        lines.append(f"{job}  {job.record.iterations}  {job.record.cut}  {figures['start']}  {figures['output']}  "
                     f"{overrun if job.deadline else '-'}")
    bench.expect(jobs[0], any(job.record is not None and job.record.cut for job in jobs), "no job was cut")
    report = "\n".join(lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_qam_urgent_{bench.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)
    bench.finish()


@pytest.mark.parametrize("test", TESTS)
@pytest.mark.parametrize("build", top_bench.BUILDS)
def test_latency(build, test):
    top_bench.run_top(build, "test_latency", test)


URGENT_KNOWN = {}


# The ids start with the build, as make top-small and top-large select on "small-" and "large-"
@pytest.mark.parametrize("build", [pytest.param(build, marks=[pytest.mark.known_issue(reason=URGENT_KNOWN[build])]
                                                 if build in URGENT_KNOWN else [], id=f"{build}-urgent_latency")
                                   for build in top_bench.BUILDS])
def test_urgent_latency(build):
    top_bench.run_top(build, "test_latency", "urgent_latency")


@pytest.mark.parametrize("build", [pytest.param(build, id=f"{build}-ten_iteration_frame_latency")
                                   for build in top_bench.BUILDS])
def test_ten_iteration_frame(build):
    top_bench.run_top(build, "test_latency", "ten_iteration_frame_latency")


@pytest.mark.parametrize("build", [pytest.param(build, id=f"{build}-urgent_deadline_launch")
                                   for build in top_bench.BUILDS])
def test_urgent_deadline_launch(build):
    top_bench.run_top(build, "test_latency", "urgent_deadline_launch")


@pytest.mark.parametrize("build", [pytest.param(build, id=f"{build}-qam_urgent_latency") for build in top_bench.BUILDS])
def test_qam_urgent_latency(build):
    top_bench.run_top(build, "test_latency", "qam_urgent_latency")
