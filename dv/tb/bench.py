import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from model.filter_model import Coef
from model.rod_model import (
    LINK_BASE,
    LINK_STRIDE,
    REG_AMP_MIN,
    REG_BANK_WINDOW,
    REG_BUSY_LEVEL,
    REG_COEF_CMD,
    REG_CTRL,
    REG_LINK_CTRL,
    REG_LINK_HEALTH,
    REG_LINK_RAW,
    REG_LINK_STUCK,
    REG_ORBIT,
    REG_STAGING,
    BuildConfig,
    RodModel,
    staging_from_coef,
)
from model.weights import PulseShape, make_coef
from tb.apb_driver import ApbDriver
from tb.daq_monitor import DaqMonitor
from tb.link_driver import LinkDriver
from tb.timing_driver import TimingDriver

CLOCK_NS = 4

# consecutive cycles that a busy expectation must hold before the port is judged
BUSY_LAG = 24


@dataclass
class Scenario:
    seed: int = 1
    crossings: int = 2000
    latency: int = 100
    reaction: int = 4
    honor_busy: bool = True
    orbit: int = 3564
    first_bcid: int = 3400
    window: tuple = (7, 7)
    offset: tuple | None = None
    delays: list | None = None
    links_enabled: list | None = None
    random_channels: int = 2
    threshold_fraction: float = 0.8
    raw_rate: int | None = None
    raw_burst: int | None = None
    error_limit: int | None = None
    stuck_limit: int | None = None
    rejoin_count: int = 0x100
    ready_probability: float = 1.0
    prompt_read: bool = False
    raw_drop_allowed: bool = True
    out_of_time: float = 0.002
    amp_min: int | None = None
    extra_writes: list = field(default_factory=list)


def config_from_dut(dut) -> BuildConfig:
    return BuildConfig(
        links=int(dut.LINKS.value),
        channels=int(dut.CHANNELS.value),
        max_window=int(dut.MAX_WINDOW.value),
        sample_width=int(dut.SAMPLE_W.value),
        pipelines=int(dut.PIPES.value),
        record_fifo_depth=int(dut.REC_DEPTH.value),
        raw_fifo_depth=int(dut.RAW_DEPTH.value),
    )


def random_coef(rng: random.Random, config: BuildConfig) -> Coef:
    span = rng.choice([1 << 15, 1 << 12, 1 << 10])

    def draw(count):
        return [rng.randrange(-span, span) for _ in range(count)]

    return Coef(
        a=draw(9),
        b=draw(9),
        g=[rng.randrange(-(1 << 15), 1 << 15) for _ in range(9)],
        h=[rng.randrange(-(1 << 15), 1 << 15) for _ in range(9)],
        k1=rng.randrange(-(1 << 15), 1 << 15),
        k2=rng.randrange(-(1 << 15), 1 << 15),
        calib=rng.randrange(1 << 16),
        threshold=rng.randrange(20000, 1 << 15),
    )


