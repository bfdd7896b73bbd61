"""Unit tests of the translation unit's pick and invalidation control, against a cycle reference written from the specification."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

# Harness build
NUM_PORTS, TAG_W, SEQ_W, BLOCK_W, TLB_SETS, RSP_DEPTH = 3, 5, 5, 9, 16, 6
SET_W = TLB_SETS.bit_length() - 1
WRITE_W = 64

# Item codes in the pick register and on the item bus
ITEM_LOOKUP, ITEM_PAIR, ITEM_SEQ, ITEM_ALL, ITEM_WRITE, ITEM_READ = range(6)
KIND_PAIR, KIND_SEQ, KIND_ALL, KIND_RSVD = range(4)
OP_NONE, OP_WRITE, OP_READ, OP_INVALIDATE = range(4)
KIND_ITEM = {KIND_PAIR: ITEM_PAIR, KIND_SEQ: ITEM_SEQ, KIND_ALL: ITEM_ALL, KIND_RSVD: ITEM_ALL}

# Shortest time from a pick to its response handshake in the unit
HS_MIN = 5


def set_index(seq, block, set_w=SET_W, seq_w=SEQ_W):
    """Set of a block's pair: the pair's low bits XOR the bit-reversed, folded sequence."""
    folded = 0
    for k in range(seq_w):
        if seq >> k & 1:
            folded ^= 1 << (set_w - 1 - (k % set_w))
    return ((block >> 1) & ((1 << set_w) - 1)) ^ folded


def pack(values, width):
    return sum(v << (width * i) for i, v in enumerate(values))


@dataclass
class Lookup:
    port: int
    entry: int
    epoch: int
    pick: int
    hs: int | None = None


@dataclass
class Held:
    """Invalidation or command from its acceptance to its done."""

    t: int
    item: int
    seq: int
    block: int
    from_cmd: bool
    old: list | None = None
    end: int | None = None


@dataclass
class Inputs:
    rst_n: int = 1
    lk_valid: list = field(default_factory=lambda: [0] * NUM_PORTS)
    lk: list = field(default_factory=lambda: [(0, 0, 0)] * NUM_PORTS)
    enable: int = 0
    entry_free: list = field(default_factory=lambda: [0] * NUM_PORTS)
    hs_entry: list = field(default_factory=lambda: [None] * NUM_PORTS)
    hs_epoch: list = field(default_factory=lambda: [0] * NUM_PORTS)
    inv_valid: int = 0
    inv: tuple = (0, 0, 0)
    cmd_setup: int = 0
    cmd_valid: int = 0
    cmd_op: int = 0
    cmd_kind: int = 0
    cmd_seq: int = 0
    cmd_block: int = 0
    cmd_write: int = 0


class Reference:
    """State of the cycle under way, stepped by the cycle rules of Pipeline
    and pick, Invalidation and Registers in the interface and the port front
    end and invalidation control of the microarchitecture. The testbench plays
    the response entries and the register block around it."""

    def __init__(self):
        self.dones = []
        self.reset()

    def reset(self):
        self.fifo = [deque() for _ in range(NUM_PORTS)]
        self.ready = [0] * NUM_PORTS
        self.rr_last = None
        self.empty = 1
        self.pick = None
        self.item = None
        self.cur = None
        self.inv_ready = 0
        self.busy = 0
        self.done = 0
        self.epoch = 0
        self.entries = [dict() for _ in range(NUM_PORTS)]
        self.recent = []
        # Not specified across a reset, so checked again from the next WRITE
        self.write = None

    def free_mask(self, port):
        return sum(1 << e for e in range(RSP_DEPTH) if e not in self.entries[port])

    def step(self, c, inp):
        """Take the inputs of cycle c, return its combinational outputs and
        move to cycle c + 1."""
        # Handshakes at edge c + 1
        for p in range(NUM_PORTS):
            if inp.hs_entry[p] is not None:
                lookup = self.entries[p].pop(inp.hs_entry[p])
                assert inp.hs_epoch[p] == lookup.epoch
                lookup.hs = c + 1

        # Round robin from the port after the last lookup picked
        take = None
        if self.item is None and inp.enable:
            eligible = [p for p in range(NUM_PORTS) if self.fifo[p] and inp.entry_free[p]]
            if eligible:
                start = 0 if self.rr_last is None else self.rr_last + 1
                port = next(q % NUM_PORTS for q in range(start, start + NUM_PORTS) if q % NUM_PORTS in eligible)
                free = inp.entry_free[port]
                entry = (free & -free).bit_length() - 1
                tag, seq, block = self.fifo[port][0]
                take = dict(port=port, entry=entry, tag=tag, half=block & 1, epoch=self.epoch, seq=seq, block=block)

        # Old lookups of an item picked now
        cur = self.cur
        if self.item is not None:
            if cur.item == ITEM_READ:
                cur.end = cur.t + 3
            else:
                cur.old = [lk for lk in self.recent if lk.pick <= c and (lk.hs is None or lk.hs >= c - 4)]
        if cur is not None and cur.end is None and cur.old is not None:
            if all(lk.hs is not None for lk in cur.old):
                last = max((lk.hs for lk in cur.old), default=cur.t)
                cur.end = max(cur.t + 2, last + 2)
        cmd_done = int(cur is not None and cur.from_cmd and cur.end == c + 1)
        comb = dict(take=take, cmd_done=cmd_done)

        if not inp.rst_n:
            self.reset()
            return comb

        # FIFOs and the pick
        for p in range(NUM_PORTS):
            if inp.lk_valid[p] and self.ready[p]:
                self.fifo[p].append(inp.lk[p])
        pick = None
        if self.item is not None:
            pick = dict(item=self.item["item"], seq=self.item["seq"], block=self.item["block"])
            if self.item["item"] != ITEM_READ:
                self.epoch ^= 1
        elif take is not None:
            self.fifo[take["port"]].popleft()
            self.rr_last = take["port"]
            lookup = Lookup(take["port"], take["entry"], take["epoch"], c + 1)
            assert take["entry"] not in self.entries[take["port"]]
            self.entries[take["port"]][take["entry"]] = lookup
            self.recent.append(lookup)
            pick = dict(item=ITEM_LOOKUP, port=take["port"], entry=take["entry"], seq=take["seq"], block=take["block"])
        self.pick = pick
        self.ready = [int(len(q) <= 1) for q in self.fifo]
        self.empty = int(all(not q for q in self.fifo))
        self.recent = [lk for lk in self.recent if lk.hs is None or lk.hs >= c - 8]

        # Done of the item in progress
        self.done = 0
        if cur is not None and cur.end == c + 1:
            self.done = int(not cur.from_cmd)
            self.dones.append(cur)
            self.cur = None

        # Acceptance
        accept_inv = inp.inv_valid and self.inv_ready
        assert not (accept_inv and inp.cmd_valid), "testbench sent a command beside an accepted invalidation"
        self.item = None
        if accept_inv:
            kind, seq, block = inp.inv
            self.cur = Held(c + 1, KIND_ITEM[kind], seq, block, False)
        elif inp.cmd_valid:
            assert not self.busy, "testbench started a command while BUSY is set"
            item = {OP_WRITE: ITEM_WRITE, OP_READ: ITEM_READ}.get(inp.cmd_op) or KIND_ITEM[inp.cmd_kind]
            self.cur = Held(c + 1, item, inp.cmd_seq, inp.cmd_block, True)
            if inp.cmd_op == OP_WRITE:
                self.write = inp.cmd_write
        if accept_inv or inp.cmd_valid:
            self.item = dict(item=self.cur.item, seq=self.cur.seq, block=self.cur.block)
        self.busy = int(self.cur is not None)
        self.inv_ready = int(not self.busy and not inp.cmd_setup)
        return comb


class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.ref = Reference()
        self.c = 0
        self.inp = Inputs()
        # Traffic knobs
        self.lk_rate = [0.0] * NUM_PORTS
        self.hs_rate = [1.0] * NUM_PORTS
        self.hs_delay = [HS_MIN] * NUM_PORTS
        self.enable = 1
        self.inv_rate = 0.0
        self.cmd_rate = 0.0
        self.reset_rate = 0.0
        self.reg_change_rate = 0.3
        self.checks = 0
        self.reset_seen = False
        # Scripted actions for the next cycle
        self.script_inv = deque()
        self.script_cmd = deque()
        # What the outputs showed, by cycle
        self.history = {}
        self.accepts = []
        self.takes = []
        self.picks = []
        self.inv_accepts = []
        self.done_cycles = []
        self.cmd_done_cycles = []
        self.cmd_phase = None
        self.rst_left = 0

    async def start(self, reset_cycles=3):
        """Cycle c ends at edge c + 1, so the reset is sampled at edges 1 to reset_cycles."""
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        self.rst_left = reset_cycles
        await self.cycles(reset_cycles)

    def apply(self):
        dut, inp = self.dut, self.inp
        dut.i_rst_n.value = inp.rst_n
        dut.i_lk_valid.value = pack(inp.lk_valid, 1)
        dut.i_lk_tag.value = pack([lk[0] for lk in inp.lk], TAG_W)
        dut.i_lk_seq.value = pack([lk[1] for lk in inp.lk], SEQ_W)
        dut.i_lk_block.value = pack([lk[2] for lk in inp.lk], BLOCK_W)
        dut.i_enable.value = inp.enable
        dut.i_entry_free.value = pack(inp.entry_free, RSP_DEPTH)
        dut.i_hs.value = pack([int(e is not None) for e in inp.hs_entry], 1)
        dut.i_hs_epoch.value = pack(inp.hs_epoch, 1)
        dut.i_inv_valid.value = inp.inv_valid
        dut.i_inv_kind.value = inp.inv[0]
        dut.i_inv_seq.value = inp.inv[1]
        dut.i_inv_block.value = inp.inv[2]
        dut.i_cmd_setup.value = inp.cmd_setup
        dut.i_cmd_valid.value = inp.cmd_valid
        dut.i_cmd_op.value = inp.cmd_op
        dut.i_cmd_kind.value = inp.cmd_kind
        dut.i_cmd_seq.value = inp.cmd_seq
        dut.i_cmd_block.value = inp.cmd_block
        dut.i_cmd_write.value = inp.cmd_write

    def expect(self, name, got, want):
        self.checks += 1
        assert got == want, f"cycle {self.c}: {name} is {got:#x}, expected {want:#x}"

    def check_registered(self):
        dut, ref = self.dut, self.ref
        names = ("o_lk_ready", "o_empty", "o_inv_ready", "o_inv_done", "o_busy", "o_epoch", "o_pick_valid", "o_pick_item")
        self.history[self.c] = {name: int(getattr(dut, name).value) for name in names}
        if not self.reset_seen:
            return
        self.expect("o_lk_ready", int(dut.o_lk_ready.value), pack(ref.ready, 1))
        self.expect("o_empty", int(dut.o_empty.value), ref.empty)
        self.expect("o_inv_ready", int(dut.o_inv_ready.value), ref.inv_ready)
        self.expect("o_inv_done", int(dut.o_inv_done.value), ref.done)
        self.expect("o_busy", int(dut.o_busy.value), ref.busy)
        self.expect("o_epoch", int(dut.o_epoch.value), ref.epoch)
        self.expect("o_item_valid", int(dut.o_item_valid.value), int(ref.item is not None))
        if ref.item is not None:
            self.check_item("o_item", ref.item)
        self.expect("o_pick_valid", int(dut.o_pick_valid.value), int(ref.pick is not None))
        if ref.pick is not None:
            pick = ref.pick
            self.expect("o_pick_item", int(dut.o_pick_item.value), pick["item"])
            if pick["item"] == ITEM_LOOKUP:
                self.expect("o_pick_port", int(dut.o_pick_port.value), pick["port"])
                self.expect("o_pick_entry", int(dut.o_pick_entry.value), pick["entry"])
                self.expect("o_pick_seq", int(dut.o_pick_seq.value), pick["seq"])
                self.expect("o_pick_block", int(dut.o_pick_block.value), pick["block"])
                self.expect("o_pick_set", int(dut.o_pick_set.value), set_index(pick["seq"], pick["block"]))
            else:
                self.check_item("o_pick", pick)
                if pick["item"] == ITEM_PAIR:
                    self.expect("o_pick_set", int(dut.o_pick_set.value), set_index(pick["seq"], pick["block"]))
            self.picks.append((self.c, dict(pick, item=int(dut.o_pick_item.value))))
        if ref.write is not None:
            self.expect("o_write", int(dut.o_write.value), ref.write)

    def check_item(self, prefix, item):
        dut = self.dut
        self.expect(f"{prefix}_item", int(getattr(dut, f"{prefix}_item").value), item["item"])
        if item["item"] in (ITEM_PAIR, ITEM_SEQ, ITEM_WRITE, ITEM_READ):
            self.expect(f"{prefix}_seq", int(getattr(dut, f"{prefix}_seq").value), item["seq"])
        if item["item"] == ITEM_PAIR:
            self.expect(f"{prefix}_block", int(getattr(dut, f"{prefix}_block").value), item["block"])

    def check_comb(self, comb):
        dut = self.dut
        take = comb["take"]
        if not self.reset_seen:
            return
        self.expect("o_take_valid", int(dut.o_take_valid.value), int(take is not None))
        if take is not None:
            for name in ("port", "entry", "tag", "half", "epoch"):
                self.expect(f"o_take_{name}", int(getattr(dut, f"o_take_{name}").value), take[name])
        self.expect("o_cmd_done", int(dut.o_cmd_done.value), comb["cmd_done"])

    def drive(self):
        """Inputs of the cycle under way, from the knobs and the script."""
        inp, ref, rng = self.inp, self.ref, self.rng
        c = self.c
        if self.rst_left:
            self.rst_left -= 1
            inp.rst_n = 0
        elif rng.random() < self.reset_rate:
            self.rst_left = rng.randint(0, 2)
            inp.rst_n = 0
        else:
            inp.rst_n = 1
        if inp.rst_n == 0:
            inp.lk_valid = [0] * NUM_PORTS
            inp.inv_valid = 0
            inp.cmd_setup = inp.cmd_valid = 0
            inp.hs_entry = [None] * NUM_PORTS
            self.cmd_phase = None
            inp.entry_free = [ref.free_mask(p) for p in range(NUM_PORTS)]
            return

        # Lookups hold their payload until accepted
        for p in range(NUM_PORTS):
            if not inp.lk_valid[p] and rng.random() < self.lk_rate[p]:
                inp.lk_valid[p] = 1
                inp.lk[p] = (rng.randrange(1 << TAG_W), rng.randrange(1 << SEQ_W), rng.randrange(1 << BLOCK_W))
        inp.enable = self.enable

        # Response handshakes, one per port, no sooner than the unit's own
        inp.hs_entry = [None] * NUM_PORTS
        for p in range(NUM_PORTS):
            ripe = [lk for lk in ref.entries[p].values() if c + 1 >= lk.pick + self.hs_delay[p]]
            if ripe and rng.random() < self.hs_rate[p]:
                lookup = min(ripe, key=lambda lk: lk.pick) if rng.random() < 0.7 else rng.choice(ripe)
                inp.hs_entry[p] = lookup.entry
                inp.hs_epoch[p] = lookup.epoch
        inp.entry_free = [ref.free_mask(p) for p in range(NUM_PORTS)]

        # Invalidation channel
        if not inp.inv_valid:
            if self.script_inv:
                inp.inv = self.script_inv.popleft()
                inp.inv_valid = 1
            elif rng.random() < self.inv_rate:
                inp.inv = (rng.randrange(4), rng.randrange(1 << SEQ_W), rng.randrange(1 << BLOCK_W))
                inp.inv_valid = 1

        # Register block: a CMD write has a setup and an access cycle, and is
        # refused while BUSY is set. Data registers change only while idle.
        inp.cmd_setup = 0
        inp.cmd_valid = 0
        if self.cmd_phase is not None:
            op, kind, pstrb0 = self.cmd_phase
            self.cmd_phase = None
            inp.cmd_op, inp.cmd_kind = op, kind
            starts = op != OP_NONE and pstrb0 and not (op == OP_INVALIDATE and kind == KIND_RSVD)
            inp.cmd_valid = int(starts and not ref.busy)
        else:
            if not ref.busy and rng.random() < self.reg_change_rate:
                inp.cmd_seq = rng.randrange(1 << SEQ_W)
                inp.cmd_block = rng.randrange(1 << BLOCK_W)
                inp.cmd_write = rng.getrandbits(WRITE_W)
            if self.script_cmd:
                self.cmd_phase = self.script_cmd.popleft()
            elif rng.random() < self.cmd_rate:
                self.cmd_phase = (rng.randrange(4), rng.randrange(4), rng.random() < 0.9)
            inp.cmd_setup = int(self.cmd_phase is not None)

    async def cycle(self):
        """One cycle: check the registered outputs, drive, check the
        combinational ones and step the reference."""
        await FallingEdge(self.dut.i_clk)
        self.check_registered()
        if self.history[self.c]["o_inv_done"]:
            self.done_cycles.append(self.c)
        self.drive()
        self.apply()
        await ReadOnly()
        inp = self.inp
        accepted = [p for p in range(NUM_PORTS) if inp.rst_n and inp.lk_valid[p] and self.ref.ready[p]]
        inv_accepted = inp.rst_n and inp.inv_valid and self.ref.inv_ready
        comb = self.ref.step(self.c, inp)
        self.check_comb(comb)
        # Outputs are known from the cycle after the first reset edge
        self.reset_seen = self.reset_seen or not inp.rst_n
        dut = self.dut
        if int(dut.o_take_valid.value) and inp.rst_n:
            self.takes.append((self.c + 1, dict(port=int(dut.o_take_port.value), entry=int(dut.o_take_entry.value))))
        if int(dut.o_cmd_done.value) and inp.rst_n:
            self.cmd_done_cycles.append(self.c)
        for p in accepted:
            self.accepts.append((self.c + 1, p))
            inp.lk_valid[p] = 0
        if inv_accepted:
            self.inv_accepts.append(self.c + 1)
            inp.inv_valid = 0
        if inp.cmd_valid:
            self.inv_accepts.append(self.c + 1)
        self.c += 1

    async def cycles(self, n):
        for _ in range(n):
            await self.cycle()

    async def drain(self, limit=200):
        """Stop new traffic and run until every lookup and item is done."""
        for p in range(NUM_PORTS):
            self.lk_rate[p] = 0.0
        self.inv_rate = self.cmd_rate = self.reset_rate = 0.0
        for _ in range(limit):
            idle = (
                self.ref.empty
                and not any(self.ref.entries[p] for p in range(NUM_PORTS))
                and not self.ref.busy
                and not self.inp.inv_valid
                and not any(self.inp.lk_valid)
                and self.cmd_phase is None
            )
            if idle:
                return
            await self.cycle()
        raise AssertionError(f"not idle after {limit} cycles of drain")


def check_done_bounds(bench):
    """Every done against the interface's bound, max(t, h) + 4, and after h."""
    for held in bench.ref.dones:
        if held.item == ITEM_READ:
            assert held.end <= held.t + 6, f"READ accepted at {held.t} done at {held.end}"
            continue
        last = max((lk.hs for lk in held.old), default=None)
        done_edge = held.end if held.from_cmd else held.end + 1
        bound = max(held.t, last if last is not None else held.t) + 4
        assert done_edge <= bound, f"item accepted at {held.t} done at {done_edge}, bound {bound}"
        if last is not None:
            assert done_edge > last, f"done at {done_edge} before the handshake at {last}"


