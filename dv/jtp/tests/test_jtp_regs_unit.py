import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge

from tb.runner import ROOT, run

LINKS = 16
TOP_K = 6
ROWS = 12

# register map of the specification
ID = 0x000
BUILD = 0x004
CTRL = 0x008
ORBIT = 0x00C
ALIGN = 0x010
BUSY_LEVEL = 0x014
SWAP_BCID = 0x018
SWAP_CTRL = 0x01C
STATUS = 0x020
STICKY = 0x024
LIVE = 0x028
COUNTERS = [
    "processed",
    "invalid",
    "jet_overflow",
    "cluster_overflow",
    "accepted",
    "accept_lost",
    "expired",
    "fragment",
    "busy_crossing",
    "timing_error",
    "evid_mismatch",
]
COUNTER_BASE = 0x100
LINK_CTRL = 0x00
LINK_HEALTH = 0x04
LINK_STUCK = 0x08
LINK_STATUS = 0x0C
LINK_CLEAN = 0x10
LINK_FRAMES = 0x20
LINK_ERRORS = 0x24
LINK_QUARANTINES = 0x28


def link_reg(link, offset):
    return 0x400 + 0x40 * link + offset


def bank_reg(bank, offset):
    return 0x200 + 0x80 * bank + offset


def tower_reg(bank, link, row):
    return 0x800 + 0x400 * bank + 0x30 * link + 4 * row


RESET_VALUES = {
    ID: 0x534A5450,
    BUILD: (TOP_K << 8) | LINKS,
    CTRL: 0,
    ORBIT: 3564,
    ALIGN: 4,
    BUSY_LEVEL: 0x0040000C,
    SWAP_BCID: 0,
    SWAP_CTRL: 0,
    STICKY: 0,
    LIVE: 0,
}
LINK_RESET_VALUES = {
    LINK_CTRL: 0x4,
    LINK_HEALTH: 0x01000010,
    LINK_STUCK: 0x01000040,
    LINK_STATUS: 0,
    LINK_CLEAN: 0,
    LINK_FRAMES: 0,
    LINK_ERRORS: 0,
    LINK_QUARANTINES: 0,
}

# writable bank words and their field masks
BANK_WORDS = {0x00: 0x3FF, 0x04: 0x7FFF, 0x08: 0x3FFF00FF}
BANK_WORDS.update({0x20 + 4 * i: 0x7FFF for i in range(8)})
BANK_WORDS.update({0x40 + 4 * i: 0x80003FFF for i in range(8)})
TOWER_MASK = 0x103FF

