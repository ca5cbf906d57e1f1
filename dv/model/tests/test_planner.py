"""Planner against hand-worked schedules and the committed code tables."""

import sys
from pathlib import Path

import pytest

MODEL = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(MODEL))

from irbmodel import codes, params, planner  # noqa: E402

CODE_DIR = MODEL.parent / "codes"
ITERATIONS = 20

# Iteration cost targets of the requirements, per table
TARGETS = {
    "c64_142_small": 720,
    "c256_106_large": 450,
    "c64_378_large": 1000,
}
TABLE_NAMES = ["c64_142_small", "c64_142_large", "c64_378_large", "c256_106_large"]


# Hand-worked cases

def test_three_rows_share_one_column():
    # Each row waits for the one before it, across the iteration boundary too
    plan = planner.plan_rows([[0, 1], [0, 2], [0, 3]], pipes=2, offset=0, iterations=2, l_row=10, t_row=4)
    assert plan.issue == [[0, 10, 20], [30, 40, 50]]
    assert plan.wb == [[10, 20, 30], [40, 50, 60]]
    assert plan.stall == [[0, 9, 9], [6, 9, 9]]
    assert plan.first_issue == [0, 30]
    assert plan.last_wb == [30, 60]
    assert plan.cost == [30, 30]


def test_disjoint_rows_meet_the_issue_bound():
    plan = planner.plan_rows([[0], [1], [2]], pipes=2, offset=0, iterations=2, l_row=3, t_row=4)
    assert plan.issue == [[0, 1, 4], [8, 9, 12]]
    assert plan.last_wb == [7, 15]
    assert plan.cost == [8, 8]
    assert all(stall == 0 for rows in plan.stall for stall in rows)


def test_issue_in_the_write_back_cycle():
    plan = planner.plan_rows([[0], [0]], pipes=1, offset=0, iterations=1, l_row=5, t_row=2)
    assert plan.issue == [[0, 5]]
    assert plan.cost == [10]


def test_one_row_per_cycle():
    plan = planner.plan_rows([[0], [1], [2], [3]], pipes=4, offset=0, iterations=2, l_row=3, t_row=10)
    assert plan.issue == [[0, 1, 2, 3], [10, 11, 12, 13]]
    assert plan.cost == [10, 10]


def test_stall_on_a_row_of_the_previous_iteration():
    plan = planner.plan_rows([[0, 1], [2], [1]], pipes=2, offset=0, iterations=2, l_row=6, t_row=4)
    assert plan.issue == [[0, 1, 6], [12, 13, 18]]
    assert plan.stall == [[0, 0, 2], [2, 0, 2]]
    assert plan.last_wb == [12, 24]
    assert plan.cost == [12, 12]


def test_offset_moves_rows_between_empty_pipelines():
    rows = [[0], [1], [2]]
    first = planner.plan_rows(rows, pipes=2, offset=0, iterations=3, l_row=3, t_row=4)
    second = planner.plan_rows(rows, pipes=2, offset=1, iterations=3, l_row=3, t_row=4)
    assert first.issue == second.issue


# Committed code tables

def table_plan(name):
    table = codes.load_table(CODE_DIR / f"{name}.json")
    build = codes.BUILDS[table.build]
    t_row, l_row = params.T_ROW[table.q], params.l_row(table.q, table.dc_max)
    return table, build, t_row, l_row, planner.plan(table, build.pipes, 0, ITERATIONS, l_row, t_row)


@pytest.mark.parametrize("name", TARGETS)
def test_iteration_cost_meets_target(name):
    _, _, _, _, plan = table_plan(name)
    assert plan.cost[0] <= TARGETS[name], "first iteration"
    assert max(plan.cost[1:]) <= TARGETS[name], "later iterations"