@cocotb.test()
async def test_reset_values(dut):
    """Ready rises in the second cycle after the last reset edge, and nothing is picked."""
    bench = Bench(dut)
    await bench.start(reset_cycles=3)
    await bench.cycles(3)
    # Edge 3 is the last reset edge, so cycle 3 still shows the reset values
    after_reset = bench.history[3]
    assert after_reset["o_lk_ready"] == 0 and after_reset["o_inv_ready"] == 0
    assert after_reset["o_empty"] == 1 and after_reset["o_pick_valid"] == 0
    assert after_reset["o_busy"] == 0 and after_reset["o_epoch"] == 0
    assert bench.history[4]["o_lk_ready"] == (1 << NUM_PORTS) - 1
    assert bench.history[4]["o_inv_ready"] == 1
    assert bench.checks > 0


@cocotb.test()
async def test_one_port_every_cycle(dut):
    """One port alone is accepted and picked in every cycle with 6 entries and the consumer ready."""
    bench = Bench(dut)
    await bench.start()
    bench.lk_rate[1] = 1.0
    await bench.cycles(60)
    edges = [edge for edge, port in bench.accepts if port == 1]
    window = [e for e in edges if 20 <= e < 60]
    assert len(window) == 40, f"{len(window)} lookups accepted in 40 cycles"
    picks = [edge for edge, _ in bench.takes]
    assert picks[0] == edges[0] + 1, "first lookup not picked at the edge after its acceptance"
    assert len([e for e in picks if 20 <= e < 60]) == 40
    await bench.drain()
    assert bench.checks > 0


