"""Valid/ready ports of the map testbench."""

from collections import deque


class BenchError(AssertionError):
    """A check of the map testbench failed."""


class Transfer:
    """One payload offered on a port that the testbench drives."""

    __slots__ = ("signals", "taken", "cycle")

    def __init__(self, signals, taken=None):
        self.signals = signals
        self.taken = taken
        self.cycle = None


class Source:
    """A valid/ready port driven by the testbench, payload held until taken."""

    def __init__(self, bench, valid, ready, rate=1.0):
        self.bench = bench
        self.valid = valid
        self.ready = ready
        self.rate = rate
        self.queue = deque()
        self.current = None

    def push(self, transfer):
        self.queue.append(transfer)
        return transfer

    @property
    def idle(self):
        return self.current is None and not self.queue

    def sample(self, cycle):
        if self.current is None:
            return
        if self.ready is None or self.bench.bit(self.ready):
            transfer = self.current
            self.current = None
            transfer.cycle = cycle
            self.bench.progress(cycle)
            if transfer.taken:
                transfer.taken(transfer, cycle)

    def drive(self):
        bench = self.bench
        if self.current is None and self.queue and (self.rate >= 1.0
                                                    or bench.rng.random() < self.rate):
            self.current = self.queue.popleft()
            for name, value in self.current.signals.items():
                bench.drive(name, value)
        bench.drive(self.valid, 0 if self.current is None else 1)

    def clear(self):
        self.queue.clear()
        self.current = None


class Sink:
    """A valid/ready port driven by the unit, with random ready."""

    def __init__(self, bench, name, valid, ready, payload, callback, rate=1.0):
        self.bench = bench
        self.name = name
        self.valid = valid
        self.ready = ready
        self.payload = payload
        self.callback = callback
        self.rate = rate
        self.force = None
        self.held = None
        self.ready_driven = 0
        self.transfers = 0
        self.offered_at = None

    def sample(self, cycle):
        bench = self.bench
        valid = bench.bit(self.valid)
        if not valid:
            if self.held is not None:
                bench.fail(f"{self.valid} dropped before its transfer")
            return False
        word = tuple(bench.word(name) for name in self.payload)
        if self.held is not None and word != self.held:
            bench.fail(f"{self.name} payload changed before its transfer")
        if self.held is None:
            self.offered_at = cycle
        if self.ready_driven:
            self.held = None
            self.transfers += 1
            bench.progress(cycle)
            self.callback(*word, cycle)
        else:
            self.held = word
        return True

    def drive(self):
        if self.force is not None:
            ready = self.force
        else:
            ready = 1 if self.rate >= 1.0 or self.bench.rng.random() < self.rate else 0
        self.ready_driven = ready
        self.bench.drive(self.ready, ready)

    def clear(self):
        self.held = None
