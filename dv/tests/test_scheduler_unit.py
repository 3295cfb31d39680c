import random
from collections import deque

import cocotb
from cocotb.handle import Immediate
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from tb.runner import ROOT, run

REC_DEPTH = 32
SATURATED_BACKLOG = 4
FEEDER_READY_LEAD = 8
DEFAULT_WINDOW = 7
PIPELINE_LATENCY = 25
UNREAD_LIMIT = 2


class Layout:
    """Packed struct, fields listed from the most significant one."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            value = values.get(name, 0)
            assert 0 <= value < (1 << width), f"{name}={value}"
            word = (word << width) | value
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


DESC = Layout(
    ("evid", 24), ("bcid", 12), ("window", 4), ("bank", 1), ("seq", 7), ("live", 16), ("flags", 8)
)
GRANT = Layout(("link", 4), ("rec_base", 6), ("desc", DESC.width))
DERAND_REQ = Layout(("valid", 1), ("link", 4), ("row", 4), ("pop", 1))
CHAN = Layout(
    ("link", 4),
    ("channel", 4),
    ("first", 1),
    ("last", 1),
    ("bank", 1),
    ("window", 4),
    ("samples", 9 * 12),
)
LINK_STATE = Layout(("active", 1), ("joining", 1), ("clean_since", 16))
LINK_CTRL = Layout(
    ("enable", 1),
    ("force_quarantine", 1),
    ("auto_rejoin", 1),
    ("delay", 4),
    ("error_weight", 8),
    ("error_limit", 16),
    ("stuck_limit", 16),
    ("rejoin_count", 16),
    ("weight", 4),
    ("raw_rate", 8),
    ("raw_burst", 16),
)


def pack_array(values, width):
    word = 0
    for index, value in enumerate(values):
        assert 0 <= value < (1 << width)
        word |= value << (index * width)
    return word


def unpack_array(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def build_config():
    """Build parameters of the DUT, sch_pkg defaults unless a plusarg names them."""
    names = {
        "links": ("LINKS", 16),
        "channels": ("CHANNELS", 12),
        "max_window": ("MAX_WINDOW", 9),
        "sample_width": ("SAMPLE_W", 10),
        "pipes": ("PIPES", 2),
    }
    config = {
        key: int(cocotb.plusargs.get(plusarg, default))
        for key, (plusarg, default) in names.items()
    }
    config["frag_words"] = 1 + (config["channels"] + 1) // 2
    return config


def effective_weight(weight):
    return weight if weight else 1


def expected_shares(weights, links):
    total = sum(effective_weight(weights[link]) for link in links)
    return {link: effective_weight(weights[link]) / total for link in links}


def random_desc(rng, evid, max_window, window=None):
    return DESC.pack(
        evid=evid,
        bcid=rng.randrange(1 << 12),
        window=window if window else rng.randint(5, max_window),
        bank=rng.randrange(2),
        seq=rng.randrange(1 << 7),
        live=rng.randrange(1 << 16),
        flags=rng.randrange(1 << 8),
    )


async def start_clock(dut):
    # written before the first evaluation, which could otherwise see a random rising clock edge
    dut.rst_ni.value = Immediate(0)
    dut.clk_i.value = Immediate(0)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 4, unit="ns").start())


# scheduler bench


class LinkModel:
    def __init__(self):
        self.events = deque()
        self.next_evid = 0
        self.weight = 1
        self.active = True
        self.saturated = True
        self.hold_room = False
        self.used = 0
        self.alloc = 0
        self.releases = []
        self.taken = 0
        self.granted = 0


class FeederModel:
    """Feeder at its ports: one event loads while the one before it sends, the
    derandomizer slot is popped after the last row, and ready is held until
    the grant arrives."""

    def __init__(self, channels):
        self.channels = channels
        self.entries = []
        self.latched = False
        self.stall_until = 0
        self.disabled = False

    def reset(self):
        self.entries = []
        self.latched = False
        self.stall_until = 0

    def ready(self, cycle):
        if self.disabled:
            return False
        # a grant that starts while the load buffer is full holds the pending slot two more cycles
        pending = any(entry["load"] + 2 >= cycle for entry in self.entries)
        loading = any(entry["copy"] > cycle for entry in self.entries)
        sending = [entry for entry in self.entries if entry["copy"] <= cycle <= entry["end"]]
        lead = sending[-1]["end"] - cycle if sending else 0
        room = not pending and (not loading or lead <= FEEDER_READY_LEAD)
        if not self.latched and room and cycle >= self.stall_until:
            self.latched = True
        return self.latched

    def take(self, cycle, link, window):
        last = self.entries[-1] if self.entries else None
        load = cycle + 1
        if last is not None:
            load = max(load, last["pop"], last["copy"] - 2)
        pop = load + window
        copy = pop + 2
        if last is not None:
            copy = max(copy, last["copy"] + self.channels)
        entry = {"link": link, "load": load, "pop": pop, "copy": copy, "end": copy + self.channels + 1}
        self.entries.append(entry)
        return entry


class RuleModel:
    """Who may be granted where: a link goes back to the feeder that holds its
    events, with at most two of its events granted and not yet read, and to any
    feeder only when no event of it is left in a feeder or a pipeline."""

    def __init__(self, links):
        self.count = [0] * links
        self.draining = [0] * links
        self.bound = [None] * links
        self.unread = [0] * links

    def check_grant(self, cycle, link, pipe):
        assert self.unread[link] < UNREAD_LIMIT, f"cycle {cycle}: link {link} granted with two events unread"
        if self.count[link] or self.draining[link]:
            assert pipe == self.bound[link], (
                f"cycle {cycle}: link {link} granted to pipe {pipe} with {self.count[link]} events in pipe "
                f"{self.bound[link]}"
            )
        self.count[link] += 1
        self.bound[link] = pipe
        self.unread[link] += 1

    def read(self, link):
        assert self.unread[link] > 0
        self.unread[link] -= 1

    def done(self, link):
        assert self.count[link] > 0
        self.count[link] -= 1
        self.draining[link] += 1

    def result(self, link):
        assert self.draining[link] > 0
        self.draining[link] -= 1


class SchedulerBench:
    def __init__(self, dut, seed, weights, stall=0, release_delay=(4, 12)):
        self.dut = dut
        self.cfg = build_config()
        self.rng = random.Random(seed)
        self.links = [LinkModel() for _ in range(self.cfg["links"])]
        for link, weight in zip(self.links, weights):
            link.weight = weight
        self.feeders = [FeederModel(self.cfg["channels"]) for _ in range(self.cfg["pipes"])]
        self.rule = RuleModel(self.cfg["links"])
        self.in_flight = {}
        self.results = []
        self.pending_reserve = None
        self.grants = []
        self.cycle = 0
        self.in_reset = False
        self.stall = stall
        self.release_delay = release_delay
        self.arrival_rate = 0.0
        self.regrants = 0
        self.window = None

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.in_reset = True
        self.drive()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            assert int(self.dut.grant_valid_o.value) == 0
            assert int(self.dut.reserve_valid_o.value) == 0
            self.cycle += 1
        for feeder in self.feeders:
            feeder.reset()
        for link in self.links:
            link.used = 0
            link.alloc = 0
            link.releases = []
            link.taken = 0
            link.granted = 0
        self.rule = RuleModel(self.cfg["links"])
        self.in_flight = {}
        self.results = []
        self.pending_reserve = None
        self.dut.rst_ni.value = 1
        self.in_reset = False

    def free_words(self, link):
        return REC_DEPTH - link.used

    def advance_models(self):
        cfg = self.cfg
        if self.pending_reserve is not None:
            link = self.links[self.pending_reserve]
            link.used += cfg["frag_words"]
            link.alloc = (link.alloc + cfg["frag_words"]) % REC_DEPTH
            self.pending_reserve = None

        # a slot read in the last cycle leaves, and it was taken before it was read
        for feeder in self.feeders:
            for entry in feeder.entries:
                if entry["pop"] == self.cycle - 1:
                    link = self.links[entry["link"]]
                    assert link.taken > 0 and link.granted > 0
                    link.events.popleft()
                    link.taken -= 1
                    link.granted -= 1

        for index, link in enumerate(self.links):
            if not link.hold_room:
                due = [words for when, words in link.releases if when <= self.cycle]
                link.releases = [
                    (when, words) for when, words in link.releases if when > self.cycle
                ]
                link.used -= sum(due)
            if link.saturated:
                while len(link.events) < SATURATED_BACKLOG:
                    self.add_event(index)
            elif self.arrival_rate and self.rng.random() < self.arrival_rate:
                if len(link.events) < 8:
                    self.add_event(index)

    def add_event(self, index):
        link = self.links[index]
        link.events.append(random_desc(self.rng, link.next_evid, self.cfg["max_window"], self.window))
        link.next_evid = (link.next_evid + 1) % (1 << 24)

    def drive(self):
        # the derandomizer shows the oldest complete event not yet taken
        links = self.links
        shown = [len(link.events) > link.taken for link in links]
        self.dut.event_ready_i.value = pack_array([int(value) for value in shown], 1)
        self.shown = shown
        self.dut.event_desc_i.value = pack_array(
            [link.events[link.taken] if shown[index] else 0 for index, link in enumerate(links)], DESC.width
        )
        self.dut.link_state_i.value = pack_array(
            [LINK_STATE.pack(active=int(link.active)) for link in links], LINK_STATE.width
        )
        self.dut.link_ctrl_i.value = pack_array(
            [LINK_CTRL.pack(enable=1, weight=link.weight) for link in links], LINK_CTRL.width
        )
        self.dut.rec_free_i.value = pack_array([self.free_words(link) for link in links], 7)
        self.dut.rec_alloc_ptr_i.value = pack_array([link.alloc for link in links], 6)

        ready = []
        reads = []
        read_links = []
        done = []
        done_link = []
        for feeder in self.feeders:
            ready.append(int(not self.in_reset and feeder.ready(self.cycle)))
            reading = [entry for entry in feeder.entries if entry["pop"] == self.cycle]
            reads.append(int(bool(reading) and not self.in_reset))
            read_links.append(reading[0]["link"] if reading else 0)
            finishing = [entry for entry in feeder.entries if entry["end"] == self.cycle]
            done.append(int(bool(finishing) and not self.in_reset))
            done_link.append(finishing[0]["link"] if finishing else 0)
        self.dut.feeder_ready_i.value = pack_array(ready, 1)
        self.dut.feeder_read_i.value = pack_array(reads, 1)
        self.dut.feeder_read_link_i.value = pack_array(read_links, 4)
        self.dut.feeder_done_i.value = pack_array(done, 1)
        self.dut.feeder_done_link_i.value = pack_array(done_link, 4)
        results = [0] * self.cfg["pipes"]
        result_links = [0] * self.cfg["pipes"]
        for when, pipe, link in self.results:
            if when == self.cycle and not self.in_reset:
                results[pipe] = 1
                result_links[pipe] = link
                self.rule.result(link)
        self.results = [entry for entry in self.results if entry[0] > self.cycle]
        self.dut.result_done_i.value = pack_array(results, 1)
        self.dut.result_done_link_i.value = pack_array(result_links, 4)
        if not self.in_reset:
            for valid, link in zip(reads, read_links):
                if valid:
                    self.rule.read(link)
        return ready

    def check_grants(self, ready):
        cfg = self.cfg
        valid = unpack_array(int(self.dut.grant_valid_o.value), 1, cfg["pipes"])
        grants = unpack_array(int(self.dut.grant_o.value), GRANT.width, cfg["pipes"])
        reserve_valid = int(self.dut.reserve_valid_o.value)
        assert sum(valid) <= 1, f"cycle {self.cycle}: two grants"
        assert reserve_valid == sum(valid), f"cycle {self.cycle}: reserve without grant"
        for pipe in range(cfg["pipes"]):
            if not valid[pipe]:
                continue
            grant = GRANT.unpack(grants[pipe])
            index = grant["link"]
            link = self.links[index]
            assert index < cfg["links"]
            assert ready[pipe], f"cycle {self.cycle}: grant to pipe {pipe} without ready"
            assert len(link.events) > link.granted, f"cycle {self.cycle}: link {index} granted with no event"
            assert grant["desc"] == link.events[link.granted], f"cycle {self.cycle}: wrong descriptor"
            link.granted += 1
            assert self.free_words(link) >= cfg["frag_words"], f"link {index} granted without room"
            assert grant["rec_base"] == link.alloc, f"cycle {self.cycle}: wrong record base"
            assert int(self.dut.reserve_link_o.value) == index
            if self.in_flight.get(index):
                self.regrants += 1
            self.rule.check_grant(self.cycle, index, pipe)

            feeder = self.feeders[pipe]
            assert feeder.latched
            feeder.latched = False
            feeder.take(self.cycle, index, DESC.unpack(grant["desc"])["window"])
            self.in_flight[index] = self.in_flight.get(index, 0) + 1
            self.pending_reserve = index
            self.grants.append((self.cycle, index, pipe))

    def retire(self):
        for pipe, feeder in enumerate(self.feeders):
            finishing = [entry for entry in feeder.entries if entry["end"] == self.cycle]
            for entry in finishing:
                feeder.entries.remove(entry)
                index = entry["link"]
                self.rule.done(index)
                self.results.append((self.cycle + PIPELINE_LATENCY, pipe, index))
                self.in_flight[index] -= 1
                if not self.in_flight[index]:
                    del self.in_flight[index]
                low, high = self.release_delay
                release = self.cycle + self.rng.randint(low, high)
                self.links[index].releases.append((release, self.cfg["frag_words"]))
                if self.stall:
                    feeder.stall_until = self.cycle + self.rng.randint(0, self.stall)

    def check_takes(self, shown):
        # a take names the event shown in this cycle, and the next one is shown from the next cycle
        takes = unpack_array(int(self.dut.event_take_o.value), 1, self.cfg["links"])
        for index, take in enumerate(takes):
            if take:
                link = self.links[index]
                assert shown[index], f"cycle {self.cycle}: link {index} took an event that was not shown"
                link.taken += 1
                assert link.taken <= UNREAD_LIMIT, f"cycle {self.cycle}: link {index} took a third unread event"

    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.advance_models()
        ready = self.drive()
        self.check_grants(ready)
        self.check_takes(self.shown)
        self.retire()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    def shares_since(self, first_grant, links):
        window = self.grants[first_grant:]
        counts = {link: 0 for link in links}
        for _, link, _ in window:
            counts[link] = counts.get(link, 0) + 1
        total = sum(counts.values())
        return counts, total


async def start_scheduler(dut, seed, weights, **options):
    bench = SchedulerBench(dut, seed, weights, **options)
    await start_clock(dut)
    bench.drive()
    await bench.reset()
    return bench


def check_shares(bench, first_grant, links, weights):
    counts, total = bench.shares_since(first_grant, links)
    expected = expected_shares(weights, links)
    assert total > 50 * len(links), f"only {total} grants measured"

    # saturated feeders take one event every C cycles
    cycles = bench.cycle - bench.grants[first_grant][0]
    pipes = sum(1 for feeder in bench.feeders if not feeder.disabled)
    capacity = pipes * cycles / max(bench.cfg["channels"], bench.cfg["max_window"])
    load = 100 * total / capacity
    bench.dut._log.info(f"{total} grants in {cycles} cycles, {load:.1f}% of capacity")
    for link in links:
        share = counts[link] / total
        error = abs(share - expected[link]) / expected[link]
        bench.dut._log.info(
            f"link {link:2d} weight {weights[link]:2d} grants {counts[link]:4d} "
            f"share {share:.4f} expected {expected[link]:.4f} error {100 * error:.1f}%"
        )
        assert error <= 0.05, f"link {link} share {share:.4f}, expected {expected[link]:.4f}"
    if not bench.stall:
        assert total >= 0.98 * capacity, "feeders left idle while links were eligible"


@cocotb.test()
async def sched_share_two_to_one(dut):
    cfg = build_config()
    weights = [2] + [1] * (cfg["links"] - 1)
    bench = await start_scheduler(dut, 11, weights)
    await bench.run(300)
    first = len(bench.grants)
    await bench.run(12000)
    check_shares(bench, first, range(cfg["links"]), weights)


async def few_links(dut, seed, pipes):
    cfg = build_config()
    weights = [2, 1, 1, 1] + [1] * (cfg["links"] - 4)
    bench = await start_scheduler(dut, seed, weights)
    bench.window = DEFAULT_WINDOW
    for link in bench.links[4:]:
        link.saturated = False
    for feeder in bench.feeders[pipes:]:
        feeder.disabled = True
    await bench.run(300)
    first = len(bench.grants)
    await bench.run(12000)
    check_shares(bench, first, range(4), weights)
    dut._log.info(f"{bench.regrants} grants to a link with events still in its feeder")
    assert bench.regrants > 0, "no link was granted again before its feeder emptied"


@cocotb.test()
async def sched_few_links_two_pipes(dut):
    # the weight-2 link waits for the feeder that holds it, while the other feeder serves the rest
    await few_links(dut, 17, pipes=2)


@cocotb.test()
async def sched_few_links_one_pipe(dut):
    await few_links(dut, 18, pipes=1)


@cocotb.test()
async def sched_share_mixed_weights(dut):
    cfg = build_config()
    rng = random.Random(12)
    weights = [rng.randint(1, 4) for _ in range(cfg["links"])]
    weights[3] = 0
    bench = await start_scheduler(dut, 12, weights, stall=3)
    await bench.run(300)
    first = len(bench.grants)
    await bench.run(16000)
    check_shares(bench, first, range(cfg["links"]), weights)


@cocotb.test()
async def sched_blocked_link_isolated(dut):
    cfg = build_config()
    weights = [1, 3, 1, 2] + [1] * (cfg["links"] - 4)
    blocked = 1
    bench = await start_scheduler(dut, 13, weights)
    bench.links[blocked].used = REC_DEPTH - cfg["frag_words"] + 1
    bench.links[blocked].hold_room = True
    await bench.run(300)
    first = len(bench.grants)
    await bench.run(12000)
    counts, _ = bench.shares_since(first, range(cfg["links"]))
    assert counts[blocked] == 0, "link without record room was granted"
    others = [link for link in range(cfg["links"]) if link != blocked]
    check_shares(bench, first, others, weights)

    bench.links[blocked].hold_room = False
    bench.links[blocked].used = 0
    first = len(bench.grants)
    await bench.run(300)
    counts, _ = bench.shares_since(first, range(cfg["links"]))
    assert counts[blocked] > 0, "link not served once its record room returned"


@cocotb.test()
async def sched_inactive_link_drains(dut):
    cfg = build_config()
    weights = [1] * cfg["links"]
    drained = 2
    backlog = 60
    bench = await start_scheduler(dut, 14, weights)
    link = bench.links[drained]
    link.active = False
    link.saturated = False
    for _ in range(backlog):
        bench.add_event(drained)
    first = len(bench.grants)
    for _ in range(40000):
        await bench.step()
        if not link.events and drained not in bench.in_flight:
            break
    assert not link.events, "inactive link did not drain"
    window = bench.grants[first:]
    last = max(position for position, grant in enumerate(window) if grant[1] == drained)
    served = sum(1 for grant in window[: last + 1] if grant[1] == drained)
    assert served == backlog
    share = served / (last + 1)
    expected = 1 / cfg["links"]
    dut._log.info(f"inactive link share {share:.4f}, expected {expected:.4f}")
    assert abs(share - expected) / expected <= 0.05


@cocotb.test()
async def sched_idle_link_banks_nothing(dut):
    cfg = build_config()
    weights = [1] * cfg["links"]
    rounds = 4
    bench = await start_scheduler(dut, 15, weights)
    idle = bench.links[0]
    idle.saturated = False
    await bench.run(3000)
    assert all(grant[1] != 0 for grant in bench.grants)

    # With equal weights a round is one grant a link. The link that was idle
    # may finish the round under way and then gets one grant a round.
    idle.saturated = True
    first = len(bench.grants)
    span = rounds * sum(effective_weight(weight) for weight in weights)
    while len(bench.grants) < first + span:
        await bench.step()
    window = bench.grants[first : first + span]
    served = sum(1 for grant in window if grant[1] == 0)
    dut._log.info(f"formerly idle link got {served} of the next {span} grants")
    assert rounds - 1 <= served <= (rounds + 1) * weights[0]


@cocotb.test()
async def sched_random_traffic(dut):
    cfg = build_config()
    rng = random.Random(16)
    weights = [rng.randint(0, 15) for _ in range(cfg["links"])]
    bench = await start_scheduler(dut, 16, weights, stall=20, release_delay=(10, 400))
    for link in bench.links:
        link.saturated = False
    bench.arrival_rate = 0.01

    for phase in range(6):
        for _ in range(3000):
            await bench.step()
            if rng.random() < 0.002:
                index = rng.randrange(cfg["links"])
                bench.links[index].active = not bench.links[index].active
            if rng.random() < 0.002:
                bench.links[rng.randrange(cfg["links"])].weight = rng.randint(0, 15)
        if phase == 2:
            # reset in mid-traffic, with events waiting in the first cycle after it
            if not bench.links[0].events:
                bench.add_event(0)
            await bench.reset(cycles=2)
            reset_end = bench.cycle
            while len(bench.grants) == 0 or bench.grants[-1][0] <= reset_end:
                await bench.step()
                assert bench.cycle - reset_end < 10, "no grant after reset"

    # everything queued leaves once arrivals stop
    bench.arrival_rate = 0.0
    for _ in range(20000):
        await bench.step()
        if not any(link.events for link in bench.links) and not bench.in_flight:
            break
    assert not any(link.events for link in bench.links), "events left behind"
    assert len(bench.grants) > 60 * cfg["links"]


# feeder bench


class FeederBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.cfg = build_config()
        self.rng = random.Random(seed)
        self.derand = [deque() for _ in range(self.cfg["links"])]
        self.load_order = deque()
        self.load_row = 0
        self.expected_channels = deque()
        self.expected_events = deque()
        self.in_flight = set()
        self.grant_schedule = {}
        self.last_request = None
        self.cycle = 0
        self.granted = 0
        self.sent = 0
        self.gaps = 0
        self.first_gap = None
        self.streaming = False
        self.same_link = None
        self.unread = 0

    def flush(self):
        for link in self.in_flight:
            self.derand[link].clear()
        self.load_order.clear()
        self.load_row = 0
        self.expected_channels.clear()
        self.expected_events.clear()
        self.in_flight = set()
        self.grant_schedule = {}
        self.last_request = None
        self.streaming = False
        self.unread = 0

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.dut.grant_valid_i.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            assert int(self.dut.chan_valid_o.value) == 0
            assert DERAND_REQ.unpack(int(self.dut.derand_req_o.value))["valid"] == 0
            self.cycle += 1
        self.flush()
        self.dut.rst_ni.value = 1

    def make_grant(self, window=None):
        cfg = self.cfg
        free = [link for link in range(cfg["links"]) if link not in self.in_flight]
        link = self.rng.choice(free) if self.same_link is None else self.same_link
        self.unread += 1
        if window is None:
            window = self.rng.randint(5, cfg["max_window"])
        rows = [
            [self.rng.randrange(1 << cfg["sample_width"]) for _ in range(cfg["channels"])]
            for _ in range(window)
        ]
        desc = DESC.pack(
            evid=self.rng.randrange(1 << 24),
            bcid=self.rng.randrange(1 << 12),
            window=window,
            bank=self.rng.randrange(2),
            seq=self.rng.randrange(1 << 7),
            live=self.rng.randrange(1 << 16),
            flags=self.rng.randrange(1 << 8),
        )
        grant = GRANT.pack(link=link, rec_base=self.rng.randrange(64), desc=desc)
        self.in_flight.add(link)
        self.derand[link].append(rows)
        self.load_order.append((link, window))
        self.expected_events.append(grant)
        bank = DESC.unpack(desc)["bank"]
        for channel in range(cfg["channels"]):
            samples = [rows[i][channel] if i < window else 0 for i in range(9)]
            self.expected_channels.append(
                {
                    "link": link,
                    "channel": channel,
                    "first": int(channel == 0),
                    "last": int(channel == cfg["channels"] - 1),
                    "bank": bank,
                    "window": window,
                    "samples": pack_array(samples, 12),
                }
            )
        self.granted += 1
        return grant

    def drive_rdata(self):
        cfg = self.cfg
        width = cfg["channels"] * cfg["sample_width"]
        words = [self.rng.randrange(1 << width) for _ in range(cfg["links"])]
        if self.last_request is not None:
            link, row, pop = self.last_request
            rows = self.derand[link][0]
            words[link] = pack_array(rows[row], cfg["sample_width"])
            if pop:
                self.derand[link].popleft()
        self.dut.derand_rdata_i.value = pack_array(words, width)

    def check_request(self):
        request = DERAND_REQ.unpack(int(self.dut.derand_req_o.value))
        self.last_request = None
        if not request["valid"]:
            return
        assert self.load_order, f"cycle {self.cycle}: row read with no event to load"
        link, window = self.load_order[0]
        assert request["link"] == link, f"cycle {self.cycle}: read of link {request['link']}"
        assert request["row"] == self.load_row, f"cycle {self.cycle}: row {request['row']}"
        assert request["pop"] == int(self.load_row == window - 1)
        self.last_request = (link, request["row"], request["pop"])
        self.load_row += 1
        if request["pop"]:
            self.load_order.popleft()
            self.load_row = 0
            self.unread -= 1

    def check_channel(self):
        chan_valid = int(self.dut.chan_valid_o.value)
        pack_valid = int(self.dut.pack_event_valid_o.value)
        done = int(self.dut.done_o.value)
        if not chan_valid:
            assert not pack_valid and not done
            if self.streaming and (self.expected_channels or self.same_link is not None):
                self.gaps += 1
                if self.first_gap is None:
                    self.first_gap = self.cycle
            return
        assert self.expected_channels, f"cycle {self.cycle}: channel sent with none expected"
        expected = self.expected_channels.popleft()
        actual = CHAN.unpack(int(self.dut.chan_o.value))
        assert actual == expected, f"cycle {self.cycle}: channel {actual} expected {expected}"
        assert pack_valid == expected["first"]
        if pack_valid:
            assert int(self.dut.pack_event_o.value) == self.expected_events.popleft()
        assert done == expected["last"]
        if done:
            assert int(self.dut.done_link_o.value) == expected["link"]
            self.in_flight.discard(expected["link"])
        self.streaming = True
        self.sent += 1

    async def step(self, grant_probability=1.0, limit=None, window=None):
        """One cycle, with grants placed two cycles after ready as the scheduler does."""
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.drive_rdata()
        self.check_request()
        self.check_channel()

        grant = self.grant_schedule.pop(self.cycle, None)
        self.dut.grant_valid_i.value = int(grant is not None)
        if grant is not None:
            assert int(self.dut.ready_o.value), f"cycle {self.cycle}: grant without ready"
            self.dut.grant_i.value = grant

        in_flight = any(when > self.cycle for when in self.grant_schedule) or grant is not None
        may_grant = limit is None or self.granted < limit

        # one link again and again, with at most two of its events granted and not yet read
        if self.same_link is not None:
            may_grant = may_grant and self.unread < UNREAD_LIMIT
        if (
            int(self.dut.ready_o.value)
            and not in_flight
            and may_grant
            and (self.same_link is not None or len(self.in_flight) < self.cfg["links"])
            and self.rng.random() < grant_probability
        ):
            self.grant_schedule[self.cycle + 2] = self.make_grant(window)

    async def drain(self):
        for _ in range(200):
            await self.step(limit=0)
        assert not self.expected_channels, f"{len(self.expected_channels)} channels not sent"
        assert not self.load_order and not self.in_flight


async def start_feeder(dut, seed):
    bench = FeederBench(dut, seed)
    await start_clock(dut)
    dut.grant_valid_i.value = 0
    dut.grant_i.value = 0
    dut.derand_rdata_i.value = 0
    await bench.reset()
    return bench


@cocotb.test()
async def feeder_back_to_back(dut):
    bench = await start_feeder(dut, 21)
    for _ in range(6000):
        await bench.step()
    await bench.drain()
    cfg = bench.cfg
    dut._log.info(f"{bench.granted} events, {bench.sent} channels, {bench.gaps} gaps")
    assert bench.sent == bench.granted * cfg["channels"]
    assert bench.granted > 6000 // max(cfg["channels"], cfg["max_window"]) - 10
    if cfg["max_window"] <= cfg["channels"]:
        assert bench.gaps == 0, f"{bench.gaps} idle cycles with W <= C, first at {bench.first_gap}"


@cocotb.test()
async def feeder_largest_window(dut):
    bench = await start_feeder(dut, 22)
    window = bench.cfg["max_window"]
    for _ in range(3000):
        await bench.step(window=window)
    await bench.drain()
    if window <= bench.cfg["channels"]:
        assert bench.gaps == 0, f"{bench.gaps} idle cycles at W = {window}"


async def same_link(dut, seed, window):
    bench = await start_feeder(dut, seed)
    bench.same_link = 5
    channels = bench.cfg["channels"]
    for _ in range(3000):
        await bench.step(window=window)
    gaps = bench.gaps
    await bench.drain()
    dut._log.info(f"{bench.granted} events of one link, {gaps} gaps at W = {window}, C = {channels}")
    assert bench.granted > 3000 // max(channels, window) - 10
    if window <= channels:
        assert gaps == 0, f"{gaps} idle cycles, first at {bench.first_gap}"


@cocotb.test()
async def feeder_same_link(dut):
    await same_link(dut, 25, min(DEFAULT_WINDOW, build_config()["max_window"]))


@cocotb.test()
async def feeder_same_link_largest_window(dut):
    await same_link(dut, 26, build_config()["max_window"])


@cocotb.test()
async def feeder_random_grants(dut):
    bench = await start_feeder(dut, 23)
    for _ in range(8000):
        await bench.step(grant_probability=0.15)
    await bench.drain()
    assert bench.granted > 200


@cocotb.test()
async def feeder_reset_mid_stream(dut):
    bench = await start_feeder(dut, 24)
    for _ in range(700):
        await bench.step()
    assert bench.sent > 0 and bench.expected_channels
    await bench.reset(cycles=2)

    # grant in the first cycle after reset
    assert int(dut.ready_o.value)
    grant = bench.make_grant()
    dut.grant_valid_i.value = 1
    dut.grant_i.value = grant
    for _ in range(3000):
        await bench.step(grant_probability=0.5)
    await bench.drain()
    assert bench.granted > 100


SCHEDULER_TESTS = [
    "sched_share_two_to_one",
    "sched_few_links_two_pipes",
    "sched_few_links_one_pipe",
    "sched_share_mixed_weights",
    "sched_blocked_link_isolated",
    "sched_inactive_link_drains",
    "sched_idle_link_banks_nothing",
    "sched_random_traffic",
]

FEEDER_TESTS = [
    "feeder_back_to_back",
    "feeder_same_link",
    "feeder_largest_window",
    "feeder_random_grants",
    "feeder_reset_mid_stream",
    "feeder_same_link_largest_window",
]


# listed in doc/known_issues.rst: the shares meet the weights, but backlogged links keep their
# pipeline and the pipeline with the larger weight paces the rounds, so the feeders take 5 of every
# 6 events that they could
FEW_LINKS_XFAIL = pytest.mark.xfail(strict=True, reason="two pipelines carry 5/6 of their capacity with weights 2, 1, 1, 1")


@pytest.mark.parametrize(
    "testcase",
    [
        pytest.param(name, marks=FEW_LINKS_XFAIL) if name == "sched_few_links_two_pipes" else name
        for name in SCHEDULER_TESTS
    ],
)
def test_scheduler(testcase):
    run(
        "test_scheduler_unit",
        "sch_scheduler",
        file_list=None,
        extra_sources=[ROOT / "rtl" / "sch_pkg.sv", ROOT / "rtl" / "sch_scheduler.sv"],
        testcase=testcase,
        seed=SCHEDULER_TESTS.index(testcase) + 1,
    )


@pytest.mark.parametrize("testcase", FEEDER_TESTS)
def test_feeder(testcase):
    run(
        "test_scheduler_unit",
        "sch_feeder",
        file_list=None,
        extra_sources=[ROOT / "rtl" / "sch_pkg.sv", ROOT / "rtl" / "sch_feeder.sv"],
        testcase=testcase,
        seed=FEEDER_TESTS.index(testcase) + 1,
    )
