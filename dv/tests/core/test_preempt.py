# irb_core with both contexts: urgent preemption, resume, the switch rule and deadlines
import json
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pytest

import core_bench
import irb_unit
from core_bench import NOW_BASE, OUT_W, Bench, code_table, describe, make_job, unpack_packet
from irbmodel.decoder import decode
from irbmodel.jobs import progress_gap
from irbmodel.params import MBITS, NM, T_ROW, l_row
from irbmodel.planner import FLUSH_CLEAR, JobPlanner

URGENT_START = 64
OUTPUT_AFTER_STOP = 64
GO_AFTER_START = 300
DRAIN = 200

# From a start taken after the samples are in to a go that finds the first plan made (M + 11 cycles and
# table-port waits)
PLAN_SLACK = 120

# The scheduler sees a convergence a few cycles after its write-back, and a relaunch of the other
# context comes START_LAT after that, so rows this late after the stop belong to the other context
STOP_SLACK = 24

TS_MASK = 0xFFFFFFFF

# Flush cycle after an urgent go and after a converging write-back, and the bulk job's resume launch
# after an urgent stop. A launch row issues 1 + START_LAT after its launch.
FLUSH_AFTER_GO = 3
FLUSH_AFTER_CONVERGE = 4
RESUME_AFTER_STOP = 5

TESTS = ("phases", "first_iteration", "near_convergence", "urgent_back_to_back", "urgent_after_converged_urgent",
         "switch_from_longer_rows", "suspended_deadline",
         "deadline_points", "status_held", "urgent_go_in_bulk_launch_window", "urgent_go_in_bulk_relaunch_window",
         "cut_with_own_rows_in_flight",
         "suspended_after_last_iteration", "gf256_urgent_behind_gf256_first_iteration", "abort_before_go",
         "switch_both_ways", "flush_at_write_back", "flush_at_converging_row", "flush_in_last_rows",
         "converging_flush", "preemption_sweep", "urgent_spacing")

# Tests that need a code of a field the build lacks
LARGE_ONLY = ("gf256_urgent_behind_gf256_first_iteration",)


def cases():
    return json.loads((core_bench.CASES / "core_preempt.json").read_text())


def ts_of(cycle):
    return (NOW_BASE + cycle) & TS_MASK


def not_after(ts, deadline):
    return ((deadline - ts) & TS_MASK) < 2**31


def frame(role, case, index, label, slot):
    table = code_table(cases()["codes"][irb_unit.current_layout().build][role])
    return make_job(table, label, case["seed"] + index, case["ebn0"], case["max_iter"], slot=slot)


@dataclass
class Run:
    job: object
    ctx: int
    issues: list = field(default_factory=list)
    go: int = None
    status: dict = None
    status_cycle: int = None
    beats: list = None
    packet_cycle: int = None
    expect_cut: bool = None
    bulk_after_go: int = 0
    count: int = 0
    expect: tuple = None
    cycles: list = field(default_factory=list)
    dropped: set = field(default_factory=set)
    live: list = field(default_factory=list)

    @property
    def row_latency(self):
        return l_row(self.job.table.q, self.job.table.dc_max)

    def stopped_by(self, cycle):
        """The model's stop has passed: every row of its last iteration issued, or the converging row
        written back at its own L_row and STOP_SLACK cycles have passed."""
        table, expected = self.job.table, self.job.expected
        if self.count >= self.job.max_iter * table.m:
            return True
        kept = self.job.kept_rows
        return bool(expected.converged and self.count >= kept
                    and cycle >= self.cycles[kept - 1] + l_row(table.q, table.dc_max) + STOP_SLACK)

    def gone_before(self, bench, cycle):
        return any(job is self.job and c < cycle for c, job, _ in bench.gone)

    @property
    def label(self):
        return self.job.label

    @property
    def first_issue(self):
        return self.issues[0][0] if self.issues else None

    @property
    def kept_issues(self):
        """Issued rows that were not dropped by a flush, in issue order."""
        return [row for n, row in enumerate(self.issues) if n not in self.dropped]

    def wb_of(self, n):
        cycle, _, _, _, latency = self.kept_issues[n]
        return cycle + latency