@cocotb.test()
async def test_round_robin_order(dut):
    """Full FIFOs drain in port order from the lowest port after reset, and a held port is skipped."""
    bench = Bench(dut)
    await bench.start()
    bench.enable = 0
    for p in range(NUM_PORTS):
        bench.lk_rate[p] = 1.0
    await bench.cycles(6)
    for p in range(NUM_PORTS):
        bench.lk_rate[p] = 0.0
    assert bench.history[bench.c - 1]["o_lk_ready"] == 0, "FIFOs of two should be full"
    # Two lookups in each FIFO and one more waiting at each port
    bench.enable = 1
    await bench.cycles(14)
    order = [take["port"] for _, take in bench.takes]
    assert order == [0, 1, 2] * 3, f"pick order {order}"

    # Port 1 stops taking responses, so it runs out of entries and is skipped
    bench.hs_rate[1] = 0.0
    for p in range(NUM_PORTS):
        bench.lk_rate[p] = 1.0
    await bench.cycles(40)
    late = [take["port"] for edge, take in bench.takes if edge > bench.c - 20]
    assert 1 not in late and late.count(0) >= 6 and late.count(2) >= 6
    bench.hs_rate[1] = 1.0
    await bench.drain()


@cocotb.test()
async def test_invalidation_idle(dut):
    """An invalidation with nothing in flight is picked at t+1 and done at t+3."""
    bench = Bench(dut)
    await bench.start()
    await bench.cycles(2)
    bench.script_inv.append((KIND_ALL, 0, 0))
    await bench.cycles(8)
    t = bench.inv_accepts[0]
    assert any(c == t + 1 and pick["item"] == ITEM_ALL for c, pick in bench.picks)
    # Pulse in the cycle that starts at t+2, so the edge t+3 samples it
    assert bench.done_cycles == [t + 2], f"accepted at {t}, done pulses {bench.done_cycles}"
    check_done_bounds(bench)


