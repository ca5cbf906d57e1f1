# irb_sched against the planner: issue cycles, interlock, row binding, deadline stop
import dataclasses
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

import irb_unit
from irb_unit import T_ROW
from irbmodel.codes import Row, Table, load_table
from irbmodel.gf import inv
from irbmodel.params import l_row
from irbmodel.planner import JobPlanner, plan

CODES = {"small": ["c64_142_small"], "large": ["c64_142_large", "c64_378_large", "c256_106_large"]}
TAB_LAT = 2
VT_MASK = 0xFFFF
NOW_BASE = 2**32 - 6000
SLOTS = 4
SPAN_W = 16
START_LAT = {64: 32, 256: 40}


def first_span(table, pipes):
    """W_1 - I_1 of the empty-pipeline plan from position 0, the largest over the offsets."""
    lrow = l_row(table.q, table.dc_max)
    spans = []
    for offset in range(pipes):
        expected = plan(table, pipes, offset, 1, lrow, T_ROW[table.q])
        spans.append(expected.last_wb[0] - expected.first_issue[0])
    return max(spans)


def code_table(name):
    return load_table(irb_unit.ROOT / "dv" / "codes" / f"{name}.json")


def shuffled_order(table, seed):
    # A random row order meets busy columns far more often than the compiled order
    rows = list(table.rows)
    random.Random(seed).shuffle(rows)
    return dataclasses.replace(table, rows=tuple(rows))


def edge_word(lay, bank, addr, h, hinv):
    return (((bank << lay.addr_w | addr) << lay.sym_w | h) << lay.sym_w) | hinv


class Bench:
    """Drives irb_sched one cycle at a time: table reads, write-backs exactly L_row after issue."""

    def __init__(self, dut, lay, rng):
        self.dut, self.lay, self.rng = dut, lay, rng
        self.cycle = -1
        self.table = None
        self.slot = None
        self.tab_due = {}
        self.wb_due = {}
        self.start_req = None
        self.go = None
        self.abort = 0
        self.conv = None
        self.ready = 0
        self.rst_n = 1
        self.issues, self.plans, self.dones = [], [], []
        self.flushes, self.launches, self.plan_ctx, self.stops = [], [], [], []
        self.slot_span = 0
        self.accepted = None
        irb_unit.check_width(dut.i_tab_row, lay.row_rec_w)
        irb_unit.check_width(dut.o_iss_row, lay.row_rec_w)
        irb_unit.check_width(dut.i_tab_cols, lay.dc_max * lay.col_w)

    # Packing

    def row_word(self, table, pos):
        lay = self.lay
        row = table.rows[pos]
        word = 0
        for k in range(lay.dc_max):
            if k < len(row.cols):
                bank, addr = table.columns[row.cols[k]]
                edge = edge_word(lay, bank, addr, row.h[k], row.hinv[k])
            else:
                edge = self.rng.getrandbits(lay.edge_w)
            word |= edge << (k * lay.edge_w)
        return (((row.row << lay.dc_w) | len(row.cols)) << (lay.dc_max * lay.edge_w)) | word

    def cols_word(self, table, pos):
        cols = table.rows[pos].cols
        return sum(col << (k * self.lay.col_w) for k, col in enumerate(cols))

    def par_word(self, table):
        lay = self.lay
        fields = [
            (irb_unit.FIELD_CODE[table.q], 1),
            (table.n, lay.col_w + 1),
            (table.k, lay.col_w + 1),
            (table.m, lay.row_w + 1),
            (table.dc_max, lay.dc_w),
            (table.offset, 8),
            (table.scale, 6),
        ]
        word = 0
        for value, width in fields:
            assert 0 <= value < (1 << width), (value, width)
            word = (word << width) | value
        return word

    # One cycle

    async def step(self):
        dut, lay = self.dut, self.lay
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        c = self.cycle
        dut.i_now.value = (NOW_BASE + c) & 0xFFFFFFFF
        dut.i_rst_n.value = self.rst_n

        # Table row port
        if c in self.tab_due:
            pos = self.tab_due.pop(c)
            dut.i_tab_row.value = self.row_word(self.table, pos)
            dut.i_tab_cols.value = self.cols_word(self.table, pos)
        else:
            dut.i_tab_row.value = self.rng.getrandbits(lay.row_rec_w)
            dut.i_tab_cols.value = self.rng.getrandbits(lay.dc_max * lay.col_w)

        # Write-backs due this cycle
        valid, ctxs, rows = 0, [0] * lay.pipes, [self.rng.getrandbits(lay.row_rec_w) for _ in range(lay.pipes)]
        for issue in self.wb_due.pop(c, []):
            assert not (valid >> issue["pipe"]) & 1, f"two write-backs on pipeline {issue['pipe']} in cycle {c}"
            valid |= 1 << issue["pipe"]
            ctxs[issue["pipe"]] = issue["ctx"]
            rows[issue["pipe"]] = issue["row_bits"]
        dut.i_wb_valid.value = valid
        irb_unit.lanes_set(dut.i_wb_ctx, ctxs, 1)
        irb_unit.lanes_set(dut.i_wb_row, rows, lay.row_rec_w)

        # Job start and go
        if self.start_req is not None:
            req = self.start_req
            dut.i_start_valid.value = 1
            dut.i_start_ctx.value = req["ctx"]
            dut.i_start_slot.value = req["slot"]
            dut.i_start_par.value = self.par_word(req["table"])
            dut.i_start_max_iter.value = req["max_iter"]
            dut.i_start_deadline.value = req["deadline"]
            dut.i_start_offset.value = req["offset"]
        else:
            dut.i_start_valid.value = 0
        dut.i_slot_span.value = sum(self.slot_span << (SPAN_W * slot) for slot in range(SLOTS))
        # The go is a one-cycle pulse
        dut.i_go_valid.value = int(self.go is not None)
        dut.i_go_ctx.value = self.go if self.go is not None else 0
        self.go = None
        dut.i_abort.value = self.abort
        dut.i_conv_valid.value = int(self.conv is not None and self.conv[0] == c)
        dut.i_conv_ctx.value = self.conv[1] if self.conv is not None else 0

        await ReadOnly()

        self.ready = dut.o_start_ready.value.to_unsigned()
        if self.start_req is not None and (dut.o_start_ready.value.to_unsigned() >> self.start_req["ctx"]) & 1:
            self.accepted = c
            self.start_req = None

        if irb_unit.bit(dut.o_tab_req):
            self.tab_due[c + TAB_LAT] = dut.o_tab_pos.value.to_unsigned()
            assert dut.o_tab_slot.value.to_unsigned() == self.slot, f"cycle {c}: table read names another slot"

        if irb_unit.bit(dut.o_iss_valid):
            issue = dict(
                cycle=c,
                pipe=dut.o_iss_pipe.value.to_unsigned(),
                ctx=dut.o_iss_ctx.value.to_unsigned(),
                row_text=str(dut.o_iss_row.value),
                cols_text=str(dut.o_iss_cols.value),
                pos=dut.o_iss_pos.value.to_unsigned(),
                iter=dut.o_iss_iter.value.to_unsigned(),
                first_iter=irb_unit.bit(dut.o_iss_first_iter),
                first_touch=dut.o_iss_first_touch.value.to_unsigned(),
            )
            # Lanes past the row weight are don't care and may be unknown, so write back the table's row then
            row_value = dut.o_iss_row.value
            if row_value.is_resolvable:
                issue["row_bits"] = row_value.to_unsigned()
            else:
                issue["row_bits"] = self.row_word(self.table, issue["pos"])
            self.issues.append(issue)
            if self.conv_at is not None and self.conv is None:
                self.conv = (c + self.conv_at, issue["ctx"])
            self.wb_due.setdefault(c + self.l_row, []).append(issue)

        # The core registers the flush once more, so every unit sees it in the next cycle, and no row
        # writes back after that cycle
        if irb_unit.bit(dut.o_flush):
            flush = c + 1
            self.flushes.append(flush)
            for due in [due for due in self.wb_due if due > flush]:
                del self.wb_due[due]

        if irb_unit.bit(dut.o_launch_valid):
            self.launches.append((c, dut.o_launch_ctx.value.to_unsigned()))

        stop = dut.o_stop.value.to_unsigned()
        self.stops += [(c, ctx) for ctx in range(2) if (stop >> ctx) & 1]

        if irb_unit.bit(dut.o_plan_valid):
            self.plans.append((c, dut.o_plan_iter.value.to_unsigned(), dut.o_plan_start.value.to_unsigned(),
                               dut.o_plan_last_wb.value.to_unsigned()))
            self.plan_ctx.append(dut.o_plan_ctx.value.to_unsigned())

        if irb_unit.bit(dut.o_done_valid):
            self.dones.append(dict(
                cycle=c,
                ctx=dut.o_done_ctx.value.to_unsigned(),
                iter=dut.o_done_iter.value.to_unsigned(),
                converged=irb_unit.bit(dut.o_done_converged),
                cut=irb_unit.bit(dut.o_done_deadline_cut),
                rows=dut.o_done_rows.value.to_unsigned(),
                discarded=dut.o_done_discarded.value.to_unsigned(),
            ))

    # One job

    async def reset(self, length):
        """Holds i_rst_n low for `length` cycles; everything in flight is abandoned."""
        self.rst_n = 0
        for n in range(length):
            await self.step()
            if n == 0:
                self.issues, self.plans, self.dones = [], [], []
            else:
                assert not (self.issues or self.plans or self.dones), f"output valid in reset cycle {n}"
        self.rst_n = 1
        self.tab_due, self.wb_due = {}, {}
        self.go = None
        self.conv = None

    async def job(self, table, ctx, offset, max_iter, deadline=None, go_delay=0, conv_at=None, limit=20000,
                  wait_ready=True, stop_after=None):
        """Runs a job to o_done and returns its issues, plan reports, done record and accept cycle.

        The go pulses go_delay cycles after the accept, which is the request cycle, so with
        go_delay 0 in the accept cycle itself. deadline is a function of the timestamp of the
        request cycle, or None. conv_at pulses i_conv_valid that many cycles after I_1. Without
        wait_ready the request goes out in the next cycle whatever o_start_ready showed. With
        stop_after we return that many cycles after the accept, done or not.
        """
        self.table, self.slot = table, self.rng.randrange(4)
        self.slot_span = first_span(table, self.lay.pipes)
        self.conv_at, self.conv = conv_at, None
        self.l_row = l_row(table.q, table.dc_max)
        self.issues, self.plans, self.dones = [], [], []
        self.flushes, self.launches, self.plan_ctx, self.stops = [], [], [], []
        self.accepted = None
        for _ in range(64):
            if not wait_ready or (self.ready >> ctx) & 1:
                break
            await self.step()
        else:
            raise AssertionError(f"context {ctx} not ready for a new job")
        self.start_req = dict(ctx=ctx, slot=self.slot, table=table, max_iter=max_iter, offset=offset,
                              deadline=0)
        requested = self.cycle + 1
        if deadline is not None:
            # The context is idle, so the request is accepted in its first cycle
            self.start_req["deadline"] = deadline(NOW_BASE + requested) & 0xFFFFFFFF
        for _ in range(limit):
            if self.cycle + 1 == requested + go_delay:
                self.go = ctx
            await self.step()
            if self.dones:
                break
            if stop_after is not None and self.accepted is not None and self.cycle >= self.accepted + stop_after:
                return self.issues, self.plans, None, self.accepted
        else:
            last = self.issues[-1] if self.issues else {}
            where = {key: last.get(key) for key in ("cycle", "pos", "iter", "pipe")}
            raise AssertionError(f"no o_done within {limit} cycles: {len(self.issues)} rows issued, last {where}, "
                                 f"{len(self.plans)} plan reports, busy {self.dut.o_busy.value}")
        assert self.accepted == requested, f"start requested in cycle {requested}, accepted in {self.accepted}"
        for _ in range(4):
            await self.step()
        assert len(self.dones) == 1, f"{len(self.dones)} done pulses for one job"
        return self.issues, self.plans, self.dones[0], self.accepted


