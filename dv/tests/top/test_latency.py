# Output latency after the stop, from the completion records' timestamps
import cocotb
import pytest

import top_bench
from top_bench import Bench, load_codes, ts_diff

TESTS = ("output_after_stop", "end_timestamp_at_last_beat")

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


@pytest.mark.parametrize("test", TESTS)
@pytest.mark.parametrize("build", top_bench.BUILDS)
def test_latency(build, test):
    top_bench.run_top(build, "test_latency", test)
