# Interrupt coalescing: record count, acknowledgement, threshold, age timer and count saturation
import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

import irb_unit
from irb_unit import bit

COUNT_MAX = 0xFFFF


def idle(dut):
    dut.i_record.value = 0
    dut.i_ack.value = 0
    dut.i_ack_count.value = 0


async def step(dut, record=0, ack=None):
    dut.i_record.value = record
    dut.i_ack.value = int(ack is not None)
    dut.i_ack_count.value = ack or 0
    await FallingEdge(dut.i_clk)
    idle(dut)


def expect(dut, count, irq, what):
    seen = (int(dut.o_count.value), bit(dut.o_irq))
    assert seen == (count, irq), f"{what}: o_count, o_irq {seen}, expected {(count, irq)}"


async def settle(dut):
    await ClockCycles(dut.i_clk, 2)
    await FallingEdge(dut.i_clk)


async def started(dut, thresh, timer):
    idle(dut)
    dut.i_thresh.value = thresh
    dut.i_timer.value = timer
    dut.i_fatal.value = 0
    await irb_unit.start(dut)
    await FallingEdge(dut.i_clk)
    expect(dut, 0, 0, "after reset")


@cocotb.test()
async def count_and_threshold(dut):
    await started(dut, 3, 0)
    for count in (1, 2):
        await step(dut, record=1)
        await settle(dut)
        expect(dut, count, 0, f"{count} records under IRQ_THRESH 3")
    await step(dut, record=1)
    await settle(dut)
    expect(dut, 3, 1, "three records at IRQ_THRESH 3")

    # An acknowledgement in the cycle of a record takes effect together with it
    await step(dut, record=1, ack=2)
    await settle(dut)
    expect(dut, 2, 0, "a record and an acknowledgement of two in one cycle")
    await step(dut, record=1, ack=5)
    await settle(dut)
    expect(dut, 0, 0, "a record and an acknowledgement larger than the count in one cycle")
    await step(dut, record=1)
    await step(dut, ack=5)
    await settle(dut)
    expect(dut, 0, 0, "an acknowledgement larger than the count")

    dut.i_fatal.value = 1
    await settle(dut)
    expect(dut, 0, 1, "fatal error with no records")


@cocotb.test()
async def count_saturates(dut):
    await started(dut, COUNT_MAX, 0)

    # One record every cycle, up to and past the largest count
    dut.i_record.value = 1
    await ClockCycles(dut.i_clk, COUNT_MAX)
    await FallingEdge(dut.i_clk)
    idle(dut)
    await settle(dut)
    expect(dut, COUNT_MAX, 1, f"{COUNT_MAX} records at IRQ_THRESH 0x{COUNT_MAX:x}")
    dut.i_record.value = 1
    await ClockCycles(dut.i_clk, 40)
    await FallingEdge(dut.i_clk)
    idle(dut)
    await settle(dut)
    expect(dut, COUNT_MAX, 1, "records past the largest count")

    await step(dut, ack=1)
    await settle(dut)
    expect(dut, COUNT_MAX - 1, 0, "one record acknowledged from the saturated count")
    await step(dut, ack=COUNT_MAX)
    await settle(dut)
    expect(dut, 0, 0, "every record acknowledged")


@cocotb.test()
async def age_timer(dut):
    timer = 40
    await started(dut, 0, timer)
    await step(dut, record=1)
    rise = 0
    while not bit(dut.o_irq) and rise < 3 * timer:
        await FallingEdge(dut.i_clk)
        rise += 1
    assert timer - 2 <= rise <= timer + 2, f"o_irq rose {rise} cycles after the record with IRQ_TIMER {timer}"

    # Every acknowledgement restarts the age, also one of zero records
    await ClockCycles(dut.i_clk, 3 * timer)
    await FallingEdge(dut.i_clk)
    expect(dut, 1, 1, "o_irq held while the record waits")
    await step(dut, ack=0)
    await settle(dut)
    expect(dut, 1, 0, "just after an acknowledgement of zero records")
    await ClockCycles(dut.i_clk, timer)
    await FallingEdge(dut.i_clk)
    expect(dut, 1, 1, "a timer period after the acknowledgement")

    # No age without records
    await step(dut, ack=1)
    await ClockCycles(dut.i_clk, 3 * timer)
    await FallingEdge(dut.i_clk)
    expect(dut, 0, 0, "no records left")


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_host_irq(build):
    irb_unit.run("irb_host_irq", build, "test_host_irq")
