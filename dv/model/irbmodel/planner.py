"""Iteration planner: the scheduler's issue rule run in virtual time."""

from dataclasses import dataclass


@dataclass
class Plan:
    issue: list
    wb: list
    stall: list
    first_issue: list
    last_wb: list
    cost: list


def plan_rows(row_cols, pipes, offset, iterations, l_row, t_row):
    """Plan rows given as column lists in host order.

    Iterations are counted from 0 here, so first_issue[0] is I_1 of the
    specification. stall[t][i] counts the cycles that row i waited for busy
    columns after its pipeline and the in-order rule would have let it go.
    """
    column_free = {}
    pipe_last = [None] * pipes
    previous = -1
    issue, wb, stall = [], [], []
    next_first = None

    # One extra pass gives the first row of the iteration after the last
    for t in range(iterations + 1):
        iteration_issue, iteration_wb, iteration_stall = [], [], []
        for i, cols in enumerate(row_cols):
            pipe = (i + offset) % pipes

            # In order, one row per cycle, pipeline spacing
            earliest = previous + 1
            if pipe_last[pipe] is not None:
                earliest = max(earliest, pipe_last[pipe] + t_row)

            # Column interlock: wait for the previous writer's write-back
            cycle = earliest
            for col in cols:
                cycle = max(cycle, column_free.get(col, 0))

            if t == iterations:
                next_first = cycle
                break

            iteration_issue.append(cycle)
            iteration_wb.append(cycle + l_row)
            iteration_stall.append(cycle - earliest)
            for col in cols:
                column_free[col] = cycle + l_row
            pipe_last[pipe] = cycle
            previous = cycle

        if t < iterations:
            issue.append(iteration_issue)
            wb.append(iteration_wb)
            stall.append(iteration_stall)

    first_issue = [rows[0] for rows in issue]
    last_wb = [rows[-1] for rows in wb]
    cost = [later - now for now, later in zip(first_issue, first_issue[1:] + [next_first])]
    return Plan(issue, wb, stall, first_issue, last_wb, cost)


def plan(table, pipes, offset, iterations, l_row, t_row):
    return plan_rows([row.cols for row in table.rows], pipes, offset, iterations, l_row, t_row)
