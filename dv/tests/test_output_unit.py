import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.handle import Immediate
import pytest
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge

from tb.runner import ROOT, run

AXI_W = 128
HEADER_MARKER = 0xA5
SEQ_W = 7
SEQ_SPAN = 1 << (SEQ_W - 1)
RAW_DROPPED_FLAG = 0x40
RAW_SENT_BIT = 6
RAW_DROPPED_BIT = 7
RESULT_LATENCY = 6
XING_CYCLES = 8
PKG_MAX_WINDOW = 9
PKG_SAMPLE_W = 12

DESC_FIELDS = [
    ("evid", 24),
    ("bcid", 12),
    ("window", 4),
    ("bank", 1),
    ("seq", SEQ_W),
    ("live", 16),
    ("flags", 8),
]
EVENT_FIELDS = [("link", 4), ("rec_base", 6), ("desc", sum(width for _, width in DESC_FIELDS))]
RESULT_FIELDS = [
    ("link", 4),
    ("channel", 4),
    ("first", 1),
    ("last", 1),
    ("window", 4),
    ("raw_request", 1),
    ("record", 64),
    ("samples", PKG_MAX_WINDOW * PKG_SAMPLE_W),
]
RECORD_FIELDS = [("energy", 20), ("phase", 16), ("quality", 16), ("flags", 8), ("channel", 4)]
HEADER_FIELDS = [
    ("marker", 8),
    ("link", 4),
    ("window", 4),
    ("channels", 4),
    ("bank", 1),
    ("reserved_hi", 3),
    ("flags", 8),
    ("evid", 24),
    ("bcid", 12),
    ("raw_mask", 12),
    ("raw_words", 8),
    ("reserved_lo", 24),
    ("live", 16),
]
EVENT_W = sum(width for _, width in EVENT_FIELDS)
RESULT_W = sum(width for _, width in RESULT_FIELDS)


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values.get(name, 0) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def ceil_div(value, divisor):
    return -(-value // divisor)


@dataclass
class Config:
    links: int
    channels: int
    max_window: int
    sample_width: int
    pipes: int
    rec_depth: int
    raw_depth: int

    @property
    def frag_words(self):
        return 1 + ceil_div(self.channels, 2)

    @property
    def quantum(self):
        max_bits = self.channels * self.max_window * self.sample_width
        return self.frag_words + ceil_div(max_bits, AXI_W)


@dataclass
class LinkEvent:
    link: int
    evid: int
    bcid: int
    window: int
    bank: int
    live: int
    flags: int
    records: list
    requests: list
    samples: list
    expect_shipped: set | None = None
    ready_at: int = 0
    pipe: int | None = None
    accept: int | None = None
    committed_at: int | None = None
    sent_at: int | None = None


def make_event(rng, cfg, link, evid, raw_prob, window=None, requests=None):
    window = window or rng.randint(5, cfg.max_window)
    records = []
    samples = []
    for channel in range(cfg.channels):
        records.append(
            pack(
                RECORD_FIELDS,
                {
                    "energy": rng.getrandbits(20),
                    "phase": rng.getrandbits(16),
                    "quality": rng.getrandbits(16),
                    "flags": rng.getrandbits(8),
                    "channel": channel,
                },
            )
        )
        # samples past the window carry junk that must not be shipped
        samples.append([rng.getrandbits(cfg.sample_width) for _ in range(PKG_MAX_WINDOW)])
    if requests is None:
        requests = [rng.random() < raw_prob for _ in range(cfg.channels)]
    return LinkEvent(
        link=link,
        evid=evid,
        bcid=rng.getrandbits(12),
        window=window,
        bank=rng.getrandbits(1),
        live=rng.getrandbits(16) | (1 << link),
        flags=rng.getrandbits(8) & ~RAW_DROPPED_FLAG,
        records=records,
        requests=requests,
        samples=samples,
    )


def turn(link, previous, links):
    return (link - previous - 1) % links


def accept_order(queues, previous, links):
    """Oldest accept first among the link heads, then round robin from the link after the last one served."""
    queues = {link: deque(accepts) for link, accepts in queues.items() if accepts}
    order = []
    while queues:
        oldest = min(queue[0] for queue in queues.values())
        tied = [link for link, queue in queues.items() if queue[0] == oldest]
        link = min(tied, key=lambda candidate: turn(candidate, previous, links))
        order.append((link, oldest))
        queues[link].popleft()
        if not queues[link]:
            del queues[link]
        previous = link
    return order


def raw_stream(cfg, event, shipped):
    stream = 0
    position = 0
    for channel in sorted(shipped):
        for index in range(event.window):
            stream |= event.samples[channel][index] << position
            position += cfg.sample_width
    words = ceil_div(position, AXI_W)
    return [(stream >> (AXI_W * k)) & ((1 << AXI_W) - 1) for k in range(words)], position


class Env:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cfg = Config(
            links=int(dut.LINKS.value),
            channels=int(dut.CHANNELS.value),
            max_window=int(dut.MAX_WINDOW.value),
            sample_width=int(dut.SAMPLE_W.value),
            pipes=int(dut.PIPES.value),
            rec_depth=int(dut.REC_DEPTH.value),
            raw_depth=int(dut.RAW_DEPTH.value),
        )
        self.cycle = 0
        self.rates = [0] * self.cfg.links
        self.bursts = [0] * self.cfg.links
        self.tready = lambda cycle: True
        self.tight = False
        self.force_pipe = None
        self.in_reset = False
        self.release = False
        self.stepped = Event()
        self.clear()

    def clear(self):
        links = self.cfg.links
        self.actions = {}
        self.pending = [deque() for _ in range(links)]
        self.expected = [deque() for _ in range(links)]
        self.uncommitted = [deque() for _ in range(links)]
        self.link_free_at = [0] * links
        self.link_pipe = [None] * links
        self.link_started_at = [0] * links
        self.last_accept = [None] * links
        self.pipe_free = [0] * self.cfg.pipes
        self.grant_pointer = 0
        self.packet = []
        self.last_valid = False
        self.last_ready = False
        self.last_word = (0, 0)
        self.received = [0] * links
        self.commits = [0] * links
        self.drops = [0] * links
        self.dropped_seen = [0] * links
        self.shipped_bits = [0] * links
        self.gained = [0] * links
        self.burst_max = [0] * links
        self.handshakes = []
        self.sent = []
        self.order_checks = 0
        self.order_compares = 0
        self.grants = []
        self.released_at = None
        self.packet_link = 0

    # stimulus
    def add(self, event, ready_at=0):
        event.ready_at = ready_at
        if event.accept is None:
            event.accept = event.evid
        last = self.last_accept[event.link]
        assert last is None or event.accept > last, "events of a link must follow accept order"
        self.last_accept[event.link] = event.accept
        self.pending[event.link].append(event)

    def outstanding(self):
        return sum(len(queue) for queue in self.pending) + sum(len(queue) for queue in self.expected)

    def schedule(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def oldest_waiting(self):
        heads = [queue[0].accept for queue in self.expected if queue]
        return min(heads) if heads else None

    def grant(self, rec_free, alloc_ptr):
        cfg = self.cfg
        oldest = self.oldest_waiting()
        for offset in range(cfg.links):
            link = (self.grant_pointer + offset) % cfg.links
            queue = self.pending[link]
            if not queue or queue[0].ready_at > self.cycle or rec_free[link] < cfg.frag_words:
                continue

            # the block never holds fragments of accepts 64 or more apart
            if oldest is not None and queue[0].accept - oldest >= SEQ_SPAN:
                continue

            event = queue[0]
            if event.pipe is not None:
                pipe = event.pipe
            elif self.force_pipe is not None:
                pipe = self.force_pipe
            else:
                pipe = min(range(cfg.pipes), key=lambda p: self.pipe_free[p])

            # With tight timing a link's next event follows on its own feeder as soon as the last
            # one starts, and moves to the other feeder once its last channel has been sent.
            if self.tight and pipe == self.link_pipe[link]:
                if self.link_started_at[link] > self.cycle:
                    continue
                read_delay = 0
            else:
                if self.link_free_at[link] > self.cycle:
                    continue
                read_delay = event.window
            queue.popleft()
            start = max(self.cycle + 1 + read_delay, self.pipe_free[pipe])
            self.pipe_free[pipe] = start + cfg.channels
            self.link_free_at[link] = start + cfg.channels
            self.link_pipe[link] = pipe
            self.link_started_at[link] = start
            self.grant_pointer = (link + 1) % cfg.links
            self.grants.append((self.cycle, link))
            self.expected[link].append(event)
            self.uncommitted[link].append(event)
            self.schedule_feed(event, pipe, start, alloc_ptr[link])
            return event
        return None

    def schedule_feed(self, event, pipe, start, rec_base):
        cfg = self.cfg
        desc = pack(
            DESC_FIELDS,
            {
                "evid": event.evid,
                "bcid": event.bcid,
                "window": event.window,
                "bank": event.bank,
                "seq": event.accept,
                "live": event.live,
                "flags": event.flags,
            },
        )
        info = pack(EVENT_FIELDS, {"link": event.link, "rec_base": rec_base, "desc": desc})
        self.schedule(start, ("event", pipe, info))
        for channel in range(cfg.channels):
            samples = 0
            for index, value in enumerate(event.samples[channel]):
                samples |= value << (index * PKG_SAMPLE_W)
            result = pack(
                RESULT_FIELDS,
                {
                    "link": event.link,
                    "channel": channel,
                    "first": int(channel == 0),
                    "last": int(channel == cfg.channels - 1),
                    "window": event.window,
                    "raw_request": int(event.requests[channel]),
                    "record": event.records[channel],
                    "samples": samples,
                },
            )
            self.schedule(start + RESULT_LATENCY + channel, ("result", pipe, result))

    # checking
    def check_packet(self, words):
        cfg = self.cfg
        header = unpack(HEADER_FIELDS, words[0][0])
        link = header["link"]
        assert header["marker"] == HEADER_MARKER, f"bad marker {header['marker']:#x}"
        assert link < cfg.links, f"header names link {link}"
        assert self.expected[link], f"unexpected fragment from link {link}"
        event = self.expected[link].popleft()
        assert header["evid"] == event.evid, f"link {link}: evid {header['evid']} for {event.evid}"

        record_words = ceil_div(cfg.channels, 2)
        shipped = set()
        dropped = set()
        for channel in range(cfg.channels):
            word = words[1 + channel // 2][0]
            record = (word >> (64 * (channel % 2))) & ((1 << 64) - 1)
            flags = unpack(RECORD_FIELDS, record)["flags"]
            if flags >> RAW_SENT_BIT & 1:
                shipped.add(channel)
            if flags >> RAW_DROPPED_BIT & 1:
                dropped.add(channel)
            keep = ~((1 << (4 + RAW_SENT_BIT)) | (1 << (4 + RAW_DROPPED_BIT)))
            where = f"link {link} evid {event.evid} record {channel}"
            assert record & keep == event.records[channel] & keep, where
        if cfg.channels % 2:
            assert words[record_words][0] >> 64 == 0, "upper half of the last record word is not zero"

        requested = {channel for channel in range(cfg.channels) if event.requests[channel]}
        assert shipped <= requested, f"raw shipped without request: {shipped - requested}"
        assert dropped == requested - shipped, f"raw dropped flags {dropped}, expected {requested - shipped}"
        if event.expect_shipped is not None:
            assert shipped == event.expect_shipped, (
                f"link {link} evid {event.evid}: shipped {shipped}, model {event.expect_shipped}"
            )

        raw_words, bits = raw_stream(cfg, event, shipped)
        expected_header = {
            "marker": HEADER_MARKER,
            "link": link,
            "window": event.window,
            "channels": cfg.channels,
            "bank": event.bank,
            "reserved_hi": 0,
            "flags": event.flags | (RAW_DROPPED_FLAG if dropped else 0),
            "evid": event.evid,
            "bcid": event.bcid,
            "raw_mask": sum(1 << channel for channel in shipped),
            "raw_words": len(raw_words),
            "reserved_lo": 0,
            "live": event.live,
        }
        assert header == expected_header, f"header {header}, model {expected_header}"
        assert len(words) == 1 + record_words + len(raw_words), f"packet of {len(words)} words"
        for index, word in enumerate(raw_words):
            where = f"link {link} evid {event.evid} raw word {index}"
            assert words[1 + record_words + index][0] == word, where
        assert all(last == (index == len(words) - 1) for index, (_, last) in enumerate(words))

        self.received[link] += 1
        self.sent.append((link, event.accept))
        self.dropped_seen[link] += len(dropped)
        self.shipped_bits[link] += bits

    def check_order(self, header_word):
        """A fragment whose commit the pick must have seen never loses to a younger one."""
        cfg = self.cfg
        header = unpack(HEADER_FIELDS, header_word)
        link = header["link"]
        if link >= cfg.links or not self.expected[link]:
            return
        chosen = self.expected[link][0]
        assert chosen.committed_at is not None, f"link {link} sent evid {chosen.evid} before its commit"
        chosen.sent_at = self.cycle - 1

        # The pick is fixed at least two cycles after the handshake of the word four places back,
        # and it sees commits shown on commit_valid_o two cycles before it is fixed.
        index = len(self.handshakes)
        if index < 4:
            return
        seen_by = self.handshakes[index - 4][0] - 1
        previous = self.handshakes[index - 1][1]
        self.order_checks += 1
        for other in range(cfg.links):
            for event in self.expected[other]:
                if event is chosen or event.committed_at is None or event.committed_at > seen_by:
                    continue
                self.order_compares += 1
                where = f"link {link} accept {chosen.accept} sent before link {other} accept {event.accept}"
                assert event.accept >= chosen.accept, where
                if event.accept == chosen.accept:
                    assert turn(link, previous, cfg.links) < turn(other, previous, cfg.links), where

    def check_totals(self):
        cfg = self.cfg
        assert self.outstanding() == 0, "fragments missing at the end"
        assert not self.packet, "a packet was left open"
        for link in range(cfg.links):
            commits, received = self.commits[link], self.received[link]
            assert commits == received, f"link {link}: {commits} commits, {received} fragments"
            drops, dropped = self.drops[link], self.dropped_seen[link]
            assert drops == dropped, f"link {link}: {drops} drop pulses, {dropped} dropped flags"

            # shipped raw bits never exceed the largest burst and what the bucket earned
            shipped, allowance = self.shipped_bits[link], 4 * self.burst_max[link] + self.gained[link]
            assert 4 * shipped <= allowance, f"link {link}: shipped {shipped} bits on {allowance} quarter bits"

    # one cycle, at the falling edge
    def step(self):
        dut = self.dut
        cfg = self.cfg
        self.cycle += 1

        if self.in_reset and self.release:
            dut.rst_ni.value = 1
            self.in_reset = False
            self.release = False
            self.released_at = self.cycle
        elif self.in_reset:
            assert int(dut.m_axis_tvalid_o.value) == 0, "TVALID high in reset"
            assert int(dut.commit_valid_o.value) == 0, "commit in reset"
            self.drive_idle()
            return

        # word accepted at the last rising edge
        if self.last_valid and self.last_ready:
            if not self.packet:
                self.packet_link = unpack(HEADER_FIELDS, self.last_word[0])["link"]
                self.check_order(self.last_word[0])
            self.handshakes.append((self.cycle - 1, self.packet_link, self.last_word[1]))
            self.packet.append(self.last_word)
            if self.last_word[1]:
                words, self.packet = self.packet, []
                self.check_packet(words)

        # unit outputs of the last cycle
        commit_valid = int(dut.commit_valid_o.value)
        commit_link = int(dut.commit_link_o.value)
        drop_valid = int(dut.raw_drop_valid_o.value)
        drop_link = int(dut.raw_drop_link_o.value)
        for pipe in range(cfg.pipes):
            if commit_valid >> pipe & 1:
                link = (commit_link >> (4 * pipe)) & 0xF
                self.commits[link] += 1
                assert self.uncommitted[link], f"commit on link {link} with nothing reserved"
                self.uncommitted[link].popleft().committed_at = self.cycle
            if drop_valid >> pipe & 1:
                self.drops[(drop_link >> (4 * pipe)) & 0xF] += 1

        # pipeline side
        event_valid = 0
        event_bus = 0
        result_valid = 0
        result_bus = 0
        for kind, pipe, value in self.actions.pop(self.cycle, []):
            if kind == "event":
                event_valid |= 1 << pipe
                event_bus |= value << (EVENT_W * pipe)
            else:
                result_valid |= 1 << pipe
                result_bus |= value << (RESULT_W * pipe)
        dut.event_valid_i.value = event_valid
        dut.event_i.value = event_bus
        dut.result_valid_i.value = result_valid
        dut.result_i.value = result_bus

        # scheduler side
        rec_free_bus = int(dut.rec_free_o.value)
        alloc_bus = int(dut.rec_alloc_ptr_o.value)
        rec_free = [(rec_free_bus >> (7 * link)) & 0x7F for link in range(cfg.links)]
        alloc_ptr = [(alloc_bus >> (6 * link)) & 0x3F for link in range(cfg.links)]
        event = self.grant(rec_free, alloc_ptr)
        dut.reserve_valid_i.value = int(event is not None)
        dut.reserve_link_i.value = event.link if event else 0
        dut.reserve_seq_i.value = event.accept % (1 << SEQ_W) if event else 0

        # crossing ticks and credit settings
        tick = self.cycle % XING_CYCLES == 0
        dut.xing_tick_i.value = int(tick)
        for link in range(cfg.links):
            self.burst_max[link] = max(self.burst_max[link], self.bursts[link])
            if tick:
                self.gained[link] += self.rates[link]
        dut.raw_rate_i.value = sum(rate << (8 * link) for link, rate in enumerate(self.rates))
        dut.raw_burst_i.value = sum(burst << (16 * link) for link, burst in enumerate(self.bursts))

        # daq side
        ready = bool(self.tready(self.cycle))
        dut.m_axis_tready_i.value = int(ready)
        self.last_valid = bool(int(dut.m_axis_tvalid_o.value))
        self.last_ready = ready
        if self.last_valid:
            self.last_word = (int(dut.m_axis_tdata_o.value), int(dut.m_axis_tlast_o.value))

    def drive_idle(self):
        dut = self.dut
        dut.event_valid_i.value = 0
        dut.result_valid_i.value = 0
        dut.reserve_valid_i.value = 0
        dut.reserve_seq_i.value = 0
        dut.xing_tick_i.value = 0
        dut.m_axis_tready_i.value = 0

    # test code resumes after the step of each cycle, so its changes apply from the next one
    async def loop(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.step()
            self.stepped.set()

    async def cycles(self, count):
        for _ in range(count):
            self.stepped.clear()
            await self.stepped.wait()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycles(1)
        raise AssertionError(f"timed out waiting for {what}")

    async def reset(self, length):
        self.in_reset = True
        self.dut.rst_ni.value = 0
        self.drive_idle()
        await self.cycles(length)
        self.clear()
        self.release = True

    async def drain(self, limit=20000):
        await self.until(lambda: self.outstanding() == 0 and not self.packet, limit, "the output to drain")
        await self.cycles(8)
        self.check_totals()

    def credit(self, link):
        return (int(self.dut.raw_credit_o.value) >> (16 * link)) & 0xFFFF


async def start(dut, seed):
    # written before the first evaluation, which could otherwise see a random rising clock edge
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start(start_high=False))
    env = Env(dut, random.Random(seed))
    env.drive_idle()
    dut.raw_rate_i.value = 0
    dut.raw_burst_i.value = 0
    dut.event_i.value = 0
    dut.result_i.value = 0
    dut.reserve_link_i.value = 0
    cocotb.start_soon(env.loop())
    await env.reset(3)
    await env.cycles(1)
    return env


async def fill_credit(env, links, rate, burst):
    for link in links:
        env.rates[link] = rate
        env.bursts[link] = burst
    limit = (ceil_div(4 * burst, rate) + 2) * XING_CYCLES
    await env.until(lambda: all(env.credit(link) == burst for link in links), limit, "the credit to fill")


def sent_after_first(env, expected):
    """Order of every fragment after the first, which was picked while it was the only one complete."""
    first_link, first_accept = env.sent[0]
    queues = {link: list(accepts) for link, accepts in expected.items()}
    queues[first_link].remove(first_accept)
    return accept_order(queues, first_link, env.cfg.links), env.sent[1:]


@cocotb.test()
async def oldest_accept_first(dut):
    """Fragments of several accepts wait on several links behind a low TREADY and leave oldest first."""
    env = await start(dut, 13)
    cfg = env.cfg
    rng = env.rng
    links = list(range(min(6, cfg.links)))
    slots = min(4, cfg.rec_depth // cfg.frag_words)
    env.tready = lambda cycle: False

    # accepts numbered across the sequence wrap, each on two links or more
    expected = {link: [] for link in links}
    accept = 122
    while sum(len(accepts) for accepts in expected.values()) < slots * len(links) - 2:
        free = [link for link in links if len(expected[link]) < slots]
        if len(free) < 2:
            break
        for link in rng.sample(free, rng.randint(2, len(free))):
            expected[link].append(accept)
        accept += 1

    # one fragment completes well before the rest, and the others complete in scrambled order
    early = rng.choice(links)
    ready_at = {link: 100 + rng.randrange(200) for link in links}
    for link in links:
        for position, number in enumerate(expected[link]):
            event = make_event(rng, cfg, link, number, 0.3)
            first = link == early and position == 0
            env.add(event, ready_at=0 if first else ready_at[link] + 20 * position)
    total = sum(len(accepts) for accepts in expected.values())
    await env.until(lambda: sum(env.commits) == total, 3000, "every fragment to commit")
    await env.cycles(10)
    assert not env.handshakes, "a word left while TREADY was low"

    env.tready = lambda cycle: True
    await env.drain()
    assert env.sent[0] == (early, expected[early][0]), f"first fragment {env.sent[0]}, expected the early one"
    model, seen = sent_after_first(env, expected)
    assert seen == model, f"order {seen}, model {model}"
    ties = sum(1 for (_, one), (_, two) in zip(model, model[1:]) if one == two)
    dut._log.info("%d fragments of %d accepts, %d in a tie", total, accept - 122, ties)
    assert ties > 0, "no two fragments of one accept were ready together"


@cocotb.test()
async def back_to_back_packets(dut):
    """Ready packets of different accepts leave with no idle cycle between them."""
    env = await start(dut, 11)
    cfg = env.cfg
    links = list(range(min(4, cfg.links)))
    await fill_credit(env, links, 255, 2 * cfg.max_window * cfg.sample_width * cfg.channels)
    env.tready = lambda cycle: False

    # every accept has one link, so each packet follows one of another accept and link
    fragments = min(12, cfg.rec_depth // cfg.frag_words)
    expected = {link: [] for link in links}
    for accept in range(fragments * len(links)):
        link = links[accept % len(links)]
        raw_prob = 1.0 if link == 0 else 0.0
        env.add(make_event(env.rng, cfg, link, accept, raw_prob, window=cfg.max_window))
        expected[link].append(accept)
    total = fragments * len(links)
    await env.until(lambda: sum(env.commits) == total, 5000, "every fragment to commit")
    await env.cycles(10)

    released = env.cycle
    env.tready = lambda cycle: True
    await env.drain()

    cycles = [cycle for cycle, _, _ in env.handshakes]
    assert cycles[0] >= released
    gaps = [later - earlier - 1 for earlier, later in zip(cycles, cycles[1:]) if later - earlier > 1]
    assert not gaps, f"idle cycles between ready packets: {gaps}"
    model, seen = sent_after_first(env, expected)
    assert seen == model, f"order {seen}, model {model}"
    dut._log.info("%d words in %d packets back to back", len(cycles), total)


@cocotb.test()
async def idle_latency(dut):
    """A fragment that completes while the output is idle has its header valid six cycles later."""
    env = await start(dut, 17)
    cfg = env.cfg
    events = []
    for evid in range(6):
        event = make_event(env.rng, cfg, evid % cfg.links, evid, 0.0)
        events.append(event)
        env.add(event, ready_at=env.cycle + 80 * evid)
    await env.drain()

    # commit_valid_o is high in the cycle after the header is written
    delays = [event.sent_at - (event.committed_at - 1) for event in events]
    assert delays == [6] * len(events), f"header valid {delays} cycles after completion"


@cocotb.test()
async def raw_under_backpressure(dut):
    """Back-to-back raw events on one link while TREADY is low, then released."""
    env = await start(dut, 23)
    cfg = env.cfg
    await fill_credit(env, [0], 255, 4 * cfg.max_window * cfg.sample_width * cfg.channels)
    env.tready = lambda cycle: cycle > 1200 and (cycle % 3 != 0)
    for evid in range(12):
        env.add(make_event(env.rng, cfg, 0, evid, 1.0, window=cfg.max_window))
    await env.until(lambda: env.cycle > 1100, 2000, "the stall")
    assert env.received[0] == 0
    await env.drain()
    assert env.dropped_seen[0] > 0, "the raw FIFO never filled"
    assert env.shipped_bits[0] > 0, "no raw data was shipped"


@cocotb.test()
async def full_raw_one_pipeline(dut):
    """Full-raw link events of different links back to back on one packer."""
    env = await start(dut, 31)
    cfg = env.cfg
    links = list(range(min(6, cfg.links)))
    await fill_credit(env, links, 255, 2 * cfg.max_window * cfg.sample_width * cfg.channels)
    env.force_pipe = 0
    for evid, link in enumerate(links):
        event = make_event(env.rng, cfg, link, evid, 1.0, window=cfg.max_window)
        event.expect_shipped = set(range(cfg.channels))
        env.add(event)
    await env.drain()


@cocotb.test()
async def credit_exact(dut):
    """A bucket at its burst admits whole channels in order, and burst writes act at once."""
    env = await start(dut, 41)
    cfg = env.cfg
    link = cfg.links - 1
    window = cfg.max_window
    bits = window * cfg.sample_width
    evid = 0
    for admitted in (1, 2, 3):
        burst = admitted * bits + bits // 2
        env.bursts[link] = burst
        await fill_credit(env, [link], 200, burst)
        env.rates[link] = 0
        await env.cycles(2 * XING_CYCLES)
        assert env.credit(link) == burst

        requests = [env.rng.random() < 0.7 for _ in range(cfg.channels)]
        requests[0] = requests[-1] = True
        event = make_event(env.rng, cfg, link, evid, 0.0, window=window, requests=requests)
        event.expect_shipped = set([c for c in range(cfg.channels) if requests[c]][:admitted])
        env.add(event)
        evid += 1
        await env.drain()
        assert env.credit(link) == burst - admitted * bits

        # what is left is less than one channel
        event = make_event(env.rng, cfg, link, evid, 1.0, window=window)
        event.expect_shipped = set()
        env.add(event)
        evid += 1
        await env.drain()

    # burst changes act at once, and the spent bits are still owed
    spent = env.bursts[link] - env.credit(link)
    env.bursts[link] += 3 * bits
    await env.cycles(2)
    assert env.credit(link) == env.bursts[link] - spent
    env.bursts[link] = spent // 2
    await env.cycles(2)
    assert env.credit(link) == 0
    env.bursts[link] = bits
    env.rates[link] = 40
    await env.until(lambda: env.credit(link) == bits, 4 * bits * XING_CYCLES, "the credit to recover")
    await env.cycles(4 * XING_CYCLES)
    assert env.credit(link) == bits


async def random_traffic(env, cycles, accept):
    cfg = env.cfg
    rng = env.rng
    for link in range(cfg.links):
        env.rates[link] = rng.choice([0, 4, 40, 120, 255])
        env.bursts[link] = rng.choice([0, 256, 2048, 8000])
    duty = rng.choice([0.5, 0.8, 1.0])
    env.tready = lambda cycle: rng.random() < duty

    # each accept has a random set of links, whose fragments complete at scattered times
    share = 0.3
    accept_rate = min(0.5, 0.08 / (share * cfg.links))
    ready_at = [0] * cfg.links
    end = env.cycle + cycles
    while env.cycle < end:
        if rng.random() < accept_rate:
            chosen = [link for link in range(cfg.links) if rng.random() < share] or [rng.randrange(cfg.links)]
            raw_prob = rng.choice([0.0, 0.1, 0.5, 1.0])
            for link in chosen:
                ready_at[link] = max(ready_at[link], env.cycle + rng.randrange(40))
                env.add(make_event(rng, cfg, link, accept, raw_prob), ready_at=ready_at[link])
            accept += 1
        await env.cycles(1)
    return accept


@cocotb.test()
async def random_mix(dut):
    """Random links, windows, raw requests, credits and TREADY on both packers."""
    env = await start(dut, 53)
    evid = 0
    for _ in range(4):
        evid = await random_traffic(env, 1500, evid)
        await env.drain()
    dut._log.info(
        "%d fragments, %d dropped raw channels, %d order checks with %d compares",
        sum(env.received),
        sum(env.dropped_seen),
        env.order_checks,
        env.order_compares,
    )
    assert env.order_compares > 0, "the order check never compared two waiting fragments"


@cocotb.test()
async def link_handover(dut):
    """Links handed between packers as early as the scheduler allows, with one writer a buffer."""
    env = await start(dut, 61)
    cfg = env.cfg
    await fill_credit(env, [0, 1], 255, 2 * cfg.max_window * cfg.sample_width * cfg.channels)
    env.tight = True
    for evid in range(24):
        link = evid // 8 % 2
        event = make_event(env.rng, cfg, link, evid, 0.3, window=cfg.max_window)
        event.pipe = evid // 2 % cfg.pipes
        env.add(event)
    await env.drain()


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then a reservation in the first cycle after reset."""
    env = await start(dut, 71)
    cfg = env.cfg
    evid = await random_traffic(env, 700, 0)

    await env.reset(3)
    assert int(dut.m_axis_tvalid_o.value) == 0
    rec_free = int(dut.rec_free_o.value)
    raw_free = int(dut.raw_free_o.value)
    for link in range(cfg.links):
        assert (rec_free >> (7 * link)) & 0x7F == cfg.rec_depth
        assert (raw_free >> (7 * link)) & 0x7F == cfg.raw_depth
        assert env.credit(link) == 0

    # the release and the first grant fall in one step
    env.tready = lambda cycle: True
    for link in range(cfg.links):
        env.rates[link] = 255
        env.bursts[link] = 4096
    env.add(make_event(env.rng, cfg, 0, evid, 0.0))
    evid += 1
    await env.cycles(1)
    assert env.grants == [(env.released_at, 0)], f"grants {env.grants} after the release at {env.released_at}"
    await env.drain()
    await random_traffic(env, 1500, evid)
    await env.drain()


CONFIGS = {
    "max": {
        "LINKS": 16,
        "CHANNELS": 12,
        "MAX_WINDOW": 9,
        "SAMPLE_W": 12,
        "PIPES": 2,
        "REC_DEPTH": 32,
        "RAW_DEPTH": 32,
    },
    "short": {
        "LINKS": 6,
        "CHANNELS": 6,
        "MAX_WINDOW": 5,
        "SAMPLE_W": 10,
        "PIPES": 2,
        "REC_DEPTH": 64,
        "RAW_DEPTH": 64,
    },
    "small": {
        "LINKS": 4,
        "CHANNELS": 7,
        "MAX_WINDOW": 5,
        "SAMPLE_W": 10,
        "PIPES": 1,
        "REC_DEPTH": 64,
        "RAW_DEPTH": 64,
    },
}

SOURCES = [
    ROOT / "rtl" / name
    for name in (
        "sch_pkg.sv",
        "sch_ram_1r1w.sv",
        "sch_fifo.sv",
        "sch_raw_credit.sv",
        "sch_out_buffer.sv",
        "sch_packer.sv",
        "sch_out_arbiter.sv",
    )
] + [ROOT / "dv" / "tb" / "sch_output_tb.sv"]

SINGLE_PIPE_TESTS = [
    "oldest_accept_first",
    "idle_latency",
    "back_to_back_packets",
    "raw_under_backpressure",
    "full_raw_one_pipeline",
    "credit_exact",
    "random_mix",
    "reset_in_traffic",
]


@pytest.mark.parametrize("config", sorted(CONFIGS))
def test_output_unit(config):
    parameters = CONFIGS[config]
    run(
        "test_output_unit",
        "sch_output_tb",
        parameters=parameters,
        file_list=None,
        extra_sources=SOURCES,
        seed=7,
        testcase=None if parameters["PIPES"] > 1 else SINGLE_PIPE_TESTS,
    )
