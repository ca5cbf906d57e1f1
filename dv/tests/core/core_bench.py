# Decoder core testbench: port drivers, code table server, jobs against the model
import dataclasses
import json
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

CORE_DIR = Path(__file__).resolve().parent
ROOT = CORE_DIR.parents[2]
RTL = ROOT / "rtl"
CODES = ROOT / "dv" / "codes"
CASES = ROOT / "dv" / "tests" / "cases"

for path in (str(CORE_DIR), str(ROOT / "dv" / "tests" / "unit"), str(ROOT / "dv" / "model")):
    if path not in sys.path:
        sys.path.insert(0, path)

import irb_unit  # noqa: E402
from irbmodel.chan import chan_list, chan_par  # noqa: E402
from irbmodel.codes import load_table  # noqa: E402
from irbmodel.decoder import decode  # noqa: E402
from irbmodel.encoder import encode  # noqa: E402
from irbmodel.jobs import launch_span  # noqa: E402
from irbmodel.params import COUNT_MAX, MBITS, T_ROW, l_row  # noqa: E402
from irbmodel.planner import plan  # noqa: E402
from irbmodel.ratematch import received_symbols  # noqa: E402

CHAN_PARS = COUNT_MAX + 1
OUT_W = 128
VT_MASK = 0xFFFF
NOW_BASE = 2**32 - 5000
TAB_LAT = 2
SLOTS = 4
SPAN_W = 16

# Core sources in elaboration order, until the build's file list names them all
CORE_FILES = [
    "irb_gf_mul.sv",
    "irb_ram*.sv",
    "models/*.sv",
    "irb_chan*.sv",
    "irb_ecn.sv",
    "irb_cnu*.sv",
    "irb_list*.sv",
    "irb_vnu_*.sv",
    "irb_planner.sv",
    "irb_sched.sv",
    "irb_dec*.sv",
    "irb_prep.sv",
    "irb_smp_store.sv",
    "irb_post_store.sv",
    "irb_pipe.sv",
    "irb_core.sv",
]


def core_sources(build):
    sources = irb_unit.read_filelist(build)
    for pattern in CORE_FILES:
        matches = sorted(RTL.glob(pattern))
        if not matches:
            raise FileNotFoundError(f"rtl/{pattern} matches no file")
        sources += [path.resolve() for path in matches if path.resolve() not in sources]
    return sources


def code_table(name):
    return load_table(CODES / f"{name}.json")


def frame_plan():
    return json.loads((CASES / "core_frames.json").read_text())


# Stimulus and expected results

@dataclass
class Job:
    label: str
    table: object
    samples: list
    max_iter: int
    info_count: int
    codeword: list = None
    slot: int = 0
    expected: object = None
    converge_position: int = None
    deadline: int = 0

    @property
    def kept_rows(self):
        if self.expected.converged:
            return (self.expected.iterations - 1) * self.table.m + self.converge_position + 1
        return self.expected.iterations * self.table.m


def make_job(table, label, seed, ebn0, max_iter, shortened=0, punctured=0, offset=None, slot=0):
    if offset is not None:
        table = dataclasses.replace(table, offset=offset)
    rng = np.random.default_rng(seed)
    info = [int(x) for x in rng.integers(0, table.q, table.k - shortened)]
    codeword = encode(table, info)
    samples = received_symbols(table, codeword, rng, ebn0_db=ebn0, S=shortened, Pn=punctured)
    job = Job(label, table, samples, max_iter, table.k - shortened, codeword, slot=slot)

    # The model's result and the position of the converging row
    positions = []

    def trace(iteration, position, run, **_):
        if run == table.m:
            positions.append(position)

    job.expected = decode(table, samples, max_iter, trace=trace)
    if job.expected.converged:
        job.converge_position = positions[0]
    return job


def describe(job):
    result = job.expected
    return (f"{job.label}: {job.table.name} max_iter {job.max_iter}, model iterations {result.iterations} "
            f"converged {int(result.converged)} weight {result.syndrome_weight}")


# Packing

def par_word(lay, table):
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