@cocotb.test()
async def test_invalidation_waits_for_old_lookups(dut):
    """Done follows the last old handshake by 3 edges and never waits for newer lookups."""
    bench = Bench(dut)
    await bench.start()
    bench.lk_rate[0] = 1.0
    bench.hs_rate[0] = 0.0
    await bench.cycles(10)
    bench.script_inv.append((KIND_SEQ, 3, 0))
    await bench.cycles(4)
    t = bench.inv_accepts[0]
    # Port 2 keeps sending, and its consumer holds every response for now
    bench.lk_rate[0] = 0.0
    bench.lk_rate[2] = 1.0
    bench.hs_rate[2] = 0.0
    await bench.cycles(20)
    assert not bench.done_cycles, "done while old lookups are unanswered"
    bench.hs_rate[0] = 1.0
    await bench.cycles(20)
    held = bench.ref.dones[0]
    last = max(lk.hs for lk in held.old)
    assert len(held.old) == RSP_DEPTH
    assert bench.done_cycles == [last + 2], f"last old handshake at {last}, done pulses {bench.done_cycles}"
    assert t < last
    bench.hs_rate[2] = 1.0
    await bench.drain()
    check_done_bounds(bench)


@cocotb.test()
async def test_invalidation_while_disabled(dut):
    """With CTRL.ENABLE at 0 and full FIFOs an invalidation still completes at t+3."""
    bench = Bench(dut)
    await bench.start()
    bench.enable = 0
    for p in range(NUM_PORTS):
        bench.lk_rate[p] = 1.0
    await bench.cycles(6)
    bench.script_inv.append((KIND_PAIR, 5, 17))
    await bench.cycles(8)
    t = bench.inv_accepts[0]
    assert bench.done_cycles == [t + 2]
    assert not bench.takes, "lookup picked while disabled"
    bench.enable = 1
    await bench.drain()


