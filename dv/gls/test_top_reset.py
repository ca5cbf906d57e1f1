# Reset from a random state on irb_top with unit netlists in place of their RTL
import json
import os
import re

import cocotb
from cocotb.triggers import FallingEdge, Timer

from top_bench import Bench

IDLE_CYCLES = 100
INDEXED = re.compile(r"(\w+)\[(\d+)\]$")


def handle_at(dut, path):
    """The handle of a dotted path below irb_top, such as u_decoder.u_core.g_pipe[0].u_pipe.o_valid."""
    handle = dut
    for part in path.split("."):
        if match := INDEXED.match(part):
            handle = getattr(handle, match.group(1))[int(match.group(2))]
        else:
            handle = getattr(handle, part)
    return handle


def probes(dut, paths):
    return {path: handle_at(dut, path) for path in paths}


def values(handles):
    return {path: str(handle.value) for path, handle in handles.items()}


@cocotb.test()
async def reset_from_random_state(dut):
    seed = int(os.environ["GLS_SEED"])
    with open(os.environ["GLS_PROBES"]) as text:
        listed = json.load(text)
    outputs = probes(dut, listed["outputs"])
    control = probes(dut, listed["control"])
    assert outputs and control, "no netlist outputs to watch"
    bench = Bench(dut, seed)

    # Every flip-flop holds its random start value until the first edge
    dut.i_rst_n.value = 0
    dut.i_clk.value = 0
    await Timer(1, unit="ns")
    before = values(outputs)

    # Five-cycle reset, then idle
    await bench.start(busy=0.0)
    after = []
    for _ in range(IDLE_CYCLES):
        after.append(values(control))
        await FallingEdge(dut.i_clk)

    # The register port answers in the first cycles of work
    await bench.check_identity()
    bench.finish()

    with open(os.environ["GLS_TRACE_OUT"], "w") as out:
        json.dump({"seed": seed, "before": before, "after": after}, out)