def chan_par_word(table):
    word = 0
    for k in range(1, CHAN_PARS):
        dmax_k, recip_k = chan_par(table.p, table.dmax, k)
        word |= irb_unit.pack_chan_par(dmax_k, recip_k) << (k * (irb_unit.DIST_W + irb_unit.RECIP_W))
    return word


def edge_word(lay, bank, addr, h, hinv):
    return (((bank << lay.addr_w | addr) << lay.sym_w | h) << lay.sym_w) | hinv


def row_word(lay, table, pos, rng):
    row = table.rows[pos]
    word = 0
    for lane in range(lay.dc_max):
        if lane < len(row.cols):
            bank, addr = table.columns[row.cols[lane]]
            edge = edge_word(lay, bank, addr, row.h[lane], row.hinv[lane])
        else:
            edge = rng.getrandbits(lay.edge_w)
        word |= edge << (lane * lay.edge_w)
    return (((row.row << lay.dc_w) | len(row.cols)) << (lay.dc_max * lay.edge_w)) | word


def cols_word(lay, table, pos, rng):
    cols = table.rows[pos].cols
    word = 0
    for lane in range(lay.dc_max):
        col = cols[lane] if lane < len(cols) else rng.getrandbits(lay.col_w)
        word |= col << (lane * lay.col_w)
    return word


def unpack_packet(beats, count, m):
    bits = 0
    for n, beat in enumerate(beats):
        bits |= beat << (n * OUT_W)
    return [(bits >> (j * m)) & ((1 << m) - 1) for j in range(count)], bits >> (count * m)


# Observed job

@dataclass
class Seen:
    start: int = None
    go: int = None
    ctx: int = 0
    issues: list = field(default_factory=list)
    plans: list = field(default_factory=list)
    wbs: list = field(default_factory=list)
    beats: list = field(default_factory=list)
    packet_ctx: int = None
    packet_cycle: int = None
    status: dict = None
    status_cycle: int = None