# packed port layouts, most significant field first
GLOBAL_CTRL = [
    ("enable", 1),
    ("tower_readout", 1),
    ("orbit", 12),
    ("align", 4),
    ("queue_busy_level", 5),
    ("age_margin", 9),
    ("swap_armed", 1),
    ("swap_bcid", 12),
]
LINK_CTRL_FIELDS = [
    ("enable", 1),
    ("force_quarantine", 1),
    ("auto_rejoin", 1),
    ("delay", 3),
    ("error_weight", 8),
    ("error_limit", 16),
    ("stuck_limit", 16),
    ("rejoin_count", 16),
]
BANK_FIELDS = [
    ("cluster_seed", 10),
    ("jet_seed", 15),
    ("iso_fraction", 8),
    ("iso_offset", 14),
    ("jet_threshold", 8 * 15),
    ("cluster_threshold", 8 * 14),
    ("cluster_iso_only", 8),
]
LINK_STATE_FIELDS = [
    ("enabled", 1),
    ("quarantined", 1),
    ("joining", 1),
    ("cause_forced", 1),
    ("cause_stuck", 1),
    ("cause_score", 1),
    ("score", 16),
    ("clean_run", 16),
    ("first_crossing", 16),
]
EVENT_FIELDS = [
    ("processed", 1),
    ("invalid", 1),
    ("jet_overflow", 1),
    ("cluster_overflow", 1),
    ("accepted", 1),
    ("fragment", 1),
    ("accept_lost", 1),
    ("expired", 1),
    ("busy_crossing", 1),
    ("timing_error", 1),
    ("evid_mismatch", 1),
]
LINK_EVENT_FIELDS = [("frame", 1), ("errored", 1), ("quarantine", 1)]
TOWER_CTRL_W = 11


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        word = (word << w) | (values.get(name, 0) & ((1 << w) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, w in reversed(fields):
        values[name] = word & ((1 << w) - 1)
        word >>= w
    return values


def element(word, index, w):
    return (word >> (index * w)) & ((1 << w) - 1)


class Regs:
    """Cycle-level driver of the register block: inputs change at falling edges."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.link_state = [dict() for _ in range(LINKS)]
        self.pulses = []

    async def start(self):
        dut = self.dut
        dut.clk_i.value = Immediate(0)
        dut.rst_ni.value = Immediate(0)
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        dut.paddr_i.value = 0
        dut.pwdata_i.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0
        dut.link_state_i.value = 0
        dut.active_bank_i.value = 0
        dut.swap_taken_i.value = 0
        dut.busy_i.value = 0
        dut.queue_count_i.value = 0
        dut.events_i.value = 0
        dut.link_events_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start(start_high=False))
        for _ in range(3):
            await self.step()
        dut.rst_ni.value = 1
        await self.step()

    async def step(self, cycles=1):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            pulse = int(self.dut.delay_write_o.value)
            if pulse:
                self.pulses.append((self.cycle, pulse))

    def drive_link_state(self):
        word = 0
        for link in reversed(range(LINKS)):
            word = (word << width(LINK_STATE_FIELDS)) | pack(LINK_STATE_FIELDS, self.link_state[link])
        self.dut.link_state_i.value = word

    async def access(self, write, address, data=0, strobe=0xF):
        """One transfer. Returns (read data, error, completing cycle)."""
        dut = self.dut
        dut.psel_i.value = 1
        dut.penable_i.value = 0
        dut.pwrite_i.value = int(write)
        dut.paddr_i.value = address
        dut.pwdata_i.value = data if write else random.getrandbits(32)
        dut.pstrb_i.value = strobe if write else 0
        assert int(dut.pready_o.value) == 0, "PREADY high in the setup cycle"
        await self.step()
        dut.penable_i.value = 1
        assert int(dut.pready_o.value) == 0, "PREADY high in the first access cycle"
        await self.step()
        assert int(dut.pready_o.value) == 1, "no PREADY in the second access cycle"
        completing = self.cycle
        read_data = int(dut.prdata_o.value)
        error = bool(int(dut.pslverr_o.value))
        await self.step()
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        assert int(dut.pready_o.value) == 0, "PREADY high after the transfer"
        return read_data, error, completing

    async def read(self, address):
        data, error, _ = await self.access(False, address)
        return data, error

    async def write(self, address, data, strobe=0xF):
        _, error, _ = await self.access(True, address, data, strobe)
        return error

    async def expect(self, address, value):
        data, error = await self.read(address)
        assert not error, f"read of {address:#05x} answered PSLVERR"
        assert data == value, f"{address:#05x} reads {data:#010x}, expected {value:#010x}"

    async def expect_error(self, address):
        _, error = await self.read(address)
        assert error, f"read of {address:#05x} has no PSLVERR"

    def global_ctrl(self):
        return unpack(GLOBAL_CTRL, int(self.dut.global_ctrl_o.value))

    def link_ctrl(self, link):
        word = element(int(self.dut.link_ctrl_o.value), link, width(LINK_CTRL_FIELDS))
        return unpack(LINK_CTRL_FIELDS, word)

    def bank(self, bank):
        return unpack(BANK_FIELDS, element(int(self.dut.banks_o.value), bank, width(BANK_FIELDS)))

    def tower(self, bank, link, row):
        index = (bank * 16 + link) * ROWS + row
        word = element(int(self.dut.tables_o.value), index, TOWER_CTRL_W)
        return {"mask": word >> 10, "noise_cut": word & 0x3FF}


@cocotb.test()
async def reset_values(dut):
    regs = Regs(dut)
    await regs.start()

    for address, value in RESET_VALUES.items():
        await regs.expect(address, value)
    await regs.expect(STATUS, 0b1000)
    for index in range(len(COUNTERS)):
        await regs.expect(COUNTER_BASE + 4 * index, 0)
    for link in (0, 5, LINKS - 1):
        for offset, value in LINK_RESET_VALUES.items():
            await regs.expect(link_reg(link, offset), value)
    for bank in (0, 1):
        for offset in BANK_WORDS:
            await regs.expect(bank_reg(bank, offset), 0)
        for link, row in ((0, 0), (7, 5), (LINKS - 1, ROWS - 1)):
            await regs.expect(tower_reg(bank, link, row), 0)

    ctrl = regs.global_ctrl()
    assert ctrl == {
        "enable": 0,
        "tower_readout": 0,
        "orbit": 3564,
        "align": 4,
        "queue_busy_level": 12,
        "age_margin": 64,
        "swap_armed": 0,
        "swap_bcid": 0,
    }
    for link in range(LINKS):
        assert regs.link_ctrl(link) == {
            "enable": 0,
            "force_quarantine": 0,
            "auto_rejoin": 1,
            "delay": 0,
            "error_weight": 16,
            "error_limit": 256,
            "stuck_limit": 64,
            "rejoin_count": 256,
        }
    assert int(dut.banks_o.value) == 0
    assert int(dut.tables_o.value) == 0

    # status inputs show through STATUS, and bits 1:0 of the address are ignored
    dut.busy_i.value = 1
    dut.queue_count_i.value = 13
    dut.active_bank_i.value = 1
    await regs.expect(STATUS, (13 << 16) | 0x10 | 0x4 | 0x1)
    await regs.expect(ORBIT | 0x3, 3564)


@cocotb.test()
async def refused_accesses(dut):
    regs = Regs(dut)
    await regs.start()

    # unmapped addresses answer PSLVERR on reads and writes
    unmapped = [0x02C, 0x030, 0x0FC, 0x12C, 0x140, 0x1FC, 0x00C + 0x200, 0x01C + 0x200,
                0x060 + 0x200, 0x07C + 0x280, 0x300, 0x3FC, link_reg(0, 0x14), link_reg(3, 0x1C),
                link_reg(9, 0x2C), link_reg(15, 0x3C), tower_reg(0, 16, 0), tower_reg(1, 16, 0) + 0xFC]
    for address in unmapped:
        await regs.expect_error(address)
        assert await regs.write(address, 0xFFFFFFFF), f"write of {address:#05x} taken"

    # read-only registers refuse writes and keep their value
    read_only = [ID, BUILD, STATUS, LIVE, COUNTER_BASE, COUNTER_BASE + 0x28, link_reg(2, LINK_STATUS),
                 link_reg(2, LINK_CLEAN), link_reg(2, LINK_FRAMES), link_reg(2, LINK_ERRORS),
                 link_reg(2, LINK_QUARANTINES)]
    for address in read_only:
        before, _ = await regs.read(address)
        assert await regs.write(address, ~before & 0xFFFFFFFF), f"write of {address:#05x} taken"
        await regs.expect(address, before)

    # partial strobes are refused on every writable register
    for address in (CTRL, ORBIT, BUSY_LEVEL, SWAP_BCID, link_reg(1, LINK_HEALTH), bank_reg(1, 0x04),
                    tower_reg(1, 3, 4)):
        before, _ = await regs.read(address)
        for strobe in (0x0, 0x1, 0x7, 0xE):
            assert await regs.write(address, 0x5A5A5A5A, strobe), f"strobe {strobe:#x} taken"
        await regs.expect(address, before)

    # orbit below 16
    assert await regs.write(ORBIT, 15)
    await regs.expect(ORBIT, 3564)
    assert not await regs.write(ORBIT, 16)
    await regs.expect(ORBIT, 16)
    assert regs.global_ctrl()["orbit"] == 16


@cocotb.test()
async def global_writes(dut):
    regs = Regs(dut)
    await regs.start()

    assert not await regs.write(BUSY_LEVEL, 0xFFFFFFFF)
    await regs.expect(BUSY_LEVEL, 0x01FF001F)
    assert not await regs.write(SWAP_BCID, 0xFFFFFABC)
    await regs.expect(SWAP_BCID, 0xABC)
    ctrl = regs.global_ctrl()
    assert (ctrl["queue_busy_level"], ctrl["age_margin"], ctrl["swap_bcid"]) == (31, 511, 0xABC)

    # alignment: zero refused, a link delay at or above A refused, refused while enabled
    assert await regs.write(ALIGN, 0)
    assert not await regs.write(link_reg(4, LINK_CTRL), (3 << 8) | 1)
    assert await regs.write(ALIGN, 3)
    assert await regs.write(ALIGN, 2)
    assert not await regs.write(ALIGN, 0x14)
    await regs.expect(ALIGN, 4)
    assert not await regs.write(ALIGN, 0xFFFFFFF9)
    await regs.expect(ALIGN, 9)
    assert regs.global_ctrl()["align"] == 9

    # CTRL: enable and tower readout kept, clear counters reads zero
    assert not await regs.write(CTRL, 0x7)
    await regs.expect(CTRL, 0x5)
    ctrl = regs.global_ctrl()
    assert (ctrl["enable"], ctrl["tower_readout"]) == (1, 1)
    assert await regs.write(ALIGN, 10)
    await regs.expect(ALIGN, 9)
    assert not await regs.write(CTRL, 0x0)
    assert not await regs.write(ALIGN, 10)
    await regs.expect(ALIGN, 10)

    # a disabled link may hold any delay, enabled it must stay below A
    assert not await regs.write(link_reg(4, LINK_CTRL), (3 << 8) | 0)
    assert not await regs.write(ALIGN, 2)
    assert await regs.write(link_reg(4, LINK_CTRL), (3 << 8) | 1)
    await regs.expect(link_reg(4, LINK_CTRL), 0x300)
    assert not await regs.write(link_reg(4, LINK_CTRL), (1 << 8) | 1)
    await regs.expect(link_reg(4, LINK_CTRL), 0x101)


@cocotb.test()
async def link_writes(dut):
    regs = Regs(dut)
    await regs.start()

    # health and stuck words
    assert not await regs.write(link_reg(6, LINK_HEALTH), 0xABCD12EF)
    await regs.expect(link_reg(6, LINK_HEALTH), 0xABCD00EF)
    assert not await regs.write(link_reg(6, LINK_STUCK), 0x12345678)
    await regs.expect(link_reg(6, LINK_STUCK), 0x12345678)
    ctrl = regs.link_ctrl(6)
    assert (ctrl["error_weight"], ctrl["error_limit"]) == (0xEF, 0xABCD)
    assert (ctrl["stuck_limit"], ctrl["rejoin_count"]) == (0x5678, 0x1234)
    assert regs.link_ctrl(7)["error_weight"] == 16

    # enable with a delay at or above A is refused
    assert await regs.write(link_reg(2, LINK_CTRL), (4 << 8) | 1)
    assert await regs.write(link_reg(2, LINK_CTRL), (7 << 8) | 1)
    await regs.expect(link_reg(2, LINK_CTRL), 0x4)

    # delay change on a disabled link: taken, with the delay-write pulse in the completing cycle
    pulses = regs.pulses
    pulses.clear()
    _, error, completing = await regs.access(True, link_reg(2, LINK_CTRL), (3 << 8) | 0x4)
    assert not error
    assert pulses == [(completing, 1 << 2)], pulses
    assert regs.link_ctrl(2)["delay"] == 3

    # same delay written again is no change and gives no pulse
    pulses.clear()
    assert not await regs.write(link_reg(2, LINK_CTRL), (3 << 8) | 0x1)
    assert pulses == []
    assert regs.link_ctrl(2)["enable"] == 1

    # the link is active: enabled and not quarantined, so a delay change is refused
    pulses.clear()
    assert await regs.write(link_reg(2, LINK_CTRL), (2 << 8) | 0x1)
    assert pulses == []
    await regs.expect(link_reg(2, LINK_CTRL), 0x301)

    # forced quarantine written: inactive at once, change taken
    assert not await regs.write(link_reg(2, LINK_CTRL), (3 << 8) | 0x3)
    assert not await regs.write(link_reg(2, LINK_CTRL), (1 << 8) | 0x3)
    assert regs.link_ctrl(2)["delay"] == 1

    # force cleared while the ingress still reports quarantine: still inactive
    regs.link_state[2] = {"enabled": 1, "quarantined": 1, "cause_score": 1, "score": 0x1F0}
    regs.drive_link_state()
    assert not await regs.write(link_reg(2, LINK_CTRL), (1 << 8) | 0x1)
    assert not await regs.write(link_reg(2, LINK_CTRL), (2 << 8) | 0x1)
    await regs.expect(link_reg(2, LINK_STATUS), 0x01F00022)
    await regs.expect(LIVE, 0)

    # the ingress reports the rejoin: active again, change refused
    regs.link_state[2] = {"enabled": 1, "joining": 1, "clean_run": 0x55, "first_crossing": 0xBEEF}
    regs.drive_link_state()
    assert await regs.write(link_reg(2, LINK_CTRL), (0 << 8) | 0x1)
    await regs.expect(link_reg(2, LINK_STATUS), 0x5)
    await regs.expect(link_reg(2, LINK_CLEAN), 0xBEEF0055)
    await regs.expect(LIVE, 1 << 2)

    # per-link counters count their own events only
    counts = {link: [0, 0, 0] for link in range(LINKS)}
    for _ in range(200):
        word = 0
        for link in reversed(range(LINKS)):
            bits = [random.random() < 0.3 for _ in range(3)]
            for index, bit in enumerate(bits):
                counts[link][index] += bit
            word = (word << 3) | (bits[0] << 2) | (bits[1] << 1) | bits[2]
        dut.link_events_i.value = word
        await regs.step()
    dut.link_events_i.value = 0
    await regs.step(4)
    for link in range(LINKS):
        for index, offset in enumerate((LINK_FRAMES, LINK_ERRORS, LINK_QUARANTINES)):
            await regs.expect(link_reg(link, offset), counts[link][index])


@cocotb.test()
async def counters_and_sticky(dut):
    regs = Regs(dut)
    await regs.start()

    counts = [0] * len(COUNTERS)
    for _ in range(300):
        bits = [random.random() < 0.4 for _ in COUNTERS]
        for index, bit in enumerate(bits):
            counts[index] += bit
        dut.events_i.value = pack(EVENT_FIELDS, dict(zip(COUNTERS, bits)))
        await regs.step()
    dut.events_i.value = 0
    await regs.step(4)
    for index, count in enumerate(counts):
        await regs.expect(COUNTER_BASE + 4 * index, count)
    await regs.expect(STICKY, 0x7)

    # write 1 to clear, one bit at a time
    assert not await regs.write(STICKY, 0x2)
    await regs.expect(STICKY, 0x5)
    assert not await regs.write(STICKY, 0xFFFFFFFF)
    await regs.expect(STICKY, 0x0)

    # each sticky bit from its own event
    for name, bit in (("timing_error", 0x1), ("accept_lost", 0x2), ("evid_mismatch", 0x4)):
        dut.events_i.value = pack(EVENT_FIELDS, {name: 1})
        await regs.step()
        dut.events_i.value = 0
        await regs.step(4)
        await regs.expect(STICKY, bit)
        assert not await regs.write(STICKY, bit)
        await regs.expect(STICKY, 0)

    # an event kept up through the clear leaves the bit set
    dut.events_i.value = pack(EVENT_FIELDS, {"accept_lost": 1})
    assert not await regs.write(STICKY, 0x7)
    dut.events_i.value = 0
    await regs.step(4)
    await regs.expect(STICKY, 0x2)

    # a read returns the value before an increment in its cycle, and later reads see it
    before, _ = await regs.read(COUNTER_BASE)
    dut.events_i.value = pack(EVENT_FIELDS, {"processed": 1})
    await regs.step()
    dut.events_i.value = 0
    await regs.step(4)
    await regs.expect(COUNTER_BASE, before + 1)

    # clear counters: every counter zero, CTRL bit 1 reads zero
    dut.events_i.value = pack(EVENT_FIELDS, {name: 1 for name in COUNTERS})
    await regs.step(3)
    dut.events_i.value = 0
    dut.link_events_i.value = int("111" * LINKS, 2)
    await regs.step(2)
    dut.link_events_i.value = 0
    await regs.step(4)
    assert not await regs.write(CTRL, 0x2)
    await regs.expect(CTRL, 0)
    for index in range(len(COUNTERS)):
        await regs.expect(COUNTER_BASE + 4 * index, 0)
    for link in (0, LINKS - 1):
        await regs.expect(link_reg(link, LINK_FRAMES), 0)


@cocotb.test()
async def bank_writes_and_swap(dut):
    regs = Regs(dut)
    await regs.start()

    # bank 0 is active: refused; bank 1 is idle: taken
    for offset, mask in BANK_WORDS.items():
        assert await regs.write(bank_reg(0, offset), 0xFFFFFFFF)
        assert not await regs.write(bank_reg(1, offset), 0xFFFFFFFF)
        await regs.expect(bank_reg(1, offset), mask)
        await regs.expect(bank_reg(0, offset), 0)
    assert await regs.write(tower_reg(0, 3, 3), 0xFFFFFFFF)
    assert regs.bank(0) == unpack(BANK_FIELDS, 0)
    bank = regs.bank(1)
    assert bank["cluster_seed"] == 0x3FF and bank["jet_seed"] == 0x7FFF
    assert bank["iso_fraction"] == 0xFF and bank["iso_offset"] == 0x3FFF
    assert bank["jet_threshold"] == (1 << 120) - 1
    assert bank["cluster_threshold"] == (1 << 112) - 1 and bank["cluster_iso_only"] == 0xFF

    # one threshold lands in its own element
    assert not await regs.write(bank_reg(1, 0x40 + 4 * 5), 0x80000123)
    assert not await regs.write(bank_reg(1, 0x40 + 4 * 6), 0x00000456)
    bank = regs.bank(1)
    assert element(bank["cluster_threshold"], 5, 14) == 0x123
    assert element(bank["cluster_threshold"], 6, 14) == 0x456
    assert (bank["cluster_iso_only"] >> 5) & 1 == 1 and (bank["cluster_iso_only"] >> 6) & 1 == 0
    assert not await regs.write(bank_reg(1, 0x20 + 4 * 2), 0x1234)
    assert element(regs.bank(1)["jet_threshold"], 2, 15) == 0x1234

    # armed: both banks refused, the arm reads back, a write of zero changes nothing
    assert not await regs.write(SWAP_BCID, 77)
    assert not await regs.write(SWAP_CTRL, 0x1)
    await regs.expect(SWAP_CTRL, 1)
    await regs.expect(STATUS, 0x2)
    assert regs.global_ctrl()["swap_armed"] == 1
    assert not await regs.write(SWAP_CTRL, 0x0)
    await regs.expect(SWAP_CTRL, 1)
    assert await regs.write(bank_reg(1, 0x00), 0x1)
    assert await regs.write(tower_reg(1, 0, 0), 0x1)

    # the swap: a strobe in cycle s, taken in s + 1, bank 0 writable from s + 32
    swap_cycle = regs.cycle
    dut.swap_taken_i.value = 1
    await regs.step()
    dut.swap_taken_i.value = 0
    dut.active_bank_i.value = 1
    strobe_cycle = swap_cycle - 1
    await regs.expect(SWAP_CTRL, 0)
    assert regs.global_ctrl()["swap_armed"] == 0

    # a transfer completes two cycles after its setup cycle
    while regs.cycle + 2 < strobe_cycle + 31:
        await regs.step()
    _, error, completing = await regs.access(True, bank_reg(0, 0x00), 0x2A)
    assert completing == strobe_cycle + 31 and error
    _, error, completing = await regs.access(True, tower_reg(1, 2, 2), 0x2A)
    assert error
    await regs.expect(STATUS, 0x4 | 0x1)
    _, error, completing = await regs.access(True, bank_reg(0, 0x00), 0x2A)
    assert completing >= strobe_cycle + 32 and not error
    await regs.expect(bank_reg(0, 0x00), 0x2A)
    assert regs.bank(0)["cluster_seed"] == 0x2A

    # exact boundary: a second swap back, then the first write that completes at s + 32
    assert not await regs.write(SWAP_CTRL, 0x1)
    swap_cycle = regs.cycle
    dut.swap_taken_i.value = 1
    await regs.step()
    dut.swap_taken_i.value = 0
    dut.active_bank_i.value = 0
    strobe_cycle = swap_cycle - 1
    while regs.cycle + 2 < strobe_cycle + 32:
        await regs.step()
    _, error, completing = await regs.access(True, tower_reg(1, 2, 2), 0x1002A)
    assert completing == strobe_cycle + 32 and not error
    assert regs.tower(1, 2, 2) == {"mask": 1, "noise_cut": 0x2A}


@cocotb.test()
async def tower_tables(dut):
    regs = Regs(dut)
    await regs.start()

    # bank 1 is idle after reset: fill it at random and read it back through APB and the port
    expected = {}
    for _ in range(120):
        link, row = random.randrange(LINKS), random.randrange(ROWS)
        value = random.getrandbits(32)
        assert not await regs.write(tower_reg(1, link, row), value)
        expected[(link, row)] = value & TOWER_MASK
    for (link, row), value in expected.items():
        await regs.expect(tower_reg(1, link, row), value)
        assert regs.tower(1, link, row) == {"mask": value >> 16, "noise_cut": value & 0x3FF}
    for link in range(LINKS):
        for row in range(ROWS):
            assert regs.tower(0, link, row) == {"mask": 0, "noise_cut": 0}
            if (link, row) not in expected:
                assert regs.tower(1, link, row) == {"mask": 0, "noise_cut": 0}


def test_jtp_regs_unit():
    tests = Path(__file__).resolve().parent
    os.environ["PYTHONPATH"] = os.pathsep.join(
        [str(tests)] + ([os.environ["PYTHONPATH"]] if os.environ.get("PYTHONPATH") else [])
    )
    run(
        "test_jtp_regs_unit",
        "sch_jtp_regs",
        file_list=None,
        extra_sources=[ROOT / "rtl" / "jtp" / "sch_jtp_pkg.sv", ROOT / "rtl" / "jtp" / "sch_jtp_regs.sv"],
    )
