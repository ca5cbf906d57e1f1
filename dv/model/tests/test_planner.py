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
