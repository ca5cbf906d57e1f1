# Decode jobs from the bulk ring over AWGN, to memory and to the output stream, against the model
import cocotb
import pytest

import top_bench
from top_bench import Bench, load_codes

TESTS = ("awgn_frames", "three_codes_three_iterations", "back_to_back_max_iter")


def summary(bench, jobs):
    for job in jobs:
        result = job.model
        bench.log.info("%s: model iterations %d converged %d weight %d", job, result.iterations,
                       int(result.converged), result.syndrome_weight)


@cocotb.test()
async def awgn_frames(dut):
    bench = Bench(dut, 301)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)
    plan = top_bench.cases("top_jobs.json")["decode"]
    jobs = []
    for shape, (table, slot) in slots.items():
        for case in plan[shape]:
            bench.np_rng = top_bench.np.random.default_rng(case["seed"])
            label = (f"{table.name} Eb/N0 {case['ebn0']} S {case['S']} Pn {case['Pn']} rv {case['rv']} "
                     f"E {case['E']} to {'stream' if case['stream'] else 'memory'}")
            jobs.append(bench.decode_job(label, table, slot, case["ebn0"], case["max_iter"], S=case["S"],
                                         Pn=case["Pn"], rv=case["rv"], E=case["E"], to_stream=case["stream"]))
    summary(bench, jobs)

    # The stimulus must reach both stops
    assert any(job.model.converged and job.model.iterations > 1 for job in jobs), "no frame converges late"
    assert any(not job.model.converged for job in jobs), "no frame stops at max iterations"
    await bench.run_jobs(jobs, batch=4)
    bench.finish()


@cocotb.test()
async def three_codes_three_iterations(dut):
    bench = Bench(dut, 302)
    await bench.start()
    await bench.configure()
    slots = await load_codes(bench)
    case = top_bench.cases("top_jobs.json")["three_iterations"]
    bench.np_rng = top_bench.np.random.default_rng(case["seed"])
    jobs = []
    for shape, (table, slot) in slots.items():
        for n in range(2):
            jobs.append(bench.decode_job(f"{table.name} three iterations {n}", table, slot, case["ebn0"],
                                         case["max_iter"], to_stream=bool(n)))
    summary(bench, jobs)
    assert all(job.model.iterations >= 2 for job in jobs), "a frame stops in its first iteration"
    await bench.run_jobs(jobs)
    bench.finish()


@cocotb.test()
async def back_to_back_max_iter(dut):
    bench = Bench(dut, 303)
    await bench.start(busy=0.0)
    await bench.configure()
    slots = await load_codes(bench)
    plan = top_bench.cases("top_jobs.json")["back_to_back"]
    jobs = []
    for shape, (table, slot) in slots.items():
        for n, case in enumerate(plan):
            bench.np_rng = top_bench.np.random.default_rng(case["seed"])
            jobs.append(bench.decode_job(f"{table.name} back to back {n}", table, slot, case["ebn0"],
                                         case["max_iter"], to_stream=(shape == "c64_142" and n == 0)))
    summary(bench, jobs)
    for first, second in zip(jobs[::2], jobs[1::2]):
        assert not first.model.converged and first.model.syndrome_weight > 0, f"{first} converges"
        assert second.model.converged, f"{second} does not converge"

    # One doorbell for all of them, so each job starts on the drain of the one before
    await bench.run_jobs(jobs, batch=len(jobs))
    bench.finish()


@pytest.mark.parametrize("test", TESTS)
@pytest.mark.parametrize("build", top_bench.BUILDS)
def test_decode(build, test):
    top_bench.run_top(build, "test_decode", test)
