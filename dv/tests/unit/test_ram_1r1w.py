# irb_ram_1r1w against a word array, in its flip-flop and macro forms
import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import irb_unit

RD_LAT = 2

# Shapes and the form irb_ram_1r1w picks for them (flip-flops, one macro, macros tiled in depth
# and width)
SHAPES = {
    "ff_8x16": (8, 16),
    "ff_5x3": (5, 3),
    "rf_32x46": (32, 46),
    "rf_128x64": (128, 64),
    "rf_tiled_200x100": (200, 100),
}


def value(handle):
    text = str(handle.value)
    if any(c not in "01" for c in text):
        raise AssertionError(f"{handle._name} is {text}")
    return int(text, 2)


class Bench:
    def __init__(self, dut, depth, width, rng):
        self.dut = dut
        self.depth = depth
        self.width = width
        self.rng = rng
        self.mem = {}
        self.pending = [None] * RD_LAT
        self.held = None
        self.checked = 0
        self.old_reads = 0

    def idle(self):
        self.dut.i_rd_en.value = 0
        self.dut.i_wr_en.value = 0
        self.dut.i_rd_addr.value = self.rng.randrange(self.depth)
        self.dut.i_wr_addr.value = self.rng.randrange(self.depth)
        self.dut.i_wr_data.value = self.rng.getrandbits(self.width)

    async def cycle(self, read=None, write=None):
        """Drives one cycle at the falling edge and checks the read that returns in it."""
        await FallingEdge(self.dut.i_clk)
        due = self.pending.pop(0)
        if due is not None:
            self.held = due
        if self.held is not None:
            seen = value(self.dut.o_rd_data)
            assert seen == self.held[1], (
                f"read of address {self.held[0]}: expected {self.held[1]:#x}, seen {seen:#x}")
            self.checked += 1

        self.idle()
        entry = None
        if read is not None:
            assert read in self.mem, f"bench reads address {read} before writing it"
            self.dut.i_rd_en.value = 1
            self.dut.i_rd_addr.value = read
            entry = (read, self.mem[read])
        if write is not None:
            address, data = write
            self.dut.i_wr_en.value = 1
            self.dut.i_wr_addr.value = address
            self.dut.i_wr_data.value = data
            if read == address and self.mem[read] != data:
                self.old_reads += 1
            self.mem[address] = data
        self.pending.append(entry)

    async def drain(self):
        for _ in range(RD_LAT + 2):
            await self.cycle()


@cocotb.test()
async def fill_read_and_overwrite(dut):
    """Fills every address, reads each back, then reads and writes at random every cycle."""
    depth, width = int(os.environ["RAM_DEPTH"]), int(os.environ["RAM_WIDTH"])
    rng = random.Random(int(os.environ.get("RAM_SEED", "1")))
    bench = Bench(dut, depth, width, rng)
    bench.idle()
    await irb_unit.start(dut)

    # Fill with a read of the previous address each cycle
    for address in range(depth):
        read = address - 1 if address else None
        await bench.cycle(read=read, write=(address, rng.getrandbits(width)))

    # Read back in order, then hold the last word through idle cycles
    for address in range(depth):
        await bench.cycle(read=address)
    for _ in range(5):
        await bench.cycle()

    # A read of the address written in the same cycle sees the old word
    for _ in range(3 * depth):
        address = rng.randrange(depth)
        await bench.cycle(read=address, write=(address, rng.getrandbits(width)))

    # Both ports at random, with gaps and repeats
    for _ in range(2000):
        read = rng.randrange(depth) if rng.random() < 0.8 else None
        write = (rng.randrange(depth), rng.getrandbits(width)) if rng.random() < 0.8 else None
        if write and read is not None and rng.random() < 0.2:
            write = (read, write[1])
        await bench.cycle(read=read, write=write)
    await bench.drain()

    assert bench.old_reads > depth, f"only {bench.old_reads} reads met a write to their address"
    assert bench.checked > 2 * depth + 2000


@pytest.mark.parametrize("shape", sorted(SHAPES))
@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_ram_1r1w(build, shape):
    depth, width = SHAPES[shape]
    irb_unit.run("irb_ram_1r1w", build, "test_ram_1r1w", parameters={"DEPTH": depth, "WIDTH": width},
                 variant=shape, extra_env={"RAM_DEPTH": str(depth), "RAM_WIDTH": str(width)})
