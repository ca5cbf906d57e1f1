# The small build's irb_top netlist in Icarus: reset from X and one decode against the model
import json
import os
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import top_bench
from top_bench import Bench

IDLE_CYCLES = 100
CODE = "c64_142_small"


def unknown_bits(handle):
    return sum(1 for c in str(handle.value) if c not in "01")


def write_speed(dut, name, cycles, seconds):
    """Simulated cycles and wall time of a test, for the summary."""
    path = os.environ.get("GLS_SPEED_OUT")
    if not path:
        return
    dut._log.info("%s: %d cycles in %.0f s, %.2f cycles per second", name, cycles, seconds, cycles / seconds)
    with open(path, "w") as out:
        json.dump({"test": name, "cycles": cycles, "seconds": seconds}, out)


@cocotb.test()
async def reset_from_x(dut):
    inputs = os.environ["GLS_INPUTS"].split()
    outputs = os.environ["GLS_OUTPUTS"].split()
    control = os.environ["GLS_CONTROL"].split()
    assert control and set(control) <= set(outputs), f"not outputs: {set(control) - set(outputs)}"

    # Every input low: no valid, no ready, reset asserted
    for name in inputs:
        if name != "i_clk":
            getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    dut.i_clk.value = 0
    await Timer(1, unit="ns")

    before = {name: unknown_bits(getattr(dut, name)) for name in outputs}
    dut._log.info("unknown output bits before the first clock edge: %d of %d",
                  sum(before.values()), sum(len(getattr(dut, name)) for name in outputs))
    assert sum(before.values()) > 0, "every output is known before the first clock edge: the start is not unknown"

    # One rising edge of reset, the least the interface allows
    began = time.monotonic()
    Clock(dut.i_clk, top_bench.CLOCK_NS, unit="ns").start(start_high=False)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    for cycle in range(IDLE_CYCLES):
        bad = {name: str(getattr(dut, name).value) for name in control if unknown_bits(getattr(dut, name))}
        assert not bad, f"cycle {cycle} after a one-cycle reset: unknown control outputs {bad}"
        await FallingEdge(dut.i_clk)

    after = {name: unknown_bits(getattr(dut, name)) for name in outputs}
    dut._log.info("control outputs known through %d cycles after reset: %s", IDLE_CYCLES, " ".join(control))
    dut._log.info("outputs still holding unknown bits: %s",
                  " ".join(f"{name}({count})" for name, count in after.items() if count) or "none")
    write_speed(dut, "reset_from_x", IDLE_CYCLES + 1, time.monotonic() - began)


@cocotb.test()
async def decode(dut):
    """A table load and one C64[142,71] frame of a few iterations, checked against the model."""
    began = time.monotonic()
    bench = Bench(dut, 401)
    await bench.start(busy=0.0)
    await bench.check_identity()
    await bench.configure()
    await bench.run_jobs([bench.load_job(f"load {CODE} into slot 0", 0, top_bench.irb_image.read_hex(CODE))])
    assert not bench.failures, "the code table did not load:\n" + "\n".join(bench.failures)

    table = top_bench.code_table(CODE)
    job = bench.decode_job(f"{table.name} Eb/N0 3.0", table, 0, 3.0, int(os.environ.get("GLS_MAX_ITER", "3")))
    bench.log.info("%s: model iterations %d converged %d", job, job.model.iterations, int(job.model.converged))
    await bench.run_jobs([job])
    bench.finish()
    write_speed(dut, "decode", bench.monitor.cycle, time.monotonic() - began)
