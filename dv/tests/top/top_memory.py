# System memory on the manager port: AxiRam storage with latency, reordering and error regions
import logging
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiRamRead, AxiRamWrite, AxiResp
from cocotbext.axi.memory import Memory

BEAT = 16


def pauses(rng, busy):
    while True:
        yield rng.random() < busy


@dataclass
class Region:
    start: int
    end: int
    resp: AxiResp
    reads: bool
    writes: bool


class Faults:
    """Byte ranges that answer SLVERR or DECERR."""

    def __init__(self):
        self.regions = []

    def add(self, start, length, resp, reads=True, writes=True):
        region = Region(start, start + length, resp, reads, writes)
        self.regions.append(region)
        return region

    def remove(self, region):
        self.regions.remove(region)

    def clear(self):
        self.regions.clear()

    def resp(self, start, end, write):
        worst = AxiResp.OKAY
        for region in self.regions:
            if (region.writes if write else region.reads) and start < region.end and region.start < end:
                worst = max(worst, region.resp)
        return worst


@dataclass
class Burst:
    due: int
    rid: int
    addr: int
    beats: int
    sent: int = 0


class LatencyRead(AxiRamRead):
    """Answers each burst after a random latency, IDs interleaved beat by beat, order kept per ID."""

    def __init__(self, bus, clock, reset, mem, faults, rng):
        self.faults = faults
        self.rng = rng
        self.latency = (2, 30)
        self.interleave = 0.3
        self.bursts = deque()
        self.current = None
        self.now = 0
        self._respond_cr = None
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    def _handle_reset(self, state):
        super()._handle_reset(state)
        if state:
            if self._respond_cr is not None:
                self._respond_cr.kill()
                self._respond_cr = None
            self.bursts.clear()
            self.current = None
        elif self._respond_cr is None:
            self._respond_cr = cocotb.start_soon(self._respond())

    async def _process_read(self):
        while True:
            ar = await self.ar_channel.recv()
            low, high = self.latency
            self.bursts.append(Burst(self.now + self.rng.randint(low, high), int(ar.arid), int(ar.araddr),
                                     int(ar.arlen) + 1))

    def _pick(self):
        heads = {}
        for burst in self.bursts:
            heads.setdefault(burst.rid, burst)
        ready = [burst for burst in heads.values() if burst.due <= self.now]
        if not ready:
            return None
        if self.current in ready and self.rng.random() >= self.interleave:
            return self.current
        return self.rng.choice(ready)

    async def _respond(self):
        while True:
            await RisingEdge(self.clock)
            self.now += 1
            if self.r_channel.count() >= 2:
                continue
            burst = self._pick()
            if burst is None:
                continue
            self.current = burst
            addr = burst.addr + BEAT * burst.sent
            beat = self.r_channel._transaction_obj()
            beat.rid = burst.rid
            beat.rdata = int.from_bytes(self.read(addr % self.size, BEAT), "little")
            beat.rresp = self.faults.resp(addr, addr + BEAT, write=False)
            burst.sent += 1
            beat.rlast = burst.sent == burst.beats
            if beat.rlast:
                self.bursts.remove(burst)
                self.current = None
            self.r_channel.send_nowait(beat)


class FaultyWrite(AxiRamWrite):
    """Writes strobed bytes, except in error regions, whose bursts get the region's response."""

    def __init__(self, bus, clock, reset, mem, faults):
        self.faults = faults
        super().__init__(bus, clock, reset, reset_active_level=False, mem=mem)

    async def _process_write(self):
        while True:
            aw = await self.aw_channel.recv()
            addr = int(aw.awaddr)
            resp = AxiResp.OKAY
            for n in range(int(aw.awlen) + 1):
                w = await self.w_channel.recv()
                beat = addr + BEAT * n
                data = int(w.wdata).to_bytes(BEAT, "little")
                strb = int(w.wstrb)
                lanes = [i for i in range(BEAT) if strb >> i & 1]
                if not lanes:
                    continue
                bad = self.faults.resp(beat + lanes[0], beat + lanes[-1] + 1, write=True)
                if bad != AxiResp.OKAY:
                    resp = max(resp, bad)
                    continue
                for i in lanes:
                    self.write((beat + i) % self.size, data[i:i + 1])
            b = self.b_channel._transaction_obj()
            b.bid = int(aw.awid)
            b.bresp = resp
            await self.b_channel.send(b)


class SystemMemory(Memory):
    def __init__(self, dut, size, rng):
        super().__init__(size)
        self.faults = Faults()
        self.rng = rng
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.write_if = FaultyWrite(bus.write, dut.i_clk, dut.i_rst_n, self.mem, self.faults)
        self.read_if = LatencyRead(bus.read, dut.i_clk, dut.i_rst_n, self.mem, self.faults, rng)
        for port in (self.write_if, self.read_if):
            port.log.setLevel(logging.WARNING)

    def set_pauses(self, ar=0.0, r=0.0, aw=0.0, w=0.0, b=0.0):
        self.read_if.ar_channel.set_pause_generator(pauses(self.rng, ar) if ar else None)
        self.read_if.r_channel.set_pause_generator(pauses(self.rng, r) if r else None)
        self.write_if.aw_channel.set_pause_generator(pauses(self.rng, aw) if aw else None)
        self.write_if.w_channel.set_pause_generator(pauses(self.rng, w) if w else None)
        self.write_if.b_channel.set_pause_generator(pauses(self.rng, b) if b else None)

    def set_latency(self, low, high):
        self.read_if.latency = (low, high)
