# irb_recip_div: the k-fold clipping distances and reciprocals of every modulation, against the formula
import cocotb
import pytest
from cocotb.triggers import FallingEdge

import irb_unit

MODS = 3
COUNT_MAX = 15
AMP_SQ = 1024
RECIP_FRAC = 24
RECIP_W = 19
DMAX_W = 8

# A load step and one step per quotient bit
STEPS = RECIP_W + 1

# (p, dmax of BPSK, 16-QAM, 64-QAM): shared and distinct values, and the PARAMS extremes
CASES = [
    (8, (40, 40, 40)),
    (9, (70, 70, 70)),
    (8, (40, 52, 40)),
    (8, (40, 40, 33)),
    (9, (70, 64, 64)),
    (8, (40, 90, 120)),
    (1, (145, 1, 145)),
    (9, (64, 145, 97)),
    (3, (1, 2, 3)),
    (8, (8, 8, 8)),
    (9, (16, 16, 16)),
    (10, (32, 32, 32)),
    (8, (8, 31, 145)),
    (9, (145, 16, 17)),
    (10, (33, 145, 32)),
    (5, (1, 1, 1)),
    (7, (4, 5, 145)),
]

# The largest reciprocal of each p, at count 1 and its least dmax
LARGEST = {8: 522_240, 9: 523_264, 10: 523_776}


def expected(p, dmax, k):
    dist = k * k * dmax * AMP_SQ
    return dist, ((1 << p) - 1) * (1 << RECIP_FRAC) // dist


async def divide(dut, p, dmaxes):
    """Starts one run and collects its writes until the divider is idle; returns writes and cycles."""
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 1
    dut.i_p.value = p
    dut.i_dmax.value = sum(d << (DMAX_W * b) for b, d in enumerate(dmaxes))
    await FallingEdge(dut.i_clk)
    dut.i_start.value = 0
    writes = []
    cycles = 0
    while int(dut.o_busy.value):
        if int(dut.o_wr.value):
            par = dut.o_wr_par.value.to_unsigned()
            writes.append((dut.o_wr_mods.value.to_unsigned(), dut.o_wr_count.value.to_unsigned(),
                           par >> RECIP_W, par & ((1 << RECIP_W) - 1)))
        await FallingEdge(dut.i_clk)
        cycles += 1
        assert cycles < 4 * MODS * COUNT_MAX * STEPS, "divider never went idle"
    return writes, cycles


@cocotb.test()
async def every_modulation(dut):
    dut.i_start.value = 0
    await irb_unit.start(dut)
    for p, dmaxes in CASES:
        writes, cycles = await divide(dut, p, dmaxes)
        got = {}
        for mods, count, dist, recip in writes:
            assert mods, f"p {p} dmax {dmaxes}: write of count {count} names no modulation"
            for b in range(MODS):
                if mods >> b & 1:
                    assert (b, count) not in got, f"p {p} dmax {dmaxes}: modulation {b} count {count} twice"
                    got[(b, count)] = (dist, recip)
        for b in range(MODS):
            for k in range(1, COUNT_MAX + 1):
                want = expected(p, dmaxes[b], k)
                assert got.get((b, k)) == want, \
                    f"p {p} dmax {dmaxes}: modulation {b} count {k} expected {want}, seen {got.get((b, k))}"
        if dmaxes[0] == (1 << p) // 32 and p in LARGEST:
            assert got[(0, 1)][1] == LARGEST[p], f"p {p} dmax {dmaxes[0]}: largest reciprocal {got[(0, 1)]}"

        # One run of 15 divisions per distinct dmax
        runs = len(set(dmaxes))
        assert len(writes) == runs * COUNT_MAX
        assert cycles == runs * COUNT_MAX * STEPS + 1, f"p {p} dmax {dmaxes}: busy {cycles} cycles"


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_recip_div(build):
    irb_unit.run("irb_recip_div", build, "test_recip_div")
