# irb_core against the model: frames of every code, back-to-back jobs, iteration cost
import time
from pathlib import Path

import cocotb
import pytest

import core_bench
import irb_unit
from core_bench import Bench, check_issues, check_result, code_table, describe, make_job, row_timing
from irbmodel.params import T_ROW, l_row

CODES = {"small": ["c64_142_small"], "large": ["c64_142_large", "c64_378_large", "c256_106_large"]}
SHAPES = {"c64_142": "C64[142,71]", "c64_378": "C64[378,197]", "c256_106": "C256[106,53]"}

# Cycles per iteration with every list at its cap, from the requirements' targets
COST_TARGETS = {"c64_142_small": 720, "c256_106_large": 450, "c64_378_large": 1000}

# L_row budgets by field and row weight; a weight between two listed ones takes the larger one's budget
L_ROW_BUDGETS = {64: {4: 110, 8: 150}, 256: {4: 150, 8: 200}}

TESTS = ("frames", "back_to_back", "measure", "held_back")


def shape(name):
    return SHAPES[name.rsplit("_", 1)[0]]


def l_row_budget(q, dc_max):
    weights = [w for w in sorted(L_ROW_BUDGETS[q]) if w >= dc_max]
    return L_ROW_BUDGETS[q][weights[0]]


def job_from(table, label, case, slot, offset=None):
    return make_job(table, label, case["seed"], case["ebn0"], case["max_iter"], case.get("shortened", 0),
                    case.get("punctured", 0), offset=offset, slot=slot)


def checked(failures, label, check):
    try:
        return check()
    except AssertionError as error:
        failures.append(f"{label}: {error}")
        cocotb.log.error("%s", failures[-1])
        return None


def check_timing(job, seen, pipes):
    table = job.table
    latencies, spacing = row_timing(job, seen, pipes)
    lrow = l_row(table.q, table.dc_max)
    assert latencies == {lrow}, f"{describe(job)}: issue to write-back distances {sorted(latencies)}, L_row {lrow}"
    assert spacing >= T_ROW[table.q], f"{describe(job)}: rows {spacing} cycles apart on one pipeline"
    return latencies, spacing


@cocotb.test()
async def frames(dut):
    bench = Bench(dut, 11)
    lay = bench.lay
    cases = core_bench.frame_plan()["frames"]
    names = CODES[lay.build]
    jobs = []
    for slot, name in enumerate(names):
        table = code_table(name)
        jobs += [job_from(table, f"{name} frame {n}", case, slot) for n, case in enumerate(cases)]

    # The stimulus must reach every stop: early, late and at max iterations
    for name in names:
        own = [job.expected for job in jobs if job.table.name == name]
        assert any(r.converged and r.iterations <= 3 for r in own), f"{name}: no frame converges within 3"
        assert any(r.converged and r.iterations > 3 for r in own), f"{name}: no frame converges after 3"
        assert any(not r.converged and r.syndrome_weight > 0 for r in own), f"{name}: no frame stops at max"

    await bench.reset()
    assert bench.sched is not None, "no instance with the scheduler's write-back port below irb_core"
    failures = []
    for n, job in enumerate(jobs):
        began = time.time()
        seen = await bench.run_job(job, start_first=bool(n % 2))
        checked(failures, job.label, lambda: check_result(job, seen))
        checked(failures, job.label, lambda: check_issues(job, seen, lay.pipes))
        checked(failures, job.label, lambda: check_timing(job, seen, lay.pipes))
        dut._log.info("%s: %d cycles from start to status, %.1f s", describe(job),
                      seen.status_cycle - seen.start, time.time() - began)
    assert not failures, f"{len(failures)} checks failed:\n" + "\n".join(failures)


