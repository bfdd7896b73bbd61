"""Unit tests of tkv_bank_ram, tkv_fifo and tkv_rr_arb against Python models."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

WORD_W = 64
WORD_MASK = (1 << WORD_W) - 1
BANK_MAX_BITS = 4096
WB_DEPTH = 8
HEADROOM = 4
CLOCK_NS = 10

# Harness prefix, DEPTH, WR_PORTS
RAMS = {
    "banked2": (256, 2),
    "banked1": (256, 1),
    "stacked2": (1024, 2),
    "regfile1": (64, 1),
    "flat2": (16, 2),
    "flat1": (16, 1),
}


class BankRamModel:
    """Word contents plus write buffer occupancy, from the storage contract."""

    def __init__(self, depth, wr_ports):
        self.depth = depth
        self.wr_ports = wr_ports
        self.banks = 2 if depth * WORD_W > BANK_MAX_BITS else 1
        self.bank_depth = (depth + self.banks - 1) // self.banks
        self.mem = [None] * depth
        self.buffers = [[] for _ in range(self.banks)]
        self.sweep_left = 0
        self.busy = False

    def bank(self, addr):
        return addr & 1 if self.banks > 1 else 0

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

        # A lower port writing the same word as a higher port is dropped.
        live = []
        for p, w in enumerate(writes):
            if w is None:
                continue
            if any(v is not None and v[0] == w[0] for v in writes[p + 1 :]):
                continue
            live.append(w[0])

        sweeping = self.clearing
        for b in range(self.banks):
            buffer = self.buffers[b]
            read_here = rd is not None and self.bank(rd) == b
            if not sweeping and not read_here and buffer:
                buffer.pop(0)
            for addr in live:
                if self.bank(addr) == b and addr not in buffer:
                    buffer.append(addr)
            assert len(buffer) <= WB_DEPTH, f"test overfilled the write buffer of bank {b}"

        if sweeping:
            self.sweep_left -= 1
        if clear:
            self.mem = [0] * self.depth
            self.buffers = [[] for _ in range(self.banks)]
            self.sweep_left = self.bank_depth

        self.busy = self.clearing or any(len(b) > WB_DEPTH - HEADROOM for b in self.buffers)
        return expected


class BankRamPorts:
    def __init__(self, dut, prefix, depth, wr_ports):
        self.clear = getattr(dut, f"{prefix}_clear")
        self.busy = getattr(dut, f"{prefix}_busy")
        self.rd_en = getattr(dut, f"{prefix}_rd_en")
        self.rd_addr = getattr(dut, f"{prefix}_rd_addr")
        self.rd_data = getattr(dut, f"{prefix}_rd_data")
        self.wr_en = getattr(dut, f"{prefix}_wr_en")
        self.wr_addr = getattr(dut, f"{prefix}_wr_addr")
        self.wr_data = getattr(dut, f"{prefix}_wr_data")
        self.addr_w = max(1, (depth - 1).bit_length())
        self.wr_ports = wr_ports

    def drive(self, clear, rd, writes):
        self.clear.value = int(clear)
        self.rd_en.value = int(rd is not None)
        self.rd_addr.value = rd if rd is not None else 0
        en = addr = data = 0
        for p, w in enumerate(writes):
            if w is not None:
                en |= 1 << p
                addr |= w[0] << (p * self.addr_w)
                data |= w[1] << (p * WORD_W)
        self.wr_en.value = en
        self.wr_addr.value = addr
        self.wr_data.value = data


async def reset(dut):
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start())
    dut.i_rst_n.value = 0
    for prefix, (depth, wr_ports) in RAMS.items():
        BankRamPorts(dut, prefix, depth, wr_ports).drive(False, None, [None] * wr_ports)
    dut.fifo_push.value = 0
    dut.fifo_pop.value = 0
    dut.fifo_in.value = 0
    dut.arb_req.value = 0
    dut.arb_advance.value = 0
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
        self.phase_left = self.depth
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
            # Keep bank 0 busy with reads so that its buffer cannot drain.
            rd = self.rng.randrange(0, self.depth, self.model.banks)
            if not busy:
                for p in range(ports):
                    if self.rng.random() < 0.7:
                        addr = self.rng.randrange(0, self.depth, self.model.banks)
                        writes[p] = (addr, self.data())
        elif self.phase == "same_word":
            addr = self.rng.choice(self.hot)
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
        # A user backs off while o_busy is high, so that the buffers can drain.
        if busy and self.phase != "pressure" and self.rng.random() < 0.6:
            rd = None
            self.chain = None
        return rd, writes


@cocotb.test()
@cocotb.parametrize(prefix=list(RAMS))
async def bank_ram_random(dut, prefix):
    depth, wr_ports = RAMS[prefix]
    ports = BankRamPorts(dut, prefix, depth, wr_ports)
    model = BankRamModel(depth, wr_ports)
    rng = random.Random(f"{prefix}-{depth}-{wr_ports}")
    await reset(dut)

    cycles = 4000
    clear_at = {0, 1700, 3100}
    stimulus = Stimulus(model, rng)
    pending = None
    reads_checked = 0
    forwarded = 0
    busy_cycles = 0

    for cycle in range(cycles + 2):
        await FallingEdge(dut.i_clk)

        busy = bool(ports.busy.value)
        assert busy == model.busy, f"cycle {cycle}: o_busy {busy}, expected {model.busy}"
        busy_cycles += busy

        if pending is not None:
            got = int(ports.rd_data.value)
            assert got == pending[1], (
                f"cycle {cycle}: read of word {pending[0]} returned {got:#x}, expected {pending[1]:#x}"
            )
            reads_checked += 1

        clear = False
        rd = None
        writes = [None] * wr_ports
        if cycle in clear_at and not model.clearing:
            clear = True
        elif not model.clearing and cycle < cycles:
            rd, writes = stimulus.pick(busy)
            if rd is not None and any(w is not None and w[0] == rd for w in writes):
                forwarded += 1

        ports.drive(clear, rd, writes)
        expected = model.step(clear, rd, writes)
        pending = (rd, expected) if rd is not None else None

    dut._log.info(
        "%s: %d reads checked, %d with a same-cycle write, %d busy cycles",
        prefix,
        reads_checked,
        forwarded,
        busy_cycles,
    )
    assert reads_checked > cycles // 3
    assert forwarded > 50
    assert busy_cycles > 3 * model.bank_depth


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
    assert both > 50


@cocotb.test()
async def rr_arb_random(dut):
    n = 5
    rng = random.Random("arb")
    await reset(dut)
    pointer = 0
    wins = [0] * n
    for cycle in range(600):
        await FallingEdge(dut.i_clk)
        req = rng.getrandbits(n) if rng.random() < 0.8 else (1 << n) - 1
        advance = rng.random() < 0.7
        dut.arb_req.value = req
        dut.arb_advance.value = int(advance)
        await Timer(1, unit="ns")
        winner = None
        for k in range(n):
            idx = (pointer + k) % n
            if req >> idx & 1:
                winner = idx
                break
        expected = 0 if winner is None else 1 << winner
        assert int(dut.arb_grant.value) == expected, f"cycle {cycle}: grant"
        if winner is not None:
            assert int(dut.arb_grant_idx.value) == winner, f"cycle {cycle}: grant index"
            if advance:
                pointer = (winner + 1) % n
                wins[winner] += 1
    assert min(wins) > 20