@pytest.mark.parametrize("name", TABLE_NAMES)
def test_plan_follows_the_issue_rule(name):
    table, build, t_row, l_row, plan = table_plan(name)
    bound = -(-table.m // build.pipes) * t_row
    assert min(plan.cost) >= bound

    # Every constraint holds and every row issues at the first cycle allowed
    flat = [(i, cycle) for rows in plan.issue for i, cycle in enumerate(rows)]
    column_free = {}
    pipe_last = {}
    previous = -1
    for i, cycle in flat:
        pipe = i % build.pipes
        allowed = [previous + 1, pipe_last.get(pipe, -t_row) + t_row]
        allowed += [column_free.get(col, 0) for col in table.rows[i].cols]
        assert cycle == max(allowed)
        for col in table.rows[i].cols:
            column_free[col] = cycle + l_row
        pipe_last[pipe] = cycle
        previous = cycle


# Suspension

def suspended_job():
    # Rows 0 and 1 issue, then the other context takes cycles 2 and 3
    job = planner.JobPlanner([[0], [1], [2], [3]], pipes=2, offset=0, l_row=3, t_row=2)
    job.issue()
    job.issue()
    job.other_issued(2, pipe=0, t_row=2)
    job.other_issued(3, pipe=1, t_row=2)
    return job


def test_resumed_job_waits_for_its_pipelines():
    job = suspended_job()
    issued = [job.issue() for _ in range(4)]
    assert [cycle for cycle, _, _ in issued] == [4, 5, 6, 7]
    assert [pipe for _, pipe, _ in issued] == [0, 1, 0, 1]


def test_rest_of_a_suspended_iteration():
    job = suspended_job()
    assert job.rest_of_iteration(6) == (10, 4)
    assert job.rest_of_iteration(20) == (24, 4)

    # Planning the rest does not move the job
    assert (job.iteration, job.position) == (0, 2)
    assert job.issue() == (4, 0, 3)


def test_rest_of_iteration_at_a_boundary_is_the_next_iteration():
    job = planner.JobPlanner([[0], [1]], pipes=2, offset=0, l_row=5, t_row=4)
    job.issue()
    job.issue()
    assert job.rest_of_iteration(30) == (36, 6)


def test_resume_before_the_rule_allows_is_refused():
    job = suspended_job()
    with pytest.raises(AssertionError):
        job.issue(3)


@pytest.mark.parametrize("name", TABLE_NAMES)
def test_rest_of_iteration_after_a_drain_is_the_empty_pipeline_plan(name):
    # Resumed once everything has drained, the rest of the iteration costs what a plan of the
    # remaining rows from empty pipelines says
    table, build, t_row, l_row, _ = table_plan(name)
    kept = 30
    job = planner.JobPlanner([row.cols for row in table.rows], build.pipes, 1, l_row, t_row)
    for _ in range(table.m + kept):
        job.issue()
    resume = job.previous + 4 * l_row
    last_wb, cost = job.rest_of_iteration(resume)

    rest = [row.cols for row in table.rows[kept:]]
    fresh = planner.JobPlanner(rest, build.pipes, (1 + kept) % build.pipes, l_row, t_row).plan(1)
    assert cost == fresh.last_wb[0] - fresh.first_issue[0]
    assert last_wb == resume + cost


# Flush and replay

def running_job(rows, pipes, l_row, t_row, issued):
    job = planner.JobPlanner(rows, pipes, 0, l_row, t_row)
    for _ in range(issued):
        job.issue()
    return job


def test_flush_keeps_rows_written_back_by_the_flush_cycle():
    # Rows issue at 0, 1, 4, 5 and write back 10 cycles later
    job = running_job([[0], [1], [2], [3]], pipes=2, l_row=10, t_row=4, issued=4)
    assert [row[3] for row in job.issued_rows()] == [10, 11, 14, 15]

    # The row that writes back in the flush cycle completes
    flush = job.copy().flush(11)
    assert flush.kept == (0, 2) and flush.dropped == 2
    assert flush.kept_issue == 4 and flush.lost == 7

    flush = job.flush(10)
    assert flush.kept == (0, 1) and flush.dropped == 3
    assert (job.iteration, job.position) == (0, 1)
    assert [(t, i) for t, i, _, _ in job.issued_rows()] == [(0, 0)]


def test_flush_with_nothing_in_flight_keeps_the_next_row():
    job = running_job([[0], [1], [2]], pipes=2, l_row=3, t_row=4, issued=2)
    flush = job.flush(20)
    assert flush.kept == (0, 2) and flush.dropped == 0 and flush.lost == 0


def test_kept_row_in_the_previous_iteration():
    # The last row of iteration 1 and the first of iteration 2 are in flight
    job = running_job([[0], [1], [2]], pipes=3, l_row=6, t_row=2, issued=4)
    assert [(t, i, c) for t, i, c, _ in job.issued_rows()] == [(0, 0, 0), (0, 1, 1), (0, 2, 2), (1, 0, 6)]
    flush = job.flush(7)
    assert flush.kept == (0, 2) and flush.dropped == 2
    assert (job.iteration, job.position) == (0, 2)
    assert len(job.rows) == 1


def test_flush_at_a_boundary_row_rolls_back_to_position_zero():
    job = running_job([[0], [1], [2]], pipes=3, l_row=6, t_row=2, issued=4)
    flush = job.flush(8)
    assert flush.kept == (1, 0) and flush.dropped == 1
    assert (job.iteration, job.position) == (1, 0)
    assert len(job.rows) == 1
    cycle, pipe, _ = job.issue()
    assert cycle == 8 + planner.FLUSH_CLEAR and pipe == 0
    assert len(job.rows) == 2


def test_replay_after_a_flush_is_the_empty_pipeline_plan_of_the_kept_row():
    rows = [[0, 1], [1, 2], [2, 3], [3, 0]]
    job = running_job(rows, pipes=2, l_row=9, t_row=4, issued=6)
    job.flush(job.issued_rows()[3][3])
    assert (job.iteration, job.position) == (1, 0)
    job.hold(100)
    replay = [job.issue()[0] - 100 for _ in range(4)]
    fresh = planner.plan_rows(rows, pipes=2, offset=0, iterations=1, l_row=9, t_row=4)
    assert replay == fresh.issue[0]


def test_resume_before_the_pipelines_clear_is_refused():
    job = running_job([[0], [1]], pipes=2, l_row=5, t_row=4, issued=2)
    job.flush(3)
    with pytest.raises(AssertionError):
        job.issue(3 + planner.FLUSH_CLEAR - 1)


@pytest.mark.parametrize("name", TABLE_NAMES)
def test_flush_costs_no_more_than_its_delay(name):
    # Every row after the kept row issues no later, relative to it, than in the plan it was dropped from,
    # for a flush at every cycle of the second iteration, so the job ends late by at most the delay
    table, build, t_row, l_row, _ = table_plan(name)
    rows = [row.cols for row in table.rows]
    alone = planner.plan_rows(rows, build.pipes, 1, 3, l_row, t_row)
    end = alone.last_wb[-1]
    start, stop = alone.first_issue[1], alone.first_issue[2]
    step = max(1, (stop - start) // 60)
    for cycle in range(start, stop + l_row, step):
        job = planner.JobPlanner(rows, build.pipes, 1, l_row, t_row)
        while job.next_row()[0] <= cycle:
            job.issue()
        flush = job.flush(cycle)
        assert flush.lost < l_row
        resume = cycle + 500
        job.hold(resume)
        while job.iteration < 3:
            job.issue()
        replayed_end = max(row[3] for row in job.issued_rows())
        kept_then = flush.kept_issue if flush.kept_issue is not None else cycle
        assert replayed_end - end <= resume - kept_then


@pytest.mark.parametrize("name", TABLE_NAMES)
def test_slot_span_is_the_first_iteration_of_the_plan(name):
    table, build, t_row, l_row, plan = table_plan(name)
    span = planner.slot_span([row.cols for row in table.rows], build.pipes, l_row, t_row)
    assert span == plan.last_wb[0] - plan.first_issue[0]
    assert span <= table.m * l_row
    assert span < 2**16


def test_slot_span_takes_the_largest_offset():
    # Offsets only rename empty pipelines, so every offset gives the same span
    rows = [[0, 1], [2], [1, 3], [4], [0]]
    spans = [planner.plan_rows(rows, 3, offset, 1, 7, 4) for offset in range(3)]
    assert {s.last_wb[0] for s in spans} == {planner.slot_span(rows, 3, 7, 4)}