def check_issues(table, lay, offset, max_iter, ctx, issues, plans, done, label):
    """Compares a job's issues with the planner and checks the interlock from our own write-backs."""
    m = len(table.rows)
    t_row = T_ROW[table.q]
    lrow = l_row(table.q, table.dc_max)
    expected = plan(table, lay.pipes, offset, max_iter, lrow, t_row)
    assert len(issues) == m * max_iter, f"{label}: {len(issues)} rows issued, expected {m * max_iter}"
    i1 = issues[0]["cycle"]

    column_free = {}
    pipe_last = {}
    previous = None
    for n, issue in enumerate(issues):
        t, i = divmod(n, m)
        row = table.rows[i]
        where = f"{label}: iteration {t + 1} position {i} (cycle {issue['cycle']})"

        # Order, binding and row record
        assert issue["pos"] == i and issue["iter"] == t + 1, f"{where}: issued pos {issue['pos']} iter {issue['iter']}"
        assert issue["pipe"] == (i + offset) % lay.pipes, f"{where}: pipeline {issue['pipe']}"
        assert issue["ctx"] == ctx, f"{where}: context {issue['ctx']}"
        assert issue["first_iter"] == int(t == 0), f"{where}: first-iteration flag {issue['first_iter']}"
        bits = issue["row_text"]
        record = int(bits[:lay.row_w + lay.dc_w], 2)
        assert record == (row.row << lay.dc_w) | len(row.cols), f"{where}: row header {record:#x}"
        for k, col in enumerate(row.cols):
            low = k * lay.edge_w
            edge = int(bits[len(bits) - low - lay.edge_w:len(bits) - low], 2)
            bank, addr = table.columns[col]
            assert edge == edge_word(lay, bank, addr, row.h[k], row.hinv[k]), f"{where}: lane {k} edge"
            low = k * lay.col_w
            cols = issue["cols_text"]
            assert int(cols[len(cols) - low - lay.col_w:len(cols) - low], 2) == col, f"{where}: lane {k} column"

        # First touch of each lane's column in the job
        touch = sum(1 << k for k, col in enumerate(row.cols) if col not in column_free)
        assert issue["first_touch"] == touch, f"{where}: first touch {issue['first_touch']:#x}, expected {touch:#x}"

        # Interlock and spacing, from the write-backs we drove
        for col in row.cols:
            assert column_free.get(col, issue["cycle"]) <= issue["cycle"], (
                f"{where}: column {col} written back in cycle {column_free[col]}, after this issue")
        if issue["pipe"] in pipe_last:
            assert issue["cycle"] - pipe_last[issue["pipe"]] >= t_row, f"{where}: pipeline spacing"
        if previous is not None:
            assert issue["cycle"] > previous, f"{where}: two rows in one cycle"
        for col in row.cols:
            column_free[col] = issue["cycle"] + lrow
        pipe_last[issue["pipe"]] = issue["cycle"]
        previous = issue["cycle"]

        # Issue cycle from the planner
        assert issue["cycle"] - i1 == expected.issue[t][i] - expected.issue[0][0], (
            f"{where}: issued at I_1 + {issue['cycle'] - i1}, planned I_1 + {expected.issue[t][i]}")

    # Plan reports ahead of each iteration
    reported = {it: (cycle, start, last) for cycle, it, start, last in plans}
    for t in range(max_iter):
        assert t + 1 in reported, f"{label}: no plan report for iteration {t + 1}"
        cycle, start, last = reported[t + 1]
        origin = expected.first_issue[0]
        planned = ((expected.first_issue[t] - origin) & VT_MASK, (expected.last_wb[t] - origin) & VT_MASK)
        assert (start, last) == planned, (
            f"{label}: iteration {t + 1} plan ({start}, {last}), planner "
            f"({expected.first_issue[t]}, {expected.last_wb[t]})")
        # A new job may launch on the bound of its first iteration before that iteration's plan
        due = issues[m - 1]["cycle"] if t == 0 else issues[t * m]["cycle"]
        assert cycle < due, f"{label}: plan of iteration {t + 1} reported in cycle {cycle}, due before {due}"

    # Done after the last write-back
    last_wb = issues[-1]["cycle"] + lrow
    assert done["cycle"] > last_wb, f"{label}: done in cycle {done['cycle']}, last write-back {last_wb}"
    assert (done["ctx"], done["iter"], done["converged"], done["cut"], done["rows"], done["discarded"]) == \
        (ctx, max_iter, 0, 0, m * max_iter, 0), f"{label}: done record {done}"
    return expected