class Scenario:
    """Jobs of both contexts on one bench, checked together once every one has its status."""

    def __init__(self, bench, name):
        self.bench = bench
        self.name = name
        self.mark = bench.mark()
        self.runs = []
        self.problems = []
        self.contexts = []
        self.issuing = {0: None, 1: None}
        self.last_ctx = None

    def run_of(self, job):
        return next(run for run in self.runs if run.job is job)

    async def prepare(self, job, ctx, expect_cut=None):
        bench = self.bench
        bench.load(job, ctx)
        await bench.run_until(bench.loaded, 8 * job.table.n + 2000, f"{job.label} load")
        await self.start(job, ctx, expect_cut)

    async def start(self, job, ctx, expect_cut=None, limit=20000):
        bench = self.bench
        bench.start(job, ctx)
        self.runs.append(Run(job, ctx, expect_cut=expect_cut))
        await bench.run_until(lambda: bench.is_started(job), limit, f"{job.label} start")

    def go(self, job):
        self.bench.go(job, self.run_of(job).ctx)

    def abort(self, job):
        """Aborts a started job before its go. It must leave no status, packet or row."""
        run = self.run_of(job)
        self.runs.remove(run)
        self.bench.abort(job, run.ctx)

    async def go_at(self, job, cycle):
        bench = self.bench
        if bench.cycle >= cycle:
            self.fail(f"{job.label}: go planned for cycle {cycle}, which had passed when it could be given "
                      f"(cycle {bench.cycle})")
        else:
            await bench.run_until(lambda: bench.cycle >= cycle - 1, cycle - bench.cycle, f"{job.label} go cycle")
        self.go(job)

    async def ready(self, job, ctx, deadline_of=None, expect_cut=None):
        """Loads and starts the job, returning the cycle from which its go finds its first plan made.

        deadline_of gives the job's deadline cycle from that go cycle.
        """
        bench = self.bench
        bench.load(job, ctx)
        await bench.run_until(bench.loaded, 8 * job.table.n + 2000, f"{job.label} load")
        go_cycle = bench.cycle + job.table.m + PLAN_SLACK
        if deadline_of is not None:
            job.deadline = ts_of(deadline_of(go_cycle))
            assert job.deadline != 0
        await self.start(job, ctx, expect_cut)
        assert bench.cycle < go_cycle - 1, f"{job.label}: start taken too late for its go"
        return go_cycle

    def attribute(self):
        """Gives every new issue a context and a job.

        Without an o_iss_ctx output the context is inferred: a row at iteration 1 position 0 starts the
        oldest job that has seen its go and not yet issued, urgent first, and any other row continues the
        context that expects it, the one that issued last when both do. A wrong guess shows up as a
        failure of the replay, never as a pass.
        """
        bench = self.bench
        log = bench.issue_log[self.mark["issues"]:]
        flushes = bench.flush_log[self.mark["flushes"]:]
        for n in range(len(self.contexts), len(log)):
            cycle, pipe, pos, it = log[n]
            ctx = bench.issue_ctx[self.mark["issues"] + n]
            if ctx is None:
                ctx = self.infer(cycle, it, pos)
            self.contexts.append(ctx)
            if ctx is None:
                continue

            # Rows that a flush before this issue dropped
            for run in self.issuing.values():
                if run is not None:
                    run.live = [c for c in run.live if not any(c <= f < c + run.row_latency and f < cycle
                                                               for f in flushes)]
            run = self.issuing[ctx]

            # Position 0 of iteration 1 is the job's own replay when a flush dropped every row it had issued
            replay = run is not None and run.count > 0 and not run.live
            if ((it, pos) == (1, 0) and not replay) or run is None:
                waiting = [r for r in self.runs if r.ctx == ctx and r.count == 0 and r.gone_before(bench, cycle)]
                run = self.issuing[ctx] = waiting[0] if waiting else None
            if run is not None:
                run.count += 1
                run.cycles.append(cycle)
                run.live.append(cycle)
                run.expect = (it, pos + 1) if pos + 1 < run.job.table.m else (it + 1, 0)
            self.last_ctx = ctx

    def infer(self, cycle, it, pos):
        bench = self.bench
        if (it, pos) == (1, 0):
            for ctx in (1, 0):
                if any(r.ctx == ctx and r.count == 0 and r.gone_before(bench, cycle) for r in self.runs):
                    return ctx
            return None
        expecting = [ctx for ctx in (0, 1) if self.issuing[ctx] is not None and self.issuing[ctx].expect == (it, pos)
                     and not self.issuing[ctx].stopped_by(cycle)]
        if self.last_ctx in expecting:
            return self.last_ctx
        return expecting[0] if expecting else None

    def issued(self, job):
        """Rows issued so far by the job."""
        self.attribute()
        return self.run_of(job).count

    async def wait_issued(self, job, count, limit):
        await self.bench.run_until(lambda: self.issued(job) >= count, limit, f"{job.label}: {count} rows issued")

    async def finish(self, limit):
        bench = self.bench
        await bench.run_until(lambda: len(bench.statuses) - self.mark["statuses"] >= len(self.runs), limit,
                              f"{self.name}: statuses")
        # Discarded rows can still be in flight after the last status
        await bench.run_until(lambda: not self.bench.dut.o_busy.value.to_unsigned(), limit, f"{self.name}: idle")
        for _ in range(DRAIN):
            await bench.step()
        self.collect()
        self.replay()
        for run in self.runs:
            self.check_run(run)
        cocotb.log.info("%s: done at cycle %d with %d problems", self.name, bench.cycle, len(self.problems))

    def fail(self, text):
        self.problems.append(f"{self.name}: {text}")
        cocotb.log.error("%s", self.problems[-1])

    # Attribution of what the ports showed

    def collect(self):
        bench = self.bench
        for run in self.runs:
            gone = [c for c, job, _ in bench.gone if job is run.job]
            run.go = gone[0] if gone else None
        statuses = bench.statuses[self.mark["statuses"]:]
        packets = [p for p in bench.packets[self.mark["packets"]:] if p["done"]]
        for ctx in (0, 1):
            runs = [run for run in self.runs if run.ctx == ctx]
            own_status = [(c, s) for c, s in statuses if s["ctx"] == ctx]
            own_packets = [p for p in packets if p["ctx"] == ctx]
            if len(own_status) != len(runs) or len(own_packets) != len(runs):
                self.fail(f"context {ctx}: {len(own_status)} statuses and {len(own_packets)} packets for "
                          f"{len(runs)} jobs")
            for run, status, packet in zip(runs, own_status, own_packets):
                run.status_cycle, run.status = status
                run.beats, run.packet_cycle = packet["beats"], packet["cycle"]

    def replay(self):
        """Every issue, flush and write-back of both contexts against the planner, in issue order.

        The first row of a job, and its first row after the other context issued or after a flush, may come
        later than the issue rule allows (start latency, suspension). Every other row must issue at exactly
        the planned cycle. A flush drops every row that would write back after it and rolls its job back to
        the kept row, which must be the next row that job issues. Every row that is not dropped must write
        back at its issue plus L_row, and a dropped row never.
        """
        bench, pipes = self.bench, bench_pipes(self.bench)
        self.attribute()
        log = bench.issue_log[self.mark["issues"]:]
        flushes = list(bench.flush_log[self.mark["flushes"]:])
        contexts = self.contexts
        if None in contexts:
            n = contexts.index(None)
            self.fail(f"the row issued at cycle {log[n][0]} (iteration {log[n][3]} position {log[n][2]}) fits "
                      "neither context")
            return
        if bench.dec is None:
            self.fail("the bench cannot see the flush (irb_dec has no i_flush)")
            return
        # A job cut before its first launch issues nothing
        issuing = [run for run in self.runs if run.count]
        waiting = {ctx: [run for run in issuing if run.ctx == ctx] for ctx in (0, 1)}
        current = {0: None, 1: None}
        pipe_free = [0] * pipes
        previous = -1
        per_pipe = {pipe: [] for pipe in range(pipes)}
        last_ctx = None
        last_issue = {0: -1, 1: -1}
        goes = {ctx: [run.go for run in self.runs if run.ctx == ctx and run.go is not None] for ctx in (0, 1)}
        pending = list(flushes)
        self.flushes = []

        def take_flush(cycle):
            nonlocal previous, pipe_free
            for ctx in (0, 1):
                if current[ctx] is None:
                    continue
                run, planner = current[ctx]
                before = len(planner.issued_rows())
                result = planner.flush(cycle)
                issued = [n for n in range(len(run.issues)) if n not in run.dropped]
                run.dropped.update(issued[before - result.dropped:before])
                self.flushes.append((cycle, run, result))
            for rows in per_pipe.values():
                rows[:] = [row for row in rows if row[0] + row[1] <= cycle]
            pipe_free = [cycle + FLUSH_CLEAR] * pipes
            previous = max(previous, cycle + FLUSH_CLEAR - 1)

        for (cycle, pipe, pos, it), ctx in zip(log, contexts):
            flushed = False
            while pending and pending[0] < cycle:
                take_flush(pending.pop(0))
                flushed = True
            state = current[ctx]
            if (it, pos) == (1, 0) and (state is None or state[0].issues) and not (
                    state is not None and (state[1].iteration, state[1].position) == (0, 0)):
                if not waiting[ctx]:
                    self.fail(f"context {ctx} starts a job at cycle {cycle} that was never started")
                    return
                run = waiting[ctx].pop(0)
                table = run.job.table
                offset = (pipe - pos) % pipes
                planner = JobPlanner([row.cols for row in table.rows], pipes, offset, l_row(table.q, table.dc_max),
                                     T_ROW[table.q], pipe_free, previous)
                state = current[ctx] = (run, planner)
                free = True
            elif state is None:
                self.fail(f"context {ctx} issues iteration {it} position {pos} at cycle {cycle} with no job")
                return
            else:
                # A go of the other context suspends this one, even when that job then issues nothing
                free = (last_ctx != ctx or flushed or any(last_issue[ctx] <= go < cycle for go in goes[1 - ctx])
                        or any(last_issue[ctx] <= f < cycle for f in flushes))
            run, planner = state

            expected = (planner.iteration + 1, planner.position)
            if (it, pos) != expected:
                self.fail(f"{run.label}: issued iteration {it} position {pos} at cycle {cycle}, expected {expected}")
                return
            planned, _, _ = planner.next_row()
            if cycle < planned or (cycle != planned and not free):
                self.fail(f"{run.label}: iteration {it} position {pos} issued at cycle {cycle}, planner says {planned}")
            planned_pipe = planner.pipe_of(pos)
            if pipe != planned_pipe:
                self.fail(f"{run.label}: iteration {it} position {pos} on pipeline {pipe}, bound to {planned_pipe}")
            _, _, latency = planner.issue(max(cycle, planned))
            run.issues.append((cycle, pipe, pos, it, latency))

            t_row = T_ROW[run.job.table.q]
            other = current[1 - ctx]
            if other is not None:
                other[1].other_issued(cycle, pipe, t_row)
            pipe_free[pipe] = cycle + t_row
            previous = cycle
            per_pipe[pipe].append((cycle, latency, run))
            last_ctx = ctx
            last_issue[ctx] = cycle
        for cycle in pending:
            take_flush(cycle)

        # Write-backs in issue order on each pipeline, and none of a dropped row
        written = {pipe: [c for c, p in bench.wb_log[self.mark["wbs"]:] if p == pipe] for pipe in range(pipes)}
        for pipe in range(pipes):
            if len(written[pipe]) != len(per_pipe[pipe]):
                self.fail(f"pipeline {pipe} wrote back {len(written[pipe])} rows, {len(per_pipe[pipe])} were "
                          "issued and not dropped")
            for (cycle, latency, run), wb in zip(per_pipe[pipe], written[pipe]):
                if wb != cycle + latency:
                    self.fail(f"{run.label}: row issued at {cycle} on pipeline {pipe} wrote back at {wb}, "
                              f"expected {cycle + latency} (L_row {latency})")
                    break

        self.check_flush_causes(flushes)

        # No bulk row from the urgent job's first row until its last
        for run in self.runs:
            if run.ctx != 1 or not run.issues:
                continue
            first, last = run.issues[0][0], run.issues[-1][0]
            inside = [c for (c, _, _, _), k in zip(log, contexts) if k == 0 and first < c < last]
            if inside:
                self.fail(f"{run.label}: context 0 issued at cycle {inside[0]} while the urgent job ran "
                          f"({first} to {last})")
            run.bulk_after_go = sum(1 for (c, _, _, _), k in zip(log, contexts) if k == 0 and run.go < c < first)

    def check_flush_causes(self, flushes):
        """Every flush at its cycle after an urgent go or a converging write-back, and none without one.

        An urgent go must flush when context 0 has a row in flight then, and may flush when it only has
        announcements outstanding. A converging write-back in w must flush when rows of its job issued after
        the converging row write back after w + 2, and those up to the flush cycle are discarded as before.
        """
        required, allowed = {}, {}
        bulk_runs = [run for run in self.runs if run.ctx == 0]
        for run in self.runs:
            if run.ctx == 1 and run.go is not None:
                cycle = run.go + FLUSH_AFTER_GO
                cause = f"{run.label}: urgent go at {run.go}"
                allowed[cycle] = cause
                # A row that an earlier flush dropped is no longer in flight
                if any(row[0] <= cycle < row[0] + row[4] and not any(row[0] <= f < cycle for f in flushes)
                       for bulk in bulk_runs for row in bulk.issues):
                    required[cycle] = cause
        for run in self.runs:
            status = run.status
            if not (status and status["converged"] and not status["deadline_cut"]):
                continue
            kept = status["rows"]
            if len(run.kept_issues) < kept:
                continue
            converging = run.wb_of(kept - 1)
            cycle = converging + FLUSH_AFTER_CONVERGE
            after = run.issues[run.issues.index(run.kept_issues[kept - 1]) + 1:]
            earlier = any(converging <= f < cycle for f in required)
            cause = f"{run.label}: converging write-back at {converging}"
            if not earlier and any(row[0] + row[4] > converging + FLUSH_AFTER_CONVERGE - 2 for row in after):
                required[cycle] = cause
            allowed[cycle] = cause
        for cycle in flushes:
            if cycle not in allowed:
                self.fail(f"flush at cycle {cycle} with neither an urgent go {FLUSH_AFTER_GO} cycles before nor a "
                          f"converging write-back {FLUSH_AFTER_CONVERGE} cycles before")
        for cycle, cause in sorted(required.items()):
            if cycle not in flushes:
                self.fail(f"{cause}, rows to drop and no flush at cycle {cycle}")

    def check_run(self, run):
        job, status = run.job, run.status
        table = job.table
        if status is None:
            self.fail(f"{run.label}: no status")
            return
        expect_cut = run.expect_cut if job.deadline else False
        if expect_cut is not None and status["deadline_cut"] != int(expect_cut):
            self.fail(f"{run.label}: deadline_cut {status['deadline_cut']}, expected {int(expect_cut)}")

        # The model decoding this job alone, for exactly the rows kept when the deadline cut it
        if status["deadline_cut"]:
            model = decode(table, job.samples, job.max_iter, row_limit=status["rows"])
            rows = status["rows"]
        else:
            model = job.expected
            rows = job.kept_rows
        expected = dict(converged=int(model.converged), iter=model.iterations, weight=model.syndrome_weight,
                        rows=rows)
        wrong = {key: (status[key], value) for key, value in expected.items() if status[key] != value}
        if wrong:
            self.fail(f"{describe(job)} on context {run.ctx}: status (seen, model) differs in {wrong}")

        m = MBITS[table.q]
        symbols, padding = unpack_packet(run.beats or [], job.info_count, m)
        beats = -(-job.info_count * m // OUT_W)
        if len(run.beats or []) != beats:
            self.fail(f"{run.label}: {len(run.beats or [])} output beats, expected {beats}")
        wrong = [j for j in range(job.info_count) if symbols[j] != model.decisions[j]]
        if wrong or padding:
            self.fail(f"{run.label}: {len(wrong)} information symbols differ from the model"
                      + (f", first at column {wrong[0]}" if wrong else "") + (", padding not zero" if padding else ""))

        # Rows issued and not dropped: every kept row, and for a converged job at most the rest of its iteration
        issued = len(run.kept_issues)
        if model.converged and not status["deadline_cut"]:
            if not rows <= issued <= rows + table.m:
                self.fail(f"{run.label}: {issued} rows issued, {rows} kept")
        elif issued != rows:
            self.fail(f"{run.label}: {issued} rows issued, {rows} kept")

        # Timestamps: first issue, last kept write-back, and never past the deadline
        if rows and issued >= rows:
            if status["start_ts"] != ts_of(run.first_issue):
                self.fail(f"{run.label}: START_TS {status['start_ts']:#x}, first issue at {ts_of(run.first_issue):#x}")
            if status["stop_ts"] != ts_of(run.wb_of(rows - 1)):
                self.fail(f"{run.label}: STOP_TS {status['stop_ts']:#x}, last kept write-back at "
                          f"{ts_of(run.wb_of(rows - 1)):#x}")
        if rows == 0 and status["start_ts"] != status["stop_ts"]:
            self.fail(f"{run.label}: cut before its first iteration with START_TS {status['start_ts']:#x} and "
                      f"STOP_TS {status['stop_ts']:#x}")
        if job.deadline and not not_after(status["stop_ts"], job.deadline):
            self.fail(f"{run.label}: STOP_TS {status['stop_ts']:#x} after the deadline {job.deadline:#x}")

    def check(self):
        assert not self.problems, f"{len(self.problems)} checks failed:\n" + "\n".join(self.problems)


def bench_pipes(bench):
    return bench.lay.pipes


# Urgent start latency

class Measure:
    def __init__(self, test):
        self.test = test
        self.lines = []

    def start_latency(self, scenario, run, since=None, what="go"):
        """Cycles from go, or from a later event, to the job's first issue, failed past 64."""
        self.latency_from(scenario, run, run.go if since is None else max(run.go, since), what)

    def latency_from(self, scenario, run, origin, what):
        if run.first_issue is None:
            scenario.fail(f"{run.label}: no row issued")
            return
        latency = run.first_issue - origin
        self.lines.append(f"{scenario.name:28} {run.label:40} {what:24} {latency:5}")
        if latency > URGENT_START:
            scenario.fail(f"{run.label}: first row {latency} cycles after {what}, limit {URGENT_START}")

    def write(self, build):
        out = core_bench.ROOT / "build" / "measure" / f"core_urgent_{build}.txt"
        out.parent.mkdir(parents=True, exist_ok=True)
        sections = {}
        if out.exists():
            name = None
            for line in out.read_text().splitlines():
                if line.startswith("## "):
                    name = line[3:]
                    sections[name] = []
                elif name is not None and line:
                    sections[name].append(line)
        sections[self.test] = [f"{'scenario':28} {'job':40} {'from':24} {'cycles':>5}"] + self.lines
        text = f"Urgent start latency, {build} build (pytest dv/tests/core/test_preempt.py), limit {URGENT_START}\n"
        for name in sorted(sections):
            text += f"\n## {name}\n" + "\n".join(sections[name]) + "\n"
        out.write_text(text)


# Tests

@cocotb.test()
async def phases(dut):
    """An urgent job at every phase of a bulk job after its first iteration: loading, mid-iteration,
    boundary, draining and packing."""
    await run_phases(dut, "phases", lambda phase: phase.get("rows", 1) >= 1)


@cocotb.test()
async def first_iteration(dut):
    """An urgent job in the bulk job's first iteration."""
    await run_phases(dut, "first_iteration", lambda phase: phase.get("rows", 1) < 1)


async def run_phases(dut, test, chosen):
    bench = Bench(dut, 21)
    plan = cases()
    measure = Measure(test)
    await bench.reset()
    scenarios = []
    for n, phase in enumerate(plan["phases"]):
        if not chosen(phase):
            continue
        bulk = frame("bulk", plan["bulk_to_max"], n, f"bulk at {phase['name']}", 0)
        urgent = frame("urgent", plan["urgent_fast"], n, f"urgent at {phase['name']}", 1)
        assert not bulk.expected.converged and bulk.expected.iterations == bulk.max_iter, describe(bulk)
        assert urgent.expected.converged, describe(urgent)
        scenario = Scenario(bench, f"phase {phase['name']}")
        cocotb.log.info("%s: starts at cycle %d", scenario.name, bench.cycle)
        m = bulk.table.m
        limit = bench.limit_for(bulk) + bench.limit_for(urgent)

        dispatch_late = phase.get("dispatch_at_trigger", False)
        if not dispatch_late:
            await scenario.prepare(urgent, 1)
        if phase["name"] == "loading":
            # The urgent job goes while the bulk job's samples are still coming in
            await scenario.start(bulk, 0)
            bench.load(bulk, 0)
            half = len(bench.smp_queue) // 2
            await bench.run_until(lambda: len(bench.smp_queue) <= half, 8 * bulk.table.n, "bulk half loaded")
            scenario.go(urgent)
            await bench.run_until(bench.loaded, 8 * bulk.table.n + 2000, "bulk load")
            scenario.go(bulk)
        else:
            await scenario.prepare(bulk, 0)
            scenario.go(bulk)
            await bench.step()
            if "after_stop" in phase:
                await scenario.wait_issued(bulk, bulk.kept_rows, limit)
                lrow = l_row(bulk.table.q, bulk.table.dc_max)
                stop = bench.issue_log[-1][0] + lrow
                await bench.run_until(lambda: bench.cycle >= stop + phase["after_stop"], 2 * lrow, "bulk stop")
            else:
                await scenario.wait_issued(bulk, int(phase["rows"] * m) + phase.get("shift", 0), limit)
            if dispatch_late:
                # Started at the trigger and gone as soon as its samples are in, so its plan must be
                # made while they load
                await scenario.start(urgent, 1)
                bench.load(urgent, 1)
                await bench.run_until(bench.loaded, 8 * urgent.table.n + 2000, f"{urgent.label} load")
            scenario.go(urgent)
        await scenario.finish(limit)
        run = scenario.run_of(urgent)
        measure.start_latency(scenario, run)
        bulk_rows = sum(1 for c, *_ in scenario.run_of(bulk).issues if run.go is not None and c <= run.go)
        measure.lines.append(f"{scenario.name:28} bulk rows issued up to the urgent go {bulk_rows}, after it "
                             f"{run.bulk_after_go}")
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def near_convergence(dut):
    """Preemption of a bulk job a few rows short of converging, and at half and all of M."""
    bench = Bench(dut, 22)
    plan = cases()
    measure = Measure("near_convergence")
    await bench.reset()
    scenarios = []
    for n, distance in enumerate(plan["near_convergence"]):
        bulk = frame("bulk", plan["bulk_converging"], n % 3, f"bulk short by {distance}", 0)
        urgent = frame("urgent", plan["urgent_fast"], 10 + n, f"urgent at {distance}", 1)
        assert bulk.expected.converged and urgent.expected.converged, f"{describe(bulk)}; {describe(urgent)}"
        rows = distance if isinstance(distance, int) else int(distance * bulk.table.m)
        scenario = Scenario(bench, f"short by {distance}")
        limit = bench.limit_for(bulk) + bench.limit_for(urgent)

        await scenario.prepare(urgent, 1)
        await scenario.prepare(bulk, 0)
        scenario.go(bulk)
        await bench.step()
        await scenario.wait_issued(bulk, bulk.kept_rows - rows, limit)
        scenario.go(urgent)
        await scenario.finish(limit)

        run = scenario.run_of(urgent)
        measure.start_latency(scenario, run)
        before = sum(1 for c, *_ in scenario.run_of(bulk).issues if run.go is not None and c <= run.go)
        measure.lines.append(f"{scenario.name:28} bulk rows short of converging at the urgent go: "
                             f"{bulk.kept_rows - before}")
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def urgent_back_to_back(dut):
    """Two urgent jobs behind a bulk job, the second loaded during the first's first iteration."""
    bench = Bench(dut, 23)
    plan = cases()
    measure = Measure("urgent_back_to_back")
    await bench.reset()
    bench.out_ready_rate = 1.0
    bench.stat_ready_rate = 1.0
    bulk = frame("bulk", plan["bulk_to_max"], 20, "bulk under two urgent jobs", 0)
    first = frame("urgent", plan["urgent_to_max"], 0, "urgent first, to max", 1)
    second = frame("urgent", plan["urgent_fast"], 20, "urgent second", 1)
    assert not first.expected.converged and first.expected.syndrome_weight > 0, describe(first)
    scenario = Scenario(bench, "two urgent jobs")
    limit = bench.limit_for(bulk) + bench.limit_for(first) + bench.limit_for(second)

    await scenario.prepare(first, 1)
    await scenario.prepare(bulk, 0)
    scenario.go(bulk)
    await bench.step()
    await scenario.wait_issued(bulk, bulk.table.m + bulk.table.m // 2, limit)
    scenario.go(first)
    await bench.step()
    await scenario.wait_issued(first, 2, limit)

    # The second job's samples go to the other half while the first job is in its first iteration
    bench.load(second, 1)
    await bench.run_until(bench.loaded, 8 * second.table.n + 2000, f"{second.label} load")
    if scenario.issued(first) >= first.table.m:
        scenario.fail(f"{second.label}: loaded only after the first urgent job's first iteration")
    await scenario.start(second, 1, limit=limit)
    scenario.go(second)
    await scenario.finish(limit)

    run_first, run_second = scenario.run_of(first), scenario.run_of(second)
    measure.start_latency(scenario, run_first)
    if run_first.issues:
        stop = max(run_first.wb_of(n) for n in range(len(run_first.issues)))
        measure.start_latency(scenario, run_second, since=stop, what="previous urgent stop")
    measure.write(bench.lay.build)
    scenario.check()


@cocotb.test()
async def urgent_after_converged_urgent(dut):
    """The next urgent job gone right after the previous urgent job converged, alone and over a bulk job."""
    bench = Bench(dut, 35)
    plan = cases()
    measure = Measure("urgent_after_converged_urgent")
    await bench.reset()
    bench.out_ready_rate = 1.0
    bench.stat_ready_rate = 1.0
    scenarios = []
    for n, over_bulk in enumerate((False, False, True)):
        name = f"after converged {n}" + (", over bulk" if over_bulk else "")
        first = frame("urgent", plan["urgent_fast"], 600 + n, f"urgent converging, {name}", 1)
        second = frame("urgent", plan["urgent_fast"], 620 + n, f"urgent next, {name}", 1)
        assert first.expected.converged, describe(first)
        scenario = Scenario(bench, name)
        limit = bench.limit_for(first) + bench.limit_for(second)

        await scenario.prepare(first, 1)
        if over_bulk:
            bulk = frame("bulk", plan["bulk_to_max"], 640 + n, f"bulk under {name}", 0)
            limit += bench.limit_for(bulk)
            await scenario.prepare(bulk, 0)
            scenario.go(bulk)
            await bench.step()
            await scenario.wait_issued(bulk, bulk.table.m // 2, limit)
        scenario.go(first)
        await bench.step()
        await scenario.wait_issued(first, 2, limit)

        # The next job's samples are in before the first one stops, and its start waits in the queue
        bench.load(second, 1)
        await bench.run_until(bench.loaded, 8 * second.table.n + 2000, f"{second.label} load")
        bench.start(second, 1)
        scenario.runs.append(Run(second, 1))

        # Go in the first cycle after the converging write-back that the start allows
        run_first = scenario.run_of(first)
        lrow = l_row(first.table.q, first.table.dc_max)
        kept = first.kept_rows

        def stopped():
            scenario.attribute()
            return run_first.count >= kept and bench.cycle >= run_first.cycles[kept - 1] + lrow

        await bench.run_until(lambda: stopped() and bench.is_started(second), limit, f"{second.label} start")
        scenario.go(second)
        await scenario.finish(limit)

        run_second = scenario.run_of(second)
        if len(run_first.issues) >= kept:
            stop = run_first.wb_of(kept - 1)
            taken = [c for c, job, _ in bench.started if job is second][0]
            measure.lines.append(f"{scenario.name:28} start taken {taken - stop} and go {run_second.go - stop} "
                                 f"cycles after the stop, {len(run_first.issues) - kept} rows discarded")
            measure.latency_from(scenario, run_second, stop, "previous urgent stop")
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def switch_from_longer_rows(dut):
    """An urgent job behind bulk rows of a longer L_row (GF(64) behind GF(256) on the large build)."""
    bench = Bench(dut, 24)
    plan = cases()
    measure = Measure("switch_from_longer_rows")
    await bench.reset()
    scenarios = []
    for n, shift in enumerate((0, 1, 2, 3)):
        bulk = frame("bulk_longer", plan["bulk_to_max"], 30 + n, f"bulk before switch {n}", 2)
        urgent = frame("urgent", plan["urgent_to_max"], 30 + n, f"urgent switch {n}", 1)
        scenario = Scenario(bench, f"switch {n}")
        limit = bench.limit_for(bulk) + bench.limit_for(urgent)
        await scenario.prepare(urgent, 1)
        await scenario.prepare(bulk, 0)
        scenario.go(bulk)
        await bench.step()
        await scenario.wait_issued(bulk, bulk.table.m + shift, limit)
        scenario.go(urgent)
        await scenario.finish(limit)

        # Issued cost of each urgent iteration against the planner run from the same state
        run = scenario.run_of(urgent)
        measure.start_latency(scenario, run)
        m = urgent.table.m
        starts = [run.issues[t * m][0] for t in range(len(run.issues) // m)]
        costs = [later - now for now, later in zip(starts, starts[1:])]
        latencies = sorted({lat for *_, lat in run.issues})
        longer = l_row(bulk.table.q, bulk.table.dc_max) > l_row(urgent.table.q, urgent.table.dc_max)
        measure.lines.append(f"{scenario.name:28} urgent iteration costs {costs}, row latencies {latencies}, "
                             f"bulk rows longer: {longer}")
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def suspended_deadline(dut):
    """A suspended bulk job whose deadline passes while a long urgent job runs."""
    bench = Bench(dut, 25)
    plan = cases()
    measure = Measure("suspended_deadline")
    await bench.reset()
    bench.out_ready_rate = 1.0
    bench.stat_ready_rate = 1.0
    bulk = frame("bulk", plan["bulk_to_max"], 40, "bulk suspended past its deadline", 0)
    urgent = frame("urgent", plan["urgent_long"], 0, "urgent long", 1)
    scenario = Scenario(bench, "suspended deadline")
    limit = bench.limit_for(bulk) + bench.limit_for(urgent)

    await scenario.prepare(urgent, 1)

    # The bulk deadline lets its second iteration start and falls inside the urgent job, which is
    # started half way through that iteration and runs all its iterations
    table = bulk.table
    lrow = l_row(table.q, table.dc_max)
    bulk_plan = JobPlanner([row.cols for row in table.rows], bench.lay.pipes, 0, lrow, T_ROW[table.q]).plan(3)
    bench.load(bulk, 0)
    await bench.run_until(bench.loaded, 8 * table.n + 2000, f"{bulk.label} load")
    go_cycle = bench.cycle + 40
    deadline_cycle = go_cycle + URGENT_START + bulk_plan.last_wb[1] + 100
    assert deadline_cycle < go_cycle + bulk_plan.last_wb[2]
    bulk.deadline = ts_of(deadline_cycle)
    assert bulk.deadline != 0
    await scenario.start(bulk, 0, expect_cut=True)
    await bench.run_until(lambda: bench.cycle >= go_cycle - 1, 100, "go cycle")
    scenario.go(bulk)
    await bench.step()
    await scenario.wait_issued(bulk, table.m + table.m // 2, limit)
    scenario.go(urgent)
    await scenario.finish(limit)

    run = scenario.run_of(bulk)
    urgent_run = scenario.run_of(urgent)
    measure.start_latency(scenario, urgent_run)
    if run.packet_cycle is not None and run.packet_cycle > deadline_cycle + OUTPUT_AFTER_STOP:
        scenario.fail(f"{run.label}: last output beat at cycle {run.packet_cycle}, deadline at {deadline_cycle}")
    if urgent_run.issues and run.status_cycle is not None and run.status_cycle > urgent_run.issues[-1][0]:
        scenario.fail(f"{run.label}: cut only at cycle {run.status_cycle}, after the urgent job's last row")

    # A bulk job that waits behind the urgent job and cannot start before its deadline
    waiting = frame("bulk", plan["bulk_to_max"], 41, "bulk waiting past its deadline", 0)
    urgent = frame("urgent", plan["urgent_long"], 1, "urgent long, second", 1)
    second = Scenario(bench, "waiting deadline")
    await second.prepare(urgent, 1)
    bench.load(waiting, 0)
    await bench.run_until(bench.loaded, 8 * table.n + 2000, f"{waiting.label} load")
    deadline_cycle = bench.cycle + GO_AFTER_START + 300
    waiting.deadline = ts_of(deadline_cycle)
    assert waiting.deadline != 0
    await second.start(waiting, 0, expect_cut=True)
    second.go(urgent)
    await bench.run_until(lambda: bench.cycle >= deadline_cycle - 300, GO_AFTER_START + 300, "go cycle")
    second.go(waiting)
    await second.finish(limit)
    run = second.run_of(waiting)
    if run.status is not None and (run.status["iter"], run.status["rows"]) != (0, 0):
        second.fail(f"{run.label}: (iterations, rows) {(run.status['iter'], run.status['rows'])}, expected (0, 0)")
    if run.packet_cycle is not None and run.packet_cycle > deadline_cycle + OUTPUT_AFTER_STOP:
        second.fail(f"{run.label}: last output beat at cycle {run.packet_cycle}, deadline at {deadline_cycle}")

    measure.write(bench.lay.build)
    problems = scenario.problems + second.problems
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def deadline_points(dut):
    """Deadlines one cycle before, at and after an iteration's planned last write-back, in both contexts."""
    bench = Bench(dut, 26)
    plan = cases()
    measure = Measure("deadline_points")
    await bench.reset()
    scenarios = []
    build = bench.lay.build

    async def start_and_go(scenario, job, ctx, deadline_of=None):
        # Go well after the start, so the job's first plan is ready whatever the start cycle
        bench.load(job, ctx)
        await bench.run_until(bench.loaded, 8 * job.table.n + 2000, f"{job.label} load")
        go_cycle = bench.cycle + GO_AFTER_START
        if deadline_of is not None:
            job.deadline = ts_of(deadline_of(go_cycle))
            assert job.deadline != 0
        await scenario.start(job, ctx, expect_cut=deadline_of is not None)
        assert bench.cycle < go_cycle - 1, f"{job.label}: start taken too late for its go"
        await bench.run_until(lambda: bench.cycle >= go_cycle - 1, GO_AFTER_START, "go cycle")
        scenario.go(job)
        await scenario.finish(bench.limit_for(job))
        run = scenario.run_of(job)
        if ctx == 1 and run.issues:
            measure.start_latency(scenario, run)
        return run

    for ctx in (0, 1):
        role = "bulk" if ctx == 0 else "urgent"

        # A first run without a deadline gives the cycles from go to the first issue on an idle core
        probe = frame(role, plan["deadline"], 0, f"context {ctx} without deadline", ctx)
        scenario = Scenario(bench, f"context {ctx} probe")
        run = await start_and_go(scenario, probe, ctx)
        scenarios.append(scenario)
        if run.first_issue is None:
            continue
        offset = run.first_issue - run.go
        table = probe.table
        lrow = l_row(table.q, table.dc_max)
        job_plan = JobPlanner([row.cols for row in table.rows], bench.lay.pipes, 0, lrow, T_ROW[table.q]).plan(4)
        cocotb.log.info("%s build, context %d: first issue %d cycles after go", build, ctx, offset)

        for n, point in enumerate(plan["deadline_points"]):
            t = point["iteration"]
            name = f"{point['at']}_{t}{point['shift']:+d}"
            job = frame(role, plan["deadline"], 1 + n, f"context {ctx} deadline {name}", ctx)
            assert not job.expected.converged and job.expected.iterations == job.max_iter > t + 1, describe(job)
            reference = job_plan.last_wb[t - 1] if point["at"] == "W" else job_plan.first_issue[t - 1]
            scenario = Scenario(bench, f"context {ctx} deadline {name}")
            run = await start_and_go(scenario, job, ctx,
                                     lambda go: go + offset + reference - job_plan.first_issue[0] + point["shift"])

            # Iterations whose planned last write-back is not later than the deadline
            deadline = reference - job_plan.first_issue[0] + point["shift"]
            iterations = sum(1 for last in job_plan.last_wb if last - job_plan.first_issue[0] <= deadline)
            seen = (run.status["iter"], run.status["rows"]) if run.status else None
            if seen != (iterations, iterations * table.m):
                scenario.fail(f"{job.label}: (iterations, rows) {seen}, expected {(iterations, iterations * table.m)} "
                              f"(deadline {job.deadline:#x}, go at cycle {run.go})")
            scenarios.append(scenario)

    measure.write(build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def status_held(dut):
    """A context's next job starts, decodes and packs while its previous status waits, and the statuses
    leave in job order."""
    bench = Bench(dut, 27)
    plan = cases()
    await bench.reset()
    first = frame("urgent", plan["urgent_fast"], 50, "urgent with status held", 1)
    second = frame("urgent", plan["urgent_to_max"], 51, "urgent behind the held status", 1)
    scenario = Scenario(bench, "status held")
    bench.stat_ready_rate = 0.0
    await scenario.prepare(first, 1)
    scenario.go(first)
    await bench.step()
    await bench.run_until(lambda: irb_unit.bit(dut.o_stat_valid), bench.limit_for(first), "first status")

    # The next start must be taken with the status still held
    await scenario.prepare(second, 1)
    scenario.go(second)
    await bench.step()
    await scenario.wait_issued(second, second.kept_rows, bench.limit_for(second))
    lrow = l_row(second.table.q, second.table.dc_max)
    await bench.run_until(lambda: len(bench.packets) > scenario.mark["packets"] + 1 and bench.packets[-1]["done"],
                          4 * lrow + 4 * second.table.m, f"{second.label} packet")
    if len(bench.statuses) != scenario.mark["statuses"]:
        scenario.fail("a status left while the status port was held")
    bench.stat_ready_rate = 1.0
    await scenario.finish(bench.limit_for(second))
    measure = Measure("status_held")
    for run in scenario.runs:
        measure.start_latency(scenario, run)
    measure.write(bench.lay.build)
    scenario.check()


def start_lat(table):
    return NM[table.q] + 16


def table_plan(bench, job, iterations):
    table = job.table
    return JobPlanner([row.cols for row in table.rows], bench.lay.pipes, 0, l_row(table.q, table.dc_max),
                      T_ROW[table.q]).plan(iterations)


async def idle_offset(bench, job, ctx):
    """Cycles from go to the first issue of a job alone on an idle core, its plan made before the go."""
    scenario = Scenario(bench, f"{job.label} probe")
    go_cycle = await scenario.ready(job, ctx)
    await scenario.go_at(job, go_cycle)
    await scenario.finish(bench.limit_for(job))
    run = scenario.run_of(job)
    scenario.check()
    return run.first_issue - run.go


@cocotb.test()
async def urgent_go_in_bulk_launch_window(dut):
    """An urgent go from a bulk job's first launch to the launch plus START_LAT, before any bulk row of the
    launch has issued."""
    bench = Bench(dut, 29)
    plan = cases()
    measure = Measure("urgent_go_in_bulk_launch_window")
    await bench.reset()
    scenarios = []
    probe = frame("bulk", plan["bulk_short"], 0, "bulk launch probe", 0)
    offset = await idle_offset(bench, probe, 0)
    window = start_lat(probe.table)

    # First launch: it comes START_LAT before the first issue of a bulk job alone. The go is placed around
    # the launch's announcements, k div P T_row + k mod P after it, and at the end of the window.
    pipes = bench.lay.pipes
    announced = {(k // pipes) * T_ROW[probe.table.q] + k % pipes for k in range(2 * pipes)}
    points = sorted({c + d for c in announced for d in (0, 1)} | {window - 1, window})
    for k in points:
        bulk = frame("bulk", plan["bulk_short"], 1 + k, f"bulk launched, urgent at +{k}", 0)
        urgent = frame("urgent", plan["urgent_short"], 1 + k, f"urgent at launch +{k}", 1)
        scenario = Scenario(bench, f"first launch +{k}")
        await scenario.ready(urgent, 1)
        go_cycle = await scenario.ready(bulk, 0)
        await scenario.go_at(bulk, go_cycle)
        launch = go_cycle + offset - window
        await scenario.go_at(urgent, launch + k)
        await scenario.finish(bench.limit_for(bulk) + bench.limit_for(urgent))
        check_launch(scenario, bulk, launch + window, scenario.run_of(urgent).go)
        measure.start_latency(scenario, scenario.run_of(urgent))
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def urgent_go_in_bulk_relaunch_window(dut):
    """An urgent go at every cycle from a bulk job's relaunch in its first iteration to the relaunch plus
    START_LAT, before any bulk row of the relaunch has issued."""
    bench = Bench(dut, 34)
    plan = cases()
    measure = Measure("urgent_go_in_bulk_relaunch_window")
    await bench.reset()
    scenarios = []
    window = start_lat(frame("bulk_relaunch", plan["bulk_short"], 0, "bulk", 0).table)

    # A first urgent job of one iteration preempts the bulk job early in its first iteration. The second
    # urgent job loads from that go, is started once the core takes it and goes at the bulk job's relaunch
    # after the first one's stop plus k. Every job uses the build's code with the longest rows, and the loads
    # have no gaps.
    bench.load_gap_rate = 0.0
    relaunch = None
    for k in [None] + list(range(window + 1)):
        name = "relaunch probe" if k is None else f"relaunch +{k}"
        bulk = frame("bulk_relaunch", plan["bulk_short"], 40 + (k or 0), f"bulk {name}", 0)
        first = frame("urgent_relaunch", plan["urgent_short"], 80 + (k or 0), f"first urgent, {name}", 1)
        second = frame("urgent_relaunch", plan["urgent_short"], 120 + (k or 0), f"second urgent at {name}", 1)
        scenario = Scenario(bench, name)
        limit = bench.limit_for(bulk) + 2 * bench.limit_for(second)

        await scenario.ready(bulk, 0)
        go_cycle = await scenario.ready(first, 1)
        await scenario.go_at(bulk, go_cycle)
        await bench.step()
        await scenario.wait_issued(bulk, plan["relaunch_rows"], limit)
        scenario.go(first)
        await bench.step()
        first_go = bench.cycle
        bench.load(second, 1)
        await bench.run_until(bench.loaded, 8 * second.table.n + 2000, f"{second.label} load")
        bench.start(second, 1)
        scenario.runs.append(Run(second, 1))
        if k is None:
            stopped = lambda: scenario.run_of(first).cycles[-1:] or [first_go]  # noqa: E731
            resumed = lambda: [c for c in scenario.run_of(bulk).cycles if c > stopped()[0]]  # noqa: E731
            await bench.run_until(lambda: scenario.issued(bulk) and resumed(), limit, f"{bulk.label} relaunch")
            relaunch = resumed()[0] - window - first_go
            await bench.run_until(lambda: bench.is_started(second), limit, f"{second.label} start")
            cocotb.log.info("%s: bulk relaunch %d cycles after the first urgent go, second urgent loaded at %d "
                            "and started at %d", name, relaunch, bench.cycle - first_go,
                            bench.started[-1][0] - first_go)
            scenario.go(second)
        else:
            planned = first_go + relaunch + k
            await bench.run_until(lambda: bench.is_started(second) or bench.cycle >= planned - 1, limit,
                                  f"{second.label} start")
            if bench.is_started(second):
                await scenario.go_at(second, planned)
            else:
                await bench.run_until(lambda: bench.is_started(second), limit, f"{second.label} start")
                scenario.fail(f"{second.label}: started at cycle {bench.started[-1][0]}, after the go planned for "
                              f"cycle {planned}")
                scenario.go(second)
        await scenario.finish(limit)
        if k is not None:
            check_launch(scenario, bulk, first_go + relaunch + window, scenario.run_of(second).go, after=first_go)
        measure.start_latency(scenario, scenario.run_of(second))
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


def check_launch(scenario, bulk, first_row, go, after=-1):
    """A bulk row issued after a launch and up to an urgent go must be the launch row, at the predicted cycle."""
    rows = [c for c in scenario.run_of(bulk).cycles if after < c <= go]
    if rows and rows[0] != first_row:
        scenario.fail(f"{bulk.label}: launch row issued at cycle {rows[0]}, the test placed the go for a row at "
                      f"{first_row}")


@cocotb.test()
async def cut_with_own_rows_in_flight(dut):
    """A bulk job suspended in an iteration whose rest no longer fits its deadline, so that it is cut while
    its own last rows may still be in flight."""
    bench = Bench(dut, 30)
    plan = cases()
    await bench.reset()
    scenarios = []
    probe = frame("bulk", plan["cut"], 0, "bulk cut probe", 0)
    offset = await idle_offset(bench, probe, 0)
    job_plan = table_plan(bench, probe, 3)
    m = probe.table.m
    for n, point in enumerate(plan["cut_points"]):
        rows = m + (point if isinstance(point, int) else int(point * m))
        bulk = frame("bulk", plan["cut"], 1 + n, f"bulk cut after {rows} rows", 0)
        urgent = frame("urgent", plan["urgent_short"], 200 + n, f"urgent after {rows} bulk rows", 1)
        assert not bulk.expected.converged and bulk.expected.iterations == bulk.max_iter, describe(bulk)
        scenario = Scenario(bench, f"cut after {rows} rows")
        await scenario.ready(urgent, 1)

        # Iteration 2 ends exactly at the deadline, so no part of it can follow a suspension
        deadline = job_plan.last_wb[1] - job_plan.first_issue[0]
        go_cycle = await scenario.ready(bulk, 0, deadline_of=lambda go: go + offset + deadline, expect_cut=True)
        await scenario.go_at(bulk, go_cycle)
        await bench.step()
        limit = bench.limit_for(bulk) + bench.limit_for(urgent)
        await scenario.wait_issued(bulk, rows, limit)
        scenario.go(urgent)
        await scenario.finish(limit)
        scenarios.append(scenario)

    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def suspended_after_last_iteration(dut):
    """A bulk job preempted after its last row issued, at max iterations and after converging, with a deadline
    that no further iteration fits. A flush before its last write-back drops the rows not written back, and
    the job, checked again against its deadline at the resume, is cut with the rows it kept. A flush at or
    after that write-back finds it stopped as it would be alone."""
    bench = Bench(dut, 31)
    plan = cases()
    await bench.reset()
    scenarios = []
    for role_case, label in (("last_iteration", "max iterations"), ("bulk_converging", "converged")):
        probe = frame("bulk", plan[role_case], 0, f"bulk probe, {label}", 0)
        offset = await idle_offset(bench, probe, 0)
        lrow = l_row(probe.table.q, probe.table.dc_max)
        delays = plan["after_last_row"] + [lrow - FLUSH_AFTER_GO - 1, lrow - FLUSH_AFTER_GO, lrow + 10]
        for n, delay in enumerate(delays):
            bulk = frame("bulk", plan[role_case], 1 + n, f"bulk {label}, urgent {delay} after", 0)
            urgent = frame("urgent", plan["urgent_short"], 300 + n, f"urgent {delay} after bulk {label}", 1)
            result = bulk.expected
            if role_case == "last_iteration":
                assert not result.converged and result.iterations == bulk.max_iter, describe(bulk)
            else:
                assert result.converged, describe(bulk)
            job_plan = table_plan(bench, bulk, result.iterations)
            deadline = job_plan.last_wb[result.iterations - 1] - job_plan.first_issue[0]
            scenario = Scenario(bench, f"{label}, urgent {delay} after")
            await scenario.ready(urgent, 1)
            go_cycle = await scenario.ready(bulk, 0, deadline_of=lambda go: go + offset + deadline)
            await scenario.go_at(bulk, go_cycle)
            await bench.step()
            limit = bench.limit_for(bulk) + bench.limit_for(urgent)
            await scenario.wait_issued(bulk, bulk.kept_rows, limit)
            last = scenario.run_of(bulk).cycles[bulk.kept_rows - 1]
            await scenario.go_at(urgent, last + delay)
            await scenario.finish(limit)

            # Cut exactly when the flush came before the last kept write-back
            run = scenario.run_of(bulk)
            flush = last + delay + FLUSH_AFTER_GO
            if run.status is not None:
                dropped = flush < last + lrow
                seen = (run.status["deadline_cut"], run.status["rows"] if dropped else None)
                want = (int(dropped), written_by(run, flush) if dropped else None)
                if seen != want:
                    scenario.fail(f"{bulk.label}: (deadline_cut, rows) {seen}, expected {want} with the flush at "
                                  f"{flush} and the last write-back at {last + lrow}")
            scenarios.append(scenario)

    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def gf256_urgent_behind_gf256_first_iteration(dut):
    """A GF(256) urgent job whose go comes at every cycle of one T_row period of a GF(256) bulk job's first
    iteration (large build)."""
    bench = Bench(dut, 32)
    plan = cases()
    measure = Measure("gf256_urgent_behind_gf256_first_iteration")
    await bench.reset()
    scenarios = []
    codes = cases()["codes"][bench.lay.build]
    assert "urgent_gf256" in codes, f"the {bench.lay.build} build has no GF(256) code"
    probe = frame("bulk_gf256", plan["bulk_short"], 0, "GF(256) bulk probe", 0)
    offset = await idle_offset(bench, probe, 0)
    t_row = T_ROW[probe.table.q]
    for k in range(t_row):
        bulk = frame("bulk_gf256", plan["bulk_short"], 1 + k, f"GF(256) bulk, urgent at +{k}", 0)
        urgent = frame("urgent_gf256", plan["urgent_short"], 1 + k, f"GF(256) urgent at +{k}", 1)
        scenario = Scenario(bench, f"GF(256) first iteration +{k}")
        await scenario.ready(urgent, 1)
        go_cycle = await scenario.ready(bulk, 0)
        await scenario.go_at(bulk, go_cycle)
        await scenario.go_at(urgent, go_cycle + offset + plan["gf256_go_after_first_row"] + k)
        await scenario.finish(bench.limit_for(bulk) + bench.limit_for(urgent))
        measure.start_latency(scenario, scenario.run_of(urgent))
        scenarios.append(scenario)

    worst = max((int(line.split()[-1]) for line in measure.lines), default=None)
    cocotb.log.info("GF(256) urgent behind GF(256) first iteration: go to first issue at most %s cycles", worst)
    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def abort_before_go(dut):
    """Jobs aborted between their start and their go in both contexts, each followed by a job of the same
    context that must start from the next cycle and decode as if alone."""
    bench = Bench(dut, 33)
    plan = cases()
    measure = Measure("abort_before_go")
    await bench.reset()
    scenarios = []
    for n, point in enumerate(plan["aborts"]):
        ctx = point["ctx"]
        role, case = ("urgent", "urgent_short") if ctx else ("bulk", "bulk_short")
        name = f"context {ctx} abort {point['name']}"
        aborted = frame(role, plan[case], 400 + n, f"aborted, {name}", ctx)
        after = frame(role, plan[case], 440 + n, f"after {name}", ctx)
        scenario = Scenario(bench, name)
        limit = 2 * bench.limit_for(after)

        # An urgent abort meets a bulk job that decodes, a bulk abort an urgent job started behind it
        other = None
        if ctx == 1:
            other = frame("bulk", plan["bulk_to_max"], 480 + n, f"bulk under {name}", 0)
            await scenario.prepare(other, 0)
            scenario.go(other)
            await bench.step()
            await scenario.wait_issued(other, other.table.m // 2, limit)
        else:
            other = frame("urgent", plan["urgent_short"], 480 + n, f"urgent beside {name}", 1)
            await scenario.prepare(other, 1)
        limit += bench.limit_for(other)

        # The aborted job's samples stop part way, with no sample left offered
        assert bench.loaded()
        await scenario.start(aborted, ctx)
        began = bench.cycle
        bench.load(aborted, ctx)
        total = len(bench.smp_queue)
        left = total - int(point["loaded"] * total)
        await bench.run_until(lambda: len(bench.smp_queue) <= left and not bench.smp_offered, 8 * total + 2000,
                              f"{aborted.label} samples")
        bench.smp_queue.clear()
        bench.init_queue.clear()
        await bench.run_until(lambda: bench.cycle >= began + point["after_start"] - 1, point["after_start"] + 1,
                              "abort cycle")
        scenario.abort(aborted)
        bench.start(after, ctx)
        await bench.run_until(lambda: bench.is_started(after), limit, f"{after.label} start")
        abort_cycle = [c for c, job, _ in bench.aborted if job is aborted][0]
        start_cycle = [c for c, job, _ in bench.started if job is after][0]
        scenario.runs.append(Run(after, ctx))
        if start_cycle != abort_cycle + 1:
            scenario.fail(f"{after.label}: start taken at cycle {start_cycle}, {start_cycle - abort_cycle} after the "
                          f"abort, expected the next cycle")

        bench.load(after, ctx)
        await bench.run_until(bench.loaded, 8 * after.table.n + 2000, f"{after.label} load")
        scenario.go(after)
        if ctx == 0:
            await bench.step()
            await scenario.wait_issued(after, after.table.m // 3, limit)
            scenario.go(other)
        await scenario.finish(limit)
        urgent = scenario.run_of(after if ctx == 1 else other)
        measure.start_latency(scenario, urgent)
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


# Flush at every preemption

def code_frame(code, case, index, label, slot):
    return make_job(code_table(code), label, case["seed"] + index, case["ebn0"], case["max_iter"], slot=slot)


async def bulk_then_urgent(scenario, bulk, urgent, go_of):
    """Decodes the bulk job and gives the urgent go at go_of(first bulk issue), a cycle from the bulk plan."""
    bench = scenario.bench
    await scenario.ready(urgent, 1)
    go_cycle = await scenario.ready(bulk, 0)
    await scenario.go_at(bulk, go_cycle)
    limit = bench.limit_for(bulk) + bench.limit_for(urgent)
    await scenario.wait_issued(bulk, 1, limit)
    await scenario.go_at(urgent, go_of(scenario.run_of(bulk).cycles[0]))
    await scenario.finish(limit)


def planned_issues(bench, job, iterations):
    """Issue cycles of the job alone from its first issue, in order."""
    return [cycle for rows in table_plan(bench, job, iterations).issue for cycle in rows]


def written_by(run, cycle):
    return sum(1 for row in run.kept_issues if row[0] + row[4] <= cycle)


@cocotb.test()
async def switch_both_ways(dut):
    """Urgent jobs behind bulk rows of another field or largest row weight, both ways round."""
    bench = Bench(dut, 36)
    plan = cases()
    measure = Measure("switch_both_ways")
    await bench.reset()
    scenarios = []
    for n, (bulk_code, urgent_code, name) in enumerate(plan["switches"][bench.lay.build]):
        bulk = code_frame(bulk_code, plan["bulk_to_max"], 700 + n, f"bulk {bulk_code}, {name}", 2)
        urgent = code_frame(urgent_code, plan["urgent_to_max"], 700 + n, f"urgent {urgent_code}, {name}", 3)
        scenario = Scenario(bench, name)
        m = bulk.table.m
        await bulk_then_urgent(scenario, bulk, urgent,
                               lambda first: first + planned_issues(bench, bulk, 2)[m + m // 2] - FLUSH_AFTER_GO)
        measure.start_latency(scenario, scenario.run_of(urgent))
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def flush_at_write_back(dut):
    """A flush one cycle before, in and one cycle after a bulk row's write-back."""
    bench = Bench(dut, 37)
    plan = cases()
    measure = Measure("flush_at_write_back")
    await bench.reset()
    scenarios = []
    for n, shift in enumerate((-1, 0, 1)):
        bulk = frame("bulk", plan["bulk_to_max"], 720 + n, f"bulk, flush at write-back {shift:+d}", 0)
        urgent = frame("urgent", plan["urgent_fast"], 720 + n, f"urgent, flush at write-back {shift:+d}", 1)
        scenario = Scenario(bench, f"write-back {shift:+d}")
        m, lrow = bulk.table.m, l_row(bulk.table.q, bulk.table.dc_max)
        row = m + m // 3
        written = planned_issues(bench, bulk, 2)[row] + lrow
        await bulk_then_urgent(scenario, bulk, urgent, lambda first: first + written + shift - FLUSH_AFTER_GO)
        run = scenario.run_of(urgent)
        measure.start_latency(scenario, run)
        if run.go is not None and written_by(scenario.run_of(bulk), run.go + FLUSH_AFTER_GO) != row + (shift >= 0):
            scenario.fail(f"{bulk.label}: {written_by(scenario.run_of(bulk), run.go + FLUSH_AFTER_GO)} rows written "
                          f"back by the flush, expected {row + (shift >= 0)}")
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def flush_at_converging_row(dut):
    """A flush two cycles before to two cycles after the bulk job's converging write-back."""
    bench = Bench(dut, 38)
    plan = cases()
    measure = Measure("flush_at_converging_row")
    await bench.reset()
    scenarios = []
    for n, shift in enumerate(plan["converging_shifts"]):
        bulk = frame("bulk", plan["bulk_converging"], n % 3, f"bulk converging, flush {shift:+d}", 0)
        urgent = frame("urgent", plan["urgent_fast"], 740 + n, f"urgent, flush at convergence {shift:+d}", 1)
        assert bulk.expected.converged, describe(bulk)
        scenario = Scenario(bench, f"converging {shift:+d}")
        lrow = l_row(bulk.table.q, bulk.table.dc_max)
        kept = bulk.kept_rows
        await bulk_then_urgent(
            scenario, bulk, urgent,
            lambda first: first + planned_issues(bench, bulk, bulk.expected.iterations)[kept - 1] + lrow + shift
            - FLUSH_AFTER_GO)
        measure.start_latency(scenario, scenario.run_of(urgent))
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def flush_in_last_rows(dut):
    """A flush in the last L_row cycles of a bulk job at its iteration limit and of one its deadline cuts at
    an iteration boundary. The job stops only at its last write-back, so it resumes at its kept row, and the
    cut job is checked against its deadline again at the resume."""
    bench = Bench(dut, 39)
    plan = cases()
    measure = Measure("flush_in_last_rows")
    await bench.reset()
    scenarios = []
    probe = frame("bulk", plan["cut"], 0, "bulk probe", 0)
    offset = await idle_offset(bench, probe, 0)
    for cut in (False, True):
        for n, fraction in enumerate(plan["last_row_points"]):
            name = ("cut at a boundary" if cut else "at its iteration limit") + f", flush at {fraction} L_row"
            bulk = frame("bulk", plan["cut"], 760 + n + 10 * cut, f"bulk {name}", 0)
            urgent = frame("urgent", plan["urgent_short"], 760 + n + 10 * cut, f"urgent, bulk {name}", 1)
            assert not bulk.expected.converged and bulk.expected.iterations == bulk.max_iter, describe(bulk)
            table = bulk.table
            lrow = l_row(table.q, table.dc_max)
            job_plan = table_plan(bench, bulk, bulk.max_iter)
            last = bulk.max_iter - 1 if cut else bulk.max_iter
            issues = [c - job_plan.first_issue[0] for rows in job_plan.issue for c in rows]
            point = issues[last * table.m - 1] + int(fraction * lrow)
            scenario = Scenario(bench, name)
            await scenario.ready(urgent, 1)
            deadline = (lambda go: go + offset + job_plan.last_wb[last - 1] - job_plan.first_issue[0]) if cut else None
            go_cycle = await scenario.ready(bulk, 0, deadline_of=deadline, expect_cut=True if cut else None)
            await scenario.go_at(bulk, go_cycle)
            limit = bench.limit_for(bulk) + bench.limit_for(urgent)
            await scenario.wait_issued(bulk, 1, limit)
            await scenario.go_at(urgent, scenario.run_of(bulk).cycles[0] + point - FLUSH_AFTER_GO)
            await scenario.finish(limit)

            # A cut job keeps exactly the rows written back by the flush, all of its last full iteration
            run = scenario.run_of(bulk)
            go = scenario.run_of(urgent).go
            if cut and run.status is not None and go is not None:
                kept = written_by(run, go + FLUSH_AFTER_GO)
                if run.status["rows"] != kept:
                    scenario.fail(f"{bulk.label}: {run.status['rows']} rows kept, {kept} written back by the flush")
            measure.start_latency(scenario, scenario.run_of(urgent))
            scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def converging_flush(dut):
    """A converging row with rows of its job behind it, in each context: the flush drops them and the
    context's next job, gone right after the converging write-back, launches at once."""
    bench = Bench(dut, 40)
    plan = cases()
    measure = Measure("converging_flush")
    await bench.reset()
    bench.out_ready_rate = 1.0
    bench.stat_ready_rate = 1.0
    scenarios = []
    for ctx in (0, 1):
        role = "bulk" if ctx == 0 else "urgent"
        case = plan["bulk_converging"] if ctx == 0 else plan["urgent_fast"]
        first = frame(role, case, 780 + ctx, f"context {ctx} converging", ctx)
        second = frame(role, plan["urgent_short"], 790 + ctx, f"context {ctx} next", ctx)
        assert first.expected.converged, describe(first)
        scenario = Scenario(bench, f"context {ctx} converging flush")
        limit = bench.limit_for(first) + bench.limit_for(second)
        await scenario.prepare(first, ctx)
        scenario.go(first)
        await bench.step()
        await scenario.wait_issued(first, 2, limit)
        bench.load(second, ctx)
        await bench.run_until(bench.loaded, 8 * second.table.n + 2000, f"{second.label} load")
        bench.start(second, ctx)
        scenario.runs.append(Run(second, ctx))
        run_first = scenario.run_of(first)
        lrow = l_row(first.table.q, first.table.dc_max)
        kept = first.kept_rows

        def stopped():
            scenario.attribute()
            return run_first.count >= kept and bench.cycle >= run_first.cycles[kept - 1] + lrow

        await bench.run_until(lambda: stopped() and bench.is_started(second), limit, f"{second.label} start")
        scenario.go(second)
        await scenario.finish(limit)
        if len(run_first.kept_issues) >= kept:
            behind = len(run_first.issues) - kept
            measure.lines.append(f"{scenario.name:28} {behind} rows behind the converging row, "
                                 f"{len(run_first.dropped)} dropped")
            measure.latency_from(scenario, scenario.run_of(second), run_first.wb_of(kept - 1), "converging write-back")
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def preemption_sweep(dut):
    """Urgent goes whose flush falls on every sweep step of a whole bulk iteration and its last rows."""
    bench = Bench(dut, 41)
    plan = cases()
    measure = Measure("preemption_sweep")
    await bench.reset()
    bench.out_ready_rate = 1.0
    bench.stat_ready_rate = 1.0
    scenarios = []
    probe = frame("bulk", plan["sweep"], 0, "bulk probe", 0)
    job_plan = table_plan(bench, probe, 2)
    base = job_plan.first_issue[0]
    lrow = l_row(probe.table.q, probe.table.dc_max)
    stride = plan["sweep_stride"][bench.lay.build]
    points = range(job_plan.first_issue[1] - base, job_plan.last_wb[1] - base + 1, stride)
    for n, point in enumerate(points):
        bulk = frame("bulk", plan["sweep"], 1 + n, f"bulk, flush at I_1 + {point}", 0)
        urgent = frame("urgent", plan["urgent_short"], 800 + n, f"urgent, flush at I_1 + {point}", 1)
        scenario = Scenario(bench, f"sweep I_1 + {point}")
        await bulk_then_urgent(scenario, bulk, urgent, lambda first: first + point - FLUSH_AFTER_GO)
        measure.start_latency(scenario, scenario.run_of(urgent))
        scenarios.append(scenario)
    measure.lines.append(f"{len(scenarios)} flush points {stride} cycles apart over iteration 2 and its last "
                         f"L_row ({lrow})")

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


@cocotb.test()
async def urgent_spacing(dut):
    """Chains of urgent jobs over a bulk job, each gone a fixed gap after the previous urgent stop: one cycle
    short of the gap that lets the resumed bulk job keep a row, exactly that gap and a longer one."""
    bench = Bench(dut, 42)
    plan = cases()
    measure = Measure("urgent_spacing")
    await bench.reset()
    bench.out_ready_rate = 1.0
    bench.stat_ready_rate = 1.0
    scenarios = []
    probe = frame("bulk", plan["bulk_to_max"], 0, "bulk probe", 0)
    table = probe.table
    lrow = l_row(table.q, table.dc_max)
    smallest = progress_gap(table, RESUME_AFTER_STOP, FLUSH_AFTER_GO)
    chain = plan["spacing_chain"]
    for n, extra in enumerate(plan["spacing_extra"]):
        gap = smallest + extra
        bulk = frame("bulk", plan["bulk_to_max"], 860 + n, f"bulk under urgent jobs {gap} apart", 0)
        urgents = [frame("urgent", plan["urgent_short"], 870 + 10 * n + k, f"urgent {k}, gap {gap}", 1)
                   for k in range(chain)]
        scenario = Scenario(bench, f"gap {gap}")
        limit = bench.limit_for(bulk) + sum(bench.limit_for(job) for job in urgents)
        await scenario.prepare(urgents[0], 1)
        await scenario.prepare(bulk, 0)
        scenario.go(bulk)
        await bench.step()
        await scenario.wait_issued(bulk, table.m + table.m // 2, limit)
        scenario.go(urgents[0])
        stops = []
        for previous, job in zip(urgents, urgents[1:]):
            await scenario.wait_issued(previous, previous.kept_rows, limit)
            bench.load(job, 1)
            await bench.run_until(bench.loaded, 8 * job.table.n + 2000, f"{job.label} load")
            bench.start(job, 1)
            scenario.runs.append(Run(job, 1))
            run = scenario.run_of(previous)
            stop = run.cycles[previous.kept_rows - 1] + l_row(previous.table.q, previous.table.dc_max)
            stops.append(stop)
            await bench.run_until(lambda: bench.is_started(job), limit, f"{job.label} start")
            await scenario.go_at(job, stop + gap)
        await scenario.finish(limit)

        # Rows the bulk job keeps between two flushes, against the empty-pipeline plan of its kept row
        run = scenario.run_of(bulk)
        at_go = {scenario.run_of(job).go + FLUSH_AFTER_GO for job in urgents if scenario.run_of(job).go is not None}
        flushes = [(cycle, result) for cycle, owner, result in scenario.flushes if owner is run and cycle in at_go]
        if len(flushes) != chain:
            scenario.fail(f"{bulk.label}: {len(flushes)} flushes at urgent goes, expected {chain}")
        kept_between = []
        for stop, (before, result), (after, _) in zip(stops, flushes, flushes[1:]):
            seen = written_by(run, after) - written_by(run, before)
            first = stop + RESUME_AFTER_STOP + 1 + start_lat(table)
            expected = rows_by(table, bench.lay.pipes, result.kept[1], after - first)
            kept_between.append(seen)
            if seen != expected:
                scenario.fail(f"{bulk.label}: kept {seen} rows between the flushes at {before} and {after}, "
                              f"expected {expected}")
        if extra < 0 and any(kept_between):
            scenario.fail(f"{bulk.label}: kept rows {kept_between} below the progress gap")
        if extra >= 0 and not all(kept_between):
            scenario.fail(f"{bulk.label}: kept rows {kept_between} at or above the progress gap")
        measure.lines.append(f"{scenario.name:28} bulk rows kept between flushes {kept_between}, progress gap "
                             f"{smallest} (L_row {lrow})")
        scenarios.append(scenario)

    measure.write(bench.lay.build)
    problems = [p for s in scenarios for p in s.problems]
    assert not problems, f"{len(problems)} checks failed:\n" + "\n".join(problems)


def rows_by(table, pipes, position, cycles):
    """Rows of an empty-pipeline plan from position that write back within cycles of its first issue."""
    rows = [row.cols for row in table.rows]
    timing = JobPlanner(rows[position:] + rows, pipes, 0, l_row(table.q, table.dc_max), T_ROW[table.q]).plan(1)
    return sum(1 for wb in timing.wb[0] if wb <= cycles)


# Runner

def build_core(build):
    import test_core

    return test_core.build_core(build)


# Cases that fail today, each listed in the README's known issues
KNOWN = {}


def cases_of(build):
    params = []
    for test in TESTS:
        if build != "large" and test in LARGE_ONLY:
            continue
        reason = KNOWN.get((build, test))
        marks = [pytest.mark.known_issue(reason=reason)] if reason else []
        params.append(pytest.param(build, test, marks=marks, id=f"{build}-{test}"))
    return params


@pytest.mark.parametrize("build, test", [case for build in irb_unit.BUILDS for case in cases_of(build)])
def test_irb_core_preempt(build, test):
    from cocotb_tools.check_results import get_results

    sim, build_dir = build_core(build)
    results = sim.test(
        test_module="test_preempt",
        hdl_toplevel="irb_core",
        build_dir=build_dir,
        test_dir=build_dir,
        test_filter=rf"^test_preempt\.{test}$",
        results_xml=str(build_dir / f"results_preempt_{test}.xml"),
        seed=1,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
        extra_env={"IRB_BUILD": build},
    )
    tests, failed = get_results(Path(results))
    assert tests == 1, f"{test} did not run on the {build} build"
    assert failed == 0, f"{test} failed on the {build} build"