@cocotb.test()
async def test_read_command(dut):
    """READ keeps BUSY for three cycles, raises CMD_DONE, leaves the epoch and never pulses done."""
    bench = Bench(dut)
    await bench.start()
    await bench.cycles(2)
    bench.script_cmd.append((OP_READ, 0, True))
    await bench.cycles(10)
    t = bench.inv_accepts[0]
    assert bench.cmd_done_cycles == [t + 2], f"READ accepted at {t}, CMD_DONE in {bench.cmd_done_cycles}"
    assert not bench.done_cycles
    assert any(c == t + 1 and pick["item"] == ITEM_READ for c, pick in bench.picks)
    assert all(bench.history[c]["o_busy"] == int(t <= c < t + 3) for c in range(t - 2, t + 6))
    assert bench.history[t + 4]["o_epoch"] == 0


@cocotb.test()
async def test_command_items(dut):
    """WRITE and INVALIDATE commands reach the item bus, o_write holds, and ready drops in the access cycle."""
    bench = Bench(dut)
    bench.reg_change_rate = 0.0
    await bench.start()
    await bench.cycles(2)
    bench.inp.cmd_seq, bench.inp.cmd_block, bench.inp.cmd_write = 9, 33, 0x0123456789ABCDEF
    bench.script_cmd.append((OP_WRITE, 0, True))
    await bench.cycles(8)
    assert int(dut.o_write.value) == 0x0123456789ABCDEF

    # A CMD write that starts nothing still drops ready in its access cycle,
    # so an invalidation raised there waits a cycle
    setup = bench.c
    bench.script_cmd.append((OP_NONE, 0, True))
    await bench.cycles(1)
    bench.inp.inv_valid = 1
    bench.inp.inv = (KIND_RSVD, 1, 2)
    await bench.cycles(8)
    assert bench.history[setup + 1]["o_inv_ready"] == 0
    assert bench.history[setup + 2]["o_inv_ready"] == 1
    assert bench.inv_accepts[-1] == setup + 3, f"setup at {setup}, accepted at {bench.inv_accepts[-1]}"
    for kind in (KIND_PAIR, KIND_SEQ, KIND_ALL):
        bench.script_cmd.append((OP_INVALIDATE, kind, True))
        await bench.cycles(8)
    items = [pick["item"] for _, pick in bench.picks if pick["item"] != ITEM_LOOKUP]
    assert items == [ITEM_WRITE, ITEM_ALL, ITEM_PAIR, ITEM_SEQ, ITEM_ALL], f"items {items}"
    assert len(bench.cmd_done_cycles) == 4 and len(bench.done_cycles) == 1
    check_done_bounds(bench)