async def reset(dut, bench):
    from cocotb.clock import Clock

    dut.i_start_valid.value = 0
    dut.i_go_valid.value = 0
    dut.i_go_ctx.value = 0
    dut.i_abort.value = 0
    dut.i_conv_valid.value = 0
    dut.i_wb_valid.value = 0
    dut.i_rst_n.value = 0
    Clock(dut.i_clk, 2, unit="ns").start()
    for n in range(4):
        await FallingEdge(dut.i_clk)
        dut.i_now.value = NOW_BASE - 4 + n
    dut.i_rst_n.value = 1


async def plan_jobs(dut, names, ctx):
    lay = irb_unit.current_layout()
    rng = random.Random(sum(map(ord, "".join(names))) + ctx)
    bench = Bench(dut, lay, rng)
    await reset(dut, bench)
    for name in names:
        base = code_table(name)
        for table, offset, go_delay in ((base, 0, 0), (shuffled_order(base, 11), lay.pipes - 1, 150)):
            label = f"{name}{' shuffled' if table is not base else ''} o={offset} ctx {ctx}"
            issues, plans, done, _ = await bench.job(table, ctx, offset, 3, go_delay=go_delay)
            check_issues(table, lay, offset, 3, ctx, issues, plans, done, label)


@cocotb.test()
async def plan_context0(dut):
    await plan_jobs(dut, CODES[irb_unit.current_layout().build], 0)


@cocotb.test()
async def plan_context1(dut):
    await plan_jobs(dut, CODES[irb_unit.current_layout().build][:1], 1)


@cocotb.test()
async def deadline_boundary(dut):
    lay = irb_unit.current_layout()
    name = CODES[lay.build][-1]
    table = code_table(name)
    lrow = l_row(table.q, table.dc_max)
    start_lat = START_LAT[table.q]
    expected = plan(table, lay.pipes, 1, 3, lrow, T_ROW[table.q])
    bench = Bench(dut, lay, random.Random(3))
    await reset(dut, bench)

    def at(relative):
        # Absolute deadline from the request stamp; the request is accepted in the cycle it is driven
        return lambda stamp: stamp + lead + relative

    # Reference job: how long from the request to I_1 with a deadline that the span meets
    w1 = expected.last_wb[0] - expected.first_issue[0]
    issues, plans, done, accepted = await bench.job(table, 0, 1, 1, deadline=lambda stamp: stamp + 3 * w1 + 1000)
    lead = issues[0]["cycle"] - accepted

    # The first iteration one cycle short, so that the job is cut in the cycle it would have launched in;
    # then iteration 2's planned last write-back one cycle past the deadline, then exactly on it
    w2 = expected.last_wb[1] - expected.first_issue[0]
    cases = [
        ("first iteration does not fit", at(w1 - 1), 3, 0, 1, 0),
        ("second iteration one cycle late", at(w2 - 1), 3, 1, 1, table.m),
        ("second iteration exactly on time", at(w2), 2, 2, 0, 2 * table.m),
    ]
    for label, deadline, max_iter, iters, cut, rows in cases:
        issues, plans, done, accepted = await bench.job(table, 0, 1, max_iter, deadline=deadline)
        if issues:
            assert issues[0]["cycle"] - accepted == lead, f"{label}: I_1 came {issues[0]['cycle'] - accepted} " \
                f"cycles after the start, {lead} in the reference job"
        else:
            launch = accepted + lead - 1 - start_lat
            assert bench.stops == [(launch, 0)], f"{label}: stops {bench.stops}, launch due in cycle {launch}"
        assert (done["iter"], done["cut"], done["converged"], done["rows"]) == (iters, cut, 0, rows), \
            f"{label}: done record {done}"
        assert len(issues) == rows, f"{label}: {len(issues)} rows issued"


