# irb_dma against a byte-level memory model and an out-of-order read subordinate
import logging
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly
from cocotbext.axi import AxiRamWrite, AxiResp, AxiWriteBus

import irb_unit

# Client ports and AXI constants of irb_dma_pkg
RD_PORTS = 6
WR_PORTS = 6
RD_ID = (0, 1, 2, 3, 4, 4)
URGENT_ID = 4
URGENT_WR_PORTS = (0, 1, 2)
BULK_WR_PORTS = (3, 4, 5)
BYTES = 16
ADDR_W, LEN_W, TAG_W = 32, 20, 4
REQ_W = ADDR_W + LEN_W + TAG_W
BEAT_W = 128 + 5 + 1 + 1 + TAG_W
BURST_MAX = 16
PAGE = 4096
RD_OPEN_MAX = 8
RD_OPEN_BULK_MAX = 7
RD_SLOTS = 8
WR_BUF_DEPTH = 32
WR_OPEN_MAX = 8
SIZE_16B = 4
BURST_INCR = 1
CACHE = 0b0011

OKAY, SLVERR, DECERR = int(AxiResp.OKAY), int(AxiResp.SLVERR), int(AxiResp.DECERR)

# Memory map of the testbench, addresses taken modulo MEM_SIZE
MEM_SIZE = 1 << 22
RD_WINDOW = 0x100000
RD_WINDOW_SIZE = 0x10000
RD_FAULT_WINDOW = 0x180000
WR_AREA = (0x200000, 0x3E0000)
TOP = 1 << 32

RESET_CYCLES = 3

# Cycles from a lone R beat to its client response, and from a write request's last client
# word to its first W beat, with every buffer empty and every channel ready
RD_EMPTY_CYCLES = 6
WR_EMPTY_CYCLES = 3


def beats_of(addr, length):
    return (addr + length - 1) // BYTES - addr // BYTES + 1


def align_down(x, unit=BYTES):
    return x - x % unit


