"""Unit tests of tkv_bank_ram, tkv_fifo and tkv_rr_arb against Python models."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

WORD_W = 64
WORD_MASK = (1 << WORD_W) - 1
FLOP_MAX_BITS = 512
MAX_ADDR_W = 12
GROUP_WORDS = 16 * 128
MAX_PORTS = 2
CLOCK_NS = 10

# Name, DEPTH, WR_PORTS and LEAD of each harness slice, in slice order
RAMS = [
    ("word1", 1, 1, 0),
    ("flop8", 8, 1, 0),
    ("flop4x2", 4, 2, 0),
    ("rf16", 16, 1, 0),
    ("rf64", 64, 1, 0),
    ("rf256", 256, 1, 0),
    ("rf1024", 1024, 1, 0),
    ("word1_lead", 1, 1, 2),
    ("flop8_lead", 8, 1, 2),
    ("rf256_lead", 256, 1, 2),
    ("grouped4096", 4096, 1, 2),
]


def mode_of(depth):
    if depth * WORD_W <= FLOP_MAX_BITS:
        return "flops"
    return "grouped" if depth > GROUP_WORDS else "regfile"


def clear_cycles(depth):
    """Cycles of o_busy after i_clear: one sweep of the deepest macro row, and
    one more for a grouped file, whose sweep goes through its write register."""
    mode = mode_of(depth)
    if mode == "flops":
        return 0
    sweep = min(depth, 64 if depth <= 64 else 128)
    return sweep + 1 if mode == "grouped" else sweep


class BankRamModel:
    """Word contents and flags, from the storage contract."""

    def __init__(self, depth, wr_ports):
        self.depth = depth
        self.wr_ports = wr_ports
        self.mode = mode_of(depth)
        self.sweep_cycles = clear_cycles(depth)
        self.mem = [None] * depth
        self.sweep_left = 0
        self.busy = False
        self.empty = True

    @property
    def clearing(self):
        return self.sweep_left > 0

    def step(self, clear, rd, writes):
        """Apply one cycle. rd is an address or None, writes a list of
        (addr, data) or None per port. Returns the expected read data."""
        expected = None
        if rd is not None:
            expected = self.mem[rd]
            for w in writes:
                if w is not None and w[0] == rd:
                    expected = w[1]

        for w in writes:
            if w is not None:
                self.mem[w[0]] = w[1]

        if self.clearing:
            self.sweep_left -= 1
        if clear:
            self.mem = [0] * self.depth
            self.sweep_left = self.sweep_cycles

        self.busy = self.clearing
        self.empty = not self.clearing
        return expected


class BankRamPorts:
    """One slice of the harness's RAM ports. The other slices are driven idle."""

    def __init__(self, dut, index, depth, wr_ports):
        self.dut = dut
        self.index = index
        self.wr_ports = wr_ports

    def bit(self, signal):
        return (int(signal.value) >> self.index) & 1

    @property
    def busy(self):
        return self.bit(self.dut.ram_busy)

    @property
    def empty(self):
        return self.bit(self.dut.ram_empty)

    @property
    def rd_data(self):
        return (int(self.dut.ram_rd_data.value) >> (self.index * WORD_W)) & WORD_MASK

    def drive(self, clear, rd, writes):
        i = self.index
        self.dut.ram_clear.value = int(clear) << i
        self.dut.ram_rd_en.value = int(rd is not None) << i
        self.dut.ram_rd_addr.value = (rd if rd is not None else 0) << (i * MAX_ADDR_W)
        en = addr = data = 0
        for p, w in enumerate(writes):
            if w is not None:
                en |= 1 << (i * MAX_PORTS + p)
                addr |= w[0] << ((i * MAX_PORTS + p) * MAX_ADDR_W)
                data |= w[1] << ((i * MAX_PORTS + p) * WORD_W)
        self.dut.ram_wr_en.value = en
        self.dut.ram_wr_addr.value = addr
        self.dut.ram_wr_data.value = data


async def reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    for signal in ("ram_clear", "ram_rd_en", "ram_rd_addr", "ram_wr_en", "ram_wr_addr", "ram_wr_data"):
        getattr(dut, signal).value = 0
    dut.fifo_push.value = 0
    dut.fifo_pop.value = 0
    dut.fifo_in.value = 0
    dut.arb_req.value = 0
    dut.arb_advance.value = 0
    dut.arb_restore.value = 0
    for _ in range(4):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1


