import cocotb

from jtp.model.jtp_model import (
    BANK_BASE,
    BANK_STRIDE,
    CTRL_CLEAR,
    CTRL_ENABLE,
    CTRL_TOWERS,
    LINK_CTRL,
    REG_BUSY_LEVEL,
    REG_CTRL,
    REG_STICKY,
    TABLE_BASE,
    TABLE_STRIDE,
)
from jtp.tb.bench import JtpBench


def add_link_faults(bench: JtpBench, rate: float = 0.01):
    for faults in bench.links.faults:
        faults.frame_error = rate
        faults.bcid_slip = rate
        faults.drop = rate
        faults.double = rate


def bad_spell(bench: JtpBench, link: int, first: int, length: int, fault: str = "frame_error"):
    for crossing in range(first, first + length):
        bench.links.faults[link].planned[crossing] = fault


async def register_traffic(bench: JtpBench, last_crossing: int):
    # writes and reads at random while the traffic runs: idle bank settings, swaps, forced
    # quarantine, tower readout, busy level, sticky and counter clears, delays and reads
    rng = bench.rng
    model = bench.model
    config = bench.config
    timing = bench.timing
    while timing.crossing < last_crossing:
        await bench.wait_cycles(rng.randrange(20, 200))
        choice = rng.random()
        if choice < 0.2:
            idle = 1 - model.active_bank
            if model.bank_writable(idle, bench.cycle + 4):
                for _ in range(rng.randrange(1, 6)):
                    if rng.random() < 0.5:
                        offset = rng.choice([0x00, 0x04, 0x08] + [0x20 + 4 * i for i in range(8)] + [0x40 + 4 * i for i in range(8)])
                        await bench.write(BANK_BASE + BANK_STRIDE * idle + offset, rng.randrange(1 << 32) & 0x80007FFF)
                    else:
                        offset = 0x30 * rng.randrange(config.links) + 4 * rng.randrange(12)
                        await bench.write(TABLE_BASE + TABLE_STRIDE * idle + offset, rng.choice([0, 1, 3, 8, 0x10000, 0x10005]))
            else:
                await bench.write(BANK_BASE + BANK_STRIDE * idle + 0x04, rng.randrange(1 << 15))
        elif choice < 0.3:
            if not model.armed:
                await bench.write(0x018, bench.upcoming_bcid(rng.randrange(2, 20)))
                await bench.write(0x01C, 1)
        elif choice < 0.4:
            link = rng.randrange(config.links)
            state = model.links[link]
            force = 0 if state.force else 2
            await bench.write(bench.link_address(link, LINK_CTRL), 0x5 | force | bench.delays[link] << 8)
        elif choice < 0.5:
            await bench.set_ctrl(True, rng.random() < 0.6)
        elif choice < 0.55:
            await bench.write(REG_BUSY_LEVEL, rng.randrange(8, 14) | rng.choice([64, 64, 200, 480]) << 16)
        elif choice < 0.6:
            await bench.write(REG_STICKY, rng.randrange(8))
        elif choice < 0.63:
            await bench.write(REG_CTRL, CTRL_ENABLE | int(model.towers_on) * CTRL_TOWERS | CTRL_CLEAR)
        elif choice < 0.7:
            link = rng.randrange(config.links)
            delay = rng.randrange(model.align)
            error = await bench.write(bench.link_address(link, LINK_CTRL), 0x5 | delay << 8 | (model.links[link].force << 1))
            if not error:
                bench.delays[link] = delay
                bench.links.delays[link] = delay
        else:
            for _ in range(rng.randrange(1, 4)):
                address = rng.choice([0x020, 0x024, 0x028] + list(range(0x100, 0x12C, 4)) + [bench.link_address(rng.randrange(config.links), rng.choice([0x0C, 0x10, 0x20, 0x24, 0x28]))])
                await bench.read(address)


async def random_run(bench: JtpBench, crossings: int, rate_mhz: float = 1.0, faults: float = 0.01, registers: bool = True):
    config = bench.config
    rng = bench.rng
    await bench.bring_up()
    add_link_faults(bench, faults)
    timing = bench.timing
    first = bench.plan_from(4)
    last = first + crossings
    timing.plan_poisson(rate_mhz, first, last, latency=bench.scenario.latency, spread=30)
    for _ in range(max(crossings // 200, 1)):
        link = rng.randrange(config.links)
        start = rng.randrange(first, last)
        bad_spell(bench, link, start, rng.randrange(4, 30), rng.choice(["frame_error", "drop", "bcid_slip"]))
    if registers:
        cocotb.start_soon(register_traffic(bench, last))
    await bench.run_until_crossing(last + 30)
    timing.requests = {}
    await bench.wait_cycles(400)
    await bench.drain()
    await bench.check_counters()