class Bench:
    """Drives every core port once per cycle: inputs at the falling edge, outputs read in ReadOnly."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.lay = irb_unit.current_layout()
        self.rng = random.Random(seed)
        self.cycle = -1
        self.tab_due = {}
        self.pass_pending = None
        self.pass_due = []
        self.smp_queue = []
        self.smp_offered = False
        self.init_queue = []
        self.start_queue = []
        self.started = []
        self.go_queue = []
        self.gone = []
        self.abort_queue = []
        self.aborted = []
        self.abort_port = None
        self.packets = []
        self.statuses = []
        self.issue_log = []
        self.issue_ctx = []
        self.plan_log = []
        self.plan_ctx = []
        self.wb_log = []
        self.flush_log = []
        self.out_hold = None
        self.out_ready_rate = 0.7
        self.stat_ready_rate = 0.5
        self.load_gap_rate = 0.1
        self.sched = None
        self.dec = None
        self.jobs_by_slot = {}
        self.slot_chan = 0
        self.slot_span = 0
        self.slot_loaded_for = None

    # Reset and hierarchy

    async def reset(self, cycles=6):
        from cocotb.clock import Clock
        from cocotb.triggers import FallingEdge

        dut = self.dut
        for name in ("i_start_valid", "i_start_ctx", "i_start_slot", "i_start_par", "i_start_max_iter",
                     "i_start_deadline", "i_start_info", "i_slot_chan", "i_slot_span", "i_go_valid", "i_go_ctx",
                     "i_smp_valid", "i_smp_ctx", "i_smp_bank", "i_smp_addr", "i_smp_data", "i_init_valid",
                     "i_init_ctx", "i_init_col", "i_init_sym", "i_tab_row", "i_tab_cols", "i_pass_ack",
                     "i_pass_rvalid", "i_pass_row", "i_pass_cols", "i_out_ready", "i_stat_ready"):
            getattr(dut, name).value = 0
        self.abort_port = getattr(dut, "i_abort_valid", None)
        if self.abort_port is not None:
            dut.i_abort_valid.value = 0
            dut.i_abort_ctx.value = 0
        dut.i_rst_n.value = 0
        Clock(dut.i_clk, 2, unit="ns").start()
        for n in range(cycles):
            await FallingEdge(dut.i_clk)
            dut.i_now.value = (NOW_BASE - cycles + n) & 0xFFFFFFFF
        dut.i_rst_n.value = 1
        self.sched = find_instance(dut, ("i_wb_valid", "o_iss_valid", "o_plan_valid"))

        # Every unit sees its flush in the same cycle, so irb_dec's input gives the flush cycle when the
        # core has no flush output of its own
        self.dec = dut if hasattr(dut, "o_flush") else find_instance(dut, ("i_flush", "i_init_dec"))
        self.flush_port = None
        if self.dec is not None:
            self.flush_port = self.dec.o_flush if self.dec is dut else self.dec.i_flush
        self.iss_ctx_port = getattr(dut, "o_iss_ctx", None)
        self.plan_ctx_port = getattr(dut, "o_plan_ctx", None)

    # One cycle

    async def step(self):
        from cocotb.triggers import FallingEdge, ReadOnly

        dut, lay, rng = self.dut, self.lay, self.rng
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        c = self.cycle
        dut.i_now.value = (NOW_BASE + c) & 0xFFFFFFFF

        # Scheduler's table port, fixed latency
        if c in self.tab_due:
            table, pos = self.tab_due.pop(c)
            dut.i_tab_row.value = row_word(lay, table, pos, rng)
            dut.i_tab_cols.value = cols_word(lay, table, pos, rng)
        else:
            dut.i_tab_row.value = rng.getrandbits(lay.row_rec_w)
            dut.i_tab_cols.value = rng.getrandbits(lay.dc_max * lay.col_w)

        # Syndrome pass table port, acknowledged and answered after random delays
        pass_req = irb_unit.bit(dut.o_pass_req)
        dut.i_pass_ack.value = int(pass_req and rng.random() < 0.6)
        if self.pass_due and self.pass_due[0][0] <= c:
            _, table, pos = self.pass_due.pop(0)
            dut.i_pass_rvalid.value = 1
            dut.i_pass_row.value = row_word(lay, table, pos, rng)
            dut.i_pass_cols.value = cols_word(lay, table, pos, rng)
        else:
            dut.i_pass_rvalid.value = 0
            dut.i_pass_row.value = rng.getrandbits(lay.row_rec_w)
            dut.i_pass_cols.value = rng.getrandbits(lay.dc_max * lay.col_w)

        # Sample and hard decision loads
        # A sample offered stays offered until it is taken, as valid/ready requires
        offer = self.smp_offered or rng.random() >= self.load_gap_rate
        smp = self.smp_queue[0] if self.smp_queue and offer else None
        self.smp_offered = smp is not None
        dut.i_smp_valid.value = int(smp is not None)
        if smp is not None:
            dut.i_smp_ctx.value, dut.i_smp_bank.value, dut.i_smp_addr.value, dut.i_smp_data.value = smp
        init_ready = dut.o_init_ready.value.to_unsigned()
        init = self.init_queue[0] if self.init_queue else None
        if init is not None and not ((init_ready >> init[0]) & 1 and rng.random() >= self.load_gap_rate):
            init = None
        dut.i_init_valid.value = int(init is not None)
        if init is not None:
            dut.i_init_ctx.value, dut.i_init_col.value, dut.i_init_sym.value = init

        # Job start
        start = self.start_queue[0] if self.start_queue else None
        dut.i_start_valid.value = int(start is not None)
        if start is not None:
            job, ctx = start
            if job is not self.slot_loaded_for:
                self.load_slot(job.slot, job.table)
                self.slot_loaded_for = job
            dut.i_start_ctx.value = ctx
            dut.i_start_slot.value = job.slot
            dut.i_start_par.value = par_word(lay, job.table)
            dut.i_start_max_iter.value = job.max_iter
            dut.i_start_deadline.value = job.deadline
            dut.i_start_info.value = job.info_count
        dut.i_slot_chan.value = self.slot_chan

        # Go, a pulse once the job is started and loaded
        go = self.go_queue.pop(0) if self.go_queue else None
        dut.i_go_valid.value = int(go is not None)
        if go is not None:
            dut.i_go_ctx.value = go[1]
            self.gone.append((c, go[0], go[1]))

        # Abort, a pulse for a started job before its go
        abort = self.abort_queue.pop(0) if self.abort_queue else None
        if self.abort_port is not None:
            dut.i_abort_valid.value = int(abort is not None)
            if abort is not None:
                dut.i_abort_ctx.value = abort[1]
                self.aborted.append((c, abort[0], abort[1]))

        # Output and status back-pressure
        out_ready = int(rng.random() < self.out_ready_rate)
        stat_ready = int(rng.random() < self.stat_ready_rate)
        dut.i_out_ready.value = out_ready
        dut.i_stat_ready.value = stat_ready

        await ReadOnly()

        if smp is not None and irb_unit.bit(dut.o_smp_ready):
            self.smp_queue.pop(0)
            self.smp_offered = False
        if init is not None and (dut.o_init_ready.value.to_unsigned() >> init[0]) & 1:
            self.init_queue.pop(0)
        if start is not None and (dut.o_start_ready.value.to_unsigned() >> start[1]) & 1:
            self.start_queue.pop(0)
            self.started.append((c, start[0], start[1]))
            self.jobs_by_slot[start[0].slot] = start[0]

        if irb_unit.bit(dut.o_tab_req):
            self.tab_due[c + TAB_LAT] = (self.job_of_slot(dut.o_tab_slot, "o_tab_slot"),
                                         dut.o_tab_pos.value.to_unsigned())
        if pass_req and irb_unit.bit(dut.o_pass_req) and irb_unit.bit(dut.i_pass_ack):
            table = self.job_of_slot(dut.o_pass_slot, "o_pass_slot")
            ready_at = max([c + rng.randint(1, 4)] + [due + 1 for due, _, _ in self.pass_due[-1:]])
            self.pass_due.append((ready_at, table, dut.o_pass_pos.value.to_unsigned()))

        if irb_unit.bit(dut.o_iss_valid):
            self.issue_log.append((c, dut.o_iss_pipe.value.to_unsigned(), dut.o_iss_pos.value.to_unsigned(),
                                   dut.o_iss_iter.value.to_unsigned()))
            self.issue_ctx.append(None if self.iss_ctx_port is None else self.iss_ctx_port.value.to_unsigned())
        if irb_unit.bit(dut.o_plan_valid):
            self.plan_log.append((c, dut.o_plan_iter.value.to_unsigned(), dut.o_plan_start.value.to_unsigned(),
                                  dut.o_plan_last_wb.value.to_unsigned()))
            self.plan_ctx.append(None if self.plan_ctx_port is None else self.plan_ctx_port.value.to_unsigned())
        if self.sched is not None:
            wb = self.sched.i_wb_valid.value.to_unsigned()
            for pipe in range(lay.pipes):
                if (wb >> pipe) & 1:
                    self.wb_log.append((c, pipe))
        if self.flush_port is not None and irb_unit.bit(self.flush_port):
            self.flush_log.append(c)

        self.sample_output(c, out_ready)
        if irb_unit.bit(dut.o_stat_valid) and stat_ready:
            self.statuses.append((c, dict(
                ctx=dut.o_stat_ctx.value.to_unsigned(),
                converged=irb_unit.bit(dut.o_stat_converged),
                iter=dut.o_stat_iter.value.to_unsigned(),
                deadline_cut=irb_unit.bit(dut.o_stat_deadline_cut),
                weight=dut.o_stat_weight.value.to_unsigned(),
                rows=dut.o_stat_rows.value.to_unsigned(),
                start_ts=dut.o_stat_start_ts.value.to_unsigned(),
                stop_ts=dut.o_stat_stop_ts.value.to_unsigned(),
            )))

    def load_slot(self, slot, table):
        """The slot's channel constants and first-iteration span, as irb_code gives them after a table load.

        The scheduler checks a new job's deadline on the span in its start cycle, so the slot is loaded when
        the start is first offered, and both stay until the slot is loaded again.
        """
        assert 0 <= slot < SLOTS, f"slot {slot}"
        width = CHAN_PARS * (irb_unit.DIST_W + irb_unit.RECIP_W)
        shift = slot * width
        self.slot_chan &= ~(((1 << width) - 1) << shift)
        self.slot_chan |= chan_par_word(table) << shift

        span = launch_span(table, self.lay.pipes)
        assert 0 < span < (1 << SPAN_W), f"{table.name}: span {span} does not fit i_slot_span"
        shift = slot * SPAN_W
        self.slot_span &= ~(((1 << SPAN_W) - 1) << shift)
        self.slot_span |= span << shift
        self.dut.i_slot_span.value = self.slot_span

    def job_of_slot(self, handle, name):
        slot = handle.value.to_unsigned()
        if slot not in self.jobs_by_slot:
            raise AssertionError(f"cycle {self.cycle}: {name} names slot {slot}, which no started job uses")
        return self.jobs_by_slot[slot].table

    def sample_output(self, c, out_ready):
        dut = self.dut
        if not irb_unit.bit(dut.o_out_valid):
            assert self.out_hold is None, f"cycle {c}: o_out_valid dropped before the beat was taken"
            return
        beat = (dut.o_out_data.value.to_unsigned(), irb_unit.bit(dut.o_out_last), dut.o_out_ctx.value.to_unsigned())
        if self.out_hold is not None:
            assert beat == self.out_hold, f"cycle {c}: output beat changed while i_out_ready was low"
        if not out_ready:
            self.out_hold = beat
            return
        self.out_hold = None
        data, last, ctx = beat
        if not self.packets or self.packets[-1]["done"]:
            self.packets.append(dict(ctx=ctx, beats=[], done=False))
        packet = self.packets[-1]
        assert packet["ctx"] == ctx, f"cycle {c}: output context changed inside a packet"
        packet["beats"].append(data)
        packet["done"] = bool(last)
        packet["cycle"] = c

    async def run_until(self, done, limit, what):
        for _ in range(limit):
            if done():
                return
            await self.step()
        raise AssertionError(f"{what}: not done within {limit} cycles (cycle {self.cycle}). {self.progress()}")

    def progress(self):
        last = self.issue_log[-1] if self.issue_log else None
        beats = sum(len(p["beats"]) for p in self.packets)
        return (f"So far: {len(self.started)} jobs started, {len(self.smp_queue)} sample and {len(self.init_queue)} "
                f"decision writes waiting, {len(self.start_queue)} starts waiting, {len(self.plan_log)} plans, "
                f"{len(self.issue_log)} issues (last (cycle, pipe, pos, iter) {last}), {len(self.wb_log)} "
                f"write-backs, {beats} output beats, {len(self.statuses)} status records")

    # Jobs

    def load(self, job, ctx):
        """Queues the job's samples and hard decisions for every column, in a random order."""
        table = job.table
        writes = []
        for col in range(table.n):
            sums, count, shortened = job.samples[col]
            sums = list(sums) + [0] * (irb_unit.MBITS_MAX - len(sums))
            _, hd = chan_list(job.samples[col][0], count, shortened, table.q, table.p, table.dmax)
            bank, addr = table.columns[col]
            writes.append(((ctx, bank, addr, irb_unit.pack_samples(sums, count, shortened)), (ctx, col, hd)))
        self.rng.shuffle(writes)
        self.smp_queue += [smp for smp, _ in writes]
        self.init_queue += [init for _, init in writes]

    def loaded(self):
        return not self.smp_queue and not self.init_queue

    def start(self, job, ctx):
        self.start_queue.append((job, ctx))

    def go(self, job, ctx):
        self.go_queue.append((job, ctx))

    def abort(self, job, ctx):
        if self.abort_port is None:
            raise AssertionError(f"{job.label}: irb_core has no i_abort_valid port")
        self.abort_queue.append((job, ctx))

    def is_started(self, job):
        return any(started is job for _, started, _ in self.started)

    def limit_for(self, job):
        table = job.table
        return 4 * (table.n + table.m) + (job.max_iter + 2) * (
            -(-table.m // self.lay.pipes) * T_ROW[table.q] * 3 + l_row(table.q, table.dc_max)) + 2000

    def mark(self):
        return dict(issues=len(self.issue_log), plans=len(self.plan_log), wbs=len(self.wb_log),
                    flushes=len(self.flush_log), statuses=len(self.statuses), packets=len(self.packets),
                    started=len(self.started))

    async def run_job(self, job, ctx=0, start_first=False):
        """Loads, starts and finishes one job alone, returning what the ports showed.

        With start_first the job is started at dispatch and its samples follow, as for a streamed job.
        """
        mark = self.mark()
        if start_first:
            self.start(job, ctx)
            await self.run_until(lambda: self.is_started(job), 2000, f"{job.label} start")
        self.load(job, ctx)
        await self.run_until(self.loaded, 8 * job.table.n + 200, f"{job.label} load")
        if not start_first:
            self.start(job, ctx)
            await self.run_until(lambda: self.is_started(job), 2000, f"{job.label} start")
        self.go(job, ctx)
        await self.run_until(lambda: len(self.statuses) > mark["statuses"], self.limit_for(job),
                             f"{job.label} decode")
        for _ in range(8):
            await self.step()
        return self.collect(mark)[0]

    def collect(self, mark):
        """Splits everything seen since the mark among the jobs started since, by their start cycles."""
        started = self.started[mark["started"]:]
        statuses = self.statuses[mark["statuses"]:]
        packets = [p for p in self.packets[mark["packets"]:] if p["done"]]
        labels = ", ".join(job.label for _, job, _ in started)
        assert len(statuses) == len(started), f"{labels}: {len(statuses)} status records for {len(started)} jobs"
        assert len(packets) == len(started), f"{labels}: {len(packets)} output packets for {len(started)} jobs"

        seen = []
        bounds = [c for c, _, _ in started[1:]] + [self.cycle + 1]
        for n, (start, job, ctx) in enumerate(started):
            end = bounds[n]
            own = Seen(start=start, ctx=ctx)
            own.go = [c for c, gone, _ in self.gone if gone is job][0]
            own.issues = [x for x in self.issue_log[mark["issues"]:] if start <= x[0] < end]
            own.plans = [x for x in self.plan_log[mark["plans"]:] if start <= x[0] < end]
            own.wbs = [x for x in self.wb_log[mark["wbs"]:] if start <= x[0] < end]
            own.status_cycle, own.status = statuses[n]
            own.beats = packets[n]["beats"]
            own.packet_ctx = packets[n]["ctx"]
            own.packet_cycle = packets[n]["cycle"]
            seen.append(own)
        return seen


def find_instance(dut, ports, depth=2):
    """The first instance below dut that has every named port, or None."""
    level = [dut]
    for _ in range(depth):
        below = []
        for handle in level:
            for child in handle:
                if not hasattr(child, "_sub_handles") or child is handle:
                    continue
                try:
                    if all(hasattr(child, port) for port in ports):
                        return child
                except Exception:
                    pass
                below.append(child)
        level = below
    return None


# Checks

def check_result(job, seen, ctx=0):
    """Compares status and packed decisions with the model, reporting every difference at once."""
    table, result = job.table, job.expected
    m = MBITS[table.q]
    problems = []

    status = seen.status
    expected_status = dict(ctx=ctx, converged=int(result.converged), iter=result.iterations, deadline_cut=0,
                           weight=result.syndrome_weight, rows=job.kept_rows)
    mismatched = {key: (status[key], value) for key, value in expected_status.items() if status[key] != value}
    if mismatched:
        problems.append(f"status (seen, model) differs in {mismatched}")

    beats = -(-job.info_count * m // OUT_W)
    if seen.packet_ctx != ctx:
        problems.append(f"packet on context {seen.packet_ctx}")
    if len(seen.beats) != beats:
        problems.append(f"{len(seen.beats)} output beats, expected {beats}")
    symbols, padding = unpack_packet(seen.beats, job.info_count, m)
    wrong = [j for j in range(job.info_count) if symbols[j] != result.decisions[j]]
    if wrong:
        problems.append(f"{len(wrong)} information symbols differ from the model, first at column {wrong[0]} "
                        f"(seen {symbols[wrong[0]]}, model {result.decisions[wrong[0]]})")
    if padding:
        problems.append("unused bits of the last beat are not zero")
    if seen.status_cycle <= seen.packet_cycle:
        problems.append("status taken before the packet's last beat")
    assert not problems, f"{describe(job)}: " + "; ".join(problems)


def check_issues(job, seen, pipes):
    """Issue order, pipeline binding and cycles against the planner; returns the plan and the issue cycles."""
    table = job.table
    where = describe(job)
    m = table.m
    lrow = l_row(table.q, table.dc_max)
    assert seen.issues, f"{where}: no row issued"
    iterations = max(it for _, _, _, it in seen.issues)
    expected = plan(table, pipes, 0, iterations, lrow, T_ROW[table.q])
    origin = seen.issues[0][0]

    for n, (cycle, pipe, pos, it) in enumerate(seen.issues):
        t, i = divmod(n, m)
        label = f"{where}: issue {n} (cycle {cycle})"
        assert (it, pos) == (t + 1, i), f"{label}: iteration {it} position {pos}, expected {t + 1} and {i}"
        assert pipe == i % pipes, f"{label}: pipeline {pipe}, expected {i % pipes}"
        planned = expected.issue[t][i] - expected.issue[0][0]
        assert cycle - origin == planned, f"{label}: issued at I_1 + {cycle - origin}, planner says I_1 + {planned}"

    # Every kept row issued, and at most the rest of the converging iteration after it
    kept = job.kept_rows
    if job.expected.converged:
        assert kept <= len(seen.issues) <= kept + m, f"{where}: {len(seen.issues)} rows issued, {kept} kept"
    else:
        assert len(seen.issues) == kept, f"{where}: {len(seen.issues)} rows issued, expected {kept}"

    # Plans reported ahead of each iteration that ran
    reported = {it: (cycle, start, last) for cycle, it, start, last in seen.plans}
    for t in range(iterations):
        assert t + 1 in reported, f"{where}: no plan reported for iteration {t + 1}"
        cycle, start, last = reported[t + 1]
        planned = ((expected.first_issue[t] - expected.first_issue[0]) & VT_MASK,
                   (expected.last_wb[t] - expected.first_issue[0]) & VT_MASK)
        assert (start, last) == planned, f"{where}: iteration {t + 1} plan (I, W) = {(start, last)}, planner {planned}"
        # A new job may launch on the bound M L_row before its first plan, which then comes before the
        # iteration's last row
        due = seen.issues[m - 1][0] if t == 0 and len(seen.issues) >= m else seen.issues[t * m][0]
        assert cycle < due, f"{where}: plan of iteration {t + 1} reported at cycle {cycle}, due before {due}"
    return expected


# A converging write-back in w flushes in w + 4 when a row behind it writes back after w + 2, because
# irb_dec reports it in w + 1 and irb_sched registers the report
FLUSH_AFTER_CONVERGE = 4


def kept_by_flush(job, issues):
    """The issued rows that the convergence flush leaves to write back, for a job decoded alone."""
    lrow = l_row(job.table.q, job.table.dc_max)
    kept = job.kept_rows
    if not job.expected.converged or len(issues) <= kept:
        return issues
    converging = issues[kept - 1][0] + lrow
    if all(row[0] + lrow <= converging + FLUSH_AFTER_CONVERGE - 2 for row in issues[kept:]):
        return issues
    return [row for row in issues if row[0] + lrow <= converging + FLUSH_AFTER_CONVERGE]


def row_timing(job, seen, pipes):
    """Issue to write-back distances and the smallest issue spacing per pipeline."""
    kept = kept_by_flush(job, seen.issues)
    issued = {pipe: [c for c, p, _, _ in kept if p == pipe] for pipe in range(pipes)}
    written = {pipe: [c for c, p in seen.wbs if p == pipe] for pipe in range(pipes)}
    latencies, spacings = set(), set()
    for pipe in range(pipes):
        assert len(written[pipe]) == len(issued[pipe]), (
            f"{describe(job)}: pipeline {pipe} wrote back {len(written[pipe])} rows, {len(issued[pipe])} were "
            "issued and not dropped by the convergence flush")
        latencies |= {wb - issue for issue, wb in zip(issued[pipe], written[pipe])}
        every = [c for c, p, _, _ in seen.issues if p == pipe]
        spacings |= {later - now for now, later in zip(every, every[1:])}
    return latencies, min(spacings)