class Stimulus:
    """Random traffic in phases, with read-modify-write chains."""

    PHASES = ("mixed", "rmw", "pressure", "same_word", "sweep")

    def __init__(self, model, rng):
        self.model = model
        self.rng = rng
        self.depth = model.depth
        self.hot = rng.sample(range(self.depth), min(6, self.depth))
        self.phase = "sweep"
        self.phase_left = min(self.depth, 600)
        self.sweep_addr = 0
        self.chain = None

    def address(self):
        if self.rng.random() < 0.5:
            return self.rng.choice(self.hot)
        return self.rng.randrange(self.depth)

    def data(self):
        return self.rng.getrandbits(WORD_W)

    def next_phase(self):
        self.phase = self.rng.choice(self.PHASES)
        self.phase_left = self.rng.randint(40, 160)
        self.sweep_addr = 0
        self.chain = None

    def pick(self, busy):
        """Inputs of one cycle: (rd, writes)."""
        ports = self.model.wr_ports
        writes = [None] * ports
        rd = None
        self.phase_left -= 1
        if self.phase_left <= 0:
            self.next_phase()

        if self.phase == "sweep":
            rd = self.sweep_addr % self.depth
            self.sweep_addr += 1
            if not busy and self.rng.random() < 0.3:
                writes[-1] = (self.address(), self.data())
        elif self.phase == "mixed":
            if self.rng.random() < 0.6:
                rd = self.address()
            if not busy:
                for p in range(ports):
                    if self.rng.random() < 0.5:
                        writes[p] = (self.address(), self.data())
        elif self.phase == "pressure":
            # A read and writes on every cycle
            rd = self.rng.randrange(self.depth)
            if not busy:
                for p in range(ports):
                    if self.rng.random() < 0.7:
                        writes[p] = (self.rng.randrange(self.depth), self.data())
        elif self.phase == "same_word":
            # A hot word for a few cycles, so that writes meet reads in flight
            if self.chain is None or self.rng.random() < 0.2:
                self.chain = self.rng.choice(self.hot)
            addr = self.chain
            rd = addr
            if not busy:
                for p in range(ports):
                    if self.rng.random() < 0.7:
                        writes[p] = (addr if self.rng.random() < 0.8 else self.address(), self.data())
        else:
            # Read in t, write the modified word in t+1 and read it again.
            if self.chain is None:
                self.chain = [self.rng.choice(self.hot), self.rng.randint(2, 6)]
                rd = self.chain[0]
            else:
                addr, left = self.chain
                if not busy:
                    value = self.model.mem[addr]
                    writes[self.rng.randrange(ports)] = (addr, (value * 3 + 1) & WORD_MASK)
                    if ports > 1 and self.rng.random() < 0.5:
                        other = [p for p in range(ports) if writes[p] is None][0]
                        writes[other] = (self.address(), self.data())
                rd = addr
                self.chain = [addr, left - 1] if left > 1 else None
        # A user backs off while a clear runs
        if busy and self.phase != "pressure" and self.rng.random() < 0.6:
            rd = None
            self.chain = None
        return rd, writes


