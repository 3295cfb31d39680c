import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from jtp.model.jtp_algo import BankSettings
from jtp.model.jtp_model import (
    BANK_BASE,
    BANK_STRIDE,
    CTRL_ENABLE,
    CTRL_TOWERS,
    LINK_BASE,
    LINK_CTRL,
    LINK_HEALTH,
    LINK_STRIDE,
    LINK_STUCK,
    REG_ALIGN,
    REG_CTRL,
    REG_ORBIT,
    REG_SWAP_BCID,
    REG_SWAP_CTRL,
    TABLE_BASE,
    TABLE_STRIDE,
    BuildConfig,
    JtpModel,
    signed,
)
from tb.apb_driver import ApbDriver, ApbTransfer
from jtp.tb.drivers import AxiSink, LinkDriver, RtMonitor, TimingDriver

CLOCK_NS = 4

# cycles a certain busy expectation must hold before the port is judged, except after an accept
# that brings the queue to the busy level, which must raise busy_o in the next cycle
BUSY_LAG = 4


@dataclass
class Scenario:
    seed: int = 1
    orbit: int = 3564
    first_bcid: int = 3000
    align: int = 4
    delays: list | None = None
    links_enabled: list | None = None
    towers: bool = True
    ready_probability: float = 1.0
    honor_busy: bool = True
    reaction: int = 4
    latency: int = 20
    weight: int | None = None
    error_limit: int | None = None
    stuck_limit: int | None = None
    rejoin_count: int | None = None
    banks: list | None = None


def config_from_dut(dut) -> BuildConfig:
    return BuildConfig(links=int(dut.LINKS.value), top_k=int(dut.TOP_K.value))


def random_bank(rng: random.Random, links: int, scale: int = 1) -> BankSettings:
    bank = BankSettings()
    bank.cluster_seed = rng.randrange(1, 40) * scale
    bank.jet_seed = rng.randrange(1, 120) * scale
    bank.iso_fraction = rng.randrange(0, 24)
    bank.iso_offset = rng.randrange(0, 40)
    bank.jet_threshold = sorted(rng.randrange(0, 3000) for _ in range(8))
    bank.cluster_threshold = sorted(rng.randrange(0, 1500) for _ in range(8))
    bank.cluster_iso_only = [rng.random() < 0.4 for _ in range(8)]
    for link in range(links):
        for row in range(12):
            bank.noise_cut[link][row] = rng.choice([0, 0, 1, 2, 3, 5, 8])
            bank.mask[link][row] = rng.random() < 0.02
    return bank