def align_up(x, unit=BYTES):
    return -(-x // unit) * unit


def value(handle):
    v = handle.value
    return v.to_unsigned() if hasattr(v, "to_unsigned") else int(v)


def bits(word, low, width):
    return (word >> low) & ((1 << width) - 1)


def pack_req(addr, length, tag):
    return (addr << (LEN_W + TAG_W)) | (length << TAG_W) | tag


def pause_generator(rng, busy):
    while True:
        yield rng.random() < busy


class Handles:
    """Caches the simulator handles, whose lookup dominates a cycle otherwise."""

    def __init__(self, dut):
        self._dut = dut

    def __getattr__(self, name):
        handle = getattr(self._dut, name)
        setattr(self, name, handle)
        return handle


class Request:
    def __init__(self, port, addr, length, tag, data=None):
        self.port, self.addr, self.length, self.tag = port, addr, length, tag
        self.data = data
        self.beats = beats_of(addr, length)
        self.words = -(-length // BYTES)
        self.first_beat = align_down(addr)
        self.fault = False
        self.kinds = set()
        self.err_seen = False
        self.abandoned = False
        self.gap = 0
        self.at = 0
        self.accepted = None
        self.done = None
        self.next_burst = self.first_beat
        self.bursts = []
        self.b_seen = 0
        self.b_err = False
        self.data_done = None
        self.word_cycles = []

    def __repr__(self):
        return f"port {self.port} addr 0x{self.addr:08x} len {self.length} tag {self.tag}"


class WriteRam(AxiRamWrite):
    """AxiRamWrite that answers SLVERR or DECERR for bursts touching marked beats."""

    def __init__(self, *args, faults, **kwargs):
        super().__init__(*args, **kwargs)
        self.faults = faults
        self.burst_resp = OKAY
        send = self.b_channel.send

        async def send_with_resp(b):
            if self.burst_resp != OKAY:
                b.bresp = self.burst_resp
            self.burst_resp = OKAY
            await send(b)

        self.b_channel.send = send_with_resp

    def _handle_reset(self, state):
        self.burst_resp = OKAY
        super()._handle_reset(state)

    async def _write(self, address, data):
        resp = self.faults.get(align_down(address))
        if resp:
            self.burst_resp = max(self.burst_resp, resp)
            return
        await super()._write(address, data)


class Bench:
    """Drives every client port and the read subordinate at the falling edge, samples in ReadOnly."""

    def __init__(self, dut, seed):
        self.dut = Handles(dut)
        self.rng = random.Random(seed)
        self.cycle = -1
        self.reset_window = (0, RESET_CYCLES)
        self.log = logging.getLogger("cocotb.tb")

        # Memories
        self.image = bytearray(self.rng.randbytes(MEM_SIZE))
        self.rd_faults = {}
        self.wr_faults = {}
        self.ram = WriteRam(AxiWriteBus.from_prefix(dut, "m_axi"), dut.i_clk, dut.i_rst_n,
                            reset_active_level=False, size=MEM_SIZE, faults=self.wr_faults)
        self.ram.log.setLevel(logging.WARNING)
        background = self.rng.randbytes(WR_AREA[1] - WR_AREA[0])
        self.ram.write(WR_AREA[0], background)
        self.expected = bytearray(MEM_SIZE)
        self.expected[WR_AREA[0]:WR_AREA[1]] = background
        self.wr_ptr = WR_AREA[0]
        self.wr_all = []

        # Flow control knobs
        self.rsp_ready_p = [0.8] * RD_PORTS
        self.wr_data_p = [0.8] * WR_PORTS
        self.arready_p = 0.8
        self.rvalid_p = 0.8
        self.r_latency = (2, 24)
        self.frozen = False
        self.noise = True
        self.set_pauses(0.2, 0.2, 0.2)

        # Read clients
        self.rd_pending = [deque() for _ in range(RD_PORTS)]
        self.rd_cut = [deque() for _ in range(RD_PORTS)]
        self.rd_expect = [deque() for _ in range(RD_PORTS)]
        self.rd_at = [0] * RD_PORTS
        self.rd_done = []

        # Write clients
        self.wr_pending = [deque() for _ in range(WR_PORTS)]
        self.wr_open = [deque() for _ in range(WR_PORTS)]
        self.wr_data = [deque() for _ in range(WR_PORTS)]
        self.wr_presented = [None] * WR_PORTS
        self.wr_at = [0] * WR_PORTS
        self.wr_fed = [deque() for _ in range(WR_PORTS)]

        # Read subordinate
        self.ar_queue = {i: deque() for i in range(URGENT_ID + 1)}
        self.r_beat = None
        self.rd_open = 0
        self.rd_open_bulk = 0
        self.rd_open_peak = 0
        self.rd_open_bulk_peak = 0
        self.rd_fault_bursts = 0
        self.r_last_burst = None
        self.r_interleaved = 0
        self.r_overtaken = 0
        self.stale_reads = False
        self.stale_beats = 0
        self.idle_low = 0
        self.r_cycles = []

        # Write monitor
        self.aw_bursts = []
        self.w_burst = 0
        self.w_beat = 0
        self.w_fifo = deque()
        self.w_open = False
        self.b_queue = deque()
        self.wr_fault_b = 0
        self.w_starts = []
        self.w_cycles = []

        # Event pulses and handshakes seen
        self.rd_err_pulses = 0
        self.wr_err_pulses = 0
        self.prev = {}
        self.drive_cache = {}

    def set_pauses(self, aw, w, b):
        self.ram.aw_channel.set_pause_generator(pause_generator(self.rng, aw))
        self.ram.w_channel.set_pause_generator(pause_generator(self.rng, w))
        self.ram.b_channel.set_pause_generator(pause_generator(self.rng, b))

    def fail(self, text):
        raise AssertionError(f"cycle {self.cycle}: {text}")

    def in_reset(self, cycle=None):
        begin, end = self.reset_window
        return begin <= (self.cycle if cycle is None else cycle) < end

    # Stimulus

    def read(self, port, addr, length, tag=None, gap=0, at=0):
        tag = self.rng.randrange(16) if tag is None else tag
        req = Request(port, addr, length, tag)
        first = align_down(addr)
        beats = ((first + BYTES * i) % MEM_SIZE for i in range(req.beats))
        req.kinds = {self.rd_faults.get(beat, OKAY) for beat in beats} - {OKAY}
        req.fault = bool(req.kinds)
        req.gap, req.at = gap, at
        self.rd_pending[port].append(req)
        return req

    def place(self, length, offset=None, before_page=None):
        """Reserves a fresh write buffer with guard space around its aligned beats."""
        if before_page is not None:
            addr = align_up(self.wr_ptr + 64 + before_page, PAGE) - before_page
        else:
            addr = align_up(self.wr_ptr, 64) + 32 + (self.rng.randrange(BYTES) if offset is None else offset)
        self.wr_ptr = align_up(addr + length) + 32
        assert self.wr_ptr < WR_AREA[1], "testbench write area exhausted"
        return addr

    def write(self, port, addr, length, tag=None, gap=0, fault=None, at=0):
        tag = self.rng.randrange(16) if tag is None else tag
        req = Request(port, addr, length, tag, self.rng.randbytes(length))
        if fault:
            first = align_down(addr)
            for i in self.rng.sample(range(req.beats), self.rng.randint(1, min(3, req.beats))):
                self.wr_faults[first + BYTES * i] = fault
            req.fault = True
            req.kinds = {fault}
        req.gap, req.at = gap, at
        self.wr_pending[port].append(req)
        self.wr_all.append(req)
        return req

    def mark_read_faults(self, count):
        for _ in range(count):
            beat = RD_FAULT_WINDOW + BYTES * self.rng.randrange(RD_WINDOW_SIZE // BYTES)
            self.rd_faults[beat] = self.rng.choice((SLVERR, DECERR))

    # Expected read beats, realigned to the request's first byte

    def read_beats(self, req):
        out = []
        count = -(-req.length // BYTES)
        for i in range(count):
            size = BYTES if i < count - 1 else (req.length - 1) % BYTES + 1
            start = (req.addr + BYTES * i) % MEM_SIZE
            chunk = bytes(self.image[(start + k) % MEM_SIZE] for k in range(size))
            out.append((req, i, int.from_bytes(chunk, "little"), size, i == count - 1))
        return out

    # One cycle

    def put(self, handle, v):
        if self.drive_cache.get(handle._name) != v:
            handle.value = v
            self.drive_cache[handle._name] = v

    def junk(self, width):
        return self.rng.getrandbits(width) if self.noise else 0

    def drive(self):
        dut, rng, cycle = self.dut, self.rng, self.cycle
        self.put(dut.i_rst_n, 0 if self.in_reset() else 1)

        # Read requests
        valid, payload = 0, 0
        for p in range(RD_PORTS):
            req = self.rd_pending[p][0] if self.rd_pending[p] else None
            if req is not None and cycle >= max(self.rd_at[p], req.at):
                valid |= 1 << p
                word = pack_req(req.addr % TOP, req.length, req.tag)
            else:
                word = self.junk(REQ_W)
            payload |= word << (p * REQ_W)
        self.put(dut.i_rd_req_valid, valid)
        self.put(dut.i_rd_req, payload)
        ready = sum(1 << p for p in range(RD_PORTS) if rng.random() < self.rsp_ready_p[p])
        self.put(dut.i_rd_rsp_ready, ready)

        # Write requests and data
        valid, payload, dvalid, data = 0, 0, 0, 0
        for p in range(WR_PORTS):
            req = self.wr_presented[p]
            if req is None and self.wr_pending[p] and cycle >= max(self.wr_at[p], self.wr_pending[p][0].at):
                req = self.wr_presented[p] = self.wr_pending[p].popleft()
                for i in range(req.words):
                    chunk = req.data[BYTES * i:BYTES * (i + 1)]
                    chunk += rng.randbytes(BYTES - len(chunk))
                    self.wr_data[p].append((req, i, int.from_bytes(chunk, "little")))
            if req is not None:
                valid |= 1 << p
                word = pack_req(req.addr % TOP, req.length, req.tag)
            else:
                word = self.junk(REQ_W)
            payload |= word << (p * REQ_W)
            if self.wr_data[p] and rng.random() < self.wr_data_p[p]:
                dvalid |= 1 << p
                beat = self.wr_data[p][0][2]
            else:
                beat = self.junk(128)
            data |= beat << (128 * p)
        self.put(dut.i_wr_req_valid, valid)
        self.put(dut.i_wr_req, payload)
        self.put(dut.i_wr_data_valid, dvalid)
        self.put(dut.i_wr_data, data)

        # Read subordinate
        self.put(dut.m_axi_arready, int(rng.random() < self.arready_p))
        if self.r_beat is None and not self.frozen and rng.random() < self.rvalid_p:
            ids = [i for i, q in self.ar_queue.items() if q and q[0]["due"] <= cycle]
            if ids:
                burst = self.ar_queue[rng.choice(ids)][0]
                addr = (burst["addr"] + BYTES * burst["sent"]) % MEM_SIZE
                resp = self.rd_faults.get(addr, OKAY)
                self.r_beat = (burst, int.from_bytes(self.image[addr:addr + BYTES], "little"), resp,
                               int(burst["sent"] == burst["len"]))
        if self.r_beat is not None:
            burst, rdata, resp, last = self.r_beat
            self.put(dut.m_axi_rvalid, 1)
            self.put(dut.m_axi_rid, burst["id"])
            self.put(dut.m_axi_rdata, rdata)
            self.put(dut.m_axi_rresp, resp)
            self.put(dut.m_axi_rlast, last)
        else:
            self.put(dut.m_axi_rvalid, 0)
            self.put(dut.m_axi_rid, self.junk(4))
            self.put(dut.m_axi_rdata, self.junk(128))
            self.put(dut.m_axi_rresp, self.junk(2))
            self.put(dut.m_axi_rlast, self.junk(1))

    def sample(self):
        dut = self.dut
        if self.in_reset():
            self.check_reset_outputs()
            return

        self.check_read_requests(value(dut.o_rd_req_ready))
        self.check_read_responses()
        self.check_write_requests()
        self.check_write_done()
        self.monitor_ar()
        self.monitor_r()
        self.monitor_aw()
        self.monitor_w()
        self.monitor_b()

        self.rd_err_pulses += value(dut.o_rd_err_burst)
        self.wr_err_pulses += value(dut.o_wr_err_burst)
        if self.bus_open() and not value(dut.o_busy):
            self.fail("o_busy low with a burst outstanding")

    def check_reset_outputs(self):
        dut = self.dut
        for name in ("o_rd_req_ready", "o_rd_rsp_valid", "o_wr_req_ready", "o_wr_data_ready",
                     "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready"):
            if value(getattr(dut, name)):
                self.fail(f"{name} high during reset")

    # Client side

    def check_read_requests(self, ready):
        valid = value(self.dut.i_rd_req_valid)
        for p in range(RD_PORTS):
            if valid >> p & 1 and ready >> p & 1:
                req = self.rd_pending[p].popleft()
                req.accepted = self.cycle
                self.rd_cut[p].append(req)
                self.rd_expect[p].extend(self.read_beats(req))
                self.rd_at[p] = self.cycle + 1 + req.gap

    def check_read_responses(self):
        dut = self.dut
        valid = value(dut.o_rd_rsp_valid)
        held_valid, held_word = self.prev.get("rsp", (0, 0))
        if held_valid & ~valid:
            self.fail(f"o_rd_rsp_valid {valid:06b} dropped before ready, was {held_valid:06b}")
        if not valid:
            self.prev["rsp"] = (0, 0)
            return
        ready = value(dut.i_rd_rsp_ready)
        rsp = value(dut.o_rd_rsp)
        for p in range(RD_PORTS):
            word = bits(rsp, p * BEAT_W, BEAT_W)
            if held_valid >> p & 1 and word != bits(held_word, p * BEAT_W, BEAT_W):
                self.fail(f"read port {p}: response beat changed while waiting for ready")
            if not (valid >> p & 1 and ready >> p & 1):
                continue
            if not self.rd_expect[p]:
                self.fail(f"read port {p}: response beat with no request waiting")
            req, index, data, size, last = self.rd_expect[p].popleft()
            tag, err, got_last = bits(word, 0, 4), bits(word, 4, 1), bits(word, 5, 1)
            got_size, got_data = bits(word, 6, 5), bits(word, 11, 128)
            where = f"read port {p} beat {index} of {req}"
            if (tag, got_last, got_size) != (req.tag, int(last), size):
                self.fail(f"{where}: tag/last/bytes {tag}/{got_last}/{got_size}, "
                          f"expected {req.tag}/{int(last)}/{size}")
            if err and not req.fault:
                self.fail(f"{where}: error flag without an error response")
            if index and req.err_seen and not err:
                self.fail(f"{where}: error flag dropped inside the request")
            req.err_seen = bool(err) if index == 0 else req.err_seen or bool(err)
            if last and bool(err) != req.fault:
                self.fail(f"{where}: request status {err}, expected {int(req.fault)}")
            if not req.fault and got_data != data:
                self.fail(f"{where}: data {got_data:032x}, expected {data:032x}")
            if last:
                req.done = self.cycle
                self.rd_done.append(req)
        self.prev["rsp"] = (valid & ~ready, rsp)

    def check_write_requests(self):
        dut = self.dut
        valid = value(dut.i_wr_req_valid)
        ready = value(dut.o_wr_req_ready)
        dvalid = value(dut.i_wr_data_valid)
        dready = value(dut.o_wr_data_ready)
        for p in range(WR_PORTS):
            if valid >> p & 1 and ready >> p & 1:
                req = self.wr_presented[p]
                req.accepted = self.cycle
                self.wr_presented[p] = None
                self.wr_open[p].append(req)
                self.wr_fed[p].append(req)
                self.wr_at[p] = self.cycle + 1 + req.gap
            if dvalid >> p & 1 and dready >> p & 1:
                req, index, _ = self.wr_data[p].popleft()
                req.word_cycles.append(self.cycle)
                if not self.wr_fed[p] or self.wr_fed[p][0] is not req:
                    self.fail(f"write port {p}: data beat {index} of {req} taken before its request")
                if index == req.words - 1:
                    req.data_done = self.cycle
                    self.wr_fed[p].popleft()

    def check_write_done(self):
        dut = self.dut
        done = value(dut.o_wr_done)
        idle = value(dut.o_wr_idle)
        if done:
            errs = value(dut.o_wr_done_err)
            tags = value(dut.o_wr_done_tag)
        for p in range(WR_PORTS):
            if done >> p & 1:
                if not self.wr_open[p]:
                    self.fail(f"write port {p}: done pulse with no request open")
                req = self.wr_open[p].popleft()
                where = f"write done of {req}"
                if bits(tags, 4 * p, 4) != req.tag:
                    self.fail(f"{where}: tag {bits(tags, 4 * p, 4)}")
                if req.b_seen != req.beats:
                    self.fail(f"{where}: B responses in for {req.b_seen} of {req.beats} beats")
                if bool(errs >> p & 1) != req.b_err:
                    self.fail(f"{where}: error flag {errs >> p & 1}, B responses say {int(req.b_err)}")
                req.done = self.cycle
            if not idle >> p & 1:
                self.idle_low += 1
            if idle >> p & 1:
                for req in self.wr_open[p]:
                    if req.accepted < self.cycle:
                        self.fail(f"write port {p}: o_wr_idle high, {req} accepted in cycle "
                                  f"{req.accepted} has no done pulse")

    # AXI side

    def bus_open(self):
        return self.rd_open > 0 or len(self.b_queue) > 0

    def request_for(self, port, addr):
        if not self.rd_cut[port]:
            return None
        req = self.rd_cut[port][0]
        return req if req.next_burst % TOP == addr else None

    def check_stable(self, key, valid, ready, payload):
        held = self.prev.get(key)
        if held is not None:
            if not valid:
                self.fail(f"{key}valid dropped before {key}ready")
            if payload != held:
                self.fail(f"{key} payload changed while waiting for {key}ready")
        self.prev[key] = payload if valid and not ready else None

    def check_burst(self, key, addr, length, size, burst, lock, cache, prot):
        if addr % BYTES:
            self.fail(f"{key}addr 0x{addr:08x} not aligned to 16 bytes")
        if length >= BURST_MAX:
            self.fail(f"{key}len {length} is longer than 16 beats")
        if (size, burst, lock, cache, prot) != (SIZE_16B, BURST_INCR, 0, CACHE, 0):
            self.fail(f"{key} size/burst/lock/cache/prot {size}/{burst}/{lock}/{cache}/{prot}")
        if addr % PAGE + BYTES * (length + 1) > PAGE:
            self.fail(f"{key} burst at 0x{addr:08x} of {length + 1} beats crosses 4 KB")

    def monitor_ar(self):
        dut = self.dut
        valid = value(dut.m_axi_arvalid)
        if not valid:
            self.check_stable("ar", 0, 0, None)
            return
        ready = value(dut.m_axi_arready)
        fields = tuple(value(getattr(dut, f"m_axi_ar{n}"))
                       for n in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"))
        self.check_stable("ar", valid, ready, fields)
        if not ready:
            return
        arid, addr, length = fields[:3]
        self.check_burst("ar", addr, *fields[2:])
        ports = [p for p in range(RD_PORTS) if RD_ID[p] == arid]
        if not ports:
            self.fail(f"ARID {arid} belongs to no read client")
        matches = [(p, self.request_for(p, addr)) for p in ports]
        matches = [(p, r) for p, r in matches if r is not None]
        if not matches:
            self.fail(f"AR id {arid} addr 0x{addr:08x} len {length} matches no request being cut")
        port, req = min(matches, key=lambda m: m[1].accepted)
        end = req.first_beat + BYTES * req.beats
        if req.next_burst + BYTES * (length + 1) > end:
            self.fail(f"AR at 0x{addr:08x} len {length} runs past {req}")
        req.next_burst += BYTES * (length + 1)
        req.bursts.append(self.cycle)
        if req.next_burst == end:
            self.rd_cut[port].popleft()
        fault = any((addr + BYTES * i) % MEM_SIZE in self.rd_faults for i in range(length + 1))
        self.rd_fault_bursts += fault

        self.rd_open += 1
        self.rd_open_bulk += arid != URGENT_ID
        if self.rd_open > RD_OPEN_MAX:
            self.fail(f"{self.rd_open} reads outstanding")
        if self.rd_open_bulk > RD_OPEN_BULK_MAX:
            self.fail(f"{self.rd_open_bulk} reads outstanding without the urgent ID")
        self.rd_open_peak = max(self.rd_open_peak, self.rd_open)
        self.rd_open_bulk_peak = max(self.rd_open_bulk_peak, self.rd_open_bulk)
        self.ar_queue[arid].append({"id": arid, "addr": addr, "len": length, "sent": 0, "ar": self.cycle,
                                    "due": self.cycle + self.rng.randint(*self.r_latency)})

    def monitor_r(self):
        if self.r_beat is None or not value(self.dut.m_axi_rready):
            return
        burst, _, _, last = self.r_beat
        self.r_beat = None
        previous = self.r_last_burst
        if previous is not None and previous is not burst and previous["sent"] <= previous["len"]:
            self.r_interleaved += 1
        self.r_last_burst = burst
        burst["sent"] += 1
        self.r_cycles.append(self.cycle)
        if burst.get("stale"):
            self.stale_beats += 1
            if last:
                self.ar_queue[burst["id"]].popleft()
            return
        if last:
            if any(q and q[0]["ar"] < burst["ar"] for i, q in self.ar_queue.items() if i != burst["id"]):
                self.r_overtaken += 1
            self.ar_queue[burst["id"]].popleft()
            self.rd_open -= 1
            self.rd_open_bulk -= burst["id"] != URGENT_ID

    def write_request_at(self, addr):
        for req in self.wr_all:
            if req.accepted is not None and not req.abandoned and req.next_burst % TOP == addr:
                return req
        return None

    def monitor_aw(self):
        dut = self.dut
        valid = value(dut.m_axi_awvalid)
        if not valid:
            self.check_stable("aw", 0, 0, None)
            return
        ready = value(dut.m_axi_awready)
        fields = tuple(value(getattr(dut, f"m_axi_aw{n}"))
                       for n in ("id", "addr", "len", "size", "burst", "lock", "cache", "prot"))
        if self.prev.get("aw") is None:
            self.check_aw_data(fields[1], fields[2])
        self.check_stable("aw", valid, ready, fields)
        if not ready:
            return
        awid, addr, length = fields[:3]
        self.check_burst("aw", addr, *fields[2:])
        if awid:
            self.fail(f"AWID {awid}")
        req = self.write_request_at(addr)
        if req is None:
            self.fail(f"AW addr 0x{addr:08x} len {length} continues no accepted write request")
        if req.next_burst + BYTES * (length + 1) > req.first_beat + BYTES * req.beats:
            self.fail(f"AW at 0x{addr:08x} len {length} runs past {req}")
        req.next_burst += BYTES * (length + 1)
        burst = {"req": req, "addr": addr, "len": length, "aw": self.cycle}
        req.bursts.append(burst)
        self.aw_bursts.append(burst)
        self.b_queue.append(burst)
        if len(self.b_queue) > WR_OPEN_MAX:
            self.fail(f"{len(self.b_queue)} write bursts await B")
        self.match_w()

    def check_aw_data(self, addr, length):
        """In the first cycle of AWVALID every client word of the burst must already be taken."""
        req = self.write_request_at(addr)
        if req is None:
            return
        end = min(addr + BYTES * (length + 1), req.addr % TOP + req.length)
        words = -(-(end - req.addr % TOP) // BYTES)
        if len(req.word_cycles) < words or req.word_cycles[words - 1] >= self.cycle:
            self.fail(f"AWVALID for 0x{addr:08x} len {length} of {req} before client word {words} was taken")

    def monitor_w(self):
        dut = self.dut
        valid = value(dut.m_axi_wvalid)
        if self.w_open and not valid:
            self.fail("WVALID dropped inside a burst")
        if not valid:
            return
        self.w_open = True
        if not value(dut.m_axi_wready):
            return
        last = value(dut.m_axi_wlast)
        self.w_fifo.append((value(dut.m_axi_wdata), value(dut.m_axi_wstrb), last, self.cycle))
        self.w_cycles.append(self.cycle)
        if last:
            self.w_open = False
        self.match_w()

    def match_w(self):
        while self.w_fifo and self.w_burst < len(self.aw_bursts):
            data, strb, last, cycle = self.w_fifo.popleft()
            burst = self.aw_bursts[self.w_burst]
            req = burst["req"]
            beat = burst["addr"] + BYTES * self.w_beat
            if self.w_beat == 0:
                self.w_starts.append((cycle, req))
            want_strb, want_data = 0, 0
            for j in range(BYTES):
                offset = beat + j - req.addr % TOP
                if 0 <= offset < req.length:
                    want_strb |= 1 << j
                    want_data |= req.data[offset] << (8 * j)
            mask = sum(0xFF << (8 * j) for j in range(BYTES) if want_strb >> j & 1)
            where = f"W beat {self.w_beat} of burst 0x{burst['addr']:08x} of {req}"
            if strb != want_strb:
                self.fail(f"{where}: WSTRB {strb:04x}, expected {want_strb:04x}")
            if data & mask != want_data:
                self.fail(f"{where}: WDATA {data & mask:032x}, expected {want_data:032x}")
            if last != (self.w_beat == burst["len"]):
                self.fail(f"{where}: WLAST {last}")
            self.w_beat += 1
            if last:
                self.w_burst += 1
                self.w_beat = 0

    def monitor_b(self):
        dut = self.dut
        if not (value(dut.m_axi_bvalid) and value(dut.m_axi_bready)):
            return
        if not self.b_queue:
            self.fail("B response with no write burst open")
        burst = self.b_queue.popleft()
        if self.w_burst < len(self.aw_bursts) and self.aw_bursts[self.w_burst] is burst:
            self.fail("B response before the last W beat of its burst")
        resp = value(dut.m_axi_bresp)
        req = burst["req"]
        req.b_seen += burst["len"] + 1
        if resp != OKAY:
            req.b_err = True
            self.wr_fault_b += 1

    # Reset and run control

    def abandon(self):
        """Drops every request and burst in flight, as a reset does.

        With stale_reads set the read subordinate is not reset with the block and goes on
        returning the bursts it holds, which the block must discard.
        """
        for p in range(RD_PORTS):
            self.rd_pending[p].clear()
            self.rd_cut[p].clear()
            self.rd_expect[p].clear()
        for p in range(WR_PORTS):
            for req in list(self.wr_open[p]) + list(self.wr_pending[p]) + [self.wr_presented[p]]:
                if req is not None:
                    req.abandoned = True
            self.wr_pending[p].clear()
            self.wr_open[p].clear()
            self.wr_data[p].clear()
            self.wr_fed[p].clear()
            self.wr_presented[p] = None
        for q in self.ar_queue.values():
            if self.stale_reads:
                for burst in q:
                    burst["stale"] = True
            else:
                q.clear()
        if not self.stale_reads:
            self.r_beat = None
        self.r_last_burst = None
        self.rd_open = self.rd_open_bulk = 0
        self.aw_bursts, self.w_burst, self.w_beat = [], 0, 0
        self.w_fifo.clear()
        self.w_open = False
        self.b_queue.clear()
        self.prev = {}

    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        if self.cycle == self.reset_window[0] and self.cycle:
            self.abandon()
        self.drive()
        await ReadOnly()
        self.sample()

    async def reset(self, cycles=RESET_CYCLES, stale_reads=False):
        self.stale_reads = stale_reads
        self.reset_window = (self.cycle + 1, self.cycle + 1 + cycles)
        while self.in_reset(self.cycle + 1):
            await self.step()

    def quiet(self):
        return not (any(self.rd_pending) or any(self.rd_expect) or any(self.rd_cut)
                    or any(self.wr_pending) or any(self.wr_open) or any(self.wr_presented)
                    or self.bus_open() or self.w_fifo or self.r_beat or any(self.ar_queue.values()))

    async def run(self, limit, until=None):
        until = until or self.quiet
        for _ in range(limit):
            await self.step()
            if until():
                return
        self.fail(f"not finished after {limit} cycles: {self.status()}")

    def status(self):
        return (f"read requests {[len(q) for q in self.rd_pending]}, beats due "
                f"{[len(q) for q in self.rd_expect]}, write requests {[len(q) for q in self.wr_pending]}, "
                f"open {[len(q) for q in self.wr_open]}, reads outstanding {self.rd_open}, "
                f"writes awaiting B {len(self.b_queue)}")

    async def settle(self, cycles=8):
        """Runs a few idle cycles, then checks that every port reports idle."""
        for _ in range(cycles):
            await self.step()
        if value(self.dut.o_wr_idle) != (1 << WR_PORTS) - 1:
            self.fail(f"o_wr_idle {value(self.dut.o_wr_idle):06b} with every write done")
        if value(self.dut.o_busy):
            self.fail("o_busy high with nothing in flight")

    def finish(self):
        """Checks memory contents and the event pulse counts."""
        for req in self.wr_all:
            if req.abandoned:
                continue
            if req.done is None:
                self.fail(f"{req} never completed")
            if req.b_err != req.fault:
                self.fail(f"{req}: B error {req.b_err}, faults placed {req.fault}")
            if req.fault:
                continue
            start = req.addr % MEM_SIZE
            self.expected[start:start + req.length] = req.data
        for req in self.wr_all:
            if req.abandoned or req.fault:
                continue
            low = align_down(req.addr % MEM_SIZE) - BYTES
            high = min(align_up(req.addr % MEM_SIZE + req.length) + BYTES, MEM_SIZE)
            got = self.ram.read(low, high - low)
            if got != bytes(self.expected[low:high]):
                diff = next(i for i in range(high - low) if got[i] != self.expected[low + i])
                self.fail(f"memory at 0x{low + diff:08x} after {req}: "
                          f"{got[diff]:02x}, expected {self.expected[low + diff]:02x}")
        if self.rd_err_pulses != self.rd_fault_bursts:
            self.fail(f"{self.rd_err_pulses} read error pulses for {self.rd_fault_bursts} failed bursts")
        if self.wr_err_pulses != self.wr_fault_b:
            self.fail(f"{self.wr_err_pulses} write error pulses for {self.wr_fault_b} failed B responses")


async def bench(dut, seed):
    dut.i_rst_n.value = 0
    Clock(dut.i_clk, 2, unit="ns").start()
    tb = Bench(dut, seed)
    while tb.in_reset(tb.cycle + 1):
        await tb.step()
    return tb


def build_seed(base):
    return base * 2 + irb_unit.BUILDS.index(irb_unit.current_layout().build)


# Tests

@cocotb.test()
async def edges_on_every_port(dut):
    tb = await bench(dut, build_seed(11))
    rng = tb.rng
    lengths = [1, 2, 15, 16, 17, 31, 32, 33, 255, 256, 257, 4095, 4096, 4097, 5000]

    # Reads starting just before 4 KB pages, plus the top of the address space
    for p in range(RD_PORTS):
        base = RD_WINDOW + p * RD_WINDOW_SIZE
        for k, length in enumerate(rng.sample(lengths, len(lengths))):
            page = base + PAGE * (k % 8)
            before = rng.choice([1, 7, 15, 16, 17, 255, 256, 257, rng.randrange(1, 600)])
            tb.read(p, page + PAGE - before, length, gap=rng.choice([0, 0, 3]))
        tb.read(p, TOP - (40 + 48 * p), 40 + 48 * p)
        tb.read(p, base + 0x9000, 1)
        tb.read(p, base + 0x9000 + 15, 1)

    # Writes with the same shapes
    for p in range(WR_PORTS):
        for length in rng.sample(lengths, len(lengths)):
            before = rng.choice([1, 7, 15, 16, 17, 255, 256, 257, rng.randrange(1, 600)])
            tb.write(p, tb.place(length, before_page=before), length, gap=rng.choice([0, 0, 3]))
        for offset in (0, 15):
            tb.write(p, tb.place(1, offset=offset), 1)
    tb.write(2, TOP - 77, 77)

    await tb.run(30000)
    await tb.settle()
    tb.finish()
    assert len(tb.rd_done) == RD_PORTS * (len(lengths) + 3)


@cocotb.test()
async def random_traffic_with_errors(dut):
    tb = await bench(dut, build_seed(23))
    rng = tb.rng
    tb.mark_read_faults(120)
    tb.rsp_ready_p = [rng.choice([0.3, 0.7, 1.0]) for _ in range(RD_PORTS)]
    tb.wr_data_p = [rng.choice([0.3, 0.7, 1.0]) for _ in range(WR_PORTS)]
    tb.set_pauses(0.3, 0.3, 0.3)
    tb.arready_p, tb.rvalid_p = 0.7, 0.7

    def length():
        return rng.choice([rng.randint(1, 48), rng.randint(1, 300), rng.randint(200, 1500)])

    for p in range(RD_PORTS):
        for _ in range(14):
            n = length()
            window = RD_FAULT_WINDOW if rng.random() < 0.25 else RD_WINDOW + p * RD_WINDOW_SIZE
            tb.read(p, window + rng.randrange(RD_WINDOW_SIZE - n), n, gap=rng.choice([0, 0, 0, 5, 20]))
    for p in range(WR_PORTS):
        for k in range(10):
            n = length()
            fault = (SLVERR, DECERR)[(p + k) % 2] if k % 5 == 2 else None
            near_page = rng.random() < 0.3
            addr = tb.place(n, before_page=rng.randint(1, 300)) if near_page else tb.place(n)
            tb.write(p, addr, n, gap=rng.choice([0, 0, 0, 5, 20]), fault=fault)

    await tb.run(40000)
    await tb.settle()
    tb.finish()

    # The run must have met both error kinds on both sides, reordered and interleaved R beats
    read_kinds = set().union(*(r.kinds for r in tb.rd_done))
    write_kinds = set().union(*(r.kinds for r in tb.wr_all))
    assert read_kinds == write_kinds == {SLVERR, DECERR}, (read_kinds, write_kinds)
    assert sum(r.fault for r in tb.rd_done) >= 5 and sum(r.fault for r in tb.wr_all) >= 5
    assert tb.r_interleaved > 0 and tb.r_overtaken > 0 and tb.idle_low > 0
    tb.log.info("R beats interleaved %d, bursts overtaken %d", tb.r_interleaved, tb.r_overtaken)


@cocotb.test()
async def read_outstanding_limits(dut):
    tb = await bench(dut, build_seed(37))
    rng = tb.rng

    # Bulk clients fill every slot they may have while R is held back
    tb.frozen = True
    bulk = [tb.read(p, RD_WINDOW + p * RD_WINDOW_SIZE + rng.randrange(16), 2048 + rng.randrange(64))
            for p in range(4)]
    for _ in range(300):
        await tb.step()
    assert tb.rd_open_bulk == RD_OPEN_BULK_MAX, f"{tb.rd_open_bulk} bulk reads open, expected 7"
    assert tb.rd_open == RD_OPEN_BULK_MAX

    # The urgent client still gets its read out
    urgent = tb.read(4, RD_WINDOW + 4 * RD_WINDOW_SIZE + 5, 100)
    for _ in range(60):
        await tb.step()
    assert tb.rd_open == RD_OPEN_MAX, f"{tb.rd_open} reads open after the urgent request"
    assert tb.ar_queue[URGENT_ID], "urgent read not issued with seven bulk reads open"

    # With all eight open, nothing more goes out
    tb.read(5, RD_WINDOW + 5 * RD_WINDOW_SIZE + 9, 60)
    for _ in range(60):
        await tb.step()
    assert tb.rd_open == RD_OPEN_MAX and len(tb.ar_queue[URGENT_ID]) == 1

    tb.frozen = False
    await tb.run(20000)
    await tb.settle()
    tb.finish()
    assert urgent.done is not None and all(r.done is not None for r in bulk)
    assert tb.rd_open_peak == RD_OPEN_MAX and tb.rd_open_bulk_peak == RD_OPEN_BULK_MAX


@cocotb.test()
async def held_back_client_and_b(dut):
    tb = await bench(dut, build_seed(47))
    rng = tb.rng

    # A bulk client that never takes its data keeps its slots but not the urgent one
    tb.rsp_ready_p[0] = 0.0
    stuck = tb.read(0, RD_WINDOW + 3, 3000)
    for _ in range(200):
        await tb.step()
    assert len(stuck.bursts) == RD_OPEN_BULK_MAX, f"{len(stuck.bursts)} bursts read for a stalled client"
    urgent = [tb.read(4 + k % 2, RD_WINDOW + (4 + k % 2) * RD_WINDOW_SIZE + 37 * k, rng.randint(1, 400))
              for k in range(8)]
    await tb.run(3000, until=lambda: all(r.done is not None for r in urgent))
    assert stuck.done is None

    # B held back: eight write bursts await B and no ninth AW goes out. The RAM's own queues
    # are deepened first, or they would stop W long before the block reaches its limit.
    for channel in (tb.ram.aw_channel, tb.ram.w_channel, tb.ram.b_channel):
        channel.queue_occupancy_limit = 4 * WR_OPEN_MAX
    tb.ram.b_channel.set_pause_generator(pause_generator(rng, 1.0))
    for p in (0, 3, 5):
        tb.write(p, tb.place(2048, before_page=PAGE), 2048)
    for _ in range(400):
        await tb.step()
    assert len(tb.b_queue) == WR_OPEN_MAX, f"{len(tb.b_queue)} write bursts await B"
    waiting = [p for p in range(WR_PORTS) if tb.wr_open[p]]
    assert waiting and all(not value(dut.o_wr_idle) >> p & 1 for p in waiting)

    tb.rsp_ready_p[0] = 0.8
    tb.set_pauses(0.2, 0.2, 0.2)
    await tb.run(20000)
    await tb.settle()
    tb.finish()


@cocotb.test()
async def urgent_write_waits_one_burst(dut):
    tb = await bench(dut, build_seed(41))
    rng = tb.rng
    tb.set_pauses(0.2, 0.3, 0.2)
    tb.wr_data_p = [1.0] * WR_PORTS

    # Whole pages from every bulk port keep the bulk queue busy with 16-beat bursts
    for _ in range(3):
        for p in BULK_WR_PORTS:
            tb.write(p, tb.place(PAGE, before_page=PAGE), PAGE)

    # Short urgent writes spread over the bulk traffic
    urgent = []
    for k in range(24):
        n = rng.randint(1, 64)
        at = 100 + 100 * k + rng.randrange(40)
        urgent.append(tb.write(rng.choice(URGENT_WR_PORTS), tb.place(n), n, at=at))

    await tb.run(40000)
    await tb.settle()
    tb.finish()

    # Bulk bursts started on W between the urgent data being in and its own first beat
    waits = []
    for req in urgent:
        first_w = next(c for c, r in tb.w_starts if r is req)
        bulk = [c for c, r in tb.w_starts if r.port in BULK_WR_PORTS and req.data_done < c < first_w]
        waits.append((len(bulk), first_w - req.data_done))
        assert len(bulk) <= 1, f"urgent {req} waited for {len(bulk)} bulk bursts"
        assert any(c > first_w and r.port in BULK_WR_PORTS for c, r in tb.w_starts), \
            f"urgent {req} met no bulk traffic"
    tb.log.info("urgent waits (bulk bursts, cycles): %s", waits)


@cocotb.test()
async def longest_request(dut):
    tb = await bench(dut, build_seed(59))
    tb.noise = False
    tb.set_pauses(0.02, 0.02, 0.02)
    tb.arready_p = tb.rvalid_p = 0.98
    tb.rsp_ready_p = [1.0] * RD_PORTS
    tb.wr_data_p = [1.0] * WR_PORTS
    longest = (1 << LEN_W) - 1
    read = tb.read(2, RD_WINDOW + 9, longest)
    write = tb.write(4, tb.place(longest, offset=7), longest)
    await tb.run(80000)
    await tb.settle()
    tb.finish()
    assert read.done is not None and write.done is not None


@cocotb.test()
async def buffers_at_empty_and_full(dut):
    tb = await bench(dut, build_seed(67))
    tb.noise = False
    tb.set_pauses(0.0, 0.0, 0.0)
    tb.arready_p = tb.rvalid_p = 1.0
    tb.r_latency = (2, 2)
    tb.rsp_ready_p = [1.0] * RD_PORTS
    tb.wr_data_p = [1.0] * WR_PORTS

    # Empty buffers: a lone beat crosses each buffer in its fixed number of cycles
    for p in (1, 4):
        req = tb.read(p, RD_WINDOW + p * RD_WINDOW_SIZE, BYTES)
        await tb.run(200)
        assert req.done - tb.r_cycles[-1] == RD_EMPTY_CYCLES, (
            f"read port {p}: response {req.done - tb.r_cycles[-1]} cycles after its R beat")
    for p in (0, 3):
        for length in (BYTES, BURST_MAX * BYTES):
            req = tb.write(p, tb.place(length, offset=0), length)
            await tb.run(200)
            first_w = next(c for c, r in tb.w_starts if r is req)
            assert first_w - req.data_done == WR_EMPTY_CYCLES, (
                f"write port {p}, {length} bytes: first W beat {first_w - req.data_done} cycles "
                f"after the last client word")
    await tb.settle()

    # Full write queues: W held low, each queue takes WR_BUF_DEPTH beats, and the bulk one
    # a beat more, which waits in the W register
    tb.ram.w_channel.set_pause_generator(pause_generator(tb.rng, 1.0))
    bulk = tb.write(3, tb.place(4 * WR_BUF_DEPTH * BYTES, offset=0), 4 * WR_BUF_DEPTH * BYTES)
    await tb.run(100, until=lambda: len(bulk.word_cycles) > 0)
    urgent = tb.write(0, tb.place(2 * WR_BUF_DEPTH * BYTES, offset=0), 2 * WR_BUF_DEPTH * BYTES)
    for _ in range(300):
        await tb.step()
    assert len(bulk.word_cycles) == WR_BUF_DEPTH + 1, f"bulk queue took {len(bulk.word_cycles)} beats"
    assert len(urgent.word_cycles) == WR_BUF_DEPTH, f"urgent queue took {len(urgent.word_cycles)} beats"

    # Drained from full, W carries a beat in every cycle until both requests are out
    tb.ram.w_channel.set_pause_generator(pause_generator(tb.rng, 0.0))
    start = len(tb.w_cycles)
    await tb.run(2000)
    beats = tb.w_cycles[start:]
    assert len(beats) == bulk.beats + urgent.beats
    gaps = [b - a for a, b in zip(beats, beats[1:]) if b - a != 1]
    assert not gaps, f"W idle between beats after a full queue: gaps {gaps}"
    await tb.settle()

    # Full read buffer: two clients hold their responses until every slot holds 16 beats
    tb.rsp_ready_p[0] = tb.rsp_ready_p[4] = 0.0
    held = [tb.read(0, RD_WINDOW, RD_SLOTS * BURST_MAX * BYTES)]
    await tb.run(200, until=lambda: len(held[0].bursts) == RD_OPEN_BULK_MAX)
    held.append(tb.read(4, RD_WINDOW + 4 * RD_WINDOW_SIZE, RD_SLOTS * BURST_MAX * BYTES))
    for _ in range(300):
        await tb.step()
    assert [len(r.bursts) for r in held] == [RD_OPEN_BULK_MAX, 1]
    assert tb.rd_open == 0 and len(tb.r_cycles) == 2 + RD_SLOTS * BURST_MAX, "R beats still due"

    # Drained from full, the buffer hands over a beat in every cycle
    tb.rsp_ready_p[0] = tb.rsp_ready_p[4] = 1.0
    tb.frozen = True
    handed = []
    for _ in range(RD_SLOTS * BURST_MAX + 40):
        await tb.step()
        handed.append(value(dut.o_rd_rsp_valid) & value(dut.i_rd_rsp_ready) != 0)
    first = handed.index(True)
    run = handed[first:first + RD_SLOTS * BURST_MAX - 4]
    assert all(run), f"buffer drained with idle cycles: {run.count(False)} in the first {len(run)}"
    tb.frozen = False
    await tb.run(4000)
    await tb.settle()
    tb.finish()


@cocotb.test()
async def reset_in_mid_traffic(dut):
    tb = await bench(dut, build_seed(53))
    rng = tb.rng

    # The second reset leaves the read subordinate running, so stale R beats meet the block
    for k, (length, stale) in enumerate(((1, False), (4, True))):
        for p in range(RD_PORTS):
            for _ in range(6):
                tb.read(p, RD_WINDOW + p * RD_WINDOW_SIZE + rng.randrange(0x8000), rng.randint(1, 700))
        for p in range(WR_PORTS):
            for _ in range(5):
                n = rng.randint(1, 700)
                tb.write(p, tb.place(n), n)

        # Reset lands with reads and writes on every channel
        for _ in range(120 + 40 * k):
            await tb.step()
        assert tb.rd_open > 0 and tb.b_queue and any(tb.rd_expect), "reset would not meet traffic"
        await tb.reset(length, stale_reads=stale)

        # Fresh transfers offered in the first cycle after reset, reads held back while stale beats drain
        offset = 0x9000 + 0x800 * k
        reads = [tb.read(p, RD_WINDOW + p * RD_WINDOW_SIZE + offset + 3 * p, 50 + 30 * p)
                 for p in range(RD_PORTS)]
        writes = [tb.write(p, tb.place(40 + 20 * p), 40 + 20 * p) for p in range(WR_PORTS)]
        tb.rd_at = [0] * RD_PORTS
        tb.wr_at = [0] * WR_PORTS
        if stale:
            tb.rd_at = [tb.cycle + 1000] * RD_PORTS
            await tb.run(200, until=lambda: not any(tb.ar_queue.values()) and tb.r_beat is None)
            assert tb.stale_beats > 0
            tb.rd_at = [0] * RD_PORTS
        await tb.step()
        assert value(dut.i_rd_req_valid) == (1 << RD_PORTS) - 1
        if not stale:
            assert value(dut.i_wr_req_valid) == (1 << WR_PORTS) - 1

        await tb.run(10000)
        await tb.settle()
        assert all(r.done is not None for r in reads + writes)
    tb.finish()


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_dma(build):
    irb_unit.run("irb_dma", build, "test_dma")
