# Reset from an unknown state on a unit's netlist
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

IDLE_CYCLES = 100


def names(variable):
    return os.environ.get(variable, "").split()


def unknown_bits(handle):
    return sum(1 for c in str(handle.value) if c not in "01")


@cocotb.test()
async def reset_from_x(dut):
    inputs = names("GLS_INPUTS")
    outputs = names("GLS_OUTPUTS")
    control = names("GLS_CONTROL")
    reset_cycles = int(os.environ["GLS_RESET_CYCLES"])
    assert control, "no control outputs named"
    assert set(control) <= set(outputs), f"not outputs: {set(control) - set(outputs)}"
    assert "i_clk" in inputs and "i_rst_n" in inputs

    # Every input low: no valid, no ready, no flush, reset asserted
    for name in inputs:
        if name != "i_clk":
            getattr(dut, name).value = 0
    dut.i_rst_n.value = 0
    dut.i_clk.value = 0
    await Timer(1, unit="ns")

    # Every flip-flop starts unknown, so some output bit must be unknown before the first edge
    before = {name: unknown_bits(getattr(dut, name)) for name in outputs}
    dut._log.info("unknown output bits before the first clock edge: %d of %d",
                  sum(before.values()), sum(len(getattr(dut, name)) for name in outputs))
    assert sum(before.values()) > 0, "every output is known before the first clock edge: the start is not unknown"

    # The first rising edge comes 1 ns after the clock starts low
    Clock(dut.i_clk, 2, unit="ns").start(start_high=False)
    for _ in range(reset_cycles):
        await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1

    # Control outputs known from the reset edge on, through the idle cycles after reset
    for cycle in range(IDLE_CYCLES):
        bad = {name: str(getattr(dut, name).value) for name in control if unknown_bits(getattr(dut, name))}
        assert not bad, f"cycle {cycle} after the {reset_cycles}-cycle reset: unknown control outputs {bad}"
        await FallingEdge(dut.i_clk)

    after = {name: unknown_bits(getattr(dut, name)) for name in outputs}
    dut._log.info("control outputs known in %d cycles after reset: %s", IDLE_CYCLES, " ".join(control))
    dut._log.info("data outputs still holding unknown bits: %s",
                  " ".join(f"{name}({count})" for name, count in after.items() if count) or "none")
