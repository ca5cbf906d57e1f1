# irb_top testbench: software driver, port monitor, jobs and runner
import json
import os
import random
import re
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

TOP_DIR = Path(__file__).resolve().parent
ROOT = TOP_DIR.parents[2]
MODEL = ROOT / "dv" / "model"
CODES = ROOT / "dv" / "codes"
CASES = ROOT / "dv" / "tests" / "cases"

for path in (str(TOP_DIR), str(MODEL)):
    if path not in sys.path:
        sys.path.insert(0, path)

import cocotb  # noqa: E402
import numpy as np  # noqa: E402

import irb_image  # noqa: E402
import irb_regs as regs  # noqa: E402
from irbmodel import harq as harq_model  # noqa: E402
from irbmodel import jobs as job_model  # noqa: E402
from irbmodel.codes import BUILDS as CODE_BUILDS, load_table  # noqa: E402
from irbmodel.encoder import encode  # noqa: E402
from irbmodel.params import MBITS  # noqa: E402
from irbmodel.ratematch import awgn_samples, pack_bits, rate_match  # noqa: E402

# The model takes its DEADLINE_PASSED codes from the specification, and the register header must agree
assert (regs.const("ERROR_DEADLINE_PASSED"), regs.const("PASSED_WAITING"), regs.const("PASSED_LOADED")) == (
    job_model.DEADLINE_PASSED, job_model.DEADLINE_PASSED_WAITING, job_model.DEADLINE_PASSED_LOADED), \
    "sw/irb_regs.h and the model disagree on DEADLINE_PASSED"

BUILDS = ("small", "large")
CLOCK_NS = 2
BEAT = 16
MEM_SIZE = 1 << 24
BULK_BASE = 0x0001_0000
URG_BASE = 0x0001_8000
CPL_BASE = 0x0002_0000
HEAP_BASE = 0x0010_0000
GUARD = 48

# The requirements' urgent start and output latency
URGENT_LIMIT = 64

# The specification does not fix the cycle in which a fetched descriptor is held in its ring after its last
# read beat, so a job whose deadline had passed at its fetch may end this many cycles after that beat
FETCH_MARGIN = 8

# Codes each build takes, by the build's limits
BUILD_CODES = {"small": ["c64_142_small"], "large": ["c64_142_large", "c64_378_large", "c256_106_large"]}

ARID_NAMES = {0: "descriptor", 1: "table", 2: "samples", 3: "encoder", 4: "urgent"}

# Modulations of the interface specification (Descriptors, Samples): MOD value, bits per dimension b and
# level unit A_b
BPSK, QAM16, QAM64, MOD_RESERVED = 0, 1, 2, 3
MOD_NAMES = {BPSK: "BPSK", QAM16: "16-QAM", QAM64: "64-QAM", MOD_RESERVED: "MOD 3"}
MOD_BITS = {BPSK: 1, QAM16: 2, QAM64: 3}
MOD_AMP = {BPSK: 32, QAM16: 24, QAM64: 12}
MOD_SHIFT = 16
MOD_MASK = 0x3 << MOD_SHIFT
FIELD_MOD = job_model.FIELD_MOD
FIELD_MOD_STATE = job_model.FIELD_MOD_STATE

# The register header gains the field with the feature, and must then agree with the specification
if "DESC_MOD_MASK" in regs.DEFS:
    assert (regs.const("DESC_MOD_SHIFT"), regs.const("DESC_MOD_MASK")) == (MOD_SHIFT, MOD_MASK), \
        "sw/irb_regs.h places MOD elsewhere than word 2 [17:16]"


def cases(name):
    return json.loads((CASES / name).read_text())


def code_table(name):
    return load_table(CODES / f"{name}.json")


def align_down(addr):
    return addr & ~(BEAT - 1)


def ts_later(a, b):
    return 0 < (a - b) % 2**32 < 2**31


def ts_diff(a, b):
    return (a - b) % 2**32


def ts_offset(a, b):
    """a - b as a signed cycle count."""
    diff = ts_diff(a, b)
    return diff - 2**32 if diff >= 2**31 else diff


# Packing

def pack_symbols(symbols, m):
    bits = []
    for sym in symbols:
        bits.extend((sym >> i) & 1 for i in range(m))
    return pack_bits(bits)


def unpack_symbols(data, count, m):
    value = int.from_bytes(data, "little")
    return [(value >> (j * m)) & ((1 << m) - 1) for j in range(count)]


def signed_bytes(samples):
    return bytes(s & 0xFF for s in samples)


# Completion records

@dataclass
class Record:
    words: list

    def __post_init__(self):
        w = self.words
        self.type = regs.get("CPL_TYPE", w[0])
        self.slot = regs.get("CPL_SLOT", w[0])
        self.queue = regs.get("CPL_QUEUE", w[0])
        self.tag = regs.get("CPL_TAG", w[0])
        self.index = regs.get("CPL_INDEX", w[0])
        self.converged = regs.get("CPL_CONVERGED", w[1])
        self.cut = regs.get("CPL_DEADLINE_CUT", w[1])
        self.iterations = regs.get("CPL_ITERATIONS", w[1])
        self.error = regs.get("CPL_ERROR", w[1])
        self.detail = regs.get("CPL_DETAIL", w[1])
        self.rows = regs.get("CPL_ROWS", w[2])
        self.weight = regs.get("CPL_SYND_WEIGHT", w[2])
        self.start, self.stop, self.end = w[3], w[4], w[5]
        self.seq = regs.get("CPL_SEQ", w[6])

    def __str__(self):
        name = regs.ERROR_NAMES.get(self.error, hex(self.error))
        return (f"type {self.type} slot {self.slot} tag {self.tag} index {self.index} seq {self.seq} "
                f"error {name}/{self.detail} iter {self.iterations} conv {self.converged} cut {self.cut} "
                f"rows {self.rows} weight {self.weight} ts {self.start}/{self.stop}/{self.end}")

    def unused_bits(self):
        w = self.words
        used0 = sum(regs.const(f"CPL_{f}_MASK") for f in ("TYPE", "SLOT", "QUEUE", "TAG", "INDEX"))
        used1 = sum(regs.const(f"CPL_{f}_MASK") for f in ("CONVERGED", "DEADLINE_CUT", "ITERATIONS", "ERROR",
                                                          "DETAIL"))
        return (w[0] & ~used0 & 0xFFFFFFFF, w[1] & ~used1 & 0xFFFFFFFF, w[6] & ~0xFFFF, w[7])


# Jobs

@dataclass
class Job:
    kind: str
    label: str
    slot: int
    tag: int
    words: list
    expect_error: tuple = (0, 0)
    table: object = None
    checks: list = field(default_factory=list)
    dst: tuple = None
    out_bytes: bytes = None
    to_stream: bool = False
    model: object = None
    rows: int = None
    index: int = None
    seq: int = None
    record: Record = None
    frame: object = None
    last_out_cycle: int = None
    first_out_cycle: int = None
    queue: str = "bulk"
    packet: bytes = None
    in_packet: object = None
    harq: tuple = None
    deadline: int = 0
    mod: int = BPSK

    def __str__(self):
        return self.label


def descriptor(kind, slot, tag, **fields):
    types = {"decode": regs.const("JOB_DECODE"), "encode": regs.const("JOB_ENCODE"),
             "load": regs.const("JOB_LOAD")}
    words = [0] * regs.const("DESC_WORDS")
    words[0] = (regs.prep("DESC_TYPE", fields.pop("type", types.get(kind, 0)))
                | regs.prep("DESC_SLOT", slot) | regs.prep("DESC_TAG", tag)
                | regs.prep("DESC_DST_STREAM", fields.pop("dst_stream", 0))
                | regs.prep("DESC_SRC_STREAM", fields.pop("src_stream", 0))
                | regs.prep("DESC_MAX_ITER", fields.pop("max_iter", 0))
                | regs.prep("DESC_HARQ_EN", fields.pop("harq_en", 0))
                | regs.prep("DESC_HARQ_COMBINE", fields.pop("harq_combine", 0))
                | regs.prep("DESC_HARQ_PROC", fields.pop("harq_proc", 0))
                | regs.prep("DESC_RV", fields.pop("rv", 0)))
    words[1] = regs.prep("DESC_S", fields.pop("S", 0)) | regs.prep("DESC_PN", fields.pop("Pn", 0))
    words[2] = regs.prep("DESC_E", fields.pop("E", 0)) | mod_field(fields.pop("mod", BPSK))
    words[3] = fields.pop("deadline", 0)
    words[4] = fields.pop("src", 0)
    words[5] = fields.pop("src_len", 0)
    words[6] = fields.pop("dst", 0)
    assert not fields, f"unknown descriptor fields {sorted(fields)}"
    return words


def mod_field(mod):
    assert 0 <= mod <= 3
    return mod << MOD_SHIFT


def modulations(q):
    """The modulations a field takes: GF(256) has no 64-QAM."""
    return (BPSK, QAM16, QAM64) if q == 64 else (BPSK, QAM16)


def mod_valid(q, mod):
    return mod in modulations(q)


def dims(q, mod):
    """Samples per symbol, D = m / b."""
    return MBITS[q] // MOD_BITS[mod]