@cocotb.test()
async def launch_on_span(dut):
    # A new job launches before its first plan when I_1 plus its slot's span is no later than its
    # deadline, and is cut in the cycle it would have launched in when the deadline is one cycle earlier
    lay = irb_unit.current_layout()
    table = code_table(CODES[lay.build][0])
    start_lat = START_LAT[table.q]
    bound = first_span(table, lay.pipes)
    bench = Bench(dut, lay, random.Random(5))
    await reset(dut, bench)
    issues, plans, done, accepted = await bench.job(table, 0, 0, 1)
    early = issues[0]["cycle"] - accepted
    first_plan = min(cycle for cycle, it, _, _ in plans if it == 1) - accepted
    assert first_plan > early, f"plan of iteration 1 {first_plan} cycles after the start, I_1 after {early}"
    check_issues(table, lay, 0, 1, 0, issues, plans, done, "launch without a deadline")
    for slack in (0, -1):
        label = f"deadline I_1 + {bound} {slack:+d}"
        issues, plans, done, accepted = await bench.job(table, 0, 0, 1,
                                                        deadline=lambda stamp: stamp + early + bound + slack)
        if slack == 0:
            assert issues[0]["cycle"] - accepted == early, f"{label}: I_1 {issues[0]['cycle'] - accepted} cycles " \
                f"after the start, {early} on the span"
            check_issues(table, lay, 0, 1, 0, issues, plans, done, label)
            continue
        launch = accepted + early - 1 - start_lat
        assert not issues and bench.stops == [(launch, 0)], \
            f"{label}: {len(issues)} rows issued, stops {bench.stops}, launch due in cycle {launch}"
        assert not plans, f"{label}: cut in cycle {launch}, after the plan report {plans[0]}"
        assert (done["iter"], done["cut"], done["rows"]) == (0, 1, 0), f"{label}: done record {done}"


@cocotb.test()
async def deadline_before_span(dut):
    # A job cut before it launches is cut in the first cycle, from the cycle after its go, in which a
    # launch would write back past its deadline on the slot's span, also in the cycles before the span
    # is ready, and so never after its deadline when its go came before the deadline. The sweep takes
    # goes with the start and a few cycles after it, and deadlines from the cycle after the go to one
    # past the launch's.
    lay = irb_unit.current_layout()
    table = code_table(CODES[lay.build][0])
    start_lat = START_LAT[table.q]
    span = first_span(table, lay.pipes)
    bench = Bench(dut, lay, random.Random(31))
    await reset(dut, bench)
    reach = 1 + start_lat + span
    cuts = 0
    for ctx, go_delay in ((1, 0), (0, 0), (1, 1), (1, 2), (0, 3), (1, 5)):
        # Launch cycle of the same job without a deadline
        await bench.job(table, ctx, 0, 1, go_delay=go_delay)
        launch = bench.launches[0][0] - bench.accepted
        dut._log.info(f"context {ctx}, go {go_delay} cycles after the start: launch {launch - go_delay} cycles after "
                      "the go")
        ks = sorted({*range(go_delay + 1, go_delay + 7), *range(reach - 2, reach + 6), launch + reach - 1,
                     launch + reach})
        for k in ks:
            label = f"context {ctx}, go {go_delay} cycles after the start, deadline {k} cycles after it"
            issues, _, done, accepted = await bench.job(table, ctx, 0, 1, deadline=lambda stamp: stamp + k,
                                                        go_delay=go_delay)
            deadline = accepted + k
            cut_at = max(accepted + go_delay + 1, deadline + 1 - reach)
            if accepted + launch < cut_at:
                assert bench.launches[:1] == [(accepted + launch, ctx)] and len(bench.stops) == 1, \
                    f"{label}: launches {bench.launches}, stops {bench.stops}"
                assert (done["iter"], done["cut"]) == (1, 0), f"{label}: done record {done}"
                continue
            cuts += 1
            assert not issues and not bench.launches and bench.stops == [(cut_at, ctx)], \
                f"{label}: {len(issues)} rows issued, stops {bench.stops}, expected the cut in cycle {cut_at}"
            assert cut_at <= deadline, f"{label}: cut in cycle {cut_at}, after the deadline {deadline}"
            assert (done["iter"], done["cut"], done["converged"], done["rows"]) == (0, 1, 0, 0), \
                f"{label}: done record {done}"
    assert cuts, "no job was cut"


@cocotb.test()
async def zero_iterations(dut):
    # A job started with max_iter 0 ends at its go, without a row or a cut
    lay = irb_unit.current_layout()
    table = code_table(CODES[lay.build][0])
    bench = Bench(dut, lay, random.Random(6))
    await reset(dut, bench)
    go_delay = 100
    issues, plans, done, accepted = await bench.job(table, 0, 0, 0, go_delay=go_delay, limit=2000)
    assert not issues, f"{len(issues)} rows issued"
    assert done["cycle"] > accepted + go_delay, f"done in cycle {done['cycle']}, go in cycle {accepted + go_delay}"
    assert (done["iter"], done["cut"], done["converged"], done["rows"]) == (0, 0, 0, 0), f"done record {done}"

    # The context takes the next job normally
    issues, plans, done, _ = await bench.job(table, 0, 0, 1)
    check_issues(table, lay, 0, 1, 0, issues, plans, done, "job after a zero-iteration job")


@cocotb.test()
async def reset_mid_job(dut):
    # Reset in the middle of a job's first iteration, then a new job in the first cycle after it
    lay = irb_unit.current_layout()
    table = code_table(CODES[lay.build][-1])
    bench = Bench(dut, lay, random.Random(8))
    await reset(dut, bench)
    issues, _, _, _ = await bench.job(table, 0, 1, 3, stop_after=300)
    assert issues, "no row issued before the reset"
    await bench.reset(4)
    issues, plans, done, _ = await bench.job(table, 0, 0, 2, wait_ready=False)
    check_issues(table, lay, 0, 2, 0, issues, plans, done, "job after a reset")


@cocotb.test()
async def abort_before_go(dut):
    # A started job released before its go, from the cycle after its start to well after its first plan,
    # leaves no done record, and the context takes and runs the next job normally
    lay = irb_unit.current_layout()
    table = code_table(CODES[lay.build][-1])
    bench = Bench(dut, lay, random.Random(9))
    await reset(dut, bench)
    for ctx, wait, max_iter in ((0, 0, 3), (0, 3, 3), (1, 12, 3), (0, 200, 3), (1, 30, 0)):
        label = f"context {ctx} with max_iter {max_iter} aborted {wait} cycles after its start"
        await bench.job(table, ctx, 1, max_iter, go_delay=10**9, stop_after=wait)
        assert not bench.issues, f"{label}: a row issued without a go"
        if wait:
            assert not (bench.ready >> ctx) & 1, f"{label}: context ready while its job is held"
        bench.abort = 1 << ctx
        await bench.step()
        bench.abort = 0
        await bench.step()
        assert (bench.ready >> ctx) & 1, f"{label}: context not ready in the cycle after the abort"
        assert not (bench.dut.o_busy.value.to_unsigned() >> ctx) & 1, f"{label}: context still busy"
        assert not bench.dones, f"{label}: done record {bench.dones[0]} for an aborted job"
        issues, plans, done, _ = await bench.job(table, ctx, 0, 2, wait_ready=False)
        assert all(issue["ctx"] == ctx for issue in issues), f"{label}: a row of another context"
        check_issues(table, lay, 0, 2, ctx, issues, plans, done, f"job after {label}")


