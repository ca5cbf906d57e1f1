# irb_gf_mul against galois
import random
from collections import deque

import cocotb
import galois
import numpy as np
import pytest
from cocotb.triggers import FallingEdge

import irb_unit

GF_MUL_LAT = 2

# Field polynomials from the specification, given explicitly so the check does not lean on galois defaults
POLY = {64: 0b1011011, 256: 0b100011101}


def product_table(q):
    gf = galois.GF(q, irreducible_poly=galois.Poly.Int(POLY[q]))
    elements = gf.elements
    return (elements[:, None] * elements[None, :]).view(np.ndarray).astype(int)


async def stream(dut, pairs):
    """Drives one (q, a, b) per cycle and checks every product GF_MUL_LAT cycles later."""
    await irb_unit.start(dut)
    table = {q: product_table(q) for q in {q for q, _, _ in pairs}}
    pending = deque()
    checked = 0
    for cycle in range(len(pairs) + GF_MUL_LAT):
        await FallingEdge(dut.i_clk)
        if pending and pending[0][0] + GF_MUL_LAT == cycle:
            _, q, a, b = pending.popleft()
            expected = int(table[q][a, b])
            seen = dut.o_p.value.to_unsigned()
            assert seen == expected, f"GF({q}) {a} x {b}: expected {expected}, seen {seen}"
            checked += 1
        if cycle < len(pairs):
            q, a, b = pairs[cycle]
            dut.i_field.value = irb_unit.FIELD_CODE[q]
            dut.i_a.value = a
            dut.i_b.value = b
            pending.append((cycle, q, a, b))
    assert checked == len(pairs)


@cocotb.test()
async def gf64_exhaustive(dut):
    pairs = [(64, a, b) for a in range(64) for b in range(64)]
    await stream(dut, pairs)


@cocotb.test(skip=256 not in irb_unit.sim_fields())
async def gf256_random(dut):
    rng = random.Random(256)
    pairs = [(256, a, b) for a in range(256) for b in (0, 1, 2, 255)]
    pairs += [(256, rng.randrange(256), rng.randrange(256)) for _ in range(12000)]
    await stream(dut, pairs)


@cocotb.test()
async def field_switch(dut):
    lay = irb_unit.current_layout()
    rng = random.Random(7)
    pairs = []
    for _ in range(400):
        q = rng.choice(lay.fields)
        pairs += [(q, rng.randrange(q), rng.randrange(q)) for _ in range(rng.randint(1, 4))]
    await stream(dut, pairs)


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_gf_mul(build):
    irb_unit.run("irb_gf_mul", build, "test_gf_mul")
