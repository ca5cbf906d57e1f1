# irb_out with random output jobs to memory and to the stream
import json
import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

import irb_unit

CTX_N = 2
BEAT_BYTES = 16
STREAM_BYTES = 8
ADDR_W, LEN_W, TAG_W = 32, 20, 4
REQ_W = ADDR_W + LEN_W + TAG_W
JOBS = 40
RESET_CYCLES = 4
CYCLE_LIMIT = 20000
DECODE_GAP = 30

# Outputs checked every cycle, and data outputs checked in lanes while their valid bit is set
CONTROL = ("o_job_ready", "o_beat_ready", "o_wr_req_valid", "o_wr_data_valid", "m_axis_tvalid", "o_done_valid",
           "o_busy")
QUALIFIED = {
    "o_wr_req": ("o_wr_req_valid", REQ_W),
    "o_wr_data": ("o_wr_data_valid", 8 * BEAT_BYTES),
    "m_axis_tdata": ("m_axis_tvalid", 8 * STREAM_BYTES),
    "m_axis_tlast": ("m_axis_tvalid", 1),
    "m_axis_tid": ("m_axis_tvalid", 8),
    "o_done_ctx": ("o_done_valid", 1),
    "o_done_err": ("o_done_valid", 1),
    "o_done_end_ts": ("o_done_valid", 32),
}


def value(text):
    if any(c not in "01" for c in text):
        raise AssertionError(f"unknown bits in {text}")
    return int(text, 2)


