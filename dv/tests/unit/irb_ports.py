# Cycle models of the DMA client ports and the code table ports, for the unit testbenches
import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import irb_unit

# irb_dma_pkg
ADDR_W, LEN_W, TAG_W = 32, 20, 4
REQ_W = ADDR_W + LEN_W + TAG_W
BYTES = 16
DATA_W = 128
CNT_W = 5
BEAT_W = DATA_W + CNT_W + 1 + 1 + TAG_W


def beat_count(length):
    return -(-length // BYTES)


def unpack_req(word):
    return word >> (LEN_W + TAG_W), (word >> TAG_W) & ((1 << LEN_W) - 1), word & ((1 << TAG_W) - 1)


def pack_beat(data, count, last, err, tag=0):
    return (data << (CNT_W + 2 + TAG_W)) | (count << (2 + TAG_W)) | (int(last) << (1 + TAG_W)) \
        | (int(err) << TAG_W) | tag


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


# Code table structures of irb_pkg

class Shapes:
    """Packed widths of the irb_pkg structures on one build."""

    def __init__(self, lay):
        self.lay = lay
        self.edge_w = lay.edge_w
        self.row_w = lay.row_rec_w
        self.par_w = 1 + 2 * (lay.col_w + 1) + (lay.row_w + 1) + lay.dc_w + 8 + 6
        self.chan_w = irb_unit.DIST_W + irb_unit.RECIP_W
        self.samples_w = 1 + irb_unit.COUNT_W + irb_unit.MBITS_MAX * irb_unit.SUM_W

    def pack_edge(self, bank, addr, h, hinv):
        lay = self.lay
        return (((bank << lay.addr_w | addr) << lay.sym_w | h) << lay.sym_w) | hinv

    def pack_row(self, table, pos):
        """row_t of the row at position pos, lanes past its weight zero."""
        lay = self.lay
        row = table.rows[pos]
        edges = 0
        for lane, (col, h, hinv) in enumerate(zip(row.cols, row.h, row.hinv)):
            bank, addr = table.columns[col]
            edges |= self.pack_edge(bank, addr, h, hinv) << (lane * self.edge_w)
        return ((row.row << lay.dc_w | len(row.cols)) << (lay.dc_max * self.edge_w)) | edges

    def pack_cols(self, table, pos):
        row = table.rows[pos]
        return sum(col << (lane * self.lay.col_w) for lane, col in enumerate(row.cols))

    def pack_par(self, table):
        lay = self.lay
        word = 1 if table.q == 256 else 0
        for value, width in ((table.n, lay.col_w + 1), (table.k, lay.col_w + 1), (table.m, lay.row_w + 1),
                             (table.dc_max, lay.dc_w), (table.offset, 8), (table.scale, 6)):
            word = word << width | value
        return word

    def unpack_par(self, word):
        lay = self.lay
        out = {}
        low = 0
        for name, width in (("scale", 6), ("offset", 8), ("dc_max", lay.dc_w), ("m", lay.row_w + 1),
                            ("k", lay.col_w + 1), ("n", lay.col_w + 1), ("field", 1)):
            out[name] = field(word, low, width)
            low += width
        return out

    def unpack_samples(self, word):
        shortened = word & 1
        count = field(word, 1, irb_unit.COUNT_W)
        sums = []
        for i in range(irb_unit.MBITS_MAX):
            raw = field(word, 1 + irb_unit.COUNT_W + irb_unit.SUM_W * i, irb_unit.SUM_W)
            sums.append(raw - (1 << irb_unit.SUM_W) if raw >> (irb_unit.SUM_W - 1) else raw)
        return sums, count, shortened


# Memory

class Memory:
    """Sparse byte memory; unwritten bytes read as a fixed pattern of their address."""

    def __init__(self):
        self.bytes = {}

    def write(self, addr, data):
        for i, b in enumerate(data):
            self.bytes[addr + i] = b

    def read(self, addr, length):
        return bytes(self.bytes.get(addr + i, ((addr + i) * 131 + 7) & 0xFF) for i in range(length))


# Signal access with per-cycle caching

class Bus:
    def __init__(self, dut):
        self.dut = dut
        self.handles = {}
        self.pending = {}
        self.driven = {}
        self.seen = {}

    def handle(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, name)
        return self.handles[name]

    def set(self, name, value, index=None, width=1):
        if index is None:
            self.pending[name] = value
        else:
            word = self.pending.get(name, self.driven.get(name, 0))
            mask = ((1 << width) - 1) << (index * width)
            self.pending[name] = (word & ~mask) | ((value << (index * width)) & mask)

    def flush(self):
        for name, value in self.pending.items():
            if self.driven.get(name) != value:
                self.handle(name).value = value
                self.driven[name] = value
        self.pending = {}
        self.seen = {}

    def get(self, name, index=None, width=1):
        if name not in self.seen:
            value = self.handle(name).value
            self.seen[name] = value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)
        word = self.seen[name]
        return word if index is None else field(word, index * width, width)


