class DaqMonitor:

    def __init__(self, rng, ready_probability: float = 1.0):
        self.rng = rng
        self.ready_probability = ready_probability
        self.holds = []
        self.words = []
        self.fragments = 0
        self.transfers = 0
        self.errors = []
        self.stalled = None
        self.ready = 0
        self.gap_budget = 0
        self.gap_cycles = 0
        self.on_fragment = None
        self.releases = {}

    # TREADY low from edge first up to edge last, after which back_to_back words must leave
    # without an idle cycle
    def hold(self, first: int, last: int, back_to_back: int = 0):
        self.holds.append((first, last))
        if back_to_back:
            self.releases[last] = back_to_back

    def held(self, edge: int) -> bool:
        return any(first <= edge < last for first, last in self.holds)

    def reset(self):
        self.words = []
        self.stalled = None
        self.gap_budget = 0

    def step(self, edge: int, valid: int, data: int, last: int) -> int:
        if self.stalled is not None:
            stalled_data, stalled_last = self.stalled
            if not valid:
                self.errors.append(f"edge {edge}: TVALID dropped before the word was taken")
            elif data != stalled_data or last != stalled_last:
                self.errors.append(f"edge {edge}: TDATA or TLAST changed while TREADY was low")

        if edge in self.releases:
            self.gap_budget = self.releases.pop(edge)
        if self.held(edge):
            ready = 0
        elif self.ready_probability >= 1.0:
            ready = 1
        else:
            ready = int(self.rng.random() < self.ready_probability)

        if self.gap_budget and ready and not valid:
            self.gap_cycles += 1
            self.errors.append(f"edge {edge}: idle cycle with TREADY high while {self.gap_budget} ready words were waiting")
            self.gap_budget = 0

        self.stalled = (data, last) if valid and not ready else None
        if valid and ready:
            self.transfers += 1
            self.words.append(data)
            if self.gap_budget:
                self.gap_budget -= 1
            if last:
                words = self.words
                self.words = []
                self.fragments += 1
                if self.on_fragment is not None:
                    self.on_fragment(words, edge)
        self.ready = ready
        return ready