async def random_run(dut, seed, cycles):
    bench = Bench(dut, seed)
    await bench.start()
    rng = random.Random(seed + 100)
    for phase in range(cycles // 500):
        bench.lk_rate = [rng.choice([0.0, 0.3, 0.8, 1.0]) for _ in range(NUM_PORTS)]
        bench.hs_rate = [rng.choice([0.0, 0.2, 0.7, 1.0]) for _ in range(NUM_PORTS)]
        bench.hs_delay = [rng.randint(HS_MIN, HS_MIN + 4) for _ in range(NUM_PORTS)]
        bench.enable = int(rng.random() < 0.8)
        bench.inv_rate = rng.choice([0.0, 0.05, 0.3])
        bench.cmd_rate = rng.choice([0.0, 0.05, 0.2])
        bench.reset_rate = 0.002 if phase % 3 == 2 else 0.0
        await bench.cycles(500)
    bench.hs_rate = [1.0] * NUM_PORTS
    bench.enable = 1
    await bench.drain(limit=400)
    check_done_bounds(bench)
    assert len(bench.ref.dones) > 20 and len(bench.takes) > 1000
    dut._log.info(
        "seed %d: %d picks, %d items done, %d checks", seed, len(bench.takes), len(bench.ref.dones), bench.checks
    )


@cocotb.test()
async def test_random_traffic(dut):
    """Random lookups, consumers, invalidations, commands, CTRL.ENABLE and resets, checked every cycle."""
    await random_run(dut, 11, 6000)


@cocotb.test()
async def test_random_traffic_second_seed(dut):
    """The same on another fixed seed."""
    await random_run(dut, 23, 6000)


@cocotb.test()
async def test_set_index_example(dut):
    """The reference's hash gives the interface's example: SET_W 6, sequence 3, pair 5 in set 53."""
    del dut
    assert set_index(3, 10, set_w=6, seq_w=8) == 53