class Bench:
    """One cycle loop: every model drives at the falling edge, then samples in ReadOnly.

    A handshake seen in the sample phase of cycle n completes at the rising edge that ends cycle n.
    """

    def __init__(self, dut, seed, quiet_in_reset=(), quiet_after_reset_edge=()):
        self.dut = dut
        self.rng = random.Random(seed)
        self.bus = Bus(dut)
        self.models = []
        self.cycle = 0
        self.in_reset = True
        self.quiet_in_reset = quiet_in_reset
        self.quiet_after_reset_edge = quiet_after_reset_edge
        self.watchers = []
        self.has_now = hasattr(dut, "i_now")
        self.reset_faults = []

    def add(self, model):
        self.models.append(model)
        return model

    async def start(self, reset_cycles=3):
        # Reset must be low before the first clock edge, since inputs start random
        self.dut.i_rst_n.value = 0
        self.bus.driven["i_rst_n"] = 0
        await Timer(1, unit="ns")
        Clock(self.dut.i_clk, 2, unit="ns").start()
        await self.reset(reset_cycles)

    async def reset(self, cycles):
        """Holds i_rst_n low for `cycles` cycles; the call returns at the first cycle after it."""
        self.in_reset = True
        for model in self.models:
            model.reset()
        for n in range(cycles):
            self.bus.set("i_rst_n", 0)
            await self.step()
            # Outputs of state that the reset clears are checked from the first edge in reset on
            for name in self.quiet_in_reset + (self.quiet_after_reset_edge if n else ()):
                value = self.bus.get(name)
                if value:
                    self.reset_faults.append(f"cycle {self.cycle} (reset cycle {n}): {name} is {value:#x}")
        self.in_reset = False
        self.bus.set("i_rst_n", 1)

    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        if self.has_now:
            self.bus.set("i_now", self.now())
        for model in self.models:
            model.drive(self)
        self.bus.flush()
        await ReadOnly()
        if not self.in_reset:
            for model in self.models:
                model.sample(self)
            for watch in self.watchers:
                watch(self)

    def finish(self, quiet_reset=False):
        """Checks collected in passing; a test calls it last so that the other checks still run.

        The outputs-low-in-reset rule has tests of its own, so that a fault there does not hide the others.
        """
        if quiet_reset:
            assert not self.reset_faults, "outputs not low in reset: " + "; ".join(self.reset_faults[:6])

    def now(self, cycle=None):
        return (0xFFFFFF00 + (self.cycle if cycle is None else cycle)) & 0xFFFFFFFF

    async def cycles(self, count):
        for _ in range(count):
            await self.step()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            await self.step()
            if condition():
                return
        raise AssertionError(f"cycle {self.cycle}: no {what} within {limit} cycles")


# DMA read client port

class ReadRequest:
    def __init__(self, addr, length, tag, cycle, error_beat):
        self.addr, self.length, self.tag, self.cycle = addr, length, tag, cycle
        self.beats = beat_count(length)
        self.error_beat = error_beat
        self.sent = 0
        self.taken = 0

    def __repr__(self):
        return f"read 0x{self.addr:08x}+{self.length}"


