"""Cycle model of the response entries, written from the entry and response rules of the interface."""

from dataclasses import dataclass, field

FREE, PIPE, WAIT, UNISSUED, DONE = "FREE", "PIPE", "WAIT", "UNISSUED", "DONE"

RES_DONE, RES_WAIT, RES_UNISSUED = 0, 1, 2

ST_OK, ST_NOT_MAPPED, ST_RANGE, ST_SEQ_OFF, ST_BUS_ERROR = 0, 1, 2, 3, 4

PAGE_MASK = (1 << 20) - 1


def half_of(data, half):
    """Status and page of one half of an R beat. RDATA[31:0] is the even entry."""
    word = (data >> (32 * half)) & 0xFFFFFFFF
    mapped = (word >> 31) & 1
    if not mapped:
        return ST_NOT_MAPPED, 0
    return ST_OK, word & PAGE_MASK


@dataclass
class Entry:
    state: str = FREE
    tag: int = 0
    half: int = 0
    epoch: int = 0
    mshr: int = 0
    status: int = 0
    page: int = 0
    order: int = 0


@dataclass
class Shown:
    entry: int
    tag: int
    status: int
    page: int
    epoch: int


@dataclass
class Inputs:
    """Writers and ready of one cycle, applied at the edge that ends it."""

    take: tuple = None  # (port, entry, tag, half, epoch)
    resolve: tuple = None  # (port, entry, kind, status, page, mshr)
    bcast: tuple = None  # (mshr, error, data)
    attach: set = field(default_factory=set)  # {(port, entry)}
    attach_mshr: int = 0
    ready: list = None
    rst: bool = False


class RspModel:
    """Entries, response registers and handshakes of every port.

    A lookup holds its entry from its take to its response handshake. The
    completed response of the oldest take of a port is shown whenever the
    port's channel is empty or being taken, from the second edge after its
    completion.
    """

    def __init__(self, ports, depth):
        self.ports = ports
        self.depth = depth
        self.reset()

    def reset(self):
        self.entries = [[Entry() for _ in range(self.depth)] for _ in range(self.ports)]
        self.shown = [None] * self.ports
        self.takes = 0

    # Views of the state between two edges
    def free(self, port, entry):
        return self.entries[port][entry].state == FREE

    def states(self, state):
        return [(p, e) for p in range(self.ports) for e in range(self.depth) if self.entries[p][e].state == state]

    def pending(self):
        return any(x.state in (PIPE, WAIT, UNISSUED) for row in self.entries for x in row)

    def handshakes(self, ready):
        return [self.shown[p] is not None and bool(ready[p]) for p in range(self.ports)]

    def step(self, inputs):
        """Applies one edge. Returns the responses taken at it, as (port, Shown)."""
        if inputs.rst:
            self.reset()
            return []
        before = [[x.state for x in row] for row in self.entries]
        hs = self.handshakes(inputs.ready)
        taken = []

        if inputs.take is not None:
            port, entry, tag, half, epoch = inputs.take
            x = self.entries[port][entry]
            assert before[port][entry] == FREE, f"take of port {port} entry {entry} in {x.state}"
            self.takes += 1
            self.entries[port][entry] = Entry(PIPE, tag, half, epoch, order=self.takes)

        if inputs.resolve is not None:
            port, entry, kind, status, page, mshr = inputs.resolve
            x = self.entries[port][entry]
            assert before[port][entry] == PIPE, f"resolve of port {port} entry {entry} in {x.state}"
            if kind == RES_DONE:
                x.state, x.status, x.page = DONE, status, page
            elif kind == RES_WAIT:
                x.state, x.mshr = WAIT, mshr
            else:
                x.state = UNISSUED

        if inputs.bcast is not None:
            mshr, error, data = inputs.bcast
            for p in range(self.ports):
                for e in range(self.depth):
                    x = self.entries[p][e]
                    if before[p][e] == WAIT and x.mshr == mshr:
                        x.state = DONE
                        if error:
                            x.status, x.page = ST_BUS_ERROR, 0
                        else:
                            x.status, x.page = half_of(data, x.half)

        for port, entry in inputs.attach:
            x = self.entries[port][entry]
            assert before[port][entry] == UNISSUED, f"attach of port {port} entry {entry} in {x.state}"
            x.state, x.mshr = WAIT, inputs.attach_mshr

        for p in range(self.ports):
            if hs[p]:
                shown = self.shown[p]
                taken.append((p, shown))
                self.entries[p][shown.entry].state = FREE
                self.shown[p] = None

        # Output registers see the entries as they were before this edge
        for p in range(self.ports):
            if self.shown[p] is not None:
                continue
            # An entry freed at this edge reads FREE here and is left out
            ready = [e for e in range(self.depth) if before[p][e] == DONE and self.entries[p][e].state == DONE]
            if ready:
                e = min(ready, key=lambda k: self.entries[p][k].order)
                x = self.entries[p][e]
                page = x.page if x.status == ST_OK else 0
                self.shown[p] = Shown(e, x.tag, x.status, page, x.epoch)
        return taken
