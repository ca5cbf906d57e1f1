"""Iteration planner: the scheduler's issue rule run in virtual time."""

from dataclasses import dataclass, field


@dataclass
class Plan:
    issue: list
    wb: list
    stall: list
    first_issue: list
    last_wb: list
    cost: list
    latency: list = field(default_factory=list)
    pipe: list = field(default_factory=list)


# Every unit is empty and takes rows again this many cycles after a flush
FLUSH_CLEAR = 3


@dataclass(frozen=True)
class Flush:
    """A flush of one job: its cycle, the kept row (iteration from 0, position), the rows dropped and the
    issue cycle of the kept row when it was one of them."""

    cycle: int
    kept: tuple
    dropped: int
    kept_issue: int = None

    @property
    def lost(self):
        """Issue cycles thrown away, from the kept row's issue to the flush, which is under L_row."""
        return 0 if self.kept_issue is None else self.cycle - self.kept_issue


class JobPlanner:
    """One job's rows in order under the issue rule.

    The pipelines and the issue slot are shared with the other context, so their state can be handed in
    (pipe_free, previous). A job resumed after a suspension or a flush is planned by the same object, which
    other_issued tells of the other context's rows meanwhile.
    """

    def __init__(self, row_cols, pipes, offset, l_row, t_row, pipe_free=None, previous=-1):
        self.row_cols = row_cols
        self.pipes = pipes
        self.offset = offset
        self.t_row = t_row
        self.l_row = l_row
        self.pipe_free = list(pipe_free) if pipe_free is not None else [0] * pipes
        self.previous = previous
        self.column_free = {}
        self.iteration = 0
        self.position = 0
        self.not_before = 0
        self.rows = []

    @property
    def m(self):
        return len(self.row_cols)

    def pipe_of(self, position):
        return (position + self.offset) % self.pipes

    def next_row(self):
        """(cycle, earliest, l_row) of the next row, without issuing it."""
        position = self.position
        pipe = self.pipe_of(position)

        # In order, one row per cycle, pipeline spacing
        earliest = max(self.previous + 1, self.pipe_free[pipe], self.not_before)

        # Column interlock: wait for the previous writer's write-back
        cycle = earliest
        for col in self.row_cols[position]:
            cycle = max(cycle, self.column_free.get(col, 0))
        return cycle, earliest, self.l_row

    def issue(self, cycle=None):
        """Issues the next row at its planned cycle, or at a given later cycle (a resumed row)."""
        planned, earliest, l_row = self.next_row()
        if cycle is not None and cycle != planned:
            assert cycle > planned, f"row issued at {cycle}, before the rule allows ({planned})"
            self.not_before = cycle
            planned, earliest, l_row = self.next_row()
            assert planned == cycle
        cycle = planned
        pipe = self.pipe_of(self.position)
        if self.position == 0 or not self.rows:
            self.rows.append([])
        self.rows[-1].append((cycle, cycle + l_row, cycle - earliest, l_row, pipe))

        for col in self.row_cols[self.position]:
            self.column_free[col] = cycle + l_row
        self.pipe_free[pipe] = cycle + self.t_row
        self.previous = cycle
        self.position += 1
        if self.position == self.m:
            self.position = 0
            self.iteration += 1
        return cycle, pipe, l_row

    def issued_rows(self):
        """Every issued row as (iteration, position, issue, write-back), in issue order."""
        return [(t, i, row[0], row[1]) for t, rows in enumerate(self.rows) for i, row in enumerate(rows)]

    def flush(self, cycle):
        """Drops every row that would write back after the flush cycle and rolls the job back to its kept row.

        A row that writes back in the flush cycle or earlier completes. The kept row is the oldest row
        not written back by then, or the next row when none is in flight, and it may lie in the previous
        iteration. The pipelines are empty from cycle + FLUSH_CLEAR on, so the job plans again from
        empty pipelines and no row issues before then. Returns a Flush record.
        """
        rows = self.issued_rows()
        dropped = [row for row in rows if row[3] > cycle]
        assert all(row[3] <= cycle for row in rows[:len(rows) - len(dropped)]), "write-backs out of issue order"
        if dropped:
            self.iteration, self.position = dropped[0][0], dropped[0][1]
            kept_issue = dropped[0][2]
            del self.rows[self.iteration][self.position:]
            del self.rows[self.iteration + 1:]
            if not self.rows[-1]:
                self.rows.pop()
        else:
            kept_issue = None
        self.column_free = {}
        self.pipe_free = [0] * self.pipes
        self.previous = cycle
        self.not_before = max(self.not_before, cycle + FLUSH_CLEAR)
        return Flush(cycle, (self.iteration, self.position), len(dropped), kept_issue)

    def other_issued(self, cycle, pipe, t_row):
        """Records a row of the other context on the shared pipelines."""
        self.pipe_free[pipe] = cycle + t_row
        self.previous = max(self.previous, cycle)

    def hold(self, cycle):
        """No row of this job issues before cycle (the job is suspended or not yet started)."""
        self.not_before = max(self.not_before, cycle)

    def copy(self):
        other = JobPlanner(self.row_cols, self.pipes, self.offset, self.l_row, self.t_row, self.pipe_free,
                           self.previous)
        other.column_free = dict(self.column_free)
        other.iteration = self.iteration
        other.position = self.position
        other.not_before = self.not_before
        other.rows = [list(rows) for rows in self.rows]
        return other

    def rest_of_iteration(self, resume):
        """Planned last write-back of the current iteration if the job resumes at cycle resume.

        At an iteration boundary the whole next iteration is planned. Returns (last_wb, cost),
        where cost is last_wb - resume.
        """
        trial = self.copy()
        trial.hold(resume)
        iteration = trial.iteration
        last_wb = None
        while trial.iteration == iteration:
            cycle, _, l_row = trial.issue()
            last_wb = cycle + l_row
        return last_wb, last_wb - resume

    def plan(self, iterations):
        """Plans whole iterations from the current state and returns them as a Plan."""
        assert self.position == 0, "plan starts at an iteration boundary"
        start = len(self.rows)
        for _ in range(iterations * self.m):
            self.issue()
        next_first, _, _ = self.next_row()
        rows = self.rows[start:]
        issue = [[r[0] for r in it] for it in rows]
        wb = [[r[1] for r in it] for it in rows]
        stall = [[r[2] for r in it] for it in rows]
        latency = [[r[3] for r in it] for it in rows]
        pipe = [[r[4] for r in it] for it in rows]
        first_issue = [it[0] for it in issue]
        last_wb = [max(it) for it in wb]
        cost = [later - now for now, later in zip(first_issue, first_issue[1:] + [next_first])]
        return Plan(issue, wb, stall, first_issue, last_wb, cost, latency, pipe)


def plan_rows(row_cols, pipes, offset, iterations, l_row, t_row, pipe_free=None, previous=-1):
    """Plan rows given as column lists in host order.

    Iterations are counted from 0 here, so first_issue[0] is I_1 of the
    specification. stall[t][i] counts the cycles that row i waited after its
    pipeline and the in-order rule would have let it go, and pipe_free gives
    the first cycle each pipeline can take a row.
    """
    planner = JobPlanner(row_cols, pipes, offset, l_row, t_row, pipe_free, previous)
    return planner.plan(iterations)


def plan(table, pipes, offset, iterations, l_row, t_row, **state):
    return plan_rows([row.cols for row in table.rows], pipes, offset, iterations, l_row, t_row, **state)


def slot_span(row_cols, pipes, l_row, t_row):
    """W_1 - I_1 of the empty-pipeline plan from position 0, the largest over the offsets.

    A new job launches on this bound of its first iteration, which is exact per table.
    """
    spans = []
    for offset in range(pipes):
        timing = plan_rows(row_cols, pipes, offset, 1, l_row, t_row)
        spans.append(timing.last_wb[0] - timing.first_issue[0])
    return max(spans)