@cocotb.test()
async def convergence_stop(dut):
    lay = irb_unit.current_layout()
    bench = Bench(dut, lay, random.Random(4))
    await reset(dut, bench)
    for name in CODES[lay.build]:
        table = code_table(name)
        lrow = l_row(table.q, table.dc_max)
        expected = plan(table, lay.pipes, 0, 3, lrow, T_ROW[table.q])
        origin = expected.issue[0][0]
        issued = [cycle - origin for rows in expected.issue for cycle in rows]

        # Stop in iteration 2, in a cycle with no write-back and no planned issue
        written = {cycle + lrow for cycle in issued}
        conv = next(c for c in range(issued[table.m + 10] + 1, issued[-1])
                    if c not in written and c not in issued)
        in_flight = sum(1 for cycle in issued if cycle < conv < cycle + lrow)
        before = sum(1 for cycle in issued if cycle < conv)

        issues, plans, done, _ = await bench.job(table, 0, 0, 3, conv_at=conv)
        label = f"{name} converging {conv} cycles after I_1"
        i1 = issues[0]["cycle"]
        assert all(issue["cycle"] - i1 < conv for issue in issues), f"{label}: a row issued at or after the stop"
        assert len(issues) == before, f"{label}: {len(issues)} rows issued, {before} planned before the stop"
        assert [issue["cycle"] - i1 for issue in issues] == issued[:before], f"{label}: issue cycles"
        # The convergence is registered, and the rows that still write back after the cycle it is seen in
        # are flushed two cycles later
        conv_cycle = i1 + conv
        if any(cycle < conv and cycle + lrow > conv + 1 for cycle in issued):
            assert bench.flushes == [conv_cycle + 3], f"{label}: flushes {bench.flushes}, convergence {conv_cycle}"
        else:
            assert not bench.flushes, f"{label}: flushes {bench.flushes} with no row in flight"
        last_wb = min(issues[-1]["cycle"] + lrow, conv_cycle + 3)
        assert done["cycle"] > last_wb, f"{label}: done in cycle {done['cycle']}, last write-back {last_wb}"
        assert (done["converged"], done["cut"], done["iter"], done["rows"], done["discarded"]) == \
            (1, 0, 2, before - in_flight, in_flight), f"{label}: done record {done}"


def hand_table(name, lay, q, dc_max, rows):
    """A table from rows given as (bank, addr) lists; the scheduler reads only columns and weights."""
    columns = sorted({edge for row in rows for edge in row})
    index = {edge: n for n, edge in enumerate(columns)}
    built = []
    for i, row in enumerate(rows):
        h = tuple(1 + (3 * i + k) % (q - 1) for k in range(len(row)))
        built.append(Row(i, tuple(index[edge] for edge in row), h, tuple(inv(q, x) for x in h)))
    return Table(name=name, build=lay.build, q=q, n=len(columns), k=len(columns) - len(rows), m=len(rows),
                 p=8, dmax=40, offset=8, scale=29, dc_max=dc_max, dv_max=3, columns=tuple(columns),
                 rows=tuple(built))