def gray_level(label, b):
    """The level L whose Gray label L XOR (L >> 1) is `label`."""
    return next(level for level in range(1 << b) if level ^ (level >> 1) == label)


def spec_levels(bits, q, mod):
    """Noiseless transmitted samples of rate-matched bits, as the interface specification (Samples) maps
    them, kept apart from the model's modulator so that each checks the other."""
    b, m, amp = MOD_BITS[mod], MBITS[q], MOD_AMP[mod]
    samples = []
    for t in range(len(bits) // m):
        for d in range(m // b):
            label = sum(bits[t * m + d * b + j] << j for j in range(b))
            samples.append((2 * gray_level(label, b) - (1 << b) + 1) * amp)
    return samples


def modulate(table, bits, mod, rng, ebn0, S, E):
    """E D signed samples of the rate-matched bits over AWGN from the model's modulator, whose noiseless
    levels must be the specification's; ebn0 None sends them noiseless."""
    from irbmodel import ratematch

    symbols = ratematch.symbols_of_bits(bits, table.q)
    levels = spec_levels(bits, table.q, mod)
    assert ratematch.modulate(symbols, table.q, mod) == levels, \
        f"the model's {MOD_NAMES[mod]} levels differ from the specification's"
    if ebn0 is None:
        return levels
    return ratematch.noisy_samples(symbols, table.q, mod, rng, ratematch.dim_snr_db(table, S, E, ebn0, mod))


def frame_samples(table, rng, ebn0, S, Pn, rv, E, info=None, mod=BPSK):
    """Information symbols, codeword and the E m signed samples of one AWGN frame."""
    if info is None:
        info = [int(x) for x in rng.integers(0, table.q, table.k - S)]
    codeword = encode(table, list(info) + [0] * S)
    bits = rate_match(table, codeword, S, Pn, rv, E)
    if mod != BPSK:
        return info, codeword, modulate(table, bits, mod, rng, ebn0, S, E)
    if ebn0 is None:
        return info, codeword, spec_levels(bits, table.q, BPSK)
    esn0 = ebn0 + 10.0 * np.log10((table.k - S) / E)
    return info, codeword, awgn_samples(bits, rng, esn0)


def mod_args(mod):
    """The model's modulation argument, left out for BPSK so that BPSK calls stay as they were."""
    return {} if mod == BPSK else {"mod": mod}


def model_decode(table, samples, S, Pn, rv, E, max_iter, stored=None, mod=BPSK, row_limit=None):
    """The model's result and its ROWS field."""
    result = job_model.decode_job(table, samples, S, Pn, rv, E, max_iter, stored=stored, row_limit=row_limit,
                                  **mod_args(mod))
    return result, result.rows


def process_image(table, sums, counts, mod=BPSK):
    """A HARQ process in memory, in the record layout of its modulation."""
    return job_model.harq_image(table, sums, counts, **mod_args(mod))


def process_from_image(table, image, mod=BPSK):
    """The (sums, counts) that a job of modulation `mod` reads from a process image."""
    sums, counts = harq_model.unpack_process(table.q, harq_model.process_words(table.q, image), **mod_args(mod))
    return [list(map(int, s)) for s in sums], [int(c) for c in counts]


# Port monitor

@dataclass
class InputPacket:
    tid: int
    beats: int
    first: int
    offered: int
    last: int


RESET_LOW = ("s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid",
             "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready",
             "s_axis_tready", "m_axis_tvalid", "o_irq")


class Monitor:
    """Samples every port at the falling edge; cycle 0 is the first cycle with i_rst_n high."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.cycle = -1
        self.errors = []
        self.h = {name: getattr(dut, name) for name in RESET_LOW + (
            "i_rst_n", "m_axi_rvalid", "m_axi_rlast", "m_axi_bvalid", "m_axi_wready", "m_axi_awready",
            "m_axi_arready", "m_axi_wlast", "m_axis_tready", "m_axis_tlast", "s_axis_tvalid", "s_axis_tlast")}
        self.reset_state()

    def reset_state(self):
        self.outstanding = {}
        self.read_bursts = {}
        self.r_log = []
        self.peak = 0
        self.peak_bulk = 0
        self.aw_fifo = deque()
        self.w_fifo = deque()
        self.b_pending = deque()
        self.w_beats = []
        self.b_cycles = []
        self.tlast_cycles = []
        self.out_packets = []
        self.out_first = None
        self.in_packets = []
        self.in_beats = 0
        self.in_first = None
        self.in_offered = None
        self.ar_log = []
        self.aw_log = []
        self.tready_seen = 0
        self.write_bursts = 0

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(f"cycle {self.cycle}: {text}")
        self.dut._log.error("monitor, cycle %d: %s", self.cycle, text)

    def bit(self, name):
        return int(self.h[name].value)

    async def run(self):
        from cocotb.triggers import FallingEdge, ReadOnly

        while True:
            await FallingEdge(self.dut.i_clk)
            await ReadOnly()
            if not self.bit("i_rst_n"):
                if self.cycle != -1:
                    self.beats_at_reset = self.in_beats
                    self.reset_state()
                self.cycle = -1
                high = [name for name in RESET_LOW if self.bit(name)]
                if high:
                    self.error(f"{', '.join(high)} high during reset")
                continue
            self.cycle += 1
            self.sample()

    def sample(self):
        dut = self.dut
        if self.bit("s_axis_tready"):
            self.tready_seen += 1
            # A packet in progress runs to TLAST even after its job has ended
            if not self.bench.stream_jobs_open and self.in_first is None:
                self.error("s_axis_tready high with no stream job queued")
        self.sample_input()

        # Reads
        if self.bit("m_axi_arvalid") and self.bit("m_axi_arready"):
            self.check_ar(int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value),
                          int(dut.m_axi_arsize.value), int(dut.m_axi_arburst.value), int(dut.m_axi_arlock.value),
                          int(dut.m_axi_arcache.value), int(dut.m_axi_arprot.value))
        if self.bit("m_axi_rvalid") and self.bit("m_axi_rready") and self.bit("m_axi_rlast"):
            rid = int(dut.m_axi_rid.value)
            if self.outstanding.get(rid, 0) == 0:
                self.error(f"read response for ID {rid} with nothing outstanding")
            else:
                self.outstanding[rid] -= 1
                addr, beats = self.read_bursts[rid].popleft()
                self.r_log.append((self.cycle, rid, addr, beats))

        # Writes
        if self.bit("m_axi_awvalid") and self.bit("m_axi_awready"):
            self.check_aw(int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value),
                          int(dut.m_axi_awsize.value), int(dut.m_axi_awburst.value), int(dut.m_axi_awlock.value),
                          int(dut.m_axi_awcache.value), int(dut.m_axi_awprot.value))
        if self.bit("m_axi_wvalid") and self.bit("m_axi_wready"):
            self.w_fifo.append((self.cycle, int(dut.m_axi_wstrb.value), self.bit("m_axi_wlast")))
        self.match_writes()
        if self.bit("m_axi_bvalid") and self.bit("m_axi_bready"):
            if not self.b_pending:
                self.error("B response with no write burst complete")
            else:
                addr, beats = self.b_pending.popleft()
                self.b_cycles.append((self.cycle, addr, beats, int(dut.m_axi_bresp.value)))

        # Output stream
        if self.bit("m_axis_tvalid") and self.bit("m_axis_tready"):
            if self.out_first is None:
                self.out_first = self.cycle
            if self.bit("m_axis_tlast"):
                self.tlast_cycles.append(self.cycle)
                self.out_packets.append((self.out_first, self.cycle, int(dut.m_axis_tid.value)))
                self.out_first = None

    def sample_input(self):
        """Logs every input packet: first beat accepted, last beat first offered and accepted."""
        if not self.bit("s_axis_tvalid"):
            return
        if self.bit("s_axis_tlast") and self.in_offered is None:
            self.in_offered = self.cycle
        if not self.bit("s_axis_tready"):
            return
        self.in_beats += 1
        if self.in_first is None:
            self.in_first = self.cycle
        if self.bit("s_axis_tlast"):
            packet = InputPacket(int(self.dut.s_axis_tid.value), self.in_beats, self.in_first, self.in_offered,
                                 self.cycle)
            self.in_packets.append(packet)
            self.bench.packet_done(packet)
            self.in_beats = 0
            self.in_first = self.in_offered = None

    def check_ar(self, rid, addr, length, size, burst, lock, cache, prot):
        self.ar_log.append((self.cycle, rid, addr, length + 1))
        self.check_burst("AR", addr, length, size, burst, lock, cache, prot)
        if rid not in ARID_NAMES:
            self.error(f"ARID {rid} names no read client")
        client = self.bench.read_client(addr, addr + BEAT * (length + 1))
        if client is not None and client != rid:
            self.error(f"read at 0x{addr:08x} with ARID {rid}, the buffer belongs to ARID {client}")
        self.outstanding[rid] = self.outstanding.get(rid, 0) + 1
        self.read_bursts.setdefault(rid, deque()).append((addr, length + 1))
        total = sum(self.outstanding.values())
        bulk = total - self.outstanding.get(4, 0)
        self.peak = max(self.peak, total)
        self.peak_bulk = max(self.peak_bulk, bulk)
        if total > 8 or bulk > 7:
            self.error(f"{total} reads outstanding, {bulk} of them not urgent")

    def check_aw(self, wid, addr, length, size, burst, lock, cache, prot):
        self.check_burst("AW", addr, length, size, burst, lock, cache, prot)
        if wid != 0:
            self.error(f"AWID {wid}")
        self.aw_fifo.append([addr, length + 1, 0])
        self.aw_log.append((self.cycle, addr, length + 1))
        self.write_bursts += 1

    def check_burst(self, channel, addr, length, size, burst, lock, cache, prot):
        if addr % BEAT:
            self.error(f"{channel} address 0x{addr:08x} not aligned to 16 bytes")
        if length > 15:
            self.error(f"{channel} length {length + 1} beats")
        if (addr & 0xFFF) + BEAT * (length + 1) > 0x1000:
            self.error(f"{channel} burst at 0x{addr:08x} of {length + 1} beats crosses 4 KB")
        if (size, burst, lock, cache, prot) != (4, 1, 0, 3, 0):
            self.error(f"{channel} size {size} burst {burst} lock {lock} cache {cache} prot {prot}")

    def match_writes(self):
        while self.aw_fifo and self.w_fifo:
            burst = self.aw_fifo[0]
            cycle, strb, last = self.w_fifo.popleft()
            addr = burst[0] + BEAT * burst[2]
            burst[2] += 1
            if last != (burst[2] == burst[1]):
                self.error(f"WLAST {last} on beat {burst[2]} of {burst[1]} at 0x{burst[0]:08x}")
            lanes = [addr + i for i in range(BEAT) if strb >> i & 1]
            if lanes and not self.bench.writable(lanes[0], lanes[-1] + 1):
                self.error(f"write of bytes 0x{lanes[0]:08x} to 0x{lanes[-1]:08x} outside every output buffer")
            self.w_beats.append((cycle, addr, strb))
            if burst[2] == burst[1]:
                self.aw_fifo.popleft()
                self.b_pending.append((burst[0], burst[1]))

    def last_b_cycle(self, start, end):
        cycles = [c for c, addr, beats, _ in self.b_cycles if addr < end and start < addr + BEAT * beats]
        return max(cycles) if cycles else None

    def first_write_cycle(self, start, end):
        cycles = [c for c, addr, strb in self.w_beats if strb and addr < end and start < addr + BEAT]
        return min(cycles) if cycles else None

    def last_read_cycle(self, start, end):
        cycles = [c for c, _, addr, beats in self.r_log if addr < end and start < addr + BEAT * beats]
        return max(cycles) if cycles else None

    def first_ar_cycle(self, start, end):
        cycles = [c for c, _, addr, beats in self.ar_log if addr < end and start < addr + BEAT * beats]
        return min(cycles) if cycles else None

    def last_aw_cycle(self, addr):
        cycles = [c for c, a, _ in self.aw_log if a == addr]
        return max(cycles) if cycles else None

    def error_responses(self):
        return sum(1 for *_, resp in self.b_cycles if resp)

    def last_write_cycle(self, start, end):
        cycles = [c for c, addr, strb in self.w_beats if strb and addr < end and start < addr + BEAT]
        return max(cycles) if cycles else None


# Driver

class Bench:
    def __init__(self, dut, seed):
        from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamSink, AxiStreamSource

        from top_memory import SystemMemory

        self.dut = dut
        self.build = os.environ["IRB_BUILD"]
        self.pipes = CODE_BUILDS[self.build].pipes
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.stream_rng = random.Random(seed * 7919 + 1)
        self.log = dut._log
        self.mem = SystemMemory(dut, MEM_SIZE, self.rng)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.i_clk, dut.i_rst_n,
                                  reset_active_level=False)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.i_clk, dut.i_rst_n,
                                  reset_active_level=False)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.i_clk, dut.i_rst_n,
                                      reset_active_level=False)
        for port in (self.axil.write_if, self.axil.read_if, self.sink, self.source):
            port.log.setLevel("WARNING")
        self.monitor = Monitor(dut, self)
        self.monitor.beats_at_reset = 0
        self.failures = []
        self.check_end_ts = False
        self.collect_limit = 200_000
        self.heap = HEAP_BASE
        self.clients = []
        self.outputs = []
        self.seq = 0
        self.bulk_size = 0
        self.cpl_size = 0
        self.bulk_tail = 0
        self.cpl_head = 0
        self.inflight = deque()
        self.urgent_inflight = deque()
        self.urg_size = 0
        self.urg_tail = 0
        self.stream_jobs_open = 0
        self.sent_packets = deque()
        self.harq_bases = {}
        self.harq_state = {}
        self.harq_layout = {}
        self.mod_states = harq_model.ModulationStates()
        self.covered = {}
        self.done = []
        self.write_pauses = True

    # Clock and reset

    async def start(self, busy=0.2):
        from cocotb.clock import Clock
        from cocotb.triggers import Timer

        # Reset is driven before the first edge, because the initial register state is random
        self.dut.i_rst_n.value = 0
        self.dut.i_clk.value = 0
        await Timer(CLOCK_NS, unit="ns")
        Clock(self.dut.i_clk, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(self.monitor.run())
        self.set_traffic(busy)
        await self.reset()

    def set_traffic(self, busy, latency=(2, 30)):
        """Random back-pressure on every channel the environment drives, and read latency."""
        from top_memory import pauses

        self.mem.set_pauses(ar=busy, r=busy, aw=busy, w=busy, b=busy)
        self.mem.set_latency(*latency)
        self.sink.set_pause_generator(pauses(self.rng, busy) if busy else None)
        self.write_pauses = bool(busy)

    def set_read_traffic(self, busy, latency=(2, 30)):
        """Back-pressure on the read channels only, the most the urgent latency targets allow."""
        self.mem.set_pauses(ar=busy, r=busy)
        self.mem.set_latency(*latency)
        self.sink.set_pause_generator(None)

    def set_stream_gaps(self, gaps):
        """Random gaps between input stream beats, drawn apart from the other traffic."""
        from top_memory import pauses

        self.source.set_pause_generator(pauses(self.stream_rng, gaps) if gaps else None)
        # Stopping the generator leaves the source paused if its last draw was a gap
        if not gaps:
            self.source.pause = False

    async def reset(self, cycles=5, before_release=None):
        """Holds i_rst_n low for `cycles` rising edges and releases it at a falling edge."""
        from cocotb.triggers import FallingEdge

        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.i_clk)
        if before_release is not None:
            before_release()
            await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1
        self.seq = 0
        self.bulk_size = self.cpl_size = 0
        self.bulk_tail = self.cpl_head = 0
        self.inflight.clear()
        self.urg_size = self.urg_tail = 0
        self.urgent_inflight.clear()
        self.stream_jobs_open = 0
        self.sent_packets.clear()
        self.harq_bases.clear()
        self.mod_states = harq_model.ModulationStates()

    async def cycles(self, count):
        from cocotb.triggers import ClockCycles

        await ClockCycles(self.dut.i_clk, count)

    async def wait_until(self, condition, limit, what):
        """Waits at falling edges until condition() holds, and fails the test after limit cycles."""
        from cocotb.triggers import FallingEdge

        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.i_clk)
        raise AssertionError(f"{what} not seen within {limit} cycles")

    @property
    def now(self):
        return self.monitor.cycle

    # Registers

    async def read(self, name):
        from cocotbext.axi import AxiResp

        addr = name if isinstance(name, int) else regs.reg(name)
        resp = await self.axil.read(addr, 4)
        assert resp.resp == AxiResp.OKAY, f"read of {name} answered {resp.resp}"
        return int.from_bytes(resp.data, "little")

    async def write(self, name, value, refused=False):
        from cocotbext.axi import AxiResp

        addr = name if isinstance(name, int) else regs.reg(name)
        resp = await self.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        want = AxiResp.SLVERR if refused else AxiResp.OKAY
        if resp.resp != want:
            self.fail(f"write of 0x{value:x} to {name} answered {resp.resp.name}, expected {want.name}")

    async def check_identity(self):
        lim = self.build.upper()
        expected = {
            "ID": regs.const("ID_VALUE"),
            "VERSION": regs.const("VERSION_VALUE"),
            "BUILD": regs.const(f"BUILD_VALUE_{lim}"),
            "SIZES": regs.const(f"SIZES_VALUE_{lim}"),
            "LIMITS": regs.const(f"LIMITS_VALUE_{lim}"),
        }
        for name, value in expected.items():
            seen = await self.read(name)
            assert seen == value, f"{name} reads 0x{seen:08x}, expected 0x{value:08x}"

    async def configure(self, bulk_log2=6, cpl_log2=6, irq_thresh=1, irq_timer=0, enable=True, urgent_log2=None):
        await self.write("BULK_BASE", BULK_BASE)
        await self.write("BULK_SIZE", bulk_log2)
        await self.write("CPL_BASE", CPL_BASE)
        await self.write("CPL_SIZE", cpl_log2)
        await self.write("IRQ_THRESH", irq_thresh)
        await self.write("IRQ_TIMER", irq_timer)
        self.bulk_size = 1 << bulk_log2
        self.cpl_size = 1 << cpl_log2
        self.bulk_tail = 0
        self.cpl_head = 0
        self.clients.append((BULK_BASE, BULK_BASE + 64 * self.bulk_size, 0))
        self.outputs.append((CPL_BASE, CPL_BASE + 32 * self.cpl_size))
        for name, value in (("BULK_BASE", BULK_BASE), ("BULK_SIZE", bulk_log2), ("CPL_BASE", CPL_BASE),
                            ("CPL_SIZE", cpl_log2), ("BULK_HEAD", 0), ("BULK_TAIL", 0), ("CPL_TAIL", 0)):
            seen = await self.read(name)
            assert seen == value, f"{name} reads 0x{seen:x} after configuration, expected 0x{value:x}"
        if urgent_log2 is not None:
            await self.configure_urgent(urgent_log2)
        if enable:
            await self.write("CTRL", 1)

    async def configure_urgent(self, log2):
        await self.write("URG_BASE", URG_BASE)
        await self.write("URG_SIZE", log2)
        self.urg_size = 1 << log2
        self.urg_tail = 0
        self.clients.append((URG_BASE, URG_BASE + 64 * self.urg_size, regs.const("ARID_URGENT")))
        for name, value in (("URG_BASE", URG_BASE), ("URG_SIZE", log2), ("URG_HEAD", 0), ("URG_TAIL", 0)):
            seen = await self.read(name)
            assert seen == value, f"{name} reads 0x{seen:x} after configuration, expected 0x{value:x}"

    async def set_harq_base(self, proc, addr):
        await self.write(0x100 + 4 * proc, addr)
        self.harq_bases[proc] = addr
        self.mod_states.base_written(proc)

    def harq_base(self, proc):
        """HARQ_BASE[proc] as the block holds it, 0 after reset."""
        return self.harq_bases.get(proc, 0)

    def harq_process(self, table):
        """A buffer for one HARQ process, cleared to zero sums and counts."""
        size = table.n * (regs.const("HARQ_RECORD_BYTES_GF64") if table.q == 64
                          else regs.const("HARQ_RECORD_BYTES_GF256"))
        addr = self.alloc(size, offset=0, output=True)
        zeros = [[0] * MBITS[table.q] for _ in range(table.n)], [0] * table.n
        self.mem.write(addr, job_model.harq_image(table, *zeros))
        self.harq_state[addr] = (table, zeros)
        return addr

    def check_processes(self):
        """Every HARQ process holds the write-back of the last job on it."""
        for addr, (table, (sums, counts)) in self.harq_state.items():
            image = process_image(table, sums, counts, self.harq_layout.get(addr, BPSK))
            seen = self.mem.read(addr, len(image))
            if seen != image:
                self.fail(f"HARQ process at 0x{addr:08x}: " + self.diff("process", seen, image))

    # Buffers

    def alloc(self, length, offset=None, client=None, output=False):
        """A buffer at a random byte offset (or the given one) inside a fresh 64-byte aligned area."""
        if offset is None:
            offset = self.rng.choice([0, 0, self.rng.randrange(1, BEAT), self.rng.randrange(1, 64)])
        base = (self.heap + GUARD + 63) & ~63
        addr = base + offset
        self.heap = addr + length + GUARD
        if client is not None:
            self.clients.append((addr, addr + length, client))
        if output:
            self.outputs.append((addr, addr + length))
            self.mem.write(addr - GUARD, self.rng.randbytes(length + 2 * GUARD))
        return addr

    def read_client(self, start, end):
        for low, high, client in self.clients:
            if start < high and low < end:
                return client
        return None

    def writable(self, start, end):
        return any(low <= start and end <= high for low, high in self.outputs)

    # Posting jobs

    def ring_entry(self, index, queue="bulk"):
        return (URG_BASE if queue == "urgent" else BULK_BASE) + 64 * index

    def place(self, job):
        if job.queue == "urgent":
            index = self.urg_tail
            self.urg_tail = (index + 1) % self.urg_size
            inflight, size = self.urgent_inflight, self.urg_size
        else:
            index = self.bulk_tail
            self.bulk_tail = (index + 1) % self.bulk_size
            inflight, size = self.inflight, self.bulk_size
        self.mem.write(self.ring_entry(index, job.queue), b"".join(w.to_bytes(4, "little") for w in job.words))
        job.index = index
        job.posted = self.now
        assert len(inflight) < size - 1, f"{job.queue} ring over-committed by the test"
        inflight.append(job)
        if job.packet is not None:
            self.stream_jobs_open += 1

    async def post(self, jobs):
        """Writes the descriptors at the ring's TAIL and rings its doorbell once for all of them."""
        queues = {job.queue for job in jobs}
        assert len(queues) == 1, "one doorbell posts on one ring"
        for job in jobs:
            self.place(job)
        if queues == {"urgent"}:
            await self.write("URG_TAIL", self.urg_tail)
        else:
            await self.write("BULK_TAIL", self.bulk_tail)
        self.seq = (self.seq + 1) & 0xFFFF
        for job in jobs:
            job.seq = self.seq

    # Input stream

    async def send_packet(self, job, data=None, tid=None):
        """Queues a packet on the input stream, the job's own unless data or tid say otherwise."""
        from cocotbext.axi import AxiStreamFrame

        data = job.packet if data is None else data
        tid = job.tag if tid is None else tid
        self.sent_packets.append(job)
        await self.source.send(AxiStreamFrame(data, tid=tid))

    async def send_held(self, job, held=2):
        """Sends the job's packet and holds its last beats back until release_packet().

        The pause takes effect a cycle after the monitor counts the beats, so one or two beats stay back.
        """
        beats = len(job.packet) // 8
        self.packet_held = True

        def pauses():
            while True:
                yield self.packet_held and self.monitor.in_beats >= beats - held

        self.source.set_pause_generator(pauses())
        await self.send_packet(job)
        await self.wait_until(lambda: self.monitor.in_beats >= beats - held, 20 * beats, "the held part of the packet")

    def release_packet(self):
        self.packet_held = False

    def packet_done(self, packet):
        if not self.sent_packets:
            self.fail(f"input packet with TID {packet.tid} accepted that the testbench never sent")
            return
        job = self.sent_packets.popleft()
        if job is not None:
            job.in_packet = packet

    async def post_load(self, job, slot=None):
        """Posts one entry through the load doorbell, which names the slot.

        With four loads pending the doorbell is refused, so we take records until one retires and ring it again.
        """
        from cocotbext.axi import AxiResp

        self.place(job)
        value = job.slot if slot is None else slot
        for _ in range(8):
            resp = await self.axil.write(regs.reg("BULK_LOAD"), value.to_bytes(4, "little"))
            if resp.resp == AxiResp.OKAY:
                break
            err = await self.read("ERR")
            if err != regs.const("ERR_LOAD_REFUSED_MASK"):
                self.fail(f"{job}: BULK_LOAD refused with ERR {err:#x}")
                return
            await self.write("ERR", err)
            await self.collect(1)
        else:
            self.fail(f"{job}: BULK_LOAD refused every time")
            return
        self.seq = (self.seq + 1) & 0xFFFF
        job.seq = self.seq

    # Completions

    async def wait_irq(self, limit):
        """Waits up to `limit` cycles for o_irq, on its edge rather than polling every cycle."""
        from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge

        if int(self.dut.o_irq.value):
            return True
        await First(RisingEdge(self.dut.o_irq), ClockCycles(self.dut.i_clk, limit))
        await FallingEdge(self.dut.i_clk)
        return bool(int(self.dut.o_irq.value))

    async def read_records(self):
        tail = await self.read("CPL_TAIL")
        records = []
        while self.cpl_head != tail:
            at = CPL_BASE + 32 * self.cpl_head
            data = self.mem.read(at, 32)
            records.append(Record([int.from_bytes(data[i:i + 4], "little") for i in range(0, 32, 4)]))
            records[-1].at = at
            self.cpl_head = (self.cpl_head + 1) % self.cpl_size
        if records:
            await self.write("CPL_HEAD", self.cpl_head)
            await self.write("IRQ_ACK", len(records))
        return records

    async def collect(self, count=None, limit=None):
        """Takes records by interrupt until `count` jobs (default: every posted one) have retired."""
        limit = self.collect_limit if limit is None else limit
        count = len(self.inflight) + len(self.urgent_inflight) if count is None else count
        taken = []
        waited = 0
        while len(taken) < count:
            if not await self.wait_irq(2000):
                waited += 2000
                if waited >= limit:
                    raise AssertionError(
                        f"{count - len(taken)} of {count} records missing after {limit} cycles, next jobs "
                        f"{self.inflight[0] if self.inflight else None} (bulk), "
                        f"{self.urgent_inflight[0] if self.urgent_inflight else None} (urgent)")
                continue
            for record in await self.read_records():
                self.retire(record)
                taken.append(record)
        return taken

    def retire(self, record):
        urgent = record.queue == regs.const("QUEUE_URGENT")
        inflight = self.urgent_inflight if urgent else self.inflight
        ring = "urgent" if urgent else "bulk"
        if not inflight:
            self.fail(f"record with no job outstanding on the {ring} ring: {record}")
            return
        job = inflight.popleft()
        job.record = record
        self.done.append(job)
        if job.packet is not None:
            self.stream_jobs_open -= 1
        self.log.info("%s: %s", job.label, record)
        if record.index != job.index:
            self.fail(f"{job}: record out of {ring} ring order, index {record.index}, expected index {job.index}")

    def fail(self, text):
        self.failures.append(text)
        self.log.error("%s", text)

    # Checks

    def expect(self, job, condition, text):
        if not condition:
            self.fail(f"{job}: {text}")
        return condition

    def check_common(self, job):
        record = job.record
        error, detail = job.expect_error
        if detail is not None:
            self.expect(job, (record.error, record.detail) == (error, detail),
                        f"error {record.error:#x}/{record.detail:#x}, expected {error:#x}/{detail:#x}")
        self.expect(job, record.seq == job.seq, f"SEQ {record.seq}, expected {job.seq}")
        self.expect(job, record.unused_bits() == (0, 0, 0, 0), f"unused record bits set {record.unused_bits()}")
        descriptor_failed = (error, detail) == (regs.const("ERROR_READ"), regs.const("READ_DESCRIPTOR"))
        ident = (0, 0, 0) if descriptor_failed else (job.words[0] & 0xF, job.slot, job.tag)
        self.expect(job, (record.type, record.slot, record.tag) == ident,
                    f"type, slot, tag {(record.type, record.slot, record.tag)}, expected {ident}")
        self.expect(job, not ts_later(record.start, record.stop) and not ts_later(record.stop, record.end),
                    f"timestamps out of order {record.start} {record.stop} {record.end}")
        if error or job.kind != "decode":
            self.expect(job, record.words[1] & 0xFFFF == 0 and record.words[2] == 0,
                        f"status words 0x{record.words[1]:08x} 0x{record.words[2]:08x}")

    def check_output(self, job):
        """Output bytes, bytes around them untouched, END_TS at the last output beat."""
        if job.to_stream:
            frame = job.frame
            if not self.expect(job, frame is not None, "no output packet"):
                return
            padded = job.out_bytes + bytes(-len(job.out_bytes) % 8)
            tids = set(frame.tid) if isinstance(frame.tid, list) else {frame.tid}
            self.expect(job, tids == {job.tag}, f"packet TID {sorted(tids)}, expected {job.tag}")
            self.expect(job, bytes(frame.tdata) == padded, self.diff("packet", bytes(frame.tdata), padded))
        else:
            addr, length = job.dst
            seen = self.mem.read(addr, length)
            self.expect(job, seen == job.out_bytes, self.diff("output", seen, job.out_bytes))
            for low, high in ((addr - GUARD, addr), (addr + length, addr + length + GUARD)):
                self.expect(job, self.mem.read(low, high - low) == job.guards[low],
                            f"bytes 0x{low:08x} to 0x{high:08x} next to the output were written")
        if self.check_end_ts and job.last_out_cycle is not None:
            # Stream output ends with its last beat, memory output one cycle after its last B response
            end = job.last_out_cycle if job.to_stream else self.last_b_of(job)
            end = end if job.to_stream or end is None else end + 1
            self.expect(job, job.record.end == end,
                        f"END_TS {job.record.end}, expected {end} (last output beat accepted in cycle "
                        f"{job.last_out_cycle}" + ("" if job.to_stream else f", its B response in cycle {self.last_b_of(job)}") + ")")
        if not job.to_stream:
            addr, length = job.dst
            data_b = self.monitor.last_b_cycle(addr, addr + length)
            record_aw = self.monitor.last_aw_cycle(job.record.at)
            self.expect(job, data_b is not None and record_aw is not None and data_b < record_aw,
                        f"record address issued in cycle {record_aw}, last output B response in cycle {data_b}")

    def urgent_figures(self, job, previous=None):
        """Start and output latency of an urgent job at the ports, checked against 64 cycles.

        The start counts from the last input beat's handshake, or, for samples in memory, from the later of
        the last sample read beat and the previous urgent job's stop. The output counts from STOP_TS to the
        last output beat, or to the cycle after the output's last B response.
        """
        record = job.record
        if record is None or record.error:
            return None
        if getattr(job, "urgent_figures", None) is not None:
            return job.urgent_figures
        if job.packet is not None:
            if not self.expect(job, job.in_packet is not None, "its input packet was never accepted"):
                return None
            ready = job.in_packet.last
        else:
            addr = job.words[4]
            ready = self.monitor.last_read_cycle(addr, addr + job.words[5])
            if not self.expect(job, ready is not None, "no read of its samples seen"):
                return None
            if previous is not None and previous.record is not None and ts_later(previous.record.stop, ready):
                ready = previous.record.stop
        start = ts_diff(record.start, ready)
        if job.to_stream:
            out = job.last_out_cycle
        else:
            last_b = self.last_b_of(job)
            out = None if last_b is None else last_b + 1
        if not self.expect(job, out is not None, "no output seen at the ports"):
            return None
        output = ts_diff(out, record.stop)
        if job.to_stream:
            first_out = job.first_out_cycle
        else:
            first_out = self.monitor.first_write_cycle(job.dst[0], job.dst[0] + job.dst[1])
        record_write = self.monitor.last_aw_cycle(record.at)
        self.expect(job, start <= URGENT_LIMIT, f"first row issued {start} cycles after its samples were in")
        self.expect(job, output <= URGENT_LIMIT, f"last output {output} cycles after its stop")
        self.expect(job, ts_diff(record.end, record.stop) <= URGENT_LIMIT,
                    f"END_TS - STOP_TS is {ts_diff(record.end, record.stop)}")
        job.urgent_figures = {"start": start, "output": output, "ready": ready, "out": out, "first_out": first_out,
                              "record_write": record_write}
        return job.urgent_figures

    def last_b_of(self, job):
        addr, length = job.dst
        return self.monitor.last_b_cycle(addr, addr + length)

    @staticmethod
    def diff(what, seen, expected):
        if len(seen) != len(expected):
            return f"{what} has {len(seen)} bytes, expected {len(expected)}"
        wrong = [i for i in range(len(seen)) if seen[i] != expected[i]]
        if not wrong:
            return ""
        i = wrong[0]
        return (f"{what} differs in {len(wrong)} of {len(seen)} bytes, first at byte {i}: "
                f"seen {seen[i:i + 8].hex()} expected {expected[i:i + 8].hex()}")

    def check_decode(self, job):
        record = job.record
        result = job.model
        cut = 0
        if record.cut and job.deadline:
            # A cut job is the model decoding exactly the rows the record says were kept
            cut = 1
            self.expect(job, record.rows <= job.rows, f"cut after {record.rows} rows, the whole job has {job.rows}")
            result, _ = model_decode(job.table, job.samples, *job.params, job.max_iter, stored=job.stored,
                                     mod=job.mod if mod_valid(job.table.q, job.mod) else BPSK,
                                     row_limit=record.rows)
            self.expect(job, not result.converged, f"cut after {record.rows} rows, where the model has converged")
            job.out_bytes = job_model.info_bytes(job.table, result.decisions, job.params[0])
        seen = (record.iterations, record.converged, record.cut, record.weight, record.rows)
        want = (result.iterations, int(result.converged), cut, result.syndrome_weight, result.rows)
        self.expect(job, seen == want, f"(iterations, converged, cut, weight, rows) {seen}, model {want}")
        self.expect(job, not record.converged or record.weight == 0, "converged with a nonzero syndrome")
        if job.deadline and record.cut:
            self.expect(job, job_model.cut_in_time(record.stop, job.deadline),
                        f"cut with STOP_TS {record.stop}, {ts_diff(record.stop, job.deadline)} cycles after the "
                        f"deadline {job.deadline}")
            if not record.iterations:
                self.check_late_cut(job)
        if job.deadline:
            self.check_dispatch(job)

    def fetch_cycle(self, job):
        """Last beat of the job's descriptor read after its doorbell."""
        entry = self.ring_entry(job.index, job.queue)
        cycles = [c for c, _, addr, beats in self.monitor.r_log
                  if addr < entry + 32 and entry < addr + BEAT * beats and c >= job.posted]
        return min(cycles) if cycles else None

    def sample_request(self, job):
        """First read request of the job's samples in memory."""
        addr, length = job.words[4], job.words[5]
        return self.monitor.first_ar_cycle(addr, addr + length) if length else None

    def check_dispatch(self, job):
        """A decode job that decoded had its go before its deadline, so its samples were all in by then."""
        if job.packet is not None:
            if self.expect(job, job.in_packet is not None, "decoded with no input packet seen"):
                self.expect(job, ts_later(job.deadline, job.in_packet.last),
                            f"decoded with its last beat taken in cycle {job.in_packet.last}, not before its "
                            f"deadline {job.deadline}, where it should have ended with DEADLINE_PASSED")
            return
        last = self.monitor.last_read_cycle(job.words[4], job.words[4] + job.words[5])
        if not self.expect(job, last is not None, "decoded with no read of its samples"):
            return
        self.expect(job, not ts_later(last, job.deadline),
                    f"read its samples until cycle {last}, {ts_diff(last, job.deadline)} cycles after its deadline "
                    f"{job.deadline}, so its go came after the deadline and it should have ended with DEADLINE_PASSED")

    def resolve_deadline(self, job):
        """A decode job with a deadline may end with DEADLINE_PASSED, which depends on the timing of the jobs
        ahead of it. A job from memory can end so while it waits for its dispatch or for the core
        (check_waiting_end), and a stream job once its last beat is in and before the core's go
        (check_stream_passed)."""
        record = job.record
        if (job.kind != "decode" or not job.deadline or record is None
                or job.expect_error != (0, 0) or record.error != job_model.DEADLINE_PASSED):
            return
        job.expect_error = (job_model.DEADLINE_PASSED, record.detail)
        if job.packet is not None:
            job.checks.append(Bench.check_stream_passed)
            return
        if record.detail not in (job_model.DEADLINE_PASSED_WAITING, job_model.DEADLINE_PASSED_LOADED):
            self.fail(f"{job}: DEADLINE_PASSED with DETAIL {record.detail}")
        job.checks.append(Bench.check_waiting_end)

    @staticmethod
    def stream_passed_end(job):
        """The cycle in which a stream job with deadline D ends with DEADLINE_PASSED (DETAIL 2) if its go has
        not come first: D for a last beat taken before D, and the cycle after the beat for one taken at D or
        D + 1. None when no last beat was taken by D + 1, because MISSING_PACKET applies then."""
        packet = job.in_packet
        if packet is None or packet.beats != len(job.packet) // 8:
            return None
        taken = ts_offset(packet.last, job.deadline)
        if taken < 0:
            return job.deadline
        if taken <= 1:
            return (packet.last + 1) % 2**32
        return None

    def check_stream_passed(self, job):
        """DEADLINE_PASSED (DETAIL 2) of a stream job at the cycle that stream_passed_end gives, with all three
        timestamps there and no output."""
        record, packet = job.record, job.in_packet
        if record.error != job_model.DEADLINE_PASSED:
            return
        taken = "not taken" if packet is None else f"taken in cycle {packet.last}"
        self.expect(job, record.detail == job_model.DEADLINE_PASSED_LOADED,
                    f"DEADLINE_PASSED with DETAIL {record.detail}, a stream job only ends with DETAIL 2")
        end = self.stream_passed_end(job)
        if self.expect(job, end is not None, f"DEADLINE_PASSED with its last beat {taken} and its deadline "
                       f"{job.deadline}, where MISSING_PACKET applies"):
            self.expect(job, record.start == record.stop == record.end == end,
                        f"DEADLINE_PASSED with timestamps {record.start}/{record.stop}/{record.end}, its last beat "
                        f"{taken} and its deadline {job.deadline}, expected all in cycle {end}")
        if job.dst is not None and not job.to_stream:
            written = self.monitor.first_write_cycle(job.dst[0], job.dst[0] + job.dst[1])
            self.expect(job, written is None, f"ended with DEADLINE_PASSED but wrote its output in cycle {written}")

    def check_waiting_end(self, job):
        """DEADLINE_PASSED in the first cycle the deadline is reached after the fetch, having written nothing,
        while a job ahead of it in its ring still held the context. With DETAIL 1 it read nothing, and with
        DETAIL 2 it was dispatched before its deadline and may have read its samples."""
        record = job.record
        if record.error != job_model.DEADLINE_PASSED:
            return
        loaded = record.detail == job_model.DEADLINE_PASSED_LOADED
        fetched = self.fetch_cycle(job)
        if not self.expect(job, fetched is not None, "ended with DEADLINE_PASSED with no descriptor read seen"):
            return
        seen = (record.error, record.detail, record.start, record.stop, record.end)
        if ts_later(job.deadline, (fetched + FETCH_MARGIN) % 2**32):
            want = job_model.waiting_record(job.deadline, fetched, record.detail)
            self.expect(job, seen == want, f"(error, detail, START_TS, STOP_TS, END_TS) {seen}, expected {want}, "
                        f"fetched in cycle {fetched}")
        else:
            earliest = job_model.waiting_end(job.deadline, fetched)
            self.expect(job, record.start == record.stop == record.end
                        and not ts_later(earliest, record.end)
                        and not ts_later(record.end, (fetched + FETCH_MARGIN) % 2**32),
                        f"timestamps {record.start}/{record.stop}/{record.end}, the deadline {job.deadline} had "
                        f"passed at its fetch in cycle {fetched}")
        # A dispatched job's sample stage runs to its end after the record's cycle
        request = self.sample_request(job)
        if not loaded:
            self.expect(job, request is None, f"ended with DEADLINE_PASSED DETAIL 1 but requested its samples in "
                        f"cycle {request}")
        if job.dst is not None and not job.to_stream:
            written = self.monitor.first_write_cycle(job.dst[0], job.dst[0] + job.dst[1])
            self.expect(job, written is None, f"ended with DEADLINE_PASSED but wrote its output in cycle {written}")

        # Without a dispatch, the job ahead of it that decoded still held the ring or its context
        if loaded:
            return
        ahead = [other for other in self.done[:self.done.index(job)]
                 if other.queue == job.queue and other.kind == "decode" and other.record
                 and not other.record.error]
        if ahead:
            other = ahead[-1]
            free = (other.record.end + other.table.m + URGENT_LIMIT) % 2**32
            self.expect(job, not ts_later(record.end, free),
                        f"ended with DEADLINE_PASSED in cycle {record.end}, long after {other} ended in cycle "
                        f"{other.record.end}, so it was not waiting behind it")

    def check_late_cut(self, job):
        """A job cut before its first iteration is cut within its planning time of the later of its deadline
        and the cycle its samples were in, because a waiting job with its samples in is checked every cycle."""
        record = job.record
        if job.packet is not None:
            ready = job.in_packet.last if job.in_packet is not None else None
        else:
            ready = self.monitor.last_read_cycle(job.words[4], job.words[4] + job.words[5])
        if not self.expect(job, ready is not None, "cut before its first iteration with no sample input seen"):
            return
        later = job.deadline if ts_later(job.deadline, ready) else ready
        allowed = (later + job.table.m + 11 + URGENT_LIMIT) % 2**32
        self.expect(job, not ts_later(record.stop, allowed),
                    f"cut in cycle {record.stop}, {ts_diff(record.stop, later)} cycles after the later of its "
                    f"deadline {job.deadline} and its last sample in cycle {ready}")

    def check_job(self, job):
        if job.record is None:
            self.fail(f"{job}: no record")
            return
        self.check_common(job)
        if job.expect_error == (0, 0):
            if job.kind == "decode":
                self.check_decode(job)
            if job.kind in ("decode", "encode"):
                self.check_output(job)
        for check in job.checks:
            check(self, job)
        self.cover_job(job)

    def cover_job(self, job):
        """Bench cover points of decode jobs: field and modulation by source, ring and sink, combining, zero
        iterations, and each error by field and modulation."""
        if job.kind != "decode" or job.table is None:
            return
        record = job.record
        q, mod = job.table.q, job.mod
        if record.error:
            if (record.error, record.detail) == job.expect_error:
                self.cover("error", record.error, record.detail, q, mod)
            return
        source = "stream" if job.packet is not None else "memory"
        self.cover("decode", q, mod, source, job.queue, "stream" if job.to_stream else "memory")
        if job.harq is not None and job.harq[1]:
            self.cover("combine", q, mod, job.queue)
        if job.model is not None and max(job.model.counts) == 15:
            self.cover("count 15", q, mod)
        if record.cut and not record.iterations:
            self.cover("cut before first iteration", q, mod, source)

    def settle_outputs(self, jobs):
        """Matches stream packets to jobs in each ring's order and finds each output's last beat.

        Packets of one ring leave in that ring's order, and between the rings the order is free, so a
        packet belongs to the oldest unmatched stream job of one of the rings, by its tag.
        """
        stream_jobs = [job for job in jobs if job.to_stream and job.expect_error == (0, 0)]
        frames = []
        while not self.sink.empty():
            frames.append(self.sink.recv_nowait())
        if len(frames) != len(stream_jobs):
            self.fail(f"{len(frames)} output packets for {len(stream_jobs)} stream jobs")
        last = self.monitor.tlast_cycles[-len(frames):] if frames else []
        waiting = {queue: deque(job for job in stream_jobs if job.queue == queue) for queue in ("urgent", "bulk")}
        for frame, cycle in zip(frames, last):
            tids = set(frame.tid) if isinstance(frame.tid, list) else {frame.tid}
            heads = [waiting[queue][0] for queue in ("urgent", "bulk")
                     if waiting[queue] and {waiting[queue][0].tag} == tids]
            if not heads:
                self.fail(f"output packet with TID {sorted(tids)} ending in cycle {cycle} is not the next "
                          "packet of either ring")
                continue
            job = waiting[heads[0].queue].popleft()
            job.frame = frame
            job.last_out_cycle = cycle
            job.first_out_cycle = next((first for first, last, _ in self.monitor.out_packets if last == cycle), None)
        for job in jobs:
            if job.dst is not None and not job.to_stream:
                addr, length = job.dst
                job.last_out_cycle = self.monitor.last_write_cycle(addr, addr + length)

    async def submit(self, group):
        await self.post(group)
        for job in group:
            if job.packet is not None and job.send:
                await self.send_packet(job)

    async def run_jobs(self, jobs, batch=None):
        """Posts the jobs in batches (loads through their doorbell), collects and checks every record.

        A batch ends where the ring changes, and stream jobs get their packets right after their doorbell.
        """
        batch = batch or max(1, self.bulk_size // 2)
        pending = list(jobs)
        while pending:
            group = []
            while pending and len(group) < batch:
                job = pending.pop(0)
                if job.kind == "load" and job.expect_error[0] != regs.const("ERROR_LOAD_DOORBELL"):
                    if group:
                        await self.submit(group)
                        group = []
                    await self.post_load(job)
                else:
                    if group and group[-1].queue != job.queue:
                        await self.submit(group)
                        group = []
                    group.append(job)
            if group:
                await self.submit(group)
            await self.collect()
        await self.check_all(jobs)

    async def check_all(self, jobs):
        await self.cycles(20)
        for job in jobs:
            self.resolve_deadline(job)
        self.settle_outputs(jobs)
        for job in jobs:
            self.check_job(job)
        self.check_processes()
        if not self.write_pauses:
            self.check_urgent_targets(jobs)

    def check_urgent_targets(self, jobs):
        """Every urgent decode job against the start, output and deadline targets.

        The output target assumes AW, W, B and the output stream free of back-pressure, so check_all runs
        this only then.
        """
        # The hold of an urgent job's samples ends at the latest stop among the urgent jobs before it, which is
        # not the stop of the job just before it when that one ended waiting for its dispatch
        previous = None
        for job in jobs:
            if job.kind != "decode" or job.queue != "urgent":
                continue
            figures = self.urgent_figures(job, previous)
            if job.record is not None and (previous is None or ts_later(job.record.stop, previous.record.stop)):
                previous = job
            if figures is None or not job.deadline:
                continue
            overrun = ts_diff(figures["out"], job.deadline) if ts_later(figures["out"], job.deadline) else 0
            self.expect(job, overrun <= URGENT_LIMIT, f"last output {overrun} cycles after its deadline")

    async def expect_register(self, name, value):
        seen = await self.read(name)
        if seen != value:
            self.fail(f"{name} reads {seen:#x}, expected {value:#x}")

    def finish(self):
        self.log.info("reads outstanding at most %d, %d of them not urgent", self.monitor.peak,
                      self.monitor.peak_bulk)
        failures = self.failures + self.monitor.errors
        assert not failures, f"{len(failures)} checks failed:\n" + "\n".join(failures)

    # Job builders

    def load_job(self, label, slot, words, src_len=None, offset=None, tag=None, expect_error=None):
        """A load of the image `words`; its outcome comes from the image rules unless given."""
        data = irb_image.image_bytes(words)
        src_len = len(data) if src_len is None else src_len
        addr = self.alloc(len(data), offset=offset, client=1)
        self.mem.write(addr, data)
        tag = self.rng.randrange(256) if tag is None else tag
        job = Job("load", label, slot, tag, descriptor("load", slot, tag, src=addr, src_len=src_len))
        if expect_error is not None:
            job.expect_error = expect_error
            return job
        code, errors = irb_image.expected_result(words, src_len, self.build)
        if code is not None:
            job.expect_error = (regs.const("ERROR_TABLE"), code)
        elif errors:
            job.expect_error = (regs.const("ERROR_TABLE"), None)
            job.checks.append(lambda bench, j, allowed=frozenset(errors): bench.check_table_error(j, allowed))
        return job

    def check_table_error(self, job, allowed):
        record = job.record
        self.expect(job, record.error == regs.const("ERROR_TABLE") and record.detail in allowed,
                    f"error {record.error:#x}/{record.detail:#x}, expected TABLE with one of "
                    f"{sorted(hex(a) for a in allowed)}")

    def unique_tag(self):
        """Tags of urgent jobs count up from 128, so they never meet among the queued stream jobs."""
        self.tag_counter = getattr(self, "tag_counter", 127) % 255 + 1
        return 128 | self.tag_counter % 128

    def decode_job(self, label, table, slot, ebn0, max_iter, S=0, Pn=0, rv=0, E=None, to_stream=False,
                   offsets=(None, None), tag=None, queue="bulk", from_stream=False, harq=None, deadline=0,
                   info=None, mod=BPSK, src_len=None):
        """A decode job of one AWGN frame, with its expected result from the model.

        harq is (process, combine), on a process whose base set_harq_base has written, or HARQ_BASE's reset
        value. Jobs on one process are expected to combine in the order they are built. ebn0 None sends the
        frame noiseless. A MOD the table's field does not take, a combine against a known other modulation
        and a src_len other than E D give the job its FIELD or LENGTH error.
        """
        ncb = table.k - S + table.m - Pn
        E = ncb if E is None else E

        # A job refused at dispatch sends BPSK samples when its MOD has none
        sent_mod = mod if mod_valid(table.q, mod) else BPSK
        info, codeword, samples = frame_samples(table, self.np_rng, ebn0, S, Pn, rv, E, info=info, mod=sent_mod)
        urgent = queue == "urgent"
        src = 0
        if not from_stream:
            src_len = len(samples) if src_len is None else src_len
            src = self.alloc(max(src_len, len(samples)), offset=offsets[0],
                             client=regs.const("ARID_URGENT") if urgent else regs.const("ARID_SAMPLES"))
            self.mem.write(src, signed_bytes(samples))
        else:
            src_len = 0
        proc, combine = harq if harq is not None else (0, False)
        refused = job_model.decode_check(table, S, Pn, E, max_iter, mod=mod, harq_en=harq is not None,
                                         combine=combine, src_stream=from_stream, urgent=urgent,
                                         src_len=None if from_stream else src_len, states=self.mod_states,
                                         proc=proc)
        refused = None if refused == (0, 0) else refused
        out_len = -(-(table.k - S) * MBITS[table.q] // 8)
        if tag is None:
            tag = self.unique_tag() if urgent else self.rng.randrange(128)
        dst = 0
        if not to_stream:
            dst = self.alloc(out_len, offset=offsets[1], output=True)
        stored = None
        harq_fields = {}
        if harq is not None:
            proc, combine = harq
            base = self.harq_base(proc)
            if combine and refused is None:
                stored = self.stored_process(base, table, sent_mod)
            harq_fields = {"harq_en": 1, "harq_combine": int(combine), "harq_proc": proc}
        words = descriptor("decode", slot, tag, dst_stream=int(to_stream), src_stream=int(from_stream),
                           max_iter=max_iter, rv=rv, S=S, Pn=Pn, E=E, src=src, src_len=src_len, dst=dst,
                           deadline=deadline, mod=mod, **harq_fields)
        job = Job("decode", label, slot, tag, words, table=table, to_stream=to_stream, queue=queue,
                  deadline=deadline, mod=mod)
        job.model, job.rows = model_decode(table, samples, S, Pn, rv, E, max_iter, stored=stored, mod=sent_mod)
        if refused is not None:
            job.expect_error = refused
            job.checks.append(Bench.check_nothing_read)
        elif harq is not None:
            self.harq_state[base] = (table, (job.model.sums, job.model.counts))
            self.harq_layout[base] = mod
            self.mod_states.write_back(proc, mod)
        if harq is not None:
            job.harq = (proc, bool(combine), base)
        job.samples, job.params, job.max_iter, job.stored = samples, (S, Pn, rv, E), max_iter, stored
        job.out_bytes = pack_symbols(job.model.decisions[:table.k - S], MBITS[table.q])
        job.info = info
        job.send = True
        if from_stream:
            job.packet = job_model.stream_packet(samples)
        if not to_stream:
            job.dst = (dst, out_len)
            job.guards = self.guards(dst, out_len)
        return job

    def stored_process(self, base, table, mod):
        """The sums and counts a combining job of modulation `mod` reads at `base`.

        A record of another layout is read as the job's own layout, which is what the block does when the
        process's modulation state is unknown.
        """
        if self.harq_layout.get(base, BPSK) == mod:
            return self.harq_state[base][1]
        old_table, (sums, counts) = self.harq_state[base]
        image = process_image(old_table, sums, counts, self.harq_layout.get(base, BPSK))
        return process_from_image(table, image, mod)

    def harq_process_at(self, table, addr, mod=BPSK):
        """A cleared process at a fixed address, for a HARQ_BASE left at its reset value."""
        size = table.n * (regs.const("HARQ_RECORD_BYTES_GF64") if table.q == 64
                          else regs.const("HARQ_RECORD_BYTES_GF256"))
        self.outputs.append((addr, addr + size))
        zeros = [[0] * MBITS[table.q] for _ in range(table.n)], [0] * table.n
        self.mem.write(addr, process_image(table, *zeros, mod))
        self.harq_state[addr] = (table, zeros)
        self.harq_layout[addr] = mod
        return addr

    def check_nothing_read(self, job):
        """A job refused at its dispatch reads neither its samples nor its HARQ process."""
        regions = []
        if job.packet is None and job.words[5]:
            regions.append(("samples", job.words[4], job.words[4] + job.words[5]))
        if job.harq is not None:
            base = job.harq[2]
            size = len(process_image(job.table, *self.harq_state[base][1], self.harq_layout.get(base, BPSK)))
            regions.append(("HARQ process", base, base + size))
        for what, start, end in regions:
            reads = [c for c, _, addr, beats in self.monitor.ar_log
                     if addr < end and start < addr + BEAT * beats and c >= job.posted]
            self.expect(job, not reads, f"refused, but read its {what} in cycle {reads[0] if reads else None}")

    def cover(self, *point):
        """Counts a bench cover point."""
        self.covered[point] = self.covered.get(point, 0) + 1

    def require_cover(self, points, what):
        missing = [point for point in points if not self.covered.get(point)]
        if missing:
            self.fail(f"{what}: cover points not reached {missing}")

    def encode_job(self, label, table, slot, S=0, Pn=0, rv=0, E=None, info=None, offsets=(None, None), tag=None):
        m = MBITS[table.q]
        ncb = table.k - S + table.m - Pn
        E = ncb if E is None else E
        if info is None:
            info = [self.rng.randrange(table.q) for _ in range(table.k - S)]
        packed = pack_symbols(info, m)
        src = self.alloc(len(packed), offset=offsets[0], client=3)
        self.mem.write(src, packed)
        out_len = -(-E * m // 8)
        dst = self.alloc(out_len, offset=offsets[1], output=True)
        tag = self.rng.randrange(256) if tag is None else tag
        words = descriptor("encode", slot, tag, rv=rv, S=S, Pn=Pn, E=E, src=src, src_len=len(packed), dst=dst)
        job = Job("encode", label, slot, tag, words, table=table)
        job.out_bytes = pack_bits(rate_match(table, encode(table, info + [0] * S), S, Pn, rv, E))
        job.dst = (dst, out_len)
        job.guards = self.guards(dst, out_len)
        job.info = info
        job.params = (S, Pn, rv, E)
        return job

    def guards(self, addr, length):
        return {addr - GUARD: self.mem.read(addr - GUARD, GUARD), addr + length: self.mem.read(addr + length, GUARD)}


# Runner

_built = {}


def sources(build):
    files = []
    for line in (ROOT / "rtl" / f"irb_{build}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            files.append((ROOT / line).resolve())
    top = (ROOT / "rtl" / "irb_top.sv").resolve()
    if not top.is_file():
        raise FileNotFoundError("rtl/irb_top.sv does not exist")
    if top not in files:
        files.append(top)

    # Modules are found by file name, but packages must come before their users
    packages = [i for i, path in enumerate(files) if path.name.endswith("_pkg.sv")]
    missing = [p.resolve() for p in sorted((ROOT / "rtl").glob("*_pkg.sv")) if p.resolve() not in files]
    at = packages[-1] + 1 if packages else 0
    return files[:at] + missing + files[at:]


def build_top(build):
    """Builds irb_top once per build and session."""
    unit_dir = str(ROOT / "dv" / "tests" / "unit")
    if unit_dir not in sys.path:
        sys.path.append(unit_dir)
    import irb_unit

    build_dir = ROOT / "build" / "sim" / f"top_{build}"
    if build not in _built:
        sim = irb_unit.verilator(ports_only=True)
        sim.build(
            sources=[str(path) for path in sources(build)],
            hdl_toplevel="irb_top",
            build_dir=build_dir,
            build_args=irb_unit.build_args(),
            timescale=("1ns", "1ps"),
            always=True,
        )
        _built[build] = sim
    return _built[build], build_dir


def run_top(build, module, test, seed=1):
    from cocotb_tools.check_results import get_results

    sim, build_dir = build_top(build)
    results = sim.test(
        test_module=module,
        hdl_toplevel="irb_top",
        build_dir=build_dir,
        test_dir=build_dir,
        # The runner's testcase filter takes every test whose name ends in the given one
        # (qam_urgent_latency for urgent_latency), so the filter names the test exactly
        test_filter=rf"\.{re.escape(test)}$",
        results_xml=str(build_dir / f"results_{module}_{test}.xml"),
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        # Assertion rewriting stays on our own modules, because galois's numba kernels cannot take it
        extra_env={"IRB_BUILD": build, "PYTHONWARNINGS": "ignore::DeprecationWarning",
                   "COCOTB_REWRITE_ASSERTION_FILES": "test_*.py top_*.py"},
    )
    tests, failed = get_results(Path(results))
    assert tests == 1, f"{module}::{test} did not run on the {build} build"
    assert failed == 0, f"{module}::{test} failed on the {build} build"


# Tests of the host, DMA and stream protocol, whose RTL and parameters are the same in both builds. CI
# runs them on the small build, and make regress on the large build, to keep CI within the hour on two
# cores. Resets in mid-traffic, and one case of test_stream_reuse, stay in CI on both builds.
REGRESS_ONLY = {
    ("large", test) for test in (
        "register_rules", "irq_coalescing", "input_stream_idle",
        "read_errors", "write_errors", "completion_write_error", "full_completion_ring",
        "missing_packet", "wrong_tag_and_extra_packet", "short_and_long_packet", "harq_read_error_mid_packet",
        "stale_packet_while_head_job_waits", "quiesce_with_unfetched_urgent_descriptor",
        "load_doorbell_errors", "doorbell_log_full", "packet_of_expired_job",
        "deadline_first_beat", "deadline_before_last_full_window", "deadline_middle_full_window_memory_last",
        "deadline_middle_free_slot", "deadline_middle_late_post_same_tag", "deadline_ten_beats_alternating",
        "matched_middle", "matched_first_beat", "never_middle", "never_before_last_full_window",
        "never_first_beat_same_tag", "harq_first_beat", "harq_middle_full_window", "modulation_state",
    )
}


def test_params(tests, known, builds=BUILDS):
    """(build, test) parameters, the cases in `known` marked as known issues.

    known maps a test name, or a (build, test) pair, to the reason it fails today.
    """
    import pytest

    params = []
    for build in builds:
        for test in tests:
            reason = known.get((build, test), known.get(test))
            marks = [pytest.mark.known_issue(reason=reason)] if reason else []
            if (build, test) in REGRESS_ONLY:
                marks.append(pytest.mark.regress)
            params.append(pytest.param(build, test, marks=marks, id=f"{build}-{test}"))
    return params


# Code slots

async def urgent_bench(dut, seed, busy=0.0, urgent_log2=5, cpl_log2=6):
    """A bench with both rings configured and every code of the build loaded."""
    bench = Bench(dut, seed)
    bench.check_end_ts = True
    bench.collect_limit = 60_000
    await bench.start(busy=busy)
    await bench.configure(urgent_log2=urgent_log2, cpl_log2=cpl_log2)
    slots = await load_codes(bench)
    return bench, slots

def shape_of(name):
    return name.rsplit("_", 1)[0]


async def load_codes(bench):
    """Loads every code the build takes into slots 0 up and returns {shape: (table, slot)}."""
    jobs = []
    slots = {}
    for slot, name in enumerate(BUILD_CODES[bench.build]):
        jobs.append(bench.load_job(f"load {name} into slot {slot}", slot, irb_image.read_hex(name)))
        slots[shape_of(name)] = (code_table(name), slot)
    await bench.run_jobs(jobs)
    assert not bench.failures, "code tables did not load:\n" + "\n".join(bench.failures)
    return slots


# QAM jobs

# One table per field, GF(64) on bank 0 and GF(256) on bank 1, which leaves slots 1 and 3 free
QAM_CODES = {"small": {"c64_142": ("c64_142_small", 0)},
             "large": {"c64_142": ("c64_142_large", 0), "c256_106": ("c256_106_large", 2)}}


async def qam_bench(dut, seed, busy=0.2):
    """A bench with both rings configured and one code of each field of the build loaded."""
    bench = Bench(dut, seed)
    bench.check_end_ts = True
    bench.collect_limit = 60_000
    await bench.start(busy=busy)
    await bench.configure(urgent_log2=5)
    return bench, await load_qam_codes(bench)


async def load_qam_codes(bench):
    jobs = []
    slots = {}
    for shape, (name, slot) in QAM_CODES[bench.build].items():
        jobs.append(bench.load_job(f"load {name} into slot {slot}", slot, irb_image.read_hex(name)))
        slots[shape] = (code_table(name), slot)
    await bench.run_jobs(jobs)
    failed = [f"{job}: {job.record}" for job in jobs if job.record is None or job.record.error]
    assert not failed, "code tables did not load:\n" + "\n".join(failed)
    return slots


def table_of_image(table, words):
    """The model's table with the decoding parameters of an image of the same code."""
    import dataclasses

    head = irb_image.header(words)
    return dataclasses.replace(table, p=head["p"], dmax=head["dmax"], dmax16=head["dmax_qam16"],
                               dmax64=head["dmax_qam64"])