class JtpBench:

    def __init__(self, dut, scenario: Scenario):
        self.dut = dut
        self.scenario = scenario
        self.config = config_from_dut(dut)
        config = self.config
        self.rng = random.Random(scenario.seed)
        self.model = JtpModel(config)
        self.errors = []
        self.cycle = 0
        self.reset_edges = 0
        self.in_reset = False
        self.release_cycle = None

        self.delays = list(scenario.delays) if scenario.delays else [self.rng.randrange(scenario.align) for _ in range(config.links)]
        self.enabled = list(scenario.links_enabled) if scenario.links_enabled else [True] * config.links
        self.banks = scenario.banks or [random_bank(self.rng, config.links), random_bank(self.rng, config.links, 2)]

        self.timing = TimingDriver(
            self.rng,
            orbit=scenario.orbit,
            first_bcid=scenario.first_bcid,
            first_evid=self.rng.randrange(1 << 24),
            reaction=scenario.reaction,
            honor_busy=scenario.honor_busy,
        )
        self.links = LinkDriver(self.rng, config.links, self.timing.bcid_of, self.delays)
        self.apb = ApbDriver()
        self.sink = AxiSink(self.rng, scenario.ready_probability)
        self.sink.on_header = self.on_header
        self.sink.on_word = self.model.on_word
        self.sink.on_fragment = self.on_fragment
        self.rt = RtMonitor()
        self.busy_streak = (None, 0)
        self.busy_checks = 0
        self.busy_late = None
        self.busy_history = []
        self.pending_busy_strobe = None
        self.crossing_index = {}
        self.strobe_of = {}
        self.header_entries = []
        self.fragment_log = []
        self.accept_cycles = {}
        self.read_log = []
        self.busy_cycles = 0
        self.injected = {}
        self.reset_hooks = []
        self.check_sent = True
        self.sent_checks = 0
        # a random source for the inputs that no valid, strobe, accept or select qualifies
        self.noise = None

    def error(self, message: str):
        self.errors.append(f"cycle {self.cycle}: {message}")

    # clock, reset and the cycle loop
    async def start(self):
        dut = self.dut
        for name in (
            "link_valid_i", "link_data_i", "link_error_i", "strobe_i", "strobe_bcid_i", "strobe_evid_i", "accept_i",
            "accept_bcid_i", "accept_evid_i", "m_axis_tready_i", "psel_i", "penable_i", "pwrite_i", "paddr_i",
            "pwdata_i", "pstrb_i", "pprot_i",
        ):
            getattr(dut, name).value = 0
        dut.rst_ni.value = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False))
        self.in_reset = True
        self.reset_edges = 4
        cocotb.start_soon(self.loop())

    def assert_reset(self, edges: int = 4):
        # rst_ni low for the given number of cycles from the next falling edge
        self.reset_edges = edges

    async def wait_cycles(self, cycles: int):
        for _ in range(cycles):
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
        apb = self.apb
        sink = self.sink
        falling = FallingEdge(dut.clk_i)
        ports = {name: getattr(dut, name) for name in ("rt_valid_o", "rt_first_o", "rt_data_o", "busy_o", "m_axis_tvalid_o", "m_axis_tdata_o", "m_axis_tlast_o", "pready_o", "prdata_o", "pslverr_o")}
        frame_mask = (1 << 128) - 1
        driven = {}

        def drive(port, value):
            if driven.get(port) != value:
                driven[port] = value
                getattr(dut, port).value = value

        link_data = 0
        apb_signals = None
        while True:
            await falling
            self.cycle += 1
            cycle = self.cycle

            # outputs of this cycle
            rt_valid = int(ports["rt_valid_o"].value)
            rt_first = int(ports["rt_first_o"].value)
            rt_data = int(ports["rt_data_o"].value)
            tvalid = int(ports["m_axis_tvalid_o"].value)
            tdata = int(ports["m_axis_tdata_o"].value) if tvalid else 0
            tlast = int(ports["m_axis_tlast_o"].value) if tvalid else 0
            busy = int(ports["busy_o"].value)
            self.busy_history.append(busy)
            self.busy_cycles += busy

            # real-time output, before a reset that starts in this cycle
            if not self.in_reset:
                self.rt.step(cycle, rt_valid, rt_first, rt_data, model.rt_expected.pop(cycle, None))

            # reset
            reset_was_low = driven.get("rst_ni", 0) == 0
            if self.reset_edges:
                drive("rst_ni", 0)
                self.reset_edges -= 1
                self.in_reset = True
                self.release_cycle = None
                sink.reset()
                self.header_entries = []
                self.pending_busy_strobe = None
                self.rt.current = None
                model.reset(cycle)
                timing.double_cycle = None
            elif self.in_reset and self.release_cycle is None:
                drive("rst_ni", 1)
                self.release_cycle = cycle + 1
            in_reset = self.in_reset
            if in_reset:
                judged = reset_was_low or (self.release_cycle is not None and cycle <= self.release_cycle)
                if judged and cycle > 2:
                    if tvalid or rt_valid:
                        self.error(f"TVALID {tvalid}, rt_valid_o {rt_valid} in reset")
                    if not busy:
                        self.error("busy_o low in reset")
                if self.release_cycle is not None and cycle > self.release_cycle:
                    self.in_reset = False
                    in_reset = False
                    model.leave_reset(cycle)
                    self.busy_streak = (None, 0)
                    self.on_leave_reset(cycle)

            # stream
            tready = sink.step(cycle, tvalid, tdata, tlast) if not in_reset else 0
            drive("m_axis_tready_i", tready)

            # busy
            if not in_reset:
                self.check_busy(cycle, busy)
                if self.pending_busy_strobe is not None:
                    strobe_cycle, strobe_busy = self.pending_busy_strobe
                    if strobe_busy or busy:
                        model.counters["busy_crossings"].add(strobe_cycle, cycle, optional=not (strobe_busy and busy))
                    self.pending_busy_strobe = None

            # timing and links
            strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid = timing.step(cycle, bool(busy))
            extra = self.injected.pop(cycle, None)
            if extra is not None and "accept" in extra:
                accept = 1
                accept_bcid, accept_evid = extra["accept"]
                timing.issued.append((cycle, None, accept_evid))
            if strobe and timing.strobe_cycle == cycle:
                self.links.on_strobe(cycle, timing.crossing, timing.interval(timing.crossing))
            noise = self.noise
            drive("strobe_i", strobe)
            drive("strobe_evid_i", strobe_evid if strobe or noise is None else noise.randrange(1 << 24))
            if strobe:
                drive("strobe_bcid_i", strobe_bcid)
            elif noise is not None:
                drive("strobe_bcid_i", noise.randrange(1 << 12))
            drive("accept_i", accept)
            if accept:
                drive("accept_bcid_i", accept_bcid)
                drive("accept_evid_i", accept_evid)
                self.accept_cycles[accept_evid] = cycle
            elif noise is not None:
                drive("accept_bcid_i", noise.randrange(1 << 12))
                drive("accept_evid_i", noise.randrange(1 << 24))
            frames = list({link: (link, data, error) for link, data, error in self.links.step(cycle)}.values())
            valid = errors = 0
            for link, data, error in frames:
                valid |= 1 << link
                errors |= error << link
                link_data = (link_data & ~(frame_mask << (128 * link))) | (data << (128 * link))
            if noise is not None:
                # data and error flags of the links without a frame change at random
                idle = ~valid & ((1 << config.links) - 1)
                errors |= noise.randrange(1 << config.links) & idle
                for link in range(config.links):
                    if idle >> link & 1:
                        link_data = (link_data & ~(frame_mask << (128 * link))) | (noise.randrange(1 << 128) << (128 * link))
            drive("link_valid_i", valid)
            drive("link_error_i", errors)
            if frames or noise is not None:
                drive("link_data_i", link_data)

            # apb
            finished = None
            if apb.state != apb.IDLE or apb.queue or apb.signals[0]:
                if apb.state == apb.ACCESS:
                    ready = int(ports["pready_o"].value)
                    read_data = int(ports["prdata_o"].value) if ready else 0
                    slave_error = int(ports["pslverr_o"].value) if ready else 0
                else:
                    ready = read_data = slave_error = 0
                if in_reset and ready:
                    self.error("PREADY high in reset")
                finished, signals = apb.step(cycle, ready, read_data, slave_error)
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
            if noise is not None and not apb.busy and apb_signals is not None and not apb_signals[0]:
                # the APB inputs that PSEL qualifies change at random while it is low; PENABLE
                # stays low, as the protocol requires
                drive("pwrite_i", noise.randrange(2))
                drive("paddr_i", noise.randrange(1 << 12))
                drive("pwdata_i", noise.randrange(1 << 32))
                drive("pstrb_i", noise.randrange(16))
                apb_signals = (0, None, None, None, None, None)

            # model
            if not in_reset:
                next_write = apb.current if apb.first_access and apb.current is not None and apb.current.write else None
                write = finished if finished is not None and finished.write else None
                before = model.strobes
                model.step(cycle, strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid, frames, write, next_write)
                if model.strobes != before:
                    self.crossing_index[model.crossing] = timing.crossing
                    self.strobe_of[cycle] = (strobe_bcid, model.align, model.orbit)
                    self.pending_busy_strobe = (cycle, busy)
            if finished is not None:
                finished.done.set()

            if apb.first_access:
                await ReadOnly()
                if int(ports["pready_o"].value):
                    self.error("PREADY high in the first access cycle")

    def on_leave_reset(self, cycle: int):
        for hook in self.reset_hooks:
            hook(cycle)

    # stream callbacks
    def on_header(self, cycle: int, word: int):
        entry = self.model.on_header(cycle, word)
        self.header_entries.append(entry)

    def on_fragment(self, words, cycle: int):
        entry = self.header_entries.pop(0) if self.header_entries else None
        self.model.check_fragment(entry, words, cycle)
        self.fragment_log.append((cycle, entry, words))
        if self.check_sent and entry is not None and entry.outcome == "full" and entry.towers:
            self.check_towers_sent(entry, words)

    def check_towers_sent(self, entry, words):
        # a link's tower word is what that link sent, whatever the other links did
        config = self.config
        processing = entry.processing
        if processing is None or not processing.valid:
            return
        for link in range(config.links):
            if not processing.used >> link & 1:
                continue
            key = (link, self.index_of(entry.crossing))
            sent = self.links.sent.get(key)
            word = words[5 + link]
            if sent is None or word >> 122 & 1:
                continue
            self.sent_checks += 1
            if (word ^ sent) & ((1 << 120) - 1):
                self.error(f"{entry.describe()}: tower word of link {link} is not the frame the link sent")

    def index_of(self, crossing: int) -> int | None:
        # driver index of a crossing of the block
        latest = self.model.crossing
        index = self.crossing_index.get(latest)
        if index is None:
            return None
        return index - signed(latest - crossing)

    # busy
    def check_busy(self, cycle: int, busy: int):
        if self.model.busy_required(cycle):
            self.busy_checks += 1
            if not busy and self.busy_late != cycle - 1:
                self.error(f"busy_o low although an accept brought the queue to the busy level ({self.model.describe_queue(cycle)})")
            self.busy_late = cycle if not busy else None
        expected = self.model.busy_expectation(cycle)
        value, streak = self.busy_streak
        streak = streak + 1 if expected == value else 1
        self.busy_streak = (expected, streak)
        if expected is None or streak < BUSY_LAG:
            return
        self.busy_checks += 1
        if bool(busy) != expected:
            if streak == BUSY_LAG or streak % 1024 == 0:
                self.error(f"busy_o is {busy} although the model has required {int(expected)} for {streak} cycles ({self.model.describe_queue(cycle)})")

    # registers
    async def write(self, address: int, data: int, strobe: int = 0xF) -> bool:
        return await self.apb.write(address, data, strobe)

    async def read(self, address: int) -> int:
        data, _ = await self.apb.read(address)
        return data

    async def transfer_at(self, cycle: int, write: bool, address: int, data: int = 0) -> ApbTransfer:
        # a transfer that completes in the given cycle, two cycles after its setup cycle
        await self.wait_until(lambda: self.cycle >= cycle - 3, 1 << 16, f"cycle {cycle - 3}")
        transfer = ApbTransfer(write, address, data)
        self.apb.queue.append(transfer)
        await transfer.done.wait()
        return transfer

    def check_read(self, transfer):
        model = self.model
        address = transfer.address
        expected_error = model.predict_error(False, address, 0, 0)
        if expected_error != transfer.error:
            self.error(f"read of 0x{address:03x} answered PSLVERR={int(transfer.error)}")
            return
        self.read_log.append((transfer.edge, address, transfer.read_data))
        if transfer.error:
            return
        first_access = transfer.edge - 1
        window = self.busy_history[-8:]
        values = model.read_values(address, first_access, set(window))
        if values is None:
            self.error(f"read of 0x{address:03x} has no expected value")
            return
        choices, mask = values
        if not any((transfer.read_data ^ value) & mask == 0 for value in choices):
            shown = ", ".join(f"0x{value & mask:08x}" for value in sorted(choices)[:6])
            self.error(f"read of 0x{address:03x} gave 0x{transfer.read_data:08x}, expected {shown} under mask 0x{mask:08x}")

    def link_address(self, link: int, offset: int) -> int:
        return LINK_BASE + LINK_STRIDE * link + offset

    async def write_bank(self, bank: int, settings: BankSettings, only_changes: bool = True):
        words, table = settings.to_registers()
        for offset, value in words.items():
            if not only_changes or value != self.model.settings_words[bank].get(offset, 0):
                await self.write(BANK_BASE + BANK_STRIDE * bank + offset, value)
        for offset, value in table.items():
            link = offset // 0x30
            if link >= self.config.links:
                continue
            if not only_changes or value != self.model.table_words[bank].get(offset, 0):
                await self.write(TABLE_BASE + TABLE_STRIDE * bank + offset, value)

    async def wait_bank_writable(self, bank: int, limit: int = 20000):
        await self.wait_until(lambda: self.model.bank_writable(bank, self.cycle + 2), limit, f"bank {bank} to become writable")

    async def swap_at(self, bcid: int, wait: bool = True):
        before = self.model.active_bank
        await self.write(REG_SWAP_BCID, bcid)
        await self.write(REG_SWAP_CTRL, 1)
        if wait:
            await self.wait_until(lambda: self.model.active_bank != before, 40000, f"the swap at BCID {bcid}")

    def upcoming_bcid(self, crossings: int) -> int:
        # BCID of the crossing whose processing starts crossings strobes from now
        model = self.model
        return (model.bcid + crossings - model.align) % model.orbit

    async def use_settings(self, settings: BankSettings):
        # load the idle bank and swap it in, so the next crossings use these settings
        idle = 1 - self.model.active_bank
        await self.wait_bank_writable(idle)
        await self.write_bank(idle, settings)
        await self.swap_at(self.upcoming_bcid(3))

    def play_grids(self, grids: list, faults: list | None = None, first: int | None = None, accept: bool = True) -> list[int]:
        # put the grids on the links from driver crossing first on, with per-link faults
        # ({link: "frame_error" | "bcid_slip" | "drop" | "double"}), and accept each crossing once
        first = self.plan_from(4) if first is None else first
        indices = []
        for offset, grid in enumerate(grids):
            index = first + 3 * offset
            self.links.grids[index] = grid
            for link, fault in ((faults or [{}] * len(grids))[offset] or {}).items():
                self.links.faults[link].planned[index] = fault
            if accept:
                self.timing.request(index + self.scenario.align + 2, index, force=True)
            indices.append(index)
        return indices

    async def configure_links(self):
        scenario = self.scenario
        for link in range(self.config.links):
            if scenario.weight is not None or scenario.error_limit is not None:
                weight = 0x10 if scenario.weight is None else scenario.weight
                limit = 0x100 if scenario.error_limit is None else scenario.error_limit
                await self.write(self.link_address(link, LINK_HEALTH), weight | limit << 16)
            if scenario.stuck_limit is not None or scenario.rejoin_count is not None:
                stuck = 0x40 if scenario.stuck_limit is None else scenario.stuck_limit
                rejoin = 0x100 if scenario.rejoin_count is None else scenario.rejoin_count
                await self.write(self.link_address(link, LINK_STUCK), stuck | rejoin << 16)
        for link in range(self.config.links):
            if self.enabled[link]:
                await self.write(self.link_address(link, LINK_CTRL), 0x5 | self.delays[link] << 8)

    async def configure(self, enable: bool = True, load_banks: bool = True):
        # bank 0 is in use after reset, so the settings go to bank 1, which a swap brings in
        scenario = self.scenario
        if scenario.orbit != 3564:
            await self.write(REG_ORBIT, scenario.orbit)
        if scenario.align != 4:
            await self.write(REG_ALIGN, scenario.align)
        await self.configure_links()
        if load_banks:
            await self.write_bank(1, self.banks[0])
        if enable:
            await self.write(REG_CTRL, CTRL_ENABLE | int(scenario.towers) * CTRL_TOWERS)
        if enable and load_banks:
            await self.swap_at(self.upcoming_bcid(3))
            await self.wait_bank_writable(0)
            await self.write_bank(0, self.banks[1])

    async def bring_up(self, enable: bool = True, load_banks: bool = True):
        await self.start()
        self.timing.start(12)
        await self.configure(enable, load_banks)

    async def set_ctrl(self, enable: bool = True, towers: bool | None = None):
        towers = self.model.towers_on if towers is None else towers
        await self.write(REG_CTRL, int(enable) * CTRL_ENABLE | int(towers) * CTRL_TOWERS)

    def plan_from(self, margin: int = 4) -> int:
        return self.timing.crossing + margin

    async def run_until_crossing(self, crossing: int):
        while self.timing.crossing < crossing:
            await FallingEdge(self.dut.clk_i)

    async def drain(self, limit: int = 40000, quiet: int = 256):
        idle = 0

        def drained() -> bool:
            nonlocal idle
            idle = 0 if self.dut.m_axis_tvalid_o.value else idle + 1
            return not self.model.outstanding() and idle >= quiet

        await self.wait_until(drained, limit, "the outstanding fragments")
        await self.wait_cycles(16)

    async def check_counters(self):
        # every global and per-link counter, read once
        config = self.config
        addresses = list(range(0x100, 0x12C, 4))
        for link in range(config.links):
            addresses += [self.link_address(link, offset) for offset in (0x0C, 0x10, 0x20, 0x24, 0x28)]
        addresses += [0x020, 0x024, 0x028]
        for address in addresses:
            await self.read(address)

    # invariants and the end of a test
    def check_invariants(self):
        config = self.config
        model = self.model
        latency = config.rt_latency
        latencies = set()
        previous = None
        for cycle, words in self.rt.records:
            bcid = words[0] & 0xFFF
            start = cycle - latency
            strobe = self.strobe_of.get(start)
            if strobe is None:
                self.error(f"real-time record of BCID {bcid} at cycle {cycle} has no strobe {latency} cycles before it")
                continue
            strobe_bcid, align, orbit = strobe
            if bcid != (strobe_bcid - align) % orbit:
                self.error(f"real-time record at cycle {cycle} has BCID {bcid}, its strobe carried {strobe_bcid}")
            latencies.add(cycle + 3 - start)
            if previous is not None and cycle - previous < 4:
                self.error(f"real-time records at cycles {previous} and {cycle} overlap")
            previous = cycle
        if len(latencies) > 1:
            self.error(f"real-time latencies {sorted(latencies)} differ")
        if latencies and max(latencies) > 32:
            self.error(f"real-time latency {max(latencies)} cycles exceeds 32")
        evids = [words[0] >> 96 & 0xFFFFFF for _, _, words in self.fragment_log]
        issued = [evid for _, _, evid in self.timing.issued]
        position = 0
        for evid in evids:
            while position < len(issued) and issued[position] != evid:
                position += 1
            if position == len(issued):
                self.error(f"fragment of event ID 0x{evid:06x} is out of accept order or was never accepted")
                break
            position += 1
        return latencies

    def finish(self, minimum_fragments: int = 0, minimum_records: int = 0):
        model = self.model
        self.check_invariants()
        problems = list(self.errors) + list(model.errors) + list(self.sink.errors) + list(self.rt.errors)
        for missing in model.outstanding():
            problems.append(f"fragment never arrived: {missing}")
        if model.fragments_seen < minimum_fragments:
            problems.append(f"only {model.fragments_seen} fragments arrived, the test needs at least {minimum_fragments}")
        if len(self.rt.records) < minimum_records:
            problems.append(f"only {len(self.rt.records)} real-time records arrived, the test needs at least {minimum_records}")
        valid = sum(1 for record in model.records if record.valid)
        objects = sum(1 for record in model.records if record.valid and record.record.words[1])
        outcomes = {}
        for entry in model.old_entries + model.entries:
            outcomes[entry.outcome] = outcomes.get(entry.outcome, 0) + 1
        self.dut._log.info(
            f"{objects} valid records with objects, fragment outcomes {outcomes}, {model.undecided} accepts near a full queue, "
            f"{self.sent_checks} tower words compared with the frames sent"
        )
        self.dut._log.info(
            f"{len(model.records)} records ({valid} valid, {len(self.rt.records)} on the real-time output), "
            f"{model.fragments_seen} fragments, {len(self.timing.issued)} accepts, {len(self.timing.vetoed)} vetoed by busy, "
            f"{self.busy_checks} busy checks, {len(self.read_log)} reads, {len(problems)} problems"
        )
        if problems:
            shown = "\n".join(problems[:40])
            raise AssertionError(f"{len(problems)} problems, the first ones:\n{shown}")