class ReadPort:
    """irb_dma read client port: requests, then realigned response beats in request order.

    `errors(addr, length)` gives the beat at which the request's error starts, or None.
    """

    def __init__(self, memory, rng, index=None, prefix="", req_ready=0.7, rsp_valid=0.75,
                 latency=(6, 20), errors=None):
        self.memory, self.rng, self.index = memory, rng, index
        self.names = {k: prefix + k for k in ("o_rd_req_valid", "i_rd_req_ready", "o_rd_req",
                                              "i_rd_rsp_valid", "o_rd_rsp_ready", "i_rd_rsp")}
        self.req_ready_p, self.rsp_valid_p, self.latency = req_ready, rsp_valid, latency
        self.errors = errors or (lambda addr, length: None)
        self.requests = []
        self.reset()

    def reset(self):
        self.queue = deque()
        self.offered = None
        self.req_ready = 0
        self.rsp_valid = 0
        self.epoch_requests = []

    def idle(self):
        return not self.queue

    def _width(self, name):
        return {"o_rd_req": REQ_W, "i_rd_rsp": BEAT_W}.get(name, 1)

    def put(self, bench, key, value):
        width = self._width(key)
        bench.bus.set(self.names[key], value, self.index, width)

    def look(self, bench, key):
        return bench.bus.get(self.names[key], self.index, self._width(key))

    def beat_word(self, req, b):
        size = BYTES if b < req.beats - 1 else (req.length - 1) % BYTES + 1
        err = req.error_beat is not None and b >= req.error_beat
        if err:
            data = self.rng.getrandbits(8 * size)
        else:
            data = int.from_bytes(self.memory.read(req.addr + BYTES * b, size), "little")
        return pack_beat(data, size, b == req.beats - 1, err)

    def drive(self, bench):
        self.req_ready = int(self.rng.random() < self.req_ready_p)
        self.put(bench, "i_rd_req_ready", self.req_ready)

        self.offered = None
        head = self.queue[0] if self.queue else None
        if head and bench.cycle >= head.due and self.rng.random() < self.rsp_valid_p:
            self.offered = head
            self.put(bench, "i_rd_rsp_valid", 1)
            self.put(bench, "i_rd_rsp", self.beat_word(head, head.sent))
        else:
            self.put(bench, "i_rd_rsp_valid", 0)
            self.put(bench, "i_rd_rsp", self.rng.getrandbits(BEAT_W) & ~(1 << (1 + TAG_W)))

    def sample(self, bench):
        if self.look(bench, "o_rd_req_valid") and self.req_ready:
            addr, length, tag = unpack_req(self.look(bench, "o_rd_req"))
            assert length > 0, f"cycle {bench.cycle}: read request of length 0"
            req = ReadRequest(addr, length, tag, bench.cycle, self.errors(addr, length))
            req.due = bench.cycle + self.rng.randint(*self.latency)
            self.queue.append(req)
            self.requests.append(req)
            self.epoch_requests.append(req)
        if self.offered is not None and self.look(bench, "o_rd_rsp_ready"):
            req = self.offered
            req.sent += 1
            if req.sent == req.beats:
                self.queue.popleft()
                req.done_cycle = bench.cycle


# DMA write client port

class WriteRequest:
    def __init__(self, addr, length, tag, cycle):
        self.addr, self.length, self.tag, self.cycle = addr, length, tag, cycle
        self.beats = beat_count(length)
        self.data = bytearray()
        self.beat_cycles = []
        self.err = False

    def __repr__(self):
        return f"write 0x{self.addr:08x}+{self.length}"


