import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from tb.runner import ROOT, run

CYCLES = 4000


async def reset(dut):
    # write before the first evaluation, which could otherwise see a random rising clock edge
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    dut.push_i.value = 0
    dut.pop_i.value = 0
    dut.data_i.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1


@cocotb.test()
async def fifo_random(dut):
    depth = int(dut.DEPTH.value)
    await reset(dut)

    model = deque()
    pushes = 0
    pops = 0
    for cycle in range(CYCLES):
        await FallingEdge(dut.clk_i)

        # bias the traffic so that the fill level sweeps empty and full
        phase = (cycle // 200) % 3
        push_rate, pop_rate = [(0.8, 0.3), (0.3, 0.8), (0.6, 0.6)][phase]

        assert int(dut.count_o.value) == len(model)
        assert int(dut.empty_o.value) == (len(model) == 0)
        assert int(dut.full_o.value) == (len(model) == depth)
        if model:
            assert int(dut.data_o.value) == model[0]

        push = len(model) < depth and random.random() < push_rate
        pop = len(model) > 0 and random.random() < pop_rate
        data = random.getrandbits(8)
        dut.push_i.value = int(push)
        dut.pop_i.value = int(pop)
        dut.data_i.value = data

        await RisingEdge(dut.clk_i)
        if pop:
            model.popleft()
            pops += 1
        if push:
            model.append(data)
            pushes += 1

    assert pushes > CYCLES // 4 and pops > CYCLES // 4


@pytest.mark.parametrize("depth", [4, 5])
def test_fifo(depth):
    run(
        "test_fifo",
        "sch_fifo",
        parameters={"DEPTH": depth},
        file_list=None,
        extra_sources=[ROOT / "rtl" / "sch_fifo.sv"],
        seed=depth,
    )