def spaced_rows(m, lrow, t_row, link=None):
    """Rows of four columns in banks 0-3, all distinct but for the shared columns below.

    Written for two pipelines. Row `late` waits for row 0's write-back, after which each odd row
    issues L_row mod T_row cycles after the even row before it: no two rows in adjacent cycles, and
    every row waits for its pipeline, so its bound comes from two rows back while its predecessor
    issued only a few cycles after that row. With link = k (odd): row k waits for a column exactly as
    long as for its pipeline, row k + 1 waits for row k, a full L_row after its predecessor, and row
    k + 1 + late waits for row k + 1 to restore the spacing.
    """
    rows = [[(bank, i) for bank in range(4)] for i in range(m)]
    late = 2 * (lrow // t_row) + 1
    rows[late][0] = (0, 0)
    if link is not None:
        rows[link][0] = (0, link - late)
        rows[link + 1][1] = (1, link)
        rows[link + 1 + late][2] = (2, link + 1)
    return rows


@cocotb.test()
async def pipeline_spacing_bound(dut):
    # Rows bound by their pipeline alone, each a few cycles after its predecessor, and linked pairs in
    # which such a row also shares a column with its predecessor; the pair sweeps the positions at
    # which the issuer's table reads fall between the planner's reads of later iterations. Four
    # pipelines do not give that spacing; there the same tables are a plain check against the planner.
    lay = irb_unit.current_layout()
    bench = Bench(dut, lay, random.Random(12))
    await reset(dut, bench)
    m, dc_max, max_iter = 32, 4, 4
    for q in lay.fields:
        lrow, t_row = l_row(q, dc_max), T_ROW[q]
        late = 2 * (lrow // t_row) + 1
        for link in (None, *range(late, m - late - 1, 2)):
            table = hand_table(f"spaced{q}", lay, q, dc_max, spaced_rows(m, lrow, t_row, link))
            offset = (link or 0) % lay.pipes
            label = f"GF({q}) spaced rows, link {link}, o={offset}"
            issues, plans, done, _ = await bench.job(table, 0, offset, max_iter)
            check_issues(table, lay, offset, max_iter, 0, issues, plans, done, label)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_sched(build):
    irb_unit.run("irb_sched", build, "test_sched")


async def preempt_case(bench, table, lay, bulk_iters, anchor, offset, label, bulk_deadline=None, end=None):
    """Bulk job on context 0 and an urgent job of one iteration that is ready offset cycles after the
    anchor, and no earlier than the cycle after it: the bulk start's acceptance, its launch or its first
    row (I_1). The urgent go pulses in the cycle before, and no earlier than its start. With end "cut"
    the bulk job's deadline (bulk_deadline) cuts it at an iteration boundary before the go and again
    at its resume, and with end "converged" the bulk row written back in the flush cycle converges.

    The flush drops the bulk rows that write back after the flush cycle, and the bulk job resumes at
    the oldest of them once the urgent job has stopped. Every check is against the planner and our
    own write-backs.
    """
    m, t_row, lrow = table.m, T_ROW[table.q], l_row(table.q, table.dc_max)
    bulk_offset, urgent_offset = 1 % lay.pipes, 0
    bench.table, bench.slot, bench.l_row = table, bench.rng.randrange(4), lrow
    bench.slot_span = first_span(table, lay.pipes)
    bench.conv_at, bench.conv = None, None
    bench.issues, bench.plans, bench.dones, bench.plan_ctx = [], [], [], []
    bench.flushes, bench.launches, bench.stops = [], [], []

    # Starts of both jobs, each taken at once by its idle context, the bulk go with its start
    go = None
    for ctx, iters, start_offset in ((0, bulk_iters, bulk_offset), (1, 1, urgent_offset)):
        bench.accepted = None
        requested = bench.cycle + 1
        deadline = bulk_deadline(NOW_BASE + requested) & 0xFFFFFFFF if ctx == 0 and bulk_deadline else 0
        bench.start_req = dict(ctx=ctx, slot=bench.slot, table=table, max_iter=iters, offset=start_offset,
                               deadline=deadline)
        if ctx == 0:
            bench.go = 0
        elif anchor == "start" and requested >= accepted + max(offset, 1) - 1:
            go, bench.go = requested, 1
        while bench.accepted is None:
            await bench.step()
        assert bench.accepted == requested, f"{label}: context {ctx} start requested in cycle {requested}, " \
            f"accepted in {bench.accepted}"
        if ctx == 0:
            accepted = bench.accepted
    urgent_accepted = bench.accepted

    # The bulk launch row issues exactly 1 + START_LAT after its launch, so the first row is known a
    # cycle ahead and a go can pulse in the cycle of that row
    for _ in range(20000):
        launched = [c for c, ctx in bench.launches if ctx == 0]
        first = [c + 1 + START_LAT[table.q] for c in launched[:1]]
        marks = {"start": [accepted], "launch": launched, "first": first}[anchor]
        if go is None and marks and bench.cycle + 1 >= max(marks[0] + offset, marks[0] + 1) - 1:
            go = bench.cycle + 1
            bench.go = 1
        if end == "converged" and bench.flushes and bench.conv is None:
            bench.conv = (bench.flushes[0] + 1, 0)
        await bench.step()
        if len(bench.dones) == 2:
            break
    else:
        raise AssertionError(f"{label}: {len(bench.dones)} done records within 20,000 cycles")
    for _ in range(4):
        await bench.step()
    dones = {done["ctx"]: done for done in bench.dones}
    issues = {ctx: [issue for issue in bench.issues if issue["ctx"] == ctx] for ctx in (0, 1)}
    launches = [c for c, ctx in bench.launches if ctx == 0]
    where = f"{label}, urgent go in cycle {go}"
    if anchor == "first":
        seen = issues[0][0]["cycle"] if issues[0] else None
        assert seen == first[0], f"{where}: bulk launch in cycle {launches[0]}, its row in cycle {seen}"

    # The urgent job is ready from the cycle after its go. The issuer leaves context 0 in that cycle,
    # which flushes (f = go + 3) when the bulk job had launched, and nothing issues until f + 3
    ready = go + 1
    f = go + 3
    launched = any(c < ready for c in launches)
    assert bench.flushes == ([f] if launched else []), f"{where}: flushes {bench.flushes}"
    late = [issue["cycle"] for issue in bench.issues if ready <= issue["cycle"] < f + 3]
    assert not late, f"{where}: rows issued in cycles {late}"
    assert all(issue["cycle"] < ready or issue["cycle"] > issues[1][-1]["cycle"] for issue in issues[0]), \
        f"{where}: a bulk row issued while the urgent job ran"

    # The urgent job alone on empty pipelines
    urgent_plans = [p for p, ctx in zip(bench.plans, bench.plan_ctx) if ctx == 1]
    check_issues(table, lay, urgent_offset, 1, 1, issues[1], urgent_plans, dones[1], f"{where}: urgent job")
    assert issues[1][0]["cycle"] >= f + 3, f"{where}: urgent row in cycle {issues[1][0]['cycle']}"

    # Bulk rows that write back after f are dropped, and the job resumes at the oldest of them
    before = [issue for issue in issues[0] if issue["cycle"] < ready]
    after = [issue for issue in issues[0] if issue["cycle"] >= ready]
    kept = [issue for issue in before if issue["cycle"] + lrow <= f]
    dropped = before[len(kept):]
    assert all(issue["cycle"] + lrow > f for issue in dropped), f"{where}: write-backs out of order"
    effective = kept + after
    if end is not None:
        assert dropped and not after, f"{where}: {len(dropped)} rows dropped, {len(after)} issued after the go"
    else:
        assert len(effective) == m * bulk_iters, f"{where}: {len(effective)} bulk rows kept"
    for n, issue in enumerate(effective):
        t, i = divmod(n, m)
        assert (issue["pos"], issue["iter"]) == (i, t + 1), (
            f"{where}: bulk row {n} is iteration {issue['iter']} position {issue['pos']}")
        assert issue["pipe"] == (i + bulk_offset) % lay.pipes, f"{where}: bulk row {n} on pipeline {issue['pipe']}"

    # Before the go the bulk job follows its plan, and after its resume launch the plan from the kept
    # row with empty pipelines
    expected = plan(table, lay.pipes, bulk_offset, bulk_iters, lrow, t_row)
    flat = [cycle for rows in expected.issue for cycle in rows]
    i1 = before[0]["cycle"] if before else None
    for n, issue in enumerate(before):
        assert issue["cycle"] - i1 == flat[n] - flat[0], f"{where}: bulk row {n} before the go off its plan"
    if after:
        resume = [c for c in launches if c > ready]
        assert resume, f"{where}: no resume launch"
        assert after[0]["cycle"] == resume[0] + 1 + START_LAT[table.q], (
            f"{where}: resumed row in cycle {after[0]['cycle']}, launch in {resume[0]}")
        # The issuer chooses the bulk job in the urgent job's last write-back, reads its rows from the
        # cycle after, and launches once its first row is in the head register
        stop = issues[1][-1]["cycle"] + lrow
        assert resume[0] == stop + 5, f"{where}: resume launch in cycle {resume[0]}, urgent stop in {stop}"
        planner = JobPlanner([row.cols for row in table.rows], lay.pipes, bulk_offset, lrow, t_row)
        planner.position, planner.iteration = after[0]["pos"], after[0]["iter"] - 1
        planner.hold(after[0]["cycle"])
        for issue in after:
            cycle, _, _ = planner.issue()
            assert issue["cycle"] == cycle, (
                f"{where}: resumed iteration {issue['iter']} position {issue['pos']} in cycle {issue['cycle']}, "
                f"planned {cycle}")

    # First touches: a column first touched by a dropped row is untouched again for its replay
    touched, first = set(), {}
    for issue in sorted(bench.issues, key=lambda issue: issue["cycle"]):
        if issue["ctx"] != 0:
            continue
        if issue["cycle"] >= ready and dropped:
            for row in dropped:
                touched -= first[id(row)]
            dropped_done, dropped = dropped, []
        cols = table.rows[issue["pos"]].cols
        touch = sum(1 << k for k, col in enumerate(cols) if col not in touched)
        assert issue["first_touch"] == touch, (
            f"{where}: bulk iteration {issue['iter']} position {issue['pos']} first touch "
            f"{issue['first_touch']:#x}, expected {touch:#x}")
        first[id(issue)] = {col for col in cols if col not in touched}
        touched |= set(cols)

    done = dones[0]
    if end == "cut":
        # Iteration 3's first row would have issued before the go, so the cut came first
        assert len(before) == 2 * m, f"{where}: {len(before)} bulk rows before the go, the cut not taken"
        iters = dropped[0]["iter"] - (dropped[0]["pos"] == 0)
        assert (done["iter"], done["converged"], done["cut"], done["rows"], done["discarded"]) == \
            (iters, 0, 1, len(kept), 0), f"{where}: bulk done record {done}, {len(kept)} rows kept"
    elif end == "converged":
        assert (done["converged"], done["cut"], done["rows"], done["discarded"]) == (1, 0, len(kept), 0), \
            f"{where}: bulk done record {done}, {len(kept)} rows kept"
    else:
        assert (done["iter"], done["converged"], done["cut"], done["rows"], done["discarded"]) == \
            (bulk_iters, 0, 0, m * bulk_iters, 0), f"{where}: bulk done record {done}"
    # With its span ready, the urgent job launches once its first row is in the head register, in g + 6,
    # and its first row issues in g + 7 + START_LAT
    urgent_launch = [c for c, ctx in bench.launches if ctx == 1]
    if ready >= urgent_accepted + 4:
        assert urgent_launch[0] == go + 6, f"{where}: urgent launch in cycle {urgent_launch[0]}"
        assert issues[1][0]["cycle"] == go + 7 + START_LAT[table.q], f"{where}: urgent row {issues[1][0]['cycle']}"
    return len(before) - len(kept), issues[1][0]["cycle"] - go


@cocotb.test()
async def preempt_replay(dut):
    # An urgent go at every phase of a bulk job: before its launch, in its launch window, in its first
    # iteration, mid-iteration, around an iteration boundary and in the last L_row cycles after its
    # last row. The bulk result and its kept-row count equal those of the job alone.
    lay = irb_unit.current_layout()
    bench = Bench(dut, lay, random.Random(21))
    await reset(dut, bench)
    # Every phase on the first code, and a few on the GF(256) code of the large build
    for name in dict.fromkeys((CODES[lay.build][0], CODES[lay.build][-1])):
        await preempt_phases(dut, bench, lay, code_table(name), every=name == CODES[lay.build][0])


async def preempt_phases(dut, bench, lay, table, every):
    lrow = l_row(table.q, table.dc_max)
    expected = plan(table, lay.pipes, 1 % lay.pipes, 2, lrow, T_ROW[table.q])
    origin = expected.issue[0][0]
    boundary = expected.issue[1][0] - origin
    last = expected.issue[1][-1] - origin
    points = [("before the launch", "start", 1), ("in the launch window", "launch", 5), ("at the first row", "first", 0),
              ("first iteration", "first", 7), ("first iteration", "first", boundary // 2),
              ("mid second iteration", "first", boundary + 150), ("after the last row", "first", last + 1),
              ("after the last row", "first", last + lrow // 2),
              ("last row dropped", "first", last + lrow - 3), ("last row written in the flush cycle", "first", last + lrow - 2)]
    points += [("around the boundary", "first", boundary + delta) for delta in (-3, -1, 0, 1, 2)]
    if not every:
        points = points[3:6] + points[-3:-2]
    dropped_any = 0
    for text, anchor, offset in points:
        dropped, first = await preempt_case(bench, table, lay, 2, anchor, offset, f"{text} ({anchor} {offset:+d})")
        dut._log.info(f"GF({table.q}) urgent go {text}: {dropped} bulk rows dropped, urgent row {first} cycles "
                      "after the go")
        dropped_any += dropped
    assert dropped_any, "no case dropped a bulk row"


@cocotb.test()
async def preempt_ends(dut):
    # An urgent go after a bulk job's deadline cut it at an iteration boundary: the cut rolls back with
    # the dropped rows, and the job is cut again while suspended. Then an urgent go whose flush cycle
    # is the converging write-back's: the job stops as converged with the rows written back by then.
    lay = irb_unit.current_layout()
    table = code_table(CODES[lay.build][0])
    lrow = l_row(table.q, table.dc_max)
    expected = plan(table, lay.pipes, 1 % lay.pipes, 3, lrow, T_ROW[table.q])
    bench = Bench(dut, lay, random.Random(23))
    await reset(dut, bench)
    w1 = expected.last_wb[0] - expected.first_issue[0]
    issues, _, _, accepted = await bench.job(table, 0, 1 % lay.pipes, 1,
                                             deadline=lambda stamp: stamp + 3 * w1 + 1000)
    lead = issues[0]["cycle"] - accepted
    w2 = expected.last_wb[1] - expected.first_issue[0]
    # The urgent job is ready two cycles after the cut, which is the planned issue of iteration 3's first
    # row, and the flush still drops iteration 2's last row
    origin = expected.issue[0][0]
    cut_at = expected.issue[2][0] - origin
    assert cut_at + 4 < expected.issue[1][-1] - origin + lrow, "iteration 3 starts too late for this test"
    await preempt_case(bench, table, lay, 3, "first", cut_at + 2, "cut at the second boundary",
                       bulk_deadline=lambda stamp: stamp + lead + w2, end="cut")
    await preempt_case(bench, table, lay, 3, "first", table.m + 20, "converging in the flush cycle",
                       end="converged")


@cocotb.test()
async def suspended_cut(dut):
    # A bulk job suspended by an urgent go is cut while it waits for its new plan: on the span when the
    # flush dropped every row it had issued, and on L_row when it keeps rows of its first iteration. The
    # cut comes in the first cycle, from the one after the flush, in which a launch would write back
    # past the deadline on that bound, before the new plan and no later than the deadline.
    lay = irb_unit.current_layout()
    table = code_table(CODES[lay.build][0])
    m, lrow, start_lat = table.m, l_row(table.q, table.dc_max), START_LAT[table.q]
    span = first_span(table, lay.pipes)
    bench = Bench(dut, lay, random.Random(33))
    await reset(dut, bench)
    bench.table, bench.slot, bench.l_row = table, 1, lrow
    bench.slot_span = span
    bench.conv_at, bench.conv = None, None

    async def run(deadline_after, go_after):
        # Bulk job with its go at its start, then an urgent job whose go pulses go_after cycles after the
        # bulk job's I_1; the bulk deadline is deadline_after cycles after that I_1
        bench.issues, bench.plans, bench.dones, bench.plan_ctx = [], [], [], []
        bench.flushes, bench.launches, bench.stops = [], [], []
        go = None
        for ctx in (0, 1):
            bench.accepted = None
            requested = bench.cycle + 1
            deadline = 0
            if ctx == 0 and deadline_after is not None:
                deadline = (NOW_BASE + requested + lead + deadline_after) & 0xFFFFFFFF
            bench.start_req = dict(ctx=ctx, slot=bench.slot, table=table, max_iter=1, offset=0, deadline=deadline)
            if ctx == 0:
                bench.go = 0
            while bench.accepted is None:
                await bench.step()
            if ctx == 0:
                accepted = bench.accepted
        for _ in range(20000):
            bulk = [issue["cycle"] for issue in bench.issues if issue["ctx"] == 0]
            if go is None and bulk and bench.cycle + 1 == bulk[0] + go_after:
                go = bench.cycle + 1
                bench.go = 1
            await bench.step()
            if len(bench.dones) == 2:
                break
        else:
            raise AssertionError(f"{len(bench.dones)} done records within 20,000 cycles")
        for _ in range(4):
            await bench.step()
        return accepted, go

    # Reference run for the bulk job's lead from its start to I_1
    lead = 0
    accepted, _ = await run(None, 5)
    lead = next(issue["cycle"] for issue in bench.issues if issue["ctx"] == 0) - accepted

    cases = [
        ("every row dropped, cut on the span at once", span, 5, span),
        ("every row dropped, cut on the span later", span + start_lat + 40, 5, span),
        ("rows kept, cut on L_row", span, span - lrow - start_lat - 20, lrow),
    ]
    for label, deadline_after, go_after, bound in cases:
        accepted, go = await run(deadline_after, go_after)
        i1 = accepted + lead
        deadline = i1 + deadline_after
        f = go + 3
        where = f"{label}, urgent go in cycle {go}"
        assert bench.flushes == [f], f"{where}: flushes {bench.flushes}"
        bulk = [issue for issue in bench.issues if issue["ctx"] == 0]
        assert bulk and bulk[0]["cycle"] == i1, f"{where}: bulk I_1 not in cycle {i1}"
        kept = [issue for issue in bulk if issue["cycle"] + lrow <= f]
        assert all(issue["cycle"] <= go for issue in bulk), f"{where}: a bulk row issued after the go"
        assert len(kept) < len(bulk) and all(issue["iter"] == 1 for issue in bulk), f"{where}: rows {len(bulk)}"
        cut_at = max(f + 1, deadline - start_lat - bound)
        stops = [c for c, ctx in bench.stops if ctx == 0]
        assert stops == [cut_at], f"{where}: bulk stops {stops}, expected the cut in cycle {cut_at}"
        assert cut_at <= deadline, f"{where}: cut in cycle {cut_at}, after the deadline {deadline}"
        replans = [cycle for (cycle, *_), ctx in zip(bench.plans, bench.plan_ctx) if ctx == 0 and cycle > f]
        assert not replans or replans[0] > cut_at, f"{where}: bulk plan in cycle {replans[0]}, cut in {cut_at}"
        dones = {done["ctx"]: done for done in bench.dones}
        want = (1 if kept else 0, 0, 1, len(kept))
        seen = tuple(dones[0][key] for key in ("iter", "converged", "cut", "rows"))
        assert seen == want, f"{where}: bulk done record {dones[0]}, {len(kept)} rows kept"
        assert (dones[1]["iter"], dones[1]["cut"], dones[1]["rows"]) == (1, 0, m), f"{where}: urgent {dones[1]}"


@cocotb.test()
async def go_per_context(dut):
    # A go starts only its own context's job: an urgent job started first waits through a bulk job's
    # start, go and first iteration until its own go, and a bulk job started without its go stays idle
    # through an urgent job until its own go
    lay = irb_unit.current_layout()
    table = code_table(CODES[lay.build][0])
    m, lrow = table.m, l_row(table.q, table.dc_max)
    bench = Bench(dut, lay, random.Random(25))
    await reset(dut, bench)
    bench.table, bench.slot, bench.l_row = table, 2, lrow
    bench.slot_span = first_span(table, lay.pipes)
    bench.conv_at, bench.conv = None, None

    def clear():
        bench.issues, bench.plans, bench.dones, bench.plan_ctx = [], [], [], []
        bench.flushes, bench.launches, bench.stops = [], [], []

    def seen(ctx):
        return [c for c, launched in bench.launches if launched == ctx] + \
            [issue["cycle"] for issue in bench.issues if issue["ctx"] == ctx]

    async def start(ctx, iters, go):
        requested = bench.cycle + 1
        bench.accepted = None
        bench.start_req = dict(ctx=ctx, slot=bench.slot, table=table, max_iter=iters, offset=0, deadline=0)
        if go:
            bench.go = ctx
        while bench.accepted is None:
            await bench.step()
        assert bench.accepted == requested, f"context {ctx} start requested in cycle {requested}, " \
            f"accepted in {bench.accepted}"

    async def run_until(done, label):
        for _ in range(20000):
            if done():
                return
            await bench.step()
        raise AssertionError(f"{label}: not reached within 20,000 cycles")

    # Urgent job first, then the bulk job with its go
    clear()
    await start(1, 1, go=False)
    await start(0, 2, go=True)
    await run_until(lambda: len(seen(0)) > m, "bulk job's first iteration")
    assert not seen(1), f"urgent job launched or issued in cycles {seen(1)} without its go"
    go = bench.cycle + 1
    bench.go = 1
    await run_until(lambda: len(bench.dones) == 2, "both jobs done")
    where = f"urgent go in cycle {go} behind a bulk job"
    urgent = [issue["cycle"] for issue in bench.issues if issue["ctx"] == 1]
    urgent_launch = [c for c, ctx in bench.launches if ctx == 1]
    assert bench.flushes[:1] == [go + 3], f"{where}: flushes {bench.flushes}"
    assert urgent_launch[:1] == [go + 6], f"{where}: urgent launches {urgent_launch}"
    assert urgent[0] == go + 7 + START_LAT[table.q], f"{where}: urgent row in cycle {urgent[0]}"
    dones = {done["ctx"]: done for done in bench.dones}
    assert (dones[0]["iter"], dones[0]["cut"], dones[0]["rows"]) == (2, 0, 2 * m), f"{where}: bulk done {dones[0]}"
    assert (dones[1]["iter"], dones[1]["cut"], dones[1]["rows"]) == (1, 0, m), f"{where}: urgent done {dones[1]}"

    # Bulk job without its go, then an urgent job with its go
    for _ in range(4):
        await bench.step()
    clear()
    await start(0, 1, go=False)
    await start(1, 1, go=True)
    await run_until(lambda: bench.dones, "urgent job done")
    assert [done["ctx"] for done in bench.dones] == [1], f"done records {bench.dones}"
    for _ in range(200):
        await bench.step()
    assert not seen(0), f"bulk job launched or issued in cycles {seen(0)} without its go"
    bench.go = 0
    await run_until(lambda: len(bench.dones) == 2, "bulk job done")
    issues = [issue for issue in bench.issues if issue["ctx"] == 0]
    plans = [p for p, ctx in zip(bench.plans, bench.plan_ctx) if ctx == 0]
    check_issues(table, lay, 0, 1, 0, issues, plans, bench.dones[1], "bulk job after its own go")
