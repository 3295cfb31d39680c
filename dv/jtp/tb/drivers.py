from dataclasses import dataclass, field

ROWS = 12
TOWER_FULL = 1023
EVID_MASK = 0xFFFFFF
STROBE_PERIOD = 8


@dataclass
class AcceptRequest:
    crossing: int
    target: int
    offset: int = 0
    evid: int | None = None
    force: bool = False


class TimingDriver:
    # strobes every eight cycles unless told otherwise, and accepts planned by crossing index;
    # index 0 is the first strobe the driver sends

    def __init__(self, rng, orbit: int = 3564, first_bcid: int = 0, first_evid: int = 0, reaction: int = 4, honor_busy: bool = True):
        self.rng = rng
        self.orbit = orbit
        self.first_bcid = first_bcid % orbit
        self.next_evid = first_evid & EVID_MASK
        self.reaction = reaction
        self.honor_busy = honor_busy
        self.bcids = {}
        self.periods = {}
        self.bcid_steps = {}
        self.doubles = set()
        self.requests = {}
        self.running = False
        self.crossing = -1
        self.next_strobe = None
        self.strobe_cycle = None
        self.strobe_cycles = {}
        self.double_cycle = None
        self.busy_seen = {}
        self.issued = []
        self.vetoed = []

    # planning
    def request(self, crossing: int, target: int, offset: int | None = None, evid: int | None = None, force: bool = False):
        if offset is None:
            offset = self.rng.randrange(STROBE_PERIOD)
        if crossing in self.requests:
            raise ValueError(f"two accepts planned in crossing {crossing}")
        if target > crossing:
            raise ValueError(f"an accept in crossing {crossing} cannot name crossing {target}")
        self.requests[crossing] = AcceptRequest(crossing, target, offset, evid, force)

    def plan_poisson(self, rate_mhz: float, first: int, last: int, latency: int = 60, spread: int = 0):
        probability = rate_mhz * 0.025
        for crossing in range(first, last):
            if crossing not in self.requests and self.rng.random() < probability:
                self.request(crossing, crossing - latency - self.rng.randrange(spread + 1))

    def irregular(self, crossing: int, period: int | None = None, bcid_step: int | None = None):
        # the strobe after crossing's comes period cycles after it, or steps the BCID by bcid_step
        if period is not None:
            self.periods[crossing] = period
        if bcid_step is not None:
            self.bcid_steps[crossing + 1] = bcid_step

    def double(self, crossing: int):
        # a second strobe in the cycle after crossing's strobe, which the block ignores
        self.doubles.add(crossing)

    def start(self, cycle: int):
        self.running = True
        self.next_strobe = cycle

    def stop(self):
        self.running = False

    def interval(self, crossing: int) -> int:
        return self.periods.get(crossing, STROBE_PERIOD)

    def bcid_of(self, crossing: int) -> int:
        if crossing in self.bcids:
            return self.bcids[crossing]
        if crossing < 0:
            return (self.first_bcid + crossing) % self.orbit
        last = max(self.bcids) if self.bcids else -1
        if last < 0:
            return (self.first_bcid + crossing) % self.orbit
        return (self.bcids[last] + crossing - last) % self.orbit

    # one cycle: (strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid)
    def step(self, cycle: int, busy: bool):
        if self.crossing >= 0:
            self.busy_seen[self.crossing] = self.busy_seen.get(self.crossing, False) or busy
        if not self.running:
            return 0, 0, self.next_evid, 0, 0, 0

        strobe = 0
        if cycle == self.next_strobe:
            strobe = 1
            self.crossing += 1
            if self.crossing == 0:
                self.bcids[0] = self.first_bcid
            else:
                step = self.bcid_steps.get(self.crossing, 1)
                self.bcids[self.crossing] = (self.bcids[self.crossing - 1] + step) % self.orbit
            self.strobe_cycle = cycle
            self.strobe_cycles[self.crossing] = cycle
            self.next_strobe = cycle + self.interval(self.crossing)
            if self.crossing in self.doubles:
                self.double_cycle = cycle + 1
        elif cycle == self.double_cycle:
            strobe = 1
            self.double_cycle = None
        crossing = self.crossing
        if crossing < 0:
            return 0, 0, self.next_evid, 0, 0, 0
        strobe_bcid = self.bcids[crossing]
        announced = self.next_evid

        accept = accept_bcid = accept_evid = 0
        request = self.requests.get(crossing)
        if request is not None and cycle - self.strobe_cycle == min(request.offset, self.interval(crossing) - 1):
            del self.requests[crossing]
            if self.honor_busy and self.busy_seen.get(crossing - self.reaction, False) and not request.force:
                self.vetoed.append(request)
            else:
                accept = 1
                accept_bcid = self.bcid_of(request.target)
                accept_evid = self.next_evid if request.evid is None else request.evid & EVID_MASK
                self.issued.append((cycle, request, accept_evid))
                self.next_evid = (accept_evid + 1) & EVID_MASK
        return strobe, strobe_bcid, announced, accept, accept_bcid, accept_evid


