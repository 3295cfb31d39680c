import cocotb

from jtp.tb.bench import JtpBench, Scenario
from jtp_traffic import random_run

CROSSINGS = 600


@cocotb.test()
async def short_traffic(dut):
    # link faults, quarantine, bank swaps, register traffic and random TREADY at a 3 MHz accept
    # rate; every real-time record and every fragment is compared with the model
    scenario = Scenario(
        seed=int(cocotb.RANDOM_SEED),
        ready_probability=0.6,
        error_limit=48,
        stuck_limit=6,
        rejoin_count=12,
        latency=30,
    )
    bench = JtpBench(dut, scenario)
    await random_run(bench, CROSSINGS, rate_mhz=3.0, faults=0.01)
    bench.finish(minimum_fragments=25, minimum_records=CROSSINGS)