@cocotb.test()
@cocotb.parametrize(index=list(range(len(RAMS))))
async def bank_ram_random(dut, index):
    name, depth, wr_ports, lead = RAMS[index]
    ports = BankRamPorts(dut, index, depth, wr_ports)
    model = BankRamModel(depth, wr_ports)
    rng = random.Random(f"{name}-{depth}-{wr_ports}")
    await reset(dut)

    cycles = 4000
    clear_at = {0, 1700, 3100}
    stimulus = Stimulus(model, rng)
    pending = None
    # Reads presented in the last LEAD cycles, by their nominal cycle
    in_flight = [None] * lead
    recent_writes = [set() for _ in range(lead + 1)]
    reads_checked = 0
    forwarded = 0
    other_busy = 0
    clear_busy = 0

    for cycle in range(cycles + 2):
        await FallingEdge(dut.i_clk)

        busy = bool(ports.busy)
        assert busy == model.busy, f"cycle {cycle}: o_busy {busy}, expected {model.busy}"
        empty = bool(ports.empty)
        assert empty == model.empty, f"cycle {cycle}: o_empty {empty}, expected {model.empty}"
        if busy:
            if model.clearing:
                clear_busy += 1
            else:
                other_busy += 1

        if pending is not None and pending[1] is not None:
            got = ports.rd_data
            assert got == pending[1], (
                f"cycle {cycle}: read of word {pending[0]} returned {got:#x}, expected {pending[1]:#x}"
            )
            reads_checked += 1

        clear = False
        rd = None
        writes = [None] * wr_ports
        if cycle in clear_at and not model.clearing:
            clear = True
            clear_at.discard(cycle)
        elif not model.clearing and cycle < cycles:
            rd, writes = stimulus.pick(busy)

        ports.drive(clear, rd, writes)
        in_flight.append(rd)
        nominal = in_flight.pop(0)
        # A read whose nominal cycle meets a clear returns an undefined word
        undefined = clear or model.clearing
        # A write to the word between presentation and the nominal cycle
        recent_writes.append({w[0] for w in writes if w is not None})
        recent_writes.pop(0)
        if nominal is not None and not undefined:
            if any(nominal in cycle_writes for cycle_writes in recent_writes):
                forwarded += 1
        expected = model.step(clear, None if undefined else nominal, writes)
        pending = (nominal, expected) if nominal is not None else None

    dut._log.info(
        "%s (%s, lead %d): %d reads checked, %d with a write since presentation, %d clear busy",
        name,
        model.mode,
        lead,
        reads_checked,
        forwarded,
        clear_busy,
    )
    assert reads_checked > cycles // 3
    assert forwarded > 50
    assert clear_busy >= 3 * model.sweep_cycles
    assert other_busy == 0


@cocotb.test()
async def fifo_random(dut):
    depth = 3
    rng = random.Random("fifo")
    await reset(dut)
    model = deque()
    both = 0
    for cycle in range(600):
        await FallingEdge(dut.i_clk)
        assert int(dut.fifo_count.value) == len(model), f"cycle {cycle}: count"
        assert bool(dut.fifo_empty.value) == (len(model) == 0), f"cycle {cycle}: empty"
        assert bool(dut.fifo_full.value) == (len(model) == depth), f"cycle {cycle}: full"
        if model:
            assert int(dut.fifo_out.value) == model[0], f"cycle {cycle}: head"
        push = len(model) < depth and rng.random() < 0.55
        pop = len(model) > 0 and rng.random() < 0.5
        data = rng.getrandbits(8)
        dut.fifo_push.value = int(push)
        dut.fifo_pop.value = int(pop)
        dut.fifo_in.value = data
        both += push and pop
        if pop:
            model.popleft()
        if push:
            model.append(data)

        # Next-cycle empty flag, from this cycle's push and pop
        await ReadOnly()
        assert bool(dut.fifo_empty_nxt.value) == (len(model) == 0), f"cycle {cycle}: empty next"
    assert both > 50


@cocotb.test()
async def rr_arb_random(dut):
    n = 5
    rng = random.Random("arb")
    await reset(dut)
    pointer = before = 0
    wins = [0] * n
    restores = 0
    for cycle in range(600):
        await FallingEdge(dut.i_clk)
        req = rng.getrandbits(n) if rng.random() < 0.8 else (1 << n) - 1
        advance = rng.random() < 0.7
        restore = rng.random() < 0.1
        dut.arb_req.value = req
        dut.arb_advance.value = int(advance)
        dut.arb_restore.value = int(restore)
        await Timer(1, unit="ns")
        winner = None
        for k in range(n):
            idx = (pointer + k) % n
            if req >> idx & 1:
                winner = idx
                break
        expected = 0 if winner is None else 1 << winner
        assert int(dut.arb_grant.value) == expected, f"cycle {cycle}: grant"
        # A restore takes the pointer back to its value of the cycle before
        previous = pointer
        if restore:
            pointer = before
            restores += 1
        elif winner is not None and advance:
            pointer = (winner + 1) % n
            wins[winner] += 1
        before = previous
    assert min(wins) > 20
    assert restores > 20
