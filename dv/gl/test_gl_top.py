import cocotb
from cocotb.triggers import Timer

import test_top_builds


@cocotb.test()
async def random_traffic(dut):
    # The netlist starts at x, and the first clock write at time 0 is a falling edge on which the
    # bench reads the outputs. Reset and clock are set low one nanosecond before the bench starts,
    # so that the reset has reached every output by then.
    dut.clk_i.value = 0
    dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    await test_top_builds.random_traffic.func(dut)
