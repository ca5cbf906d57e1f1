# The C64[142,71] frames of test_decode's awgn_frames on their own, short enough for a top with netlists
import cocotb

import top_bench
from top_bench import Bench

CODE = "c64_142_large"


@cocotb.test()
async def c64_142_frames(dut):
    bench = Bench(dut, 301)
    await bench.start()
    await bench.configure()
    await bench.run_jobs([bench.load_job(f"load {CODE} into slot 0", 0, top_bench.irb_image.read_hex(CODE))])
    assert not bench.failures, "the code table did not load:\n" + "\n".join(bench.failures)

    table = top_bench.code_table(CODE)
    jobs = []
    for case in top_bench.cases("top_jobs.json")["decode"]["c64_142"]:
        bench.np_rng = top_bench.np.random.default_rng(case["seed"])
        label = f"{table.name} Eb/N0 {case['ebn0']} to {'stream' if case['stream'] else 'memory'}"
        jobs.append(bench.decode_job(label, table, 0, case["ebn0"], case["max_iter"], S=case["S"], Pn=case["Pn"],
                                     rv=case["rv"], E=case["E"], to_stream=case["stream"]))
    for job in jobs:
        bench.log.info("%s: model iterations %d converged %d", job, job.model.iterations, int(job.model.converged))
    assert any(job.model.iterations > 1 for job in jobs), "every frame stops in its first iteration"
    await bench.run_jobs(jobs)
    bench.finish()