@cocotb.test()
async def back_to_back(dut):
    bench = Bench(dut, 12)
    lay = bench.lay
    first_case, second_case = core_bench.frame_plan()["back_to_back"]
    pairs = []
    for slot, name in enumerate(CODES[lay.build]):
        table = code_table(name)
        first = job_from(table, f"{name} back-to-back first", first_case, slot)
        second = job_from(table, f"{name} back-to-back second", second_case, slot)
        assert not first.expected.converged and first.expected.syndrome_weight > 0, describe(first)
        assert first.expected.iterations == first.max_iter, describe(first)
        pairs.append((first, second))

    await bench.reset()
    failures = []
    for first, second in pairs:
        # The second job loads into the other halves while the first decodes, and starts on its drain
        mark = bench.mark()
        bench.load(first, 0)
        await bench.run_until(bench.loaded, 8 * first.table.n + 200, f"{first.label} load")
        bench.start(first, 0)
        await bench.run_until(lambda: bench.is_started(first), 2000, f"{first.label} start")
        bench.go(first, 0)
        bench.load(second, 0)
        await bench.run_until(bench.loaded, bench.limit_for(first), f"{second.label} load")
        bench.start(second, 0)
        await bench.run_until(lambda: bench.is_started(second), bench.limit_for(first), f"{second.label} start")
        bench.go(second, 0)
        await bench.run_until(lambda: len(bench.statuses) >= mark["statuses"] + 2,
                              bench.limit_for(first) + bench.limit_for(second), f"{second.label} decode")
        for _ in range(8):
            await bench.step()

        seen = bench.collect(mark)
        for job, own in zip((first, second), seen):
            checked(failures, job.label, lambda: check_result(job, own))
            checked(failures, job.label, lambda: check_issues(job, own, lay.pipes))
        gap = seen[1].start - seen[0].issues[-1][0]
        dut._log.info("%s: second job started %d cycles after the first job's last issue, first status at %d, "
                      "second start at %d", first.table.name, gap, seen[0].status_cycle, seen[1].start)
    assert not failures, f"{len(failures)} checks failed:\n" + "\n".join(failures)


