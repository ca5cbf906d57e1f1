# irb_core: an urgent job that its slot's span does not fit is cut by its deadline, not at its first plan
from pathlib import Path

import cocotb
import pytest

# core_bench puts the unit testbench folder on the path for irb_unit
from core_bench import NOW_BASE, Bench, code_table, make_job
import irb_unit
from irbmodel.jobs import launch_span
from test_core import build_core

CODES = {"small": "c64_142_small", "large": "c64_378_large"}
SPAN_W = 16
SLOTS = 4
TS_MASK = 0xFFFFFFFF

# The requirements allow a deadline to be overrun by the output write-back only
OUTPUT_AFTER_STOP = 64


def ts_of(cycle):
    return (NOW_BASE + cycle) & TS_MASK


async def back_to_back(bench, first, second, deadline_after=None):
    """Urgent job `first`, then `second` loaded while `first` decodes and started once `first` is done,
    with its go in the cycle after its start. The deadline of `second` is deadline_after cycles after
    the cycle of the go in a run without a deadline (`go_after` of the probe). Returns the status records
    of both jobs, the go cycle of `second` and its last output beat."""
    mark = bench.mark()
    bench.load(first, 1)
    await bench.run_until(bench.loaded, 8 * first.table.n + 2000, f"{first.label} load")
    bench.start(first, 1)
    await bench.run_until(lambda: bench.is_started(first), 2000, f"{first.label} start")
    go_first = bench.cycle + 1
    bench.go(first, 1)
    await bench.run_until(lambda: len(bench.issue_log) > mark["issues"], 2000, f"{first.label} first row")

    # The second job's samples go to the other half of the urgent buffer while the first job decodes
    bench.load(second, 1)
    await bench.run_until(bench.loaded, 8 * second.table.n + 2000, f"{second.label} load")
    if deadline_after is not None:
        second.deadline = ts_of(go_first + deadline_after)
    bench.start(second, 1)
    await bench.run_until(lambda: bench.is_started(second), bench.limit_for(first), f"{second.label} start")
    go_second = bench.cycle + 1
    bench.go(second, 1)
    limit = bench.limit_for(first) + bench.limit_for(second)
    await bench.run_until(lambda: len(bench.statuses) >= mark["statuses"] + 2, limit, "both jobs")
    await bench.run_until(lambda: sum(p["done"] for p in bench.packets[mark["packets"]:]) == 2, 2000, "outputs")
    records = [status for _, status in bench.statuses[mark["statuses"]:]]
    last_beat = bench.packets[mark["packets"] + 1]["cycle"]
    return records, go_first, go_second, last_beat


@cocotb.test()
async def urgent_behind_urgent(dut):
    """The second of two urgent jobs, with a deadline a few cycles after the first job's stop."""
    bench = Bench(dut, 51)
    await bench.reset()
    bench.out_ready_rate = 1.0
    bench.stat_ready_rate = 1.0
    lay = bench.lay
    table = code_table(CODES[lay.build])
    span = launch_span(table, lay.pipes)
    dut.i_slot_span.value = sum(span << (SPAN_W * slot) for slot in range(SLOTS))

    # Probe without a deadline: the second job starts once the first is done and decodes its iterations
    first = make_job(table, "urgent first", 7, 1.0, 1)
    second = make_job(table, "urgent second", 8, 1.0, 3)
    records, go_first, go_second, _ = await back_to_back(bench, first, second)
    stop_first = (records[0]["stop_ts"] - NOW_BASE) & TS_MASK
    assert records[1]["iter"] == second.expected.iterations and not records[1]["deadline_cut"], \
        f"probe: second job's record {records[1]}"
    go_after = go_second - go_first
    cocotb.log.info("%s build: first urgent job stops %d cycles after its go, second go %d cycles after it",
                    lay.build, stop_first - go_first, go_after)
    assert go_second > stop_first, f"probe: second go in cycle {go_second}, first stop in {stop_first}"

    # Deadlines from the cycle after the second go on: the span (here about M L_row / 10) never fits, so
    # the job is cut in the cycle after its go, no later than its deadline, and its output follows
    # within the write-back allowance
    failures = []
    for n, extra in enumerate((1, 2, 3, 8, 40)):
        first = make_job(table, "urgent first", 7, 1.0, 1)
        second = make_job(table, f"urgent second, deadline {extra} after its go", 8 + n, 1.0, 3)
        records, go_first, go_second, last_beat = await back_to_back(bench, first, second, go_after + extra)
        deadline = go_first + go_after + extra
        record = records[1]
        stop = (record["stop_ts"] - NOW_BASE) & TS_MASK
        seen = (record["deadline_cut"], record["iter"], record["rows"], record["start_ts"] == record["stop_ts"])
        problems = []
        if go_second != go_first + go_after:
            problems.append(f"go in cycle {go_second}, {go_first + go_after} in the probe")
        if seen != (1, 0, 0, True):
            problems.append(f"(cut, iterations, rows, START_TS = STOP_TS) {seen}")
        if stop != go_second + 1:
            problems.append(f"STOP_TS at cycle {stop}, the cycle after the go is {go_second + 1}")
        if stop > deadline:
            problems.append(f"STOP_TS at cycle {stop}, {stop - deadline} cycles after the deadline {deadline}")
        if last_beat - stop > OUTPUT_AFTER_STOP:
            problems.append(f"last output beat {last_beat - stop} cycles after STOP_TS")
        failures += [f"{second.label}: {p}" for p in problems]
    assert not failures, "\n".join(failures)


# The test name in the id puts it in the groups' selection ("small-", "large-")
@pytest.mark.parametrize("test", ["deadline_span"])
@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_core_deadline_span(build, test):
    from cocotb_tools.check_results import get_results

    sim, build_dir = build_core(build)
    results = sim.test(
        test_module="test_deadline_span",
        hdl_toplevel="irb_core",
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(build_dir / "results_deadline_span.xml"),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env={"IRB_BUILD": build},
    )
    tests, failed = get_results(Path(results))
    assert tests == 1, f"the deadline span test did not run on the {build} build"
    assert failed == 0, f"the deadline span test failed on the {build} build"