class Bench:
    def __init__(self, dut, scenario: Scenario):
        self.dut = dut
        self.scenario = scenario
        self.config = config_from_dut(dut)
        config = self.config
        self.rng = random.Random(scenario.seed)
        self.np_rng = np.random.default_rng(scenario.seed)
        self.model = RodModel(config, prompt_read=scenario.prompt_read, raw_drop_allowed=scenario.raw_drop_allowed)
        self.errors = []
        self.edge = 0
        self.reset_edges = 0
        self.in_reset = False
        self.release_edge = None

        self.delays = scenario.delays or [self.rng.randrange(4) for _ in range(config.links)]
        self.enabled = scenario.links_enabled or [True] * config.links
        offsets = scenario.offset or tuple(-(window // 2) for window in scenario.window)
        self.bank_window = [(scenario.window[bank], offsets[bank]) for bank in (0, 1)]

        self.timing = TimingDriver(
            self.rng,
            orbit=scenario.orbit,
            first_bcid=scenario.first_bcid,
            first_evid=self.rng.randrange(1 << 24),
            latency=scenario.latency,
            reaction=scenario.reaction,
            honor_busy=scenario.honor_busy,
        )
        self.links = LinkDriver(config, self.np_rng, scenario.crossings + 64, self.bcid_of, self.delays)
        self.apb = ApbDriver()
        self.daq = DaqMonitor(self.rng, scenario.ready_probability)
        self.daq.on_fragment = self.on_fragment
        self.coefs = [{}, {}]
        self.busy_streaks = {}
        self.busy_version = None
        self.busy_expected = None
        self.busy_checks = 0
        self.busy_rise_checks = 0
        self.link_busy_seen = [0] * config.links
        self.pulsed = 0

    def bcid_of(self, crossing: int) -> int:
        if crossing >= 0:
            return self.timing.bcid_of(crossing)
        return (self.timing.first_bcid + crossing) % self.timing.orbit

    def error(self, message: str):
        self.errors.append(f"edge {self.edge}: {message}")

    # stimulus planning
    def plan_pulses(self, amplitudes=None, links=None):
        self.links.add_triggered(self.timing.targets[self.pulsed :], amplitudes=amplitudes, links=links)
        if self.scenario.out_of_time and not self.pulsed:
            self.links.add_out_of_time(self.scenario.out_of_time)
        self.pulsed = len(self.timing.targets)
        self.links.digitize()

    # coefficients
    def build_coefficients(self):
        config = self.config
        scenario = self.scenario
        shape = PulseShape()
        full_scale = (1 << config.sample_width) - 1
        for bank in (0, 1):
            window, offset = self.bank_window[bank]
            realistic = make_coef(window, shape=shape, peak_index=-offset)
            for link in range(config.links):
                random_channels = set(self.rng.sample(range(config.channels), scenario.random_channels))
                for channel in range(config.channels):
                    if channel in random_channels:
                        coef = random_coef(self.rng, config)
                    else:
                        calib = self.rng.uniform(0.8, 1.2) * (0.9 if bank else 1.0)
                        threshold = int(scenario.threshold_fraction * full_scale * self.rng.uniform(0.8, 1.2))
                        coef = Coef(
                            a=list(realistic.a),
                            b=list(realistic.b),
                            g=list(realistic.g),
                            h=list(realistic.h),
                            k1=realistic.k1,
                            k2=realistic.k2,
                            calib=min(int(round(calib * (1 << 14))), 0xFFFF),
                            threshold=max(min(threshold, 32767), -32768),
                        )
                    self.coefs[bank][(link, channel)] = coef

    async def load_bank(self, bank: int):
        staged = [None] * 20
        for (link, channel), coef in sorted(self.coefs[bank].items()):
            words = staging_from_coef(coef)
            for index, word in enumerate(words):
                if staged[index] != word:
                    await self.write(REG_STAGING + 4 * index, word)
                    staged[index] = word
            await self.write(REG_COEF_CMD, 1 | (bank << 4) | (link << 8) | (channel << 12))

    async def store_record(self, bank: int, link: int, channel: int, coef: Coef, expect_error: bool | None = False) -> bool:
        for index, word in enumerate(staging_from_coef(coef)):
            await self.write(REG_STAGING + 4 * index, word)
        error = await self.write(REG_COEF_CMD, 1 | (bank << 4) | (link << 8) | (channel << 12), expect_error=expect_error)
        if not error:
            self.coefs[bank][(link, channel)] = coef
        return error

    # registers
    async def write(self, address: int, data: int, strobe: int = 0xF, expect_error: bool | None = False) -> bool:
        error = await self.apb.write(address, data, strobe)
        if expect_error is not None and error != expect_error:
            self.error(f"write 0x{data:08x} to 0x{address:03x} answered PSLVERR={int(error)}, the test expects {int(expect_error)}")
        return error

    async def read(self, address: int) -> int:
        data, _ = await self.apb.read(address)
        return data

    def link_address(self, link: int, offset: int) -> int:
        return LINK_BASE + LINK_STRIDE * link + offset

    async def configure(self, enable: bool = True):
        config = self.config
        scenario = self.scenario
        if not self.coefs[0]:
            self.build_coefficients()
        if scenario.orbit != 3564:
            await self.write(REG_ORBIT, scenario.orbit)
        if scenario.amp_min is not None:
            await self.write(REG_AMP_MIN, scenario.amp_min)
        for bank in (0, 1):
            window, offset = self.bank_window[bank]
            await self.write(REG_BANK_WINDOW[bank], window | ((offset & 0xFF) << 8))
            await self.load_bank(bank)
        for link in range(config.links):
            if scenario.raw_rate is not None or scenario.raw_burst is not None:
                rate = 4 if scenario.raw_rate is None else scenario.raw_rate
                burst = 0x800 if scenario.raw_burst is None else scenario.raw_burst
                await self.write(self.link_address(link, REG_LINK_RAW), rate | (burst << 16))
            if scenario.error_limit is not None:
                await self.write(self.link_address(link, REG_LINK_HEALTH), 0x10 | (scenario.error_limit << 16))
            if scenario.stuck_limit is not None or scenario.rejoin_count != 0x100:
                stuck = 0x40 if scenario.stuck_limit is None else scenario.stuck_limit
                await self.write(self.link_address(link, REG_LINK_STUCK), stuck | (scenario.rejoin_count << 16))
        for address, data in scenario.extra_writes:
            await self.write(address, data)
        for link in range(config.links):
            if self.enabled[link]:
                await self.write(self.link_address(link, REG_LINK_CTRL), 0x5 | (self.delays[link] << 8))
        if enable:
            await self.write(REG_CTRL, 1)

    # clock, reset and the cycle loop
    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.link_valid_i.value = 0
        dut.link_data_i.value = 0
        dut.link_error_i.value = 0
        dut.strobe_i.value = 0
        dut.strobe_bcid_i.value = 0
        dut.strobe_evid_i.value = 0
        dut.accept_i.value = 0
        dut.accept_bcid_i.value = 0
        dut.accept_evid_i.value = 0
        dut.m_axis_tready_i.value = 0
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        self.in_reset = True
        self.reset_edges = 4
        cocotb.start_soon(self.loop())

    def assert_reset(self, edges: int = 4):
        # hold rst_ni low for the given number of edges from the next falling clock edge
        self.reset_edges = edges

    async def wait_edges(self, edges: int):
        for _ in range(edges):
            await FallingEdge(self.dut.clk_i)

    async def wait_until(self, condition, limit: int, what: str) -> bool:
        for _ in range(limit):
            if condition():
                return True
            await FallingEdge(self.dut.clk_i)
        self.error(f"timed out after {limit} cycles waiting for {what}")
        return False

    async def loop(self):
        dut = self.dut
        config = self.config
        model = self.model
        timing = self.timing
        links = self.links
        apb = self.apb
        daq = self.daq
        falling = FallingEdge(dut.clk_i)
        tvalid_port = dut.m_axis_tvalid_o
        tdata_port = dut.m_axis_tdata_o
        tlast_port = dut.m_axis_tlast_o
        busy_port = dut.busy_o
        link_busy_port = dut.link_busy_o
        frame_width = config.frame_width
        frame_mask = (1 << frame_width) - 1
        all_links = (1 << config.links) - 1
        driven = {}

        def drive(port, value):
            if driven.get(port) != value:
                driven[port] = value
                getattr(dut, port).value = value

        link_data = 0
        apb_signals = None
        while True:
            await falling
            self.edge += 1
            edge = self.edge

            # outputs before this edge
            tvalid = int(tvalid_port.value)
            tdata = int(tdata_port.value) if tvalid else 0
            tlast = int(tlast_port.value) if tvalid else 0
            busy = int(busy_port.value)
            link_busy = int(link_busy_port.value)

            # reset
            reset_was_low = driven.get("rst_ni", 0) == 0
            if self.reset_edges:
                drive("rst_ni", 0)
                self.reset_edges -= 1
                self.in_reset = True
                self.release_edge = None
                daq.reset()
            elif self.in_reset and self.release_edge is None:
                drive("rst_ni", 1)
                self.release_edge = edge + 1
            in_reset = self.in_reset
            if in_reset:
                judged = reset_was_low or (self.release_edge is not None and edge <= self.release_edge)
                if judged and edge > 2:
                    if tvalid:
                        self.error("TVALID high in reset")
                    if not busy or link_busy != all_links:
                        self.error(f"busy {busy}, link busy 0x{link_busy:x} in reset")
                model.reset(edge)
                if self.release_edge is not None and edge > self.release_edge:
                    self.in_reset = False
                    model.leave_reset()
                    in_reset = False

            # stream
            tready = daq.step(edge, tvalid, tdata, tlast) if not in_reset else 0
            drive("m_axis_tready_i", tready)

            # busy
            if not in_reset:
                self.check_busy(busy, link_busy)
                for link in range(config.links):
                    if link_busy >> link & 1:
                        self.link_busy_seen[link] += 1

            # timing and links
            strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid = timing.step(edge, bool(busy))
            if strobe:
                drive("strobe_bcid_i", strobe_bcid)
                drive("strobe_evid_i", strobe_evid)
                links.on_strobe(edge, timing.crossing, timing.interval(timing.crossing))
            drive("strobe_i", strobe)
            drive("accept_i", accept)
            if accept:
                drive("accept_bcid_i", accept_bcid)
                drive("accept_evid_i", accept_evid)
            frames = links.step(edge)
            valid = 0
            errors = 0
            for link, data, error in frames:
                valid |= 1 << link
                errors |= error << link
                link_data = (link_data & ~(frame_mask << (link * frame_width))) | (data << (link * frame_width))
            drive("link_valid_i", valid)
            drive("link_error_i", errors)
            if frames:
                drive("link_data_i", link_data)

            # apb
            finished = None
            if apb.state != apb.IDLE or apb.queue or apb.signals[0]:
                if apb.state == apb.ACCESS:
                    ready = int(dut.pready_o.value)
                    read_data = int(dut.prdata_o.value) if ready else 0
                    slave_error = int(dut.pslverr_o.value) if ready else 0
                else:
                    ready = read_data = slave_error = 0
                if in_reset and ready:
                    self.error("PREADY high in reset")
                finished, signals = apb.step(edge, ready, read_data, slave_error)
                if signals != apb_signals:
                    apb_signals = signals
                    psel, penable, pwrite, paddr, pwdata, pstrb = signals
                    drive("psel_i", psel)
                    drive("penable_i", penable)
                    drive("pwrite_i", pwrite)
                    drive("paddr_i", paddr)
                    drive("pwdata_i", pwdata)
                    drive("pstrb_i", pstrb)
            if finished is not None and not finished.write:
                self.check_read(finished)

            # model
            model.step(edge, strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid, frames)
            if finished is not None and finished.write:
                self.apply_write(finished)
            if finished is not None:
                finished.done.set()

            # the first access cycle must not complete
            if apb.first_access:
                await ReadOnly()
                if int(dut.pready_o.value):
                    self.error("PREADY high in the first access cycle")

    def on_fragment(self, words, edge):
        self.model.check_fragment(words, edge)

    def check_read(self, transfer):
        model = self.model
        expected_error = model.predict_error(False, transfer.address, 0, 0)
        if expected_error != transfer.error:
            self.error(f"read of 0x{transfer.address:03x} answered PSLVERR={int(transfer.error)}")
            return
        if transfer.error:
            return
        expectation = model.predict_read(transfer.address)
        if expectation is None:
            return
        values, mask = expectation
        if not any((transfer.read_data ^ value) & mask == 0 for value in values):
            choices = ", ".join(f"0x{value & mask:08x}" for value in sorted(values))
            address = transfer.address
            self.error(f"read of 0x{address:03x} gave 0x{transfer.read_data:08x}, expected {choices} under mask 0x{mask:08x}")

    def apply_write(self, transfer):
        model = self.model
        expected_error = model.predict_error(True, transfer.address, transfer.data, transfer.strobe)
        if expected_error is not None and expected_error != transfer.error:
            self.error(
                f"write 0x{transfer.data:08x} to 0x{transfer.address:03x} answered PSLVERR={int(transfer.error)}, "
                f"the model expected {int(expected_error)}"
            )
        if not transfer.error and expected_error is not True:
            model.write(transfer.address, transfer.data)

    def check_busy(self, busy: int, link_busy: int):
        self.check_busy_rise(busy, link_busy)
        if self.busy_version != self.model.version:
            self.busy_version = self.model.version
            self.busy_expected = self.model.busy_expectation()
        combined, per_link = self.busy_expected
        self.judge_busy("busy_o", combined, busy)
        for link, expected in enumerate(per_link):
            self.judge_busy(f"link_busy_o[{link}]", expected, link_busy >> link & 1)

    # an accept that brings the queue or an active link's occupancy to its busy level raises busy in the next cycle
    def check_busy_rise(self, busy: int, link_busy: int):
        rise = self.model.busy_rise
        if rise is None or rise[0] != self.edge:
            return
        _, entries, links = rise
        self.busy_rise_checks += 1
        cause = f"the accept of edge {self.edge - 1} left {entries} queue entries and links {sorted(links)} at their busy level"
        if not busy:
            self.error(f"busy_o is low, although {cause}")
        late = [link for link in sorted(links) if not link_busy >> link & 1]
        if late:
            self.error(f"link_busy_o of links {late} is low, although {cause}")

    def judge_busy(self, name: str, expected, seen: int):
        streak_value, streak = self.busy_streaks.get(name, (None, 0))
        streak = streak + 1 if expected == streak_value else 1
        self.busy_streaks[name] = (expected, streak)
        if expected is None or streak < BUSY_LAG:
            return
        self.busy_checks += 1
        if bool(seen) != expected:
            if streak == BUSY_LAG or streak % 1024 == 0:
                self.error(f"{name} is {seen} although the model has required {int(expected)} for {streak} cycles")

    # test phases
    async def bring_up(self, enable: bool = True):
        await self.start()
        self.timing.start(12)
        await self.configure(enable)

    def plan_from(self, margin: int = 20) -> int:
        # first crossing whose accepts name windows that start after every link joined
        return self.timing.crossing + self.scenario.latency + margin

    async def check_registers(self):
        config = self.config
        addresses = [0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C, 0x020, 0x024, 0x028, 0x030, 0x040, 0x044]
        addresses += [0x100, 0x104, 0x108, 0x10C]
        for link in range(config.links):
            for offset in (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x20, 0x24, 0x2C):
                addresses.append(self.link_address(link, offset))
        for address in addresses:
            await self.read(address)

    async def run_until_crossing(self, crossing: int):
        while self.timing.crossing < crossing:
            await FallingEdge(self.dut.clk_i)

    # An accept whose fate the model has not settled yet is not outstanding, so the drain also
    # waits until the output has been idle for longer than a fragment takes through the block.
    async def drain(self, limit: int = 20000, quiet: int = 512):
        idle = 0

        def drained() -> bool:
            nonlocal idle
            idle = 0 if self.dut.m_axis_tvalid_o.value else idle + 1
            return not self.model.outstanding() and idle >= quiet

        await self.wait_until(drained, limit, "the outstanding fragments")
        await self.wait_edges(64)

    def expect_all_live(self):
        expected = [link for link in range(self.config.links) if self.enabled[link]]
        for event in self.model.events:
            if event.queued and any(event.live[link] is not True for link in expected):
                self.error(f"{event.describe()} has live mask 0x{event.live_mask():04x}")
                return

    def finish(self, minimum_fragments: int = 1):
        model = self.model
        problems = list(self.errors) + list(model.errors) + list(self.daq.errors)
        for missing in model.outstanding():
            problems.append(f"fragment never arrived: {missing}")
        if model.fragments_seen < minimum_fragments:
            problems.append(f"only {model.fragments_seen} fragments arrived, the test needs at least {minimum_fragments}")
        shipped = sum(link.raw_channels_shipped for link in model.links)
        dropped = sum(link.raw_channels_dropped for link in model.links)
        lost = sum(link.lost_windows for link in model.links)
        self.dut._log.info(
            f"{model.fragments_seen} fragments checked, {len(self.timing.issued)} accepts, "
            f"{len(self.timing.vetoed)} vetoed by busy, {self.busy_checks} busy checks, "
            f"{self.busy_rise_checks} busy rises, {len(problems)} problems"
        )
        self.dut._log.info(
            f"raw channels {shipped} shipped and {dropped} dropped, {lost} windows lost, left open to the design: "
            f"{model.live_unjudged} live bits, {model.lost_unjudged} window-lost flags"
        )
        if problems:
            shown = "\n".join(problems[:40])
            raise AssertionError(f"{len(problems)} problems, the first ones:\n{shown}")