@cocotb.test()
async def measure(dut):
    bench = Bench(dut, 13)
    lay = bench.lay
    case = core_bench.frame_plan()["measure"]
    jobs = []
    for slot, name in enumerate(CODES[lay.build]):
        table = code_table(name)
        job = job_from(table, f"{name} at c={case['offset']}", case, slot, offset=case["offset"])
        assert not job.expected.converged, f"{describe(job)}: the measurement needs every iteration to run"
        jobs.append(job)

    await bench.reset()
    assert bench.sched is not None, "no instance with the scheduler's write-back port below irb_core"
    failures = []
    lines = [
        f"Decoder core measurements, {lay.build} build (pytest dv/tests/core, test measure)",
        "",
        "code            field    dc_max  T_row  L_row  L_row budget  go to I_1  cycles per iteration  planner      target",
    ]
    for job in jobs:
        seen = await bench.run_job(job)
        table = job.table
        checked(failures, job.label, lambda: check_result(job, seen))
        expected = checked(failures, job.label, lambda: check_issues(job, seen, lay.pipes))
        latencies, spacing = row_timing(job, seen, lay.pipes)

        # Iteration costs from the first issue of each iteration
        m = table.m
        starts = [seen.issues[t * m][0] for t in range(len(seen.issues) // m)]
        costs = [later - now for now, later in zip(starts, starts[1:])]
        planned = expected.cost[:len(costs)] if expected is not None else []
        target = COST_TARGETS.get(table.name)
        budget = l_row_budget(table.q, table.dc_max)
        field = f"GF({table.q})"
        lines.append(f"{shape(table.name):15} {field:8} {table.dc_max:6}  {spacing:5}  "
                     f"{'/'.join(map(str, sorted(latencies))):5}  {budget:12}  {seen.issues[0][0] - seen.go:9}  "
                     f"{' '.join(map(str, costs)):20}  {' '.join(map(str, planned)):11}  {target if target else '-'}")

        checked(failures, job.label, lambda: check_timing(job, seen, lay.pipes))
        checked(failures, job.label, lambda: _check(costs == planned, f"costs {costs}, planner {planned}"))
        checked(failures, job.label, lambda: _check(max(latencies) <= budget,
                                                     f"L_row {sorted(latencies)} over its budget {budget}"))
        checked(failures, job.label, lambda: _check(spacing == T_ROW[table.q],
                                                     f"closest issues on a pipeline {spacing}, T_row "
                                                     f"{T_ROW[table.q]}"))
        if target is not None:
            checked(failures, job.label, lambda: _check(len(costs) >= 3 and max(costs) <= target,
                                                         f"cycles per iteration {costs}, target {target}"))

    report = "\n".join(lines) + "\n"
    out = core_bench.ROOT / "build" / "measure" / f"core_measure_{lay.build}.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(report)
    dut._log.info("\n%s", report)
    assert not failures, f"{len(failures)} checks failed:\n" + "\n".join(failures)


@cocotb.test()
async def held_back(dut):
    bench = Bench(dut, 14)
    lay = bench.lay
    first_case, second_case = core_bench.frame_plan()["back_to_back"]
    table = code_table(CODES[lay.build][0])
    urgent = job_from(table, f"{table.name} held urgent", core_bench.frame_plan()["frames"][0], 0)
    first = job_from(table, f"{table.name} held first", first_case, 0)
    second = job_from(table, f"{table.name} held second", second_case, 0)
    assert not first.expected.converged and second.expected.converged, f"{describe(first)}; {describe(second)}"
    jobs = ((urgent, 1), (first, 0), (second, 0))
    lrow = l_row(table.q, table.dc_max)

    await bench.reset()
    # An idle packer takes a stopped half at once, so two halves of context 0 only wait together behind
    # another context's packet: the urgent job's packet holds the packer while both stop
    bench.out_ready_rate = 0.0
    bench.stat_ready_rate = 0.0
    mark = bench.mark()
    bench.load(urgent, 1)
    await bench.run_until(bench.loaded, 8 * table.n + 200, f"{urgent.label} load")
    bench.start(urgent, 1)
    await bench.run_until(lambda: bench.is_started(urgent), 2000, f"{urgent.label} start")
    bench.go(urgent, 1)
    await bench.step()
    await bench.run_until(lambda: not dut.o_busy.value.to_unsigned() >> 1 & 1, bench.limit_for(urgent),
                          f"{urgent.label} decode")

    bench.load(first, 0)
    await bench.run_until(bench.loaded, 8 * table.n + 200, f"{first.label} load")
    bench.start(first, 0)
    await bench.run_until(lambda: bench.is_started(first), 2000, f"{first.label} start")
    bench.go(first, 0)
    bench.load(second, 0)
    await bench.run_until(bench.loaded, bench.limit_for(first), f"{second.label} load")
    bench.start(second, 0)
    await bench.run_until(lambda: bench.is_started(second), bench.limit_for(first), f"{second.label} start")
    bench.go(second, 0)

    # Release after the second job converges and before its discarded rows drain: the first job's status
    # must be taken before the second job's done
    first_issue = len(bench.issue_log)
    await bench.run_until(lambda: len(bench.issue_log) >= first_issue + second.kept_rows, bench.limit_for(second),
                          f"{second.label} converging row")
    converged_at = bench.issue_log[first_issue + second.kept_rows - 1][0] + lrow + 1
    await bench.run_until(lambda: bench.cycle > converged_at, 2 * lrow, f"{second.label} convergence")
    assert dut.o_busy.value.to_unsigned() & 1, f"{second.label}: drained before the release"
    assert not dut.o_init_ready.value.to_unsigned() & 1, "o_init_ready[0] high with both halves finished"
    assert len(bench.packets) == mark["packets"] and len(bench.statuses) == mark["statuses"]
    bench.out_ready_rate = 1.0
    bench.stat_ready_rate = 1.0
    await bench.run_until(lambda: len(bench.statuses) >= mark["statuses"] + 3, bench.limit_for(second), "statuses")
    for _ in range(8):
        await bench.step()

    failures = []
    seen = bench.collect(mark)
    assert [own.packet_ctx for own in seen] == [1, 0, 0], f"packets on contexts {[own.packet_ctx for own in seen]}"
    for (job, ctx), own in zip(jobs, seen):
        checked(failures, job.label, lambda: check_result(job, own, ctx))
        checked(failures, job.label, lambda: check_issues(job, own, lay.pipes))
    assert not failures, f"{len(failures)} checks failed:\n" + "\n".join(failures)


def _check(condition, message):
    assert condition, message


# Runner

_runners = {}


# The bench finds the scheduler by these ports and samples its write-backs
SCHED_PORTS = ("i_wb_valid", "o_iss_valid", "o_plan_valid")


def build_core(build):
    """Builds the core once per build and session."""
    build_dir = core_bench.ROOT / "build" / "sim" / f"core_{build}"
    if build not in _runners:
        sim = irb_unit.verilator(public=[("irb_sched", port) for port in SCHED_PORTS] + [("irb_dec", "i_flush")])
        sim.build(
            sources=[str(path) for path in core_bench.core_sources(build)],
            hdl_toplevel="irb_core",
            build_dir=build_dir,
            build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
            timescale=("1ns", "1ps"),
            always=True,
        )
        _runners[build] = sim
    return _runners[build], build_dir


@pytest.mark.parametrize("test", TESTS)
@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_core(build, test):
    from cocotb_tools.check_results import get_results

    sim, build_dir = build_core(build)
    results = sim.test(
        test_module="test_core",
        hdl_toplevel="irb_core",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=test,
        results_xml=str(build_dir / f"results_{test}.xml"),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env={"IRB_BUILD": build},
    )
    tests, failed = get_results(Path(results))
    assert tests == 1, f"{test} did not run on the {build} build"
    assert failed == 0, f"{test} failed on the {build} build"