@dataclass
class LinkFaults:
    frame_error: float = 0.0
    bcid_slip: float = 0.0
    drop: float = 0.0
    double: float = 0.0
    # crossing index -> fault name, overriding the rates
    planned: dict = field(default_factory=dict)


def random_grid(rng, links: int) -> list:
    # one crossing of towers: noise with isolated deposits, jets, flat patches and full-scale towers
    kind = rng.random()
    grid = [[0] * ROWS for _ in range(links)]
    for c in range(links):
        for r in range(ROWS):
            if rng.random() < 0.3:
                grid[c][r] = rng.randrange(1, 12)
    if kind < 0.04:
        level = rng.randrange(1, 400)
        for c in range(links):
            grid[c] = [level] * ROWS
        return grid
    if kind < 0.07:
        for c in range(links):
            grid[c] = [rng.randrange(200, 1024) for _ in range(ROWS)]
        return grid
    for _ in range(rng.randrange(0, 6)):
        c0, r0 = rng.randrange(links), rng.randrange(ROWS)
        peak = rng.choice([rng.randrange(20, 200), rng.randrange(200, 1023), TOWER_FULL])
        for dc in range(-2, 3):
            for dr in range(-2, 3):
                c, r = c0 + dc, r0 + dr
                if 0 <= c < links and 0 <= r < ROWS:
                    share = peak >> (2 * max(abs(dc), abs(dr)))
                    if share and rng.random() < 0.8:
                        grid[c][r] = min(grid[c][r] + share + rng.randrange(3), TOWER_FULL)
    if rng.random() < 0.2:
        c, r = rng.randrange(links), rng.randrange(ROWS)
        grid[c][r] = grid[c - 1 if c else c + 1][r]
    return grid


class LinkDriver:
    # one frame a link a crossing, placed in a chosen cycle of the interval, with faults

    def __init__(self, rng, links: int, bcid_of, delays: list[int], grid_of=None):
        self.rng = rng
        self.links = links
        self.bcid_of = bcid_of
        self.delays = list(delays)
        self.grid_of = grid_of or self.random_grid
        self.grids = {}
        self.faults = [LinkFaults() for _ in range(links)]
        self.placement = None
        self.planned = {}
        self.sent = {}
        self.silent = set()

    def random_grid(self, crossing: int) -> list:
        return random_grid(self.rng, self.links)

    def grid(self, crossing: int) -> list:
        if crossing not in self.grids:
            self.grids[crossing] = self.grid_of(crossing)
        return self.grids[crossing]

    def frame(self, link: int, crossing: int) -> int:
        data = 0
        for r, value in enumerate(self.grid(crossing)[link]):
            data |= (value & 0x3FF) << (10 * r)
        return data | (self.bcid_of(crossing) & 0xFF) << 120

    def fault(self, link: int, crossing: int) -> str | None:
        faults = self.faults[link]
        if crossing in faults.planned:
            return faults.planned[crossing]
        roll = self.rng.random()
        for name in ("frame_error", "bcid_slip", "drop", "double"):
            rate = getattr(faults, name)
            if roll < rate:
                return name
            roll -= rate
        return None

    def offset(self, link: int, crossing: int, interval: int) -> int:
        if self.placement is not None:
            return min(self.placement(link, crossing), interval - 1)
        return self.rng.randrange(interval)

    def on_strobe(self, cycle: int, index: int, interval: int):
        for link in range(self.links):
            if link in self.silent:
                continue
            target = index - self.delays[link]
            fault = self.fault(link, target)
            if fault == "drop":
                continue
            data = self.frame(link, target)
            error = int(fault == "frame_error")
            if fault == "bcid_slip":
                data ^= 1 << 120
            first = self.offset(link, target, interval)
            self.planned.setdefault(cycle + first, []).append((link, data, error))
            self.sent[(link, target)] = data
            if fault == "double" and first + 1 < interval:
                second = self.rng.randrange(first + 1, interval)
                self.planned.setdefault(cycle + second, []).append((link, data ^ 0x3FF, 0))

    def step(self, cycle: int) -> list:
        return self.planned.pop(cycle, [])


