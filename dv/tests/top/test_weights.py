# Codes of row weight 6 to 8: decodes against the model and the row latency seen in the records
import cocotb
import pytest

import irb_image
import top_bench
from corner_bench import CornerBench
from irbmodel.codes import BUILDS
from irbmodel.params import T_ROW, l_row
from irbmodel.planner import plan
from top_bench import ts_diff

TESTS = ("heavy_rows", "row_latency")

WEIGHT_CODES = {"small": ["c64_w6_small"], "large": ["c64_w7_large", "c64_w8_large", "c256_w8_large"]}
LATENCY_CODES = {"small": ["c64_w6_inorder_small"], "large": ["c64_w8_inorder_large", "c256_w8_inorder_large"]}

# Row latency budgets by field and row weight (microarchitecture specification, Row timing)
BUDGETS = {(64, 4): 110, (64, 8): 150, (256, 4): 150, (256, 8): 200}


async def load(bench, names):
    jobs, tables = [], []
    for slot, name in enumerate(names):
        jobs.append(bench.load_job(f"load {name} into slot {slot}", slot, irb_image.read_hex(name)))
        tables.append((top_bench.code_table(name), slot))
    await bench.run_jobs(jobs)
    assert not bench.failures, "code tables did not load:\n" + "\n".join(bench.failures)
    return tables


@cocotb.test()
async def heavy_rows(dut):
    bench = CornerBench(dut, 701)
    await bench.start()
    await bench.configure()
    tables = await load(bench, WEIGHT_CODES[bench.build])
    plan_cases = top_bench.cases("corner_jobs.json")["heavy_rows"]
    jobs = []
    for table, slot in tables:
        for case in plan_cases[table.name.rsplit("_", 1)[0]]:
            bench.np_rng = top_bench.np.random.default_rng(case["seed"])
            label = (f"{table.name} Eb/N0 {case['ebn0']} S {case['S']} Pn {case['Pn']} rv {case['rv']} "
                     f"to {'stream' if case['stream'] else 'memory'}")
            jobs.append(bench.decode_job(label, table, slot, case["ebn0"], case["max_iter"], S=case["S"],
                                         Pn=case["Pn"], rv=case["rv"], to_stream=case["stream"]))
        assert table.dc_max >= 6, f"{table.name} has no row of weight 6 or more"

    # Every code must see a late convergence and a frame that stops at max iterations
    for table, _ in tables:
        own = [job for job in jobs if job.table is table]
        late = [job for job in own if job.model.converged and job.model.iterations > 1]
        assert late, f"{table.name}: no frame converges after its first iteration"
        assert any(not job.model.converged for job in own), f"{table.name}: every frame converges"
    await bench.run_jobs(jobs, batch=4)
    bench.finish()


@cocotb.test()
async def row_latency(dut):
    """L_row from the records of one-iteration jobs on tables kept in the natural row order.

    In that order every row shares a parity column with the row before it, so the interlock holds each row
    until its predecessor writes back. The first row issues at START_TS and the last one writes back at
    STOP_TS, so STOP_TS - START_TS is M L_row exactly.
    """
    bench = CornerBench(dut, 702)
    await bench.start(busy=0.0)
    await bench.configure()
    tables = await load(bench, LATENCY_CODES[bench.build])
    lines = ["code  field  dc_max  M  STOP_TS - START_TS  L_row measured  L_row specified  budget"]
    for table, slot in tables:
        chained = all(set(row.cols) & set(prev.cols) for prev, row in zip(table.rows, table.rows[1:]))
        assert chained, f"{table.name}: a row shares no column with the row before it"
        bench.np_rng = top_bench.np.random.default_rng(table.n)
        job = bench.decode_job(f"{table.name} one iteration", table, slot, 6.0, 1)
        await bench.run_jobs([job])
        record = job.record
        if record is None:
            continue
        span = ts_diff(record.stop, record.start)
        measured = span / table.m
        specified = l_row(table.q, table.dc_max)
        budget = BUDGETS.get((table.q, table.dc_max))
        lines.append(f"{table.name}  GF({table.q})  {table.dc_max}  {table.m}  {span}  {measured:g}  {specified}  "
                     f"{budget if budget else '-'}")
        bench.expect(job, record.rows == table.m, f"ROWS {record.rows}, expected one iteration of {table.m}")
        bench.expect(job, span % table.m == 0, f"STOP_TS - START_TS {span} is not a multiple of M {table.m}")
        if budget is not None:
            bench.expect(job, measured <= budget, f"L_row {measured:g} over its {budget}-cycle budget")

        # The planner and the deadline decisions count on the specified L_row
        planned = plan(table, BUILDS[bench.build].pipes, 0, 1, specified, T_ROW[table.q])
        bench.expect(job, span == planned.last_wb[0] - planned.first_issue[0],
                     f"STOP_TS - START_TS {span}, planned {planned.last_wb[0] - planned.first_issue[0]}")
    report = "\n".join(lines) + "\n"
    out = top_bench.ROOT / "build" / "measure" / f"top_weights_{bench.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    bench.log.info("\n%s", report)
    bench.finish()


@pytest.mark.parametrize("test", TESTS)
@pytest.mark.parametrize("build", top_bench.BUILDS)
def test_weights(build, test):
    top_bench.run_top(build, "test_weights", test)