class WritePort:
    """irb_dma write client port; stores the bytes of each request and pulses done in order.

    `errors(addr, length)` says whether the request's done carries an error.
    """

    def __init__(self, memory, rng, index=None, prefix="", req_ready=0.7, data_ready=0.75,
                 latency=(3, 16), errors=None, wide=DATA_W):
        self.memory, self.rng, self.index = memory, rng, index
        self.names = {k: prefix + k for k in ("o_wr_req_valid", "i_wr_req_ready", "o_wr_req",
                                              "o_wr_data_valid", "i_wr_data_ready", "o_wr_data",
                                              "i_wr_done", "i_wr_done_err")}
        self.req_ready_p, self.data_ready_p, self.latency = req_ready, data_ready, latency
        self.errors = errors or (lambda addr, length: False)
        self.requests = []
        self.reset()

    def reset(self):
        self.open = deque()
        self.finishing = deque()
        self.req_ready = self.data_ready = 0
        self.last_done = 0

    def idle(self):
        return not self.open and not self.finishing

    def _width(self, name):
        return {"o_wr_req": REQ_W, "o_wr_data": DATA_W}.get(name, 1)

    def put(self, bench, key, value):
        bench.bus.set(self.names[key], value, self.index, self._width(key))

    def look(self, bench, key):
        return bench.bus.get(self.names[key], self.index, self._width(key))

    def drive(self, bench):
        self.req_ready = int(self.rng.random() < self.req_ready_p)
        self.put(bench, "i_wr_req_ready", self.req_ready)
        self.data_ready = int(bool(self.open) and self.rng.random() < self.data_ready_p)
        self.put(bench, "i_wr_data_ready", self.data_ready)

        done = self.finishing and bench.cycle >= self.finishing[0].due
        if done:
            req = self.finishing.popleft()
            req.done_cycle = bench.cycle
            self.put(bench, "i_wr_done", 1)
            self.put(bench, "i_wr_done_err", int(req.err))
        else:
            self.put(bench, "i_wr_done", 0)
            self.put(bench, "i_wr_done_err", self.rng.getrandbits(1))

    def sample(self, bench):
        if self.data_ready and self.look(bench, "o_wr_data_valid"):
            req = self.open[0]
            req.data += self.look(bench, "o_wr_data").to_bytes(BYTES, "little")
            req.beat_cycles.append(bench.cycle)
            if len(req.beat_cycles) == req.beats:
                self.open.popleft()
                self.memory.write(req.addr, bytes(req.data[:req.length]))
                req.due = max(bench.cycle + self.rng.randint(*self.latency), self.last_done + 1)
                self.last_done = req.due
                self.finishing.append(req)
        if self.req_ready and self.look(bench, "o_wr_req_valid"):
            addr, length, tag = unpack_req(self.look(bench, "o_wr_req"))
            assert length > 0, f"cycle {bench.cycle}: write request of length 0"
            req = WriteRequest(addr, length, tag, bench.cycle)
            req.err = bool(self.errors(addr, length))
            self.open.append(req)
            self.requests.append(req)


# Code table ports seen from a client

class ColumnPort:
    """irb_code column map behind a req/ack grant: bank and address 2 cycles after the ack."""

    def __init__(self, rng, lay, tables, ack=0.7):
        self.rng, self.lay, self.tables, self.ack_p = rng, lay, tables, ack
        self.asked = []
        self.reset()

    def reset(self):
        self.answers = {}
        self.ack = 0

    def drive(self, bench):
        self.ack = int(self.rng.random() < self.ack_p)
        bench.bus.set("i_col_ack", self.ack)
        answer = self.answers.pop(bench.cycle, None)
        if answer is None:
            bank, addr = self.rng.getrandbits(self.lay.bank_w), self.rng.getrandbits(self.lay.addr_w)
        else:
            bank, addr = answer
        bench.bus.set("i_col_bank", bank)
        bench.bus.set("i_col_addr", addr)

    def sample(self, bench):
        if self.ack and bench.bus.get("o_col_req"):
            slot, col = bench.bus.get("o_col_slot"), bench.bus.get("o_col_col")
            table = self.tables[slot]
            assert col < table.n, f"cycle {bench.cycle}: column {col} asked of a table with N {table.n}"
            self.asked.append((slot, col))
            self.answers[bench.cycle + 2] = table.columns[col]


class RowPort:
    """irb_code pass-style row port: row_t and columns 2 cycles after the ack, with i_row_rvalid."""

    def __init__(self, rng, lay, tables, ack=0.7):
        self.rng, self.lay, self.tables, self.ack_p = rng, lay, tables, ack
        self.shapes = Shapes(lay)
        self.asked = []
        self.reset()

    def reset(self):
        self.answers = {}
        self.ack = 0

    def drive(self, bench):
        self.ack = int(self.rng.random() < self.ack_p)
        bench.bus.set("i_row_ack", self.ack)
        answer = self.answers.pop(bench.cycle, None)
        bench.bus.set("i_row_rvalid", int(answer is not None))
        if answer is None:
            bench.bus.set("i_row_row", self.rng.getrandbits(self.shapes.row_w))
            bench.bus.set("i_row_cols", self.rng.getrandbits(self.lay.dc_max * self.lay.col_w))
        else:
            table, pos = answer
            bench.bus.set("i_row_row", self.shapes.pack_row(table, pos))
            bench.bus.set("i_row_cols", self.shapes.pack_cols(table, pos))

    def sample(self, bench):
        if self.ack and bench.bus.get("o_row_req"):
            slot, pos = bench.bus.get("o_row_slot"), bench.bus.get("o_row_pos")
            table = self.tables[slot]
            assert pos < table.m, f"cycle {bench.cycle}: row position {pos} asked of a table with M {table.m}"
            self.asked.append((slot, pos))
            self.answers[bench.cycle + 2] = (table, pos)