class AxiSink:
    # TREADY random or held low, TDATA and TLAST checked while stalled, fragments cut at TLAST

    def __init__(self, rng, ready_probability: float = 1.0):
        self.rng = rng
        self.ready_probability = ready_probability
        self.holds = []
        self.words = []
        self.fragments = []
        self.errors = []
        self.stalled = None
        self.header_seen = False
        self.on_header = None
        self.on_word = None
        self.on_fragment = None
        self.transfers = 0

    def hold(self, first: int, last: int):
        self.holds.append((first, last))

    def held(self, cycle: int) -> bool:
        return any(first <= cycle < last for first, last in self.holds)

    def reset(self):
        self.words = []
        self.stalled = None
        self.header_seen = False

    def step(self, cycle: int, valid: int, data: int, last: int) -> int:
        if self.stalled is not None:
            if not valid:
                self.errors.append(f"cycle {cycle}: TVALID dropped before the word was taken")
            elif (data, last) != self.stalled:
                self.errors.append(f"cycle {cycle}: TDATA or TLAST changed while TREADY was low")
        if self.held(cycle):
            ready = 0
        elif self.ready_probability >= 1.0:
            ready = 1
        else:
            ready = int(self.rng.random() < self.ready_probability)
        if valid and not self.words and not self.header_seen:
            self.header_seen = True
            if self.on_header is not None:
                self.on_header(cycle, data)
        self.stalled = (data, last) if valid and not ready else None
        if valid and ready:
            self.transfers += 1
            self.words.append(data)
            if self.on_word is not None:
                self.on_word(cycle)
            if last:
                words = self.words
                self.words = []
                self.header_seen = False
                self.fragments.append((cycle, words))
                if self.on_fragment is not None:
                    self.on_fragment(words, cycle)
        return ready


class RtMonitor:
    # real-time words against the model, cycle by cycle, and the records as seen

    def __init__(self, words_per_record: int = 4):
        self.words_per_record = words_per_record
        self.records = []
        self.current = None
        self.errors = []

    def step(self, cycle: int, valid: int, first: int, data: int, expected):
        if not valid and (first or data):
            self.errors.append(f"cycle {cycle}: rt_first_o {first} and rt_data_o 0x{data:x} with rt_valid_o low")
        seen = (bool(first), data) if valid else None
        if seen != expected:
            want = "no word" if expected is None else f"{'first ' if expected[0] else ''}word 0x{expected[1]:032x}"
            got = "no word" if seen is None else f"{'first ' if seen[0] else ''}word 0x{seen[1]:032x}"
            self.errors.append(f"cycle {cycle}: real-time output {got}, expected {want}")
        if valid:
            if first:
                if self.current is not None:
                    self.errors.append(f"cycle {cycle}: a record started after {len(self.current[1])} words of the previous one")
                self.current = (cycle, [data])
            elif self.current is None:
                self.errors.append(f"cycle {cycle}: a real-time word without a first word")
            else:
                self.current[1].append(data)
            if self.current is not None and len(self.current[1]) == self.words_per_record:
                self.records.append(self.current)
                self.current = None
        elif self.current is not None:
            self.errors.append(f"cycle {cycle}: a record ended after {len(self.current[1])} words")
            self.current = None
