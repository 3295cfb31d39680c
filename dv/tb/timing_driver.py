from dataclasses import dataclass

EVID_MASK = 0xFFFFFF


@dataclass
class AcceptRequest:
    crossing: int
    target: int
    offset: int = 0
    evid: int | None = None
    force: bool = False


class TimingDriver:

    def __init__(
        self,
        rng,
        orbit: int = 3564,
        first_bcid: int = 0,
        first_evid: int = 0,
        latency: int = 100,
        reaction: int = 4,
        honor_busy: bool = True,
    ):
        self.rng = rng
        self.orbit = orbit
        self.latency = latency
        self.reaction = reaction
        self.honor_busy = honor_busy
        self.next_evid = first_evid & EVID_MASK
        self.bcid = {}
        self.first_bcid = first_bcid % orbit
        self.requests = {}
        self.targets = []
        self.periods = {}
        self.bcid_steps = {}
        self.running = False
        self.crossing = -1
        self.next_strobe = None
        self.strobe_cycle = None
        self.busy_seen = {}
        self.issued = []
        self.vetoed = []
        self.direct = {}
        self.direct_issued = []

    # planning
    def request(self, crossing: int, target=None, offset=None, evid=None, force: bool = False):
        if target is None:
            target = crossing - self.latency
        if offset is None:
            offset = self.rng.randrange(8)
        if crossing in self.requests:
            raise ValueError(f"two accepts planned in crossing {crossing}")
        if not 0 <= target <= crossing:
            raise ValueError(f"accept in crossing {crossing} cannot name crossing {target}")
        self.requests[crossing] = AcceptRequest(crossing, target, offset, evid, force)
        self.targets.append(target)

    # an accept in a given cycle while no strobes run, as before the first strobe after a reset,
    # issued whatever busy says
    def accept_at(self, cycle: int, bcid: int, evid: int | None = None):
        if cycle in self.direct:
            raise ValueError(f"two direct accepts planned in cycle {cycle}")
        self.direct[cycle] = (bcid % self.orbit, evid)

    def plan_poisson(self, rate_mhz: float, first: int, last: int):
        probability = rate_mhz * 0.025
        for crossing in range(first, last):
            if crossing not in self.requests and self.rng.random() < probability:
                self.request(crossing)

    def irregular(self, crossing: int, period: int | None = None, bcid_step: int | None = None):
        # make the strobe that follows crossing come after period cycles or step the BCID by bcid_step
        if period is not None:
            self.periods[crossing] = period
        if bcid_step is not None:
            self.bcid_steps[crossing + 1] = bcid_step

    def start(self, cycle: int):
        self.running = True
        self.next_strobe = cycle

    def stop(self):
        self.running = False

    def bcid_of(self, crossing: int) -> int:
        return self.bcid[crossing]

    def interval(self, crossing: int) -> int:
        return self.periods.get(crossing, 8)

    # per cycle
    def step(self, cycle: int, busy: bool):
        # return (strobe, strobe_bcid, strobe_evid, accept, accept_bcid, accept_evid) for one cycle
        if self.crossing >= 0:
            self.busy_seen[self.crossing] = self.busy_seen.get(self.crossing, False) or busy
        direct = self.direct.pop(cycle, None)
        if direct is not None:
            return self.direct_accept(cycle, direct)
        if not self.running:
            return 0, 0, 0, 0, 0, 0

        strobe = 0
        if cycle == self.next_strobe:
            strobe = 1
            self.crossing += 1
            if self.crossing == 0:
                self.bcid[0] = self.first_bcid
            else:
                step = self.bcid_steps.get(self.crossing, 1)
                self.bcid[self.crossing] = (self.bcid[self.crossing - 1] + step) % self.orbit
            self.strobe_cycle = cycle
            self.next_strobe = cycle + self.interval(self.crossing)
        crossing = self.crossing
        if crossing < 0:
            return 0, 0, 0, 0, 0, 0
        strobe_bcid = self.bcid[crossing]

        announced = self.next_evid
        accept = 0
        accept_bcid = 0
        accept_evid = 0
        request = self.requests.get(crossing)
        if request is not None and cycle - self.strobe_cycle == min(request.offset, self.interval(crossing) - 1):
            del self.requests[crossing]
            if self.vetoed_by_busy(crossing) and not request.force:
                self.vetoed.append(request)
            else:
                accept = 1
                accept_bcid = self.bcid[request.target]
                accept_evid = self.next_evid if request.evid is None else request.evid & EVID_MASK
                self.issued.append((cycle, request, accept_evid))
                self.next_evid = (accept_evid + 1) & EVID_MASK
        return strobe, strobe_bcid, announced, accept, accept_bcid, accept_evid

    def direct_accept(self, cycle: int, direct: tuple):
        if self.running:
            raise ValueError(f"direct accept in cycle {cycle} while strobes run")
        bcid, evid = direct
        evid = self.next_evid if evid is None else evid & EVID_MASK
        self.direct_issued.append((cycle, bcid, evid))
        self.next_evid = (evid + 1) & EVID_MASK
        return 0, 0, 0, 1, bcid, evid

    def vetoed_by_busy(self, crossing: int) -> bool:
        if not self.honor_busy:
            return False
        return self.busy_seen.get(crossing - self.reaction, False)