def bytes_max():
    """The longest packet: every symbol of the largest code, m bits each."""
    lay = irb_unit.current_layout()
    return -(-lay.n_max * irb_unit.MBITS[max(lay.fields)] // 8)


class Job:
    def __init__(self, rng, index):
        self.index = index
        self.ctx = rng.randrange(CTX_N)
        self.stream = rng.random() < 0.5
        self.addr = rng.getrandbits(ADDR_W - 12) << 12 | rng.randrange(4096)
        longest = bytes_max()
        self.length = rng.choice([1, 8, 16, 17, longest, rng.randint(1, longest), rng.randint(1, longest)])
        # Unique tags tell the packets on the stream apart
        self.tag = (index * 37 + 11) % 256
        self.data = rng.randbytes(-(-self.length // BEAT_BYTES) * BEAT_BYTES)


class Bench:
    def __init__(self, dut, seed, held_ready):
        self.dut = dut
        self.held_ready = held_ready
        self.rng = random.Random(seed)
        self.jobs = [Job(self.rng, n) for n in range(JOBS)]
        self.job_queue = deque(self.jobs)
        self.packets = [deque() for _ in range(CTX_N)]
        self.packet = None
        self.packet_beat = 0
        self.next_packet = [0] * CTX_N
        self.req_ready = [False] * CTX_N
        self.data_ready = [False] * CTX_N
        self.mem_reqs = [deque() for _ in range(CTX_N)]
        self.mem_data = [deque() for _ in range(CTX_N)]
        self.memory = {}
        self.errors = 0
        self.write_errors = [0] * CTX_N
        self.done_pulses = [deque() for _ in range(CTX_N)]
        self.stream_jobs = [deque(job for job in self.jobs if job.stream and job.ctx == k) for k in range(CTX_N)]
        self.stream_job = None
        self.stream_bytes = bytearray()
        self.open_jobs = [deque() for _ in range(CTX_N)]
        self.done = 0
        self.transfers = dict(job=0, beat=0, req=0, data=0, stream=0, done=0)

    def check(self, condition, text):
        assert condition, f"cycle {self.cycle}: {text}"

    # Inputs for one cycle
    def drive(self, cycle):
        dut, rng = self.dut, self.rng
        dut.i_now.value = cycle & 0xFFFFFFFF
        dut.i_rst_n.value = int(cycle >= RESET_CYCLES)

        job = self.job_queue[0] if self.job_queue and cycle >= RESET_CYCLES and rng.random() < 0.5 else None

        dut.i_job_valid.value = int(job is not None)
        source = job or self.jobs[rng.randrange(len(self.jobs))]
        dut.i_job_ctx.value = source.ctx
        dut.i_job_dst_stream.value = int(source.stream)
        dut.i_job_dst_addr.value = source.addr
        dut.i_job_len.value = source.length
        dut.i_job_tag.value = source.tag
        self.offered_job = job

        # The core sends one packet at a time, oldest context queue first
        if self.packet is None:
            ready = [q for k, q in enumerate(self.packets) if q and max(q[0][0], self.next_packet[k]) <= cycle]
            if ready:
                self.packet = min(ready, key=lambda q: q[0][0]).popleft()[1]
                self.packet_beat = 0
        beat = self.packet is not None and rng.random() < 0.8
        beats = -(-self.packet.length // BEAT_BYTES) if self.packet else 1
        dut.i_beat_valid.value = int(beat)
        chunk = self.packet.data[BEAT_BYTES * self.packet_beat:BEAT_BYTES * (self.packet_beat + 1)] if beat else None
        dut.i_beat_data.value = int.from_bytes(chunk, "little") if beat else rng.getrandbits(8 * BEAT_BYTES)
        dut.i_beat_last.value = int(beat and self.packet_beat == beats - 1) if beat else rng.getrandbits(1)
        dut.i_beat_ctx.value = self.packet.ctx if beat else rng.getrandbits(1)
        self.offered_beat = beat

        done = err = 0
        for k in range(CTX_N):
            if self.done_pulses[k] and self.done_pulses[k][0][0] <= cycle:
                _, failed = self.done_pulses[k].popleft()
                done |= 1 << k
                err |= int(failed) << k
                self.write_errors[k] += failed
        # A held ready stays high from when it is raised until a transfer
        for k in range(CTX_N):
            if self.held_ready:
                self.req_ready[k] |= rng.random() < 0.3
                self.data_ready[k] |= rng.random() < 0.5
            else:
                self.req_ready[k] = rng.random() < 0.6
                self.data_ready[k] = rng.random() < 0.7
        dut.i_wr_req_ready.value = sum(int(ready) << k for k, ready in enumerate(self.req_ready))
        dut.i_wr_data_ready.value = sum(int(ready) << k for k, ready in enumerate(self.data_ready))
        dut.i_wr_done.value = done
        dut.i_wr_done_err.value = err
        dut.m_axis_tready.value = int(rng.random() < 0.7)
        dut.i_done_ready.value = int(rng.random() < 0.7)

    # Transfers at the coming clock edge
    def sample(self, cycle, out):
        self.cycle = cycle
        dut, rng = self.dut, self.rng
        if self.offered_job is not None and value(out["o_job_ready"]):
            job = self.job_queue.popleft()
            self.open_jobs[job.ctx].append(job)
            self.packets[job.ctx].append([cycle + rng.randrange(1, 12), job])
            self.transfers["job"] += 1

        if self.offered_beat and value(out["o_beat_ready"]):
            self.transfers["beat"] += 1
            self.packet_beat += 1
            if self.packet_beat == -(-self.packet.length // BEAT_BYTES):
                # A context decodes its next job for at least a few dozen cycles
                self.next_packet[self.packet.ctx] = cycle + rng.randrange(DECODE_GAP, 2 * DECODE_GAP)
                self.packet = None

        # Each write request takes ceil(len / 16) data words, its first byte at the request's address
        req_valid, req_ready = value(out["o_wr_req_valid"]), value(str(dut.i_wr_req_ready.value))
        data_valid, data_ready = value(out["o_wr_data_valid"]), value(str(dut.i_wr_data_ready.value))
        for k in range(CTX_N):
            if req_valid >> k & req_ready >> k & 1:
                self.req_ready[k] = False
                word = value(irb_unit.lane_bits(out["o_wr_req"], k, REQ_W))
                addr, length = word >> (LEN_W + TAG_W), word >> TAG_W & ((1 << LEN_W) - 1)
                self.check(length > 0, f"context {k}: write request of length 0")
                self.mem_reqs[k].append((addr, length))
                self.transfers["req"] += 1
            if data_valid >> k & data_ready >> k & 1:
                self.data_ready[k] = False
                word = value(irb_unit.lane_bits(out["o_wr_data"], k, 8 * BEAT_BYTES))
                self.mem_data[k].append(word.to_bytes(BEAT_BYTES, "little"))
                self.transfers["data"] += 1
            while self.mem_reqs[k] and len(self.mem_data[k]) >= -(-self.mem_reqs[k][0][1] // BEAT_BYTES):
                addr, length = self.mem_reqs[k].popleft()
                data = b"".join(self.mem_data[k].popleft() for _ in range(-(-length // BEAT_BYTES)))
                err = rng.random() < 0.25
                if not err:
                    for offset in range(length):
                        self.memory[(addr + offset) & 0xFFFFFFFF] = data[offset]
                self.done_pulses[k].append((cycle + rng.randrange(1, 12), err))

        if value(out["m_axis_tvalid"]) and value(str(dut.m_axis_tready.value)):
            tag = value(out["m_axis_tid"])
            if self.stream_job is None:
                heads = [q[0] for q in self.stream_jobs if q]
                job = next((j for j in heads if j.tag == tag), None)
                self.check(job is not None, f"stream packet with TID {tag}, expected one of {[j.tag for j in heads]}")
                self.stream_job = job
            job = self.stream_job
            self.stream_bytes += value(out["m_axis_tdata"]).to_bytes(STREAM_BYTES, "little")
            last = len(self.stream_bytes) >= job.length
            self.check(tag == job.tag, f"job {job.index}: TID {tag} inside the packet, expected {job.tag}")
            self.check(value(out["m_axis_tlast"]) == int(last), f"job {job.index}: TLAST {out['m_axis_tlast']}")
            if last:
                self.check(self.stream_bytes[:job.length] == job.data[:job.length], f"job {job.index}: stream data")
                self.stream_jobs[job.ctx].popleft()
                self.stream_job = None
                self.stream_bytes = bytearray()
            self.transfers["stream"] += 1

        # Done records in job order per context, an error only after a failed write
        if value(out["o_done_valid"]) and value(str(dut.i_done_ready.value)):
            ctx = value(out["o_done_ctx"])
            self.check(self.open_jobs[ctx], f"done for context {ctx} with no job open")
            job = self.open_jobs[ctx].popleft()
            err = value(out["o_done_err"])
            if job.stream:
                self.check(not err, f"job {job.index}: stream job done with an error")
                self.check(job not in self.stream_jobs[ctx], f"job {job.index}: done before its last stream beat")
            elif not err:
                addrs = [(job.addr + i) & 0xFFFFFFFF for i in range(job.length)]
                missing = sum(a not in self.memory for a in addrs)
                self.check(not missing, f"job {job.index}: {missing} of {job.length} bytes never written")
                self.check(bytes(self.memory[a] for a in addrs) == job.data[:job.length],
                           f"job {job.index}: memory does not hold the packet")
            else:
                self.check(self.write_errors[ctx], f"job {job.index}: done with an error, but no write failed")
                self.write_errors[ctx] = 0
                self.errors += 1
            self.done += 1
            self.transfers["done"] += 1


def read_outputs(dut):
    return {name: str(getattr(dut, name).value) for name in (*CONTROL, *QUALIFIED)}


def compare(cycle, seen, expected):
    """Control outputs must be known and equal; data lanes only while the RTL's valid bit is set."""
    for name in CONTROL:
        assert seen[name] == expected[name], f"cycle {cycle}: {name} {seen[name]}, RTL {expected[name]}"
    for name, (valid, width) in QUALIFIED.items():
        bits = expected[valid]
        for k in range(len(bits)):
            if bits[len(bits) - 1 - k] == "1":
                got, want = irb_unit.lane_bits(seen[name], k, width), irb_unit.lane_bits(expected[name], k, width)
                assert got == want, f"cycle {cycle}: {name} lane {k} {got}, RTL {want}"


async def run_traffic(dut, held_ready):
    bench = Bench(dut, 1, held_ready)
    trace_out = os.environ.get("GLS_TRACE_OUT")
    reference = os.environ.get("GLS_REFERENCE")
    expected = json.loads(open(reference).read()) if reference else None
    trace = []

    Clock(dut.i_clk, 2, unit="ns").start(start_high=False)
    for cycle in range(CYCLE_LIMIT):
        await FallingEdge(dut.i_clk)
        bench.drive(cycle)
        await ReadOnly()
        out = read_outputs(dut)
        if cycle >= RESET_CYCLES:
            if expected is not None:
                assert cycle - RESET_CYCLES < len(expected), f"cycle {cycle}: the RTL trace ended"
                compare(cycle, out, expected[cycle - RESET_CYCLES])
            trace.append(out)
            bench.sample(cycle, out)
        if bench.done == JOBS and not any(bench.done_pulses):
            break

    assert bench.done == JOBS, f"{bench.done} of {JOBS} jobs done in {CYCLE_LIMIT} cycles"
    assert not any(bench.mem_reqs) and not any(bench.mem_data), "write requests or data left unmatched"
    assert bench.errors > 0 and bench.transfers["stream"] > 0, "no job ended with an error, or no stream job ran"
    if expected is not None:
        assert len(trace) == len(expected), f"{len(trace)} cycles, the RTL took {len(expected)}"
    dut._log.info("transfers in %d cycles: %s, %d jobs done with an error", len(trace), bench.transfers,
                  bench.errors)
    if trace_out:
        with open(trace_out, "w") as out_file:
            json.dump(trace, out_file)


@cocotb.test()
async def traffic(dut):
    # Also the gate-level test of irb_out, which compares the netlist with this test's RTL trace
    await run_traffic(dut, held_ready=True)


@cocotb.test()
async def traffic_toggling_ready(dut):
    await run_traffic(dut, held_ready=False)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_out(build):
    irb_unit.run("irb_out", build, "test_out")
