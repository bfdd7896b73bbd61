"""Unit tests of tkv_free_map against a model that is just the set of free blocks."""

import bisect
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

QUEUE_DEPTH = 16
BLOCK_W = 20
WORD_BITS = 6
CLOCK_NS = 10
UPD_INSERT = 0
UPD_REMOVE = 1
PAGE_W = 20
ORDER_W = 4

# Harness prefix, NUM_PAGES, ORDER, MAX_ORDER
MAPS = {
    "p4k_o0": (4096, 0, 10),
    "p4k_o3": (4096, 3, 10),
    "p16k_o0": (16384, 0, 10),
    "p1m_o0": (1 << 20, 0, 10),
    "p4k_o7": (4096, 7, 8),
    "p4k_o9": (4096, 9, 10),
}

# Cycles a quiet map may take to refill its queue and drain its buffers
SETTLE_LIMIT = 4000

# Worst refill times, printed at the end of each layout test
REFILL_LOG = os.path.join(os.environ.get("COCOTB_TEST_DIR", "."), "refill_cycles.txt")


class FreeSet:
    """The free blocks of one order, kept sorted."""

    def __init__(self):
        self.blocks = []
        self.members = set()

    def __len__(self):
        return len(self.blocks)

    def __contains__(self, block):
        return block in self.members

    def add(self, block):
        assert block not in self.members, f"model: insert of free block {block}"
        bisect.insort(self.blocks, block)
        self.members.add(block)

    def remove(self, block):
        assert block in self.members, f"model: remove of block {block} that is not free"
        self.blocks.pop(bisect.bisect_left(self.blocks, block))
        self.members.discard(block)

    def pop_lowest(self, count):
        taken = self.blocks[:count]
        del self.blocks[:count]
        for block in taken:
            self.members.discard(block)
        return taken

    def clear(self):
        self.blocks = []
        self.members = set()


class MapHarness:
    """Drives one map of the harness and checks it after every cycle."""

    def __init__(self, dut, prefix, seed):
        self.dut = dut
        self.prefix = prefix
        pages, order, max_order = MAPS[prefix]
        self.order = order
        self.num_blocks = pages >> order
        # The top order has no buddy, so nothing probes it
        self.probed = order <= max_order - 2
        self.rng = random.Random(seed)
        self.model = FreeSet()
        self.count = 0
        self.queue = []
        self.busy_hist = deque([True] * 4, maxlen=4)
        self.busy = True
        self.idle = False
        self.cycle = 0
        self.probes = 0
        self.probe_hits = 0
        self.history = deque(maxlen=12)
        self.recent = deque(maxlen=4)
        # Per cycle: o_busy_soon and o_busy, and whether the ops of the cycle kept
        # the rules that the busy-soon promise assumes
        self.soon_at = {}
        self.busy_at = {}
        self.kept_at = {}
        self.probe_at = {}
        self.promises = 0
        # The map registers its clear port, so a clear driven in one cycle acts
        # in the next
        self.clear_due = False

    def sig(self, name):
        return getattr(self.dut, f"{self.prefix}_{name}")

    def drive_idle(self):
        self.sig("clear").value = 0
        self.sig("pop_n").value = 0
        self.sig("tail_valid").value = 0
        self.sig("tail_block").value = 0
        self.sig("probe_valid").value = 0
        self.sig("probe_block").value = 0
        self.sig("upd").value = 0
        self.sig("ahead").value = 0

    def drive_ahead(self, block, lower=0):
        """Early read of the free of block's buddy, whose probe of block comes
        two cycles later. lower gives a free of that many orders below the map."""
        order = max(0, self.order - lower)
        page = (block ^ 1) << self.order
        self.sig("ahead").value = (1 << (ORDER_W + PAGE_W)) | (order << PAGE_W) | page

    @property
    def may_issue(self):
        """A map that had o_busy low in one of the last four cycles absorbs the op."""
        return not all(self.busy_hist)

    def read_outputs(self):
        self.count = int(self.sig("queue_count").value)
        raw = int(self.sig("queue_block").value)
        mask = (1 << BLOCK_W) - 1
        self.queue = [(raw >> (BLOCK_W * i)) & mask for i in range(self.count)]
        self.busy = bool(int(self.sig("busy").value))
        self.soon = bool(int(self.sig("busy_soon").value))
        self.idle = bool(int(self.sig("idle").value))
        self.busy_hist.append(self.busy)

    def check_busy_soon(self, kept):
        """o_busy_soon low in t promises o_busy low in t+1 and t+2, given no clear
        and, below the top order, no update without a probe two cycles before it,
        in t and t+1. Called with the outputs of the cycle after the ops."""
        now = self.cycle
        self.kept_at[now - 1] = kept
        self.soon_at[now] = self.soon
        self.busy_at[now] = self.busy
        t = now - 2
        if t in self.soon_at and not self.soon_at[t] and self.kept_at.get(t) and self.kept_at.get(t + 1):
            self.promises += 1
            assert not self.busy_at[t + 1] and not self.busy_at[t + 2], (
                f"{self.prefix} cycle {t}: o_busy_soon low but o_busy high in the next two "
                f"cycles, last ops {list(self.history)}"
            )
        for table in (self.soon_at, self.busy_at, self.kept_at, self.probe_at):
            for old in [c for c in table if c < now - 4]:
                del table[old]

    def check_queue(self):
        assert self.count <= QUEUE_DEPTH, f"{self.prefix}: queue count {self.count}"
        expected = self.model.blocks[: self.count]
        assert self.queue == expected, (
            f"{self.prefix} cycle {self.cycle}: queue {self.queue} but the lowest "
            f"free blocks are {expected}, last ops {list(self.history)}"
        )

    async def tick(self, pop=0, tail=None, probe=None, upd=None, clear=False, fired=False, ahead=None, lower=0):
        """Apply one cycle of micro-ops at the next rising edge, then check.

        A probe or update of a free that has already fired is never held
        back, because a busy map only stops operations that have not fired
        yet. ahead is the block that an early read announces, whose probe may
        follow two cycles later.
        """
        if pop or tail is not None or (probe is not None and not fired) or (upd is not None and not fired):
            assert self.may_issue, "testbench issued an op while the map was busy"
        clearing = self.clear_due
        assert not (clear or clearing) or (
            not pop and tail is None and probe is None and upd is None and ahead is None
        ), "testbench issued an op in a clear"
        assert probe is None or self.probed, "testbench probed the top order"
        assert pop <= self.count
        assert not (upd is not None and (pop or tail is not None))
        assert not (probe is not None and (pop or tail is not None))

        self.history.append((self.cycle + 1, pop, tail, probe, upd, clear, self.count))
        self.drive_idle()
        if clear:
            self.sig("clear").value = 1
        self.sig("pop_n").value = pop
        if tail is not None:
            self.sig("tail_valid").value = 1
            self.sig("tail_block").value = tail
        if probe is not None:
            self.sig("probe_valid").value = 1
            self.sig("probe_block").value = probe
        if upd is not None:
            kind, block = upd
            self.sig("upd").value = (1 << (BLOCK_W + 1)) | (kind << BLOCK_W) | block
        if ahead is not None:
            self.drive_ahead(ahead, lower)

        op_cycle = self.cycle
        self.probe_at[op_cycle] = probe is not None
        kept = not clearing and (not self.probed or upd is None or self.probe_at.get(op_cycle - 2, False))
        self.clear_due = clear

        await RisingEdge(self.dut.i_clk)
        self.cycle += 1

        # Model: the update is older than the pop and tail of the same cycle
        if upd is not None:
            kind, block = upd
            if kind == UPD_INSERT:
                self.model.add(block)
            else:
                self.model.remove(block)
            self.recent.append(upd)
        expect_free = None
        if probe is not None:
            expect_free = probe in self.model
        if pop:
            self.model.pop_lowest(pop)
        if tail is not None:
            self.model.add(tail)
        if clearing:
            self.model.clear()

        await FallingEdge(self.dut.i_clk)
        self.drive_idle()
        self.read_outputs()
        self.check_queue()
        self.check_busy_soon(kept)
        if expect_free is not None:
            self.probes += 1
            got = bool(int(self.sig("probe_free").value))
            self.probe_hits += int(got)
            assert got == expect_free, (
                f"{self.prefix} cycle {self.cycle}: probe of {probe} answered {got}, "
                f"model says {expect_free}"
            )

    async def clear(self):
        await self.tick(clear=True)
        await self.tick()
        while self.busy:
            await self.tick()

    async def settle(self, limit=SETTLE_LIMIT):
        """Idle until o_idle rises, then check that the queue is full or holds everything.

        o_idle shows the map of the cycle before, so the first cycle without
        ops comes before the first look at it."""
        await self.tick()
        for waited in range(limit):
            if self.idle:
                assert self.count == min(len(self.model), QUEUE_DEPTH), (
                    f"{self.prefix}: idle with {self.count} queued and {len(self.model)} free"
                )
                return waited
            await self.tick()
        raise AssertionError(f"{self.prefix}: o_idle did not rise within {limit} cycles")

    async def load(self, blocks):
        """Initializer-style ascending inserts, one per cycle while o_busy was low."""
        for block in sorted(blocks):
            while self.busy:
                await self.tick()
            await self.tick(upd=(UPD_INSERT, block))

    # Random choices

    def nonfree(self, lo=0, hi=None):
        hi = self.num_blocks if hi is None else min(hi, self.num_blocks)
        lo = max(0, min(lo, hi - 1))
        for _ in range(24):
            block = self.rng.randrange(lo, hi)
            if block not in self.model:
                return block
        return None

    def some_free(self):
        if not self.model.blocks:
            return None
        if self.rng.random() < 0.5:
            index = self.rng.randrange(min(len(self.model), 2 * QUEUE_DEPTH))
        else:
            index = self.rng.randrange(len(self.model))
        return self.model.blocks[index]

    def frontier_word(self):
        """First word of the lowest free block outside the queue, where the walker works."""
        index = min(self.count, len(self.model) - 1)
        return (self.model.blocks[index] >> WORD_BITS) << WORD_BITS

    def insert_candidate(self):
        choice = self.rng.random()
        if choice < 0.15 and self.model.blocks:
            base = self.frontier_word()
            return self.nonfree(base, base + (1 << WORD_BITS))
        if choice < 0.45 and self.model.blocks:
            # Near the queue, so that inserts land below its last entry
            top = self.model.blocks[min(len(self.model), QUEUE_DEPTH + 4) - 1]
            return self.nonfree(0, top + 2)
        if choice < 0.65 and self.model.blocks:
            # In the word of a free block, to meet staging and pending operations
            base = (self.some_free() >> WORD_BITS) << WORD_BITS
            return self.nonfree(base, base + (1 << WORD_BITS))
        return self.nonfree()

    def random_upd(self):
        choice = self.rng.random()
        if choice < 0.15 and self.recent:
            # Undo a recent update while it may still wait in the map's buffers
            kind, block = self.recent[self.rng.randrange(len(self.recent))]
            if kind == UPD_INSERT and block in self.model:
                return (UPD_REMOVE, block)
            if kind == UPD_REMOVE and block not in self.model:
                return (UPD_INSERT, block)
        if choice < 0.25 and self.model.blocks:
            base = self.frontier_word()
            members = [b for b in self.model.blocks[self.count : self.count + 64] if b >> WORD_BITS == base >> WORD_BITS]
            if members:
                return (UPD_REMOVE, self.rng.choice(members))
        if self.rng.random() < 0.5:
            block = self.insert_candidate()
            return None if block is None else (UPD_INSERT, block)
        block = self.some_free()
        return None if block is None else (UPD_REMOVE, block)

    def random_probe(self):
        if self.rng.random() < 0.6 and self.model.blocks:
            block = self.some_free()
            if self.rng.random() < 0.3:
                block ^= 1
            return min(block, self.num_blocks - 1)
        return self.rng.randrange(self.num_blocks)

    async def random_traffic(self, cycles, pop_weight=0.25):
        """Random legal micro-ops, with lockstep updates two cycles after probes.

        Every probe is chosen two cycles ahead and announced by its early read,
        and about one early read in eight is not followed by its probe.
        """
        lockstep = {}
        planned = {}
        for _ in range(cycles):
            edge = self.cycle + 1
            ahead = None
            lower = 0
            if self.probed and self.rng.random() < 0.4:
                ahead = self.random_probe()
                due = lockstep.get(edge + 2)
                if due is not None and self.rng.random() < 0.5:
                    # Same word as the update due with the probe
                    ahead = ((due[1] >> WORD_BITS) << WORD_BITS) | self.rng.randrange(1 << WORD_BITS)
                    ahead = min(ahead, self.num_blocks - 1)
                if self.order and self.rng.random() < 0.3:
                    lower = self.rng.randint(1, self.order)
                if self.rng.random() < 0.875:
                    planned[edge + 2] = ahead
            probe = planned.pop(edge, None)
            if not self.may_issue:
                lockstep.pop(edge, None)
                await self.tick(ahead=ahead, lower=lower)
                continue
            pending = lockstep.pop(edge, None)
            upd = None
            if pending is not None:
                kind, block = pending
                if kind == UPD_REMOVE and block in self.model:
                    upd = pending
                elif kind == UPD_INSERT:
                    base = (block >> WORD_BITS) << WORD_BITS
                    fresh = self.nonfree(base, base + (1 << WORD_BITS))
                    if fresh is not None:
                        upd = (UPD_INSERT, fresh)
            choice = self.rng.random()
            if upd is None and probe is None and choice < pop_weight:
                pop = self.rng.randrange(0, self.count + 1)
                tail = None
                # A split tail only lands in an order that its own pop empties
                if self.count == len(self.model) and self.rng.random() < 0.3:
                    pop = self.count
                    tail = self.rng.randrange(self.num_blocks)
                await self.tick(pop=pop, tail=tail, ahead=ahead, lower=lower)
                continue
            if probe is not None and self.rng.random() < 0.5:
                if probe in self.model:
                    lockstep[edge + 2] = (UPD_REMOVE, probe)
                else:
                    lockstep[edge + 2] = (UPD_INSERT, probe)
            if upd is None and self.rng.random() < 0.55:
                upd = self.random_upd()
            await self.tick(probe=probe, upd=upd, fired=pending is not None, ahead=ahead, lower=lower)

    async def measure_refill(self, rounds):
        """Pop 16 from a quiet map and count the cycles until 16 are queued again."""
        worst = None
        for _ in range(rounds):
            await self.settle()
            if len(self.model) < 2 * QUEUE_DEPTH:
                break
            await self.tick(pop=QUEUE_DEPTH)
            target = min(len(self.model), QUEUE_DEPTH)
            cycles = 1
            while self.count < target:
                await self.tick()
                cycles += 1
                assert cycles < SETTLE_LIMIT, f"{self.prefix}: refill stalled"
            worst = cycles if worst is None else max(worst, cycles)
        return worst


async def start(dut, prefix, seed):
    harness = MapHarness(dut, prefix, seed)
    for name in MAPS:
        MapHarness(dut, name, 0).drive_idle()
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await ClockCycles(dut.i_clk, 4)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)
    harness.read_outputs()
    # RAM contents are unknown after reset, as in the top level before its initializer runs
    await harness.clear()
    assert harness.count == 0
    return harness


def summary_levels(pages):
    """Summary levels above the order-0 leaf, as the interface counts them."""
    words = pages >> WORD_BITS
    levels = 0
    while words > 1:
        words = -(-words // (1 << WORD_BITS))
        levels += 1
    return max(1, levels)


def refill_bound(prefix):
    """The interface's refill time R = 16 + S + 5 for one block per leaf word or
    up to 16 blocks in one word."""
    pages, _, _ = MAPS[prefix]
    return QUEUE_DEPTH + summary_levels(pages) + 5


def check_refill(prefix, cycles, bound):
    assert cycles is None or cycles <= bound, f"{prefix}: refill took {cycles} cycles, the interface gives {bound}"


def log_refill(prefix, layout, cycles, free):
    if cycles is None:
        line = f"{prefix} {layout}: not measured, only {free} free blocks"
    else:
        line = f"{prefix} {layout}: worst {cycles} cycles to refill 16 after a pop of 16 ({free} free)"
    print(line)
    with open(REFILL_LOG, "a") as handle:
        handle.write(line + "\n")


async def random_run(dut, prefix, seed, cycles, fill):
    harness = await start(dut, prefix, seed)
    rng = random.Random(seed + 1)
    blocks = rng.sample(range(harness.num_blocks), min(fill, harness.num_blocks))
    await harness.load(blocks)
    await harness.settle()
    for phase in range(4):
        await harness.random_traffic(cycles // 5, pop_weight=0.15 + 0.1 * phase)
        await harness.settle()
    # Few pops, so that the queue stays full and inserts below it evict
    spare = [b for b in range(harness.num_blocks) if b not in harness.model]
    await harness.load(rng.sample(spare, min(fill // 2, len(spare))))
    dut._log.info("%s: %d free before the eviction phase", prefix, len(harness.model))
    await harness.random_traffic(cycles // 5, pop_weight=0.03)
    await harness.settle()
    # A clear straight after traffic, with buffers and the walker still busy
    await harness.random_traffic(300)
    await harness.clear()
    assert harness.count == 0
    blocks = rng.sample(range(harness.num_blocks), min(fill // 2, harness.num_blocks))
    await harness.load(blocks)
    await harness.random_traffic(cycles // 4)
    await harness.settle()
    dut._log.info(
        "%s: %d cycles, %d probes (%d free), %d free blocks at the end",
        prefix,
        harness.cycle,
        harness.probes,
        harness.probe_hits,
        len(harness.model),
    )


async def layout_run(dut, prefix, seed, stride, label, limit=None, bound=None):
    harness = await start(dut, prefix, seed)
    rng = random.Random(seed)
    blocks = []
    for base in range(0, harness.num_blocks, stride):
        blocks.append(base + rng.randrange(min(stride, harness.num_blocks - base)))
        if limit is not None and len(blocks) >= limit:
            break
    await harness.load(blocks)
    worst = await harness.measure_refill(rounds=8)
    log_refill(prefix, label, worst, len(harness.model))
    if bound is not None:
        check_refill(prefix, worst, bound)
    # Traffic on the sparse layout, then everything popped
    await harness.random_traffic(600)
    await harness.settle()
    while harness.count:
        await harness.tick(pop=harness.count)
        await harness.settle()
    assert len(harness.model) == 0


@cocotb.test()
async def test_random_4k_order0(dut):
    await random_run(dut, "p4k_o0", 11, 6000, 300)


@cocotb.test()
async def test_random_4k_order3(dut):
    await random_run(dut, "p4k_o3", 12, 4000, 200)


@cocotb.test()
async def test_random_16k_order0(dut):
    await random_run(dut, "p16k_o0", 13, 6000, 600)


@cocotb.test()
async def test_random_1m_order0(dut):
    await random_run(dut, "p1m_o0", 14, 2000, 400)


@cocotb.test()
async def test_random_top_order(dut):
    await random_run(dut, "p4k_o7", 15, 4000, 24)


@cocotb.test()
async def test_random_eight_blocks(dut):
    await random_run(dut, "p4k_o9", 16, 2000, 6)


@cocotb.test()
async def test_dense_4k(dut):
    harness = await start(dut, "p4k_o0", 21)
    await harness.load(range(0, 700))
    worst = await harness.measure_refill(rounds=8)
    log_refill("p4k_o0", "dense", worst, len(harness.model))
    check_refill("p4k_o0", worst, refill_bound("p4k_o0"))
    await harness.random_traffic(1500, pop_weight=0.3)
    await harness.settle()


@cocotb.test()
async def test_scattered_leaf_16k(dut):
    await layout_run(dut, "p16k_o0", 31, 64, "one free block per leaf word", bound=refill_bound("p16k_o0"))


@cocotb.test()
async def test_scattered_summary_16k(dut):
    await layout_run(dut, "p16k_o0", 32, 4096, "one free block per summary word")


@cocotb.test()
async def test_scattered_leaf_1m(dut):
    await layout_run(dut, "p1m_o0", 33, 64, "one free block per leaf word", limit=160, bound=refill_bound("p1m_o0"))


@cocotb.test()
async def test_scattered_summary_1m(dut):
    # The interface gives two cycles a block here, 39 cycles at 2^20 pages
    await layout_run(dut, "p1m_o0", 34, 4096, "one free block per summary word", bound=39)


# Back-to-back frees as the coalescing engine sends them


class FreeStream:
    """Frees at one order as the issue unit and the coalescing engine send them.

    A free presents its early read in one cycle, fires in the next if the map
    shows room, probes its buddy in X1 and sends its update two cycles later.
    The update is decided from the model when it is sent, as the engine does
    after correcting the probe answer for the older free's update: the buddy
    is removed if it is free by then, otherwise the block itself is inserted.
    A bare probe is that of a free that fails its check and sends no update.
    """

    def __init__(self, harness):
        self.harness = harness
        self.fires = {}
        self.probes = {}
        self.updates = {}
        self.blocks = set()
        self.same_word = 0

    @property
    def in_flight(self):
        return bool(self.updates or self.fires or self.probes)

    def due(self):
        """Update of the free whose probe went out two cycles before the next edge."""
        h = self.harness
        block = self.updates.pop(h.cycle + 1, None)
        if block is None:
            return None
        self.blocks.discard(block)
        if (block ^ 1) in h.model:
            return (UPD_REMOVE, block ^ 1)
        return (UPD_INSERT, block)

    async def step(self, block=None, probe=None, pop=0):
        """One cycle: the due update and probe, the fire of the free announced
        in the cycle before, and the early read of a new free of block or of a
        bare probe. A pop goes only into a cycle without a probe."""
        h = self.harness
        edge = h.cycle + 1
        upd = self.due()
        fired = self.fires.pop(edge, None)
        if fired is not None:
            block_fired, with_update = fired
            if h.may_issue:
                self.probes[edge + 1] = block_fired ^ 1 if with_update else block_fired
                if with_update:
                    self.updates[edge + 3] = block_fired
            elif with_update:
                self.blocks.discard(block_fired)
        ahead = None
        if block is not None:
            assert block not in h.model and block not in self.blocks
            self.blocks.add(block)
            self.fires[edge + 1] = (block, True)
            ahead = block ^ 1
        elif probe is not None:
            self.fires[edge + 1] = (probe, False)
            ahead = probe
        now = self.probes.pop(edge, None)
        assert not (now is not None and pop), "testbench popped in a probe cycle"
        if now is not None and upd is not None and now >> WORD_BITS == upd[1] >> WORD_BITS:
            self.same_word += 1
        note_coverage(h, now, upd)
        await h.tick(probe=now, upd=upd, pop=pop, fired=True, ahead=ahead)

    async def finish(self):
        while self.in_flight:
            await self.step()


COVER_POINTS = (
    "remove in the load cycle",
    "probe in the load cycle",
    "remove of the next staged block",
    "insert below the queue end while draining",
    "remove during the pending write",
)


def note_coverage(harness, probe, upd):
    """Count the review's corner cases as they occur, from the map's registers.

    These only show that a case was reached. The checks stay with the model.
    """
    h = harness
    inst = getattr(h.dut, f"u_{h.prefix}")
    cover = h.__dict__.setdefault("cover", dict.fromkeys(COVER_POINTS, 0))
    stage = int(inst.stage_r.value)
    loading = int(inst.loading_r.value) and stage == 0
    take_word = int(inst.take_word_r.value)
    if upd is not None and upd[0] == UPD_REMOVE and loading and upd[1] >> WORD_BITS == take_word:
        cover["remove in the load cycle"] += 1
    if probe is not None and loading and probe >> WORD_BITS == take_word:
        cover["probe in the load cycle"] += 1
    bits = int(inst.stage_bits_r.value)
    if upd is not None and stage == 1 and bits and int(inst.stage_word_r.value) == upd[1] >> WORD_BITS:
        lowest = (bits & -bits).bit_length() - 1
        if upd[0] == UPD_REMOVE and upd[1] & ((1 << WORD_BITS) - 1) == lowest:
            cover["remove of the next staged block"] += 1
    if upd is not None and upd[0] == UPD_INSERT and stage == 1 and h.count == QUEUE_DEPTH - 1 and upd[1] < h.queue[-1]:
        cover["insert below the queue end while draining"] += 1
    pending = inst.u_pending
    if upd is not None and upd[0] == UPD_REMOVE and int(pending.exec_valid_r.value) and int(pending.exec_block_r.value) == upd[1]:
        cover["remove during the pending write"] += 1


def report_coverage(harness, label):
    cover = harness.__dict__.get("cover", dict.fromkeys(COVER_POINTS, 0))
    harness.dut._log.info("%s: %s", label, ", ".join(f"{name} {count}" for name, count in cover.items()))
    return cover


def staged(harness, block):
    """Whether the block sits in the walker's staging register in the coming cycle,
    or arrives there in it from a leaf word being loaded."""
    inst = getattr(harness.dut, f"u_{harness.prefix}")
    word = block >> WORD_BITS
    bit = block & ((1 << WORD_BITS) - 1)
    stage = int(inst.stage_r.value)
    if stage != 0:
        return int(inst.stage_word_r.value) == word and bool((int(inst.stage_bits_r.value) >> bit) & 1)
    if int(inst.loading_r.value) and int(inst.take_word_r.value) == word:
        return bool((int(inst.leaf_rd_data.value) >> bit) & 1)
    return False


def pending_insert(harness, block):
    """Whether an insert of the block waits in the pending buffer in the coming cycle."""
    inst = getattr(harness.dut, f"u_{harness.prefix}")
    pending = inst.u_pending
    valid = int(pending.valid_r.value)
    blocks = int(pending.block_r.value)
    kinds = int(pending.kind_r.value)
    pages, order, _ = MAPS[harness.prefix]
    width = pages.bit_length() - 1 - order
    for i in range(8):
        if (valid >> i) & 1 and (blocks >> (width * i)) & ((1 << width) - 1) == block and not (kinds >> i) & 1:
            return True
    return False


async def drain_all(harness):
    """Pop every free block, lowest first, and check that the model empties with it."""
    await harness.settle()
    while harness.count:
        await harness.tick(pop=harness.count)
        await harness.settle()
    assert len(harness.model) == 0, f"{harness.prefix}: {len(harness.model)} free blocks never reached the queue"


async def restart(harness):
    await harness.clear()
    harness.model.clear()
    assert harness.count == 0


def focus_block(harness, stream, span_words=3):
    """A block that is not free or in flight, near the queue's last entry."""
    h = harness
    if h.model.blocks and h.rng.random() < 0.8:
        edge = h.model.blocks[min(h.count, len(h.model)) - 1] >> WORD_BITS
        lo = max(0, (edge - 1) << WORD_BITS)
        hi = min(h.num_blocks, lo + (span_words << WORD_BITS))
    else:
        lo, hi = 0, h.num_blocks
    for _ in range(24):
        block = h.rng.randrange(lo, hi)
        if block not in h.model and block not in stream.blocks:
            return block
    return None


async def engine_traffic(harness, cycles, rate=0.8, pop_rate=0.05):
    """Frees back to back on a few words around the queue's end, with pops between bursts."""
    h = harness
    stream = FreeStream(h)
    for _ in range(cycles):
        if not stream.in_flight and h.count and h.may_issue and h.rng.random() < pop_rate:
            await stream.step(pop=h.rng.randrange(1, h.count + 1))
            continue
        block = None
        if h.may_issue and h.rng.random() < rate:
            block = focus_block(h, stream)
        await stream.step(block=block)
    await stream.finish()
    return stream.same_word


async def back_to_back_frees(dut, prefix, seed, loaded, rounds, cycles, settle_first=True, pop_rate=0.05):
    """Load random free blocks, run rounds of engine traffic with a settle after
    each, and drain the map. Returns the frees that probed a word in the cycle
    of an update to it."""
    h = await start(dut, prefix, seed)
    rng = random.Random(seed)
    await h.load(rng.sample(range(h.num_blocks), loaded))
    if settle_first:
        await h.settle()
    same = 0
    for _ in range(rounds):
        same += await engine_traffic(h, cycles, pop_rate=pop_rate)
        await h.settle()
    dut._log.info("%s: %d frees probed a word in the cycle of an update to it", prefix, same)
    await drain_all(h)
    return same


@cocotb.test()
async def test_back_to_back_frees_16k(dut):
    """Engine-timed frees, probes and updates on shared words in the same and consecutive cycles."""
    same = await back_to_back_frees(dut, "p16k_o0", 41, loaded=400, rounds=4, cycles=1500)
    assert same > 100


@cocotb.test()
async def test_back_to_back_frees_4k_order3(dut):
    await back_to_back_frees(dut, "p4k_o3", 42, loaded=60, rounds=3, cycles=1200, settle_first=False, pop_rate=0.1)


@cocotb.test()
async def test_back_to_back_frees_1m(dut):
    await back_to_back_frees(dut, "p1m_o0", 43, loaded=300, rounds=1, cycles=2000)


@cocotb.test()
async def test_eviction_race(dut):
    """Order-0 queue full with 20001 last, page 11 live. The free of 10 evicts 20001 while
    a younger free of 20000 probes 20001 and then removes it, at every gap from 1 to 8."""
    h = await start(dut, "p1m_o0", 51)
    pending_seen = 0
    for gap in range(1, 9):
        for busy_port in (False, True):
            await restart(h)
            await h.load([1000 * i for i in range(1, 16)] + [20001, 30000, 40000])
            await h.settle()
            assert h.queue[-1] == 20001
            stream = FreeStream(h)
            for t in range(gap + 3):
                block = 10 if t == 0 else 20000 if t == gap else None
                probe = None
                if block is None and busy_port:
                    # Probes of a failed free keep the leaf port busy
                    probe = 50001
                if block == 20000 and pending_insert(h, 20001):
                    pending_seen += 1
                await stream.step(block=block, probe=probe)
            await stream.finish()
            assert 20001 not in h.model
            await drain_all(h)
    dut._log.info("eviction race: 20001 waited in the pending buffer at %d of 16 probes", pending_seen)
    assert pending_seen > 0
    cover = report_coverage(h, "eviction race")
    assert cover["remove during the pending write"] > 0


async def staging_trials(harness, layout, pop, frees, delays, watch=None):
    """Load the layout, pop to start a refill, then after each delay run the frees.

    A delay of None starts the frees as soon as the watched block is staged.
    Returns how many trials had the watched block staged or loading when the
    first free was probed (watch None, the first free's buddy) or in any
    cycle of the frees (a given watch block).
    """
    h = harness
    staged_hits = 0
    for delay in delays:
        await restart(h)
        await h.load(layout)
        await h.settle()
        await h.tick(pop=pop)
        target = frees[0][1] ^ 1 if watch is None else watch
        if delay is None:
            # Time the frees off the staging register itself
            for _ in range(60):
                if staged(h, target):
                    break
                await h.tick()
        else:
            for _ in range(delay):
                await h.tick()
        stream = FreeStream(h)
        seen = False
        last = max(offset for offset, _ in frees)
        for t in range(last + 5):
            block = None
            for offset, candidate in frees:
                if offset == t and candidate not in h.model:
                    block = candidate
            if (t == 2 or watch is not None) and staged(h, target):
                seen = True
            await stream.step(block=block)
        await stream.finish()
        staged_hits += int(seen)
        await drain_all(h)
    return staged_hits


@cocotb.test()
async def test_staged_buddy_merges(dut):
    """41 staged while 40 is freed: the probe must find 41, and the remove must take it."""
    h = await start(dut, "p16k_o0", 52)
    layout = list(range(2, 34, 2)) + [41, 43, 45, 47, 300, 301]
    delays = [None] + list(range(0, 24))
    hits = await staging_trials(h, layout, pop=2, frees=[(0, 40)], delays=delays)
    hits += await staging_trials(h, layout, pop=1, frees=[(0, 40)], delays=delays)
    hits += await staging_trials(h, layout, pop=1, frees=[(0, 40), (1, 44)], delays=delays)
    # Fired around the load cycle of 41, so the remove of 45 arrives when 45 is the
    # next block to leave the staging
    layout = list(range(2, 34, 2)) + [41, 43, 45, 47, 300]
    hits += await staging_trials(h, layout, pop=3, frees=[(0, 44)], delays=[None] + list(range(0, 8)), watch=41)
    dut._log.info("staged buddy: buddy staged at the probe in %d trials", hits)
    assert hits > 0
    cover = report_coverage(h, "staged buddy")
    assert cover["remove in the load cycle"] > 0
    assert cover["probe in the load cycle"] > 0
    assert cover["remove of the next staged block"] > 0


@cocotb.test()
async def test_insert_below_staged(dut):
    """Queue ends at 30, 41 staged, 34 freed with 35 live: 34 must leave the queue before 41."""
    h = await start(dut, "p16k_o0", 53)
    layout = list(range(15, 31)) + [41, 43, 45, 200, 201]
    delays = [None] + list(range(0, 24))
    hits = await staging_trials(h, layout, pop=1, frees=[(0, 42), (1, 34)], delays=delays)
    hits += await staging_trials(h, layout, pop=2, frees=[(0, 34)], delays=delays, watch=41)
    # An insert into a word below the one being fetched or staged
    layout = list(range(15, 31)) + [100, 103, 105, 300]
    hits += await staging_trials(h, layout, pop=2, frees=[(0, 102), (1, 34), (2, 36)], delays=delays)
    # Inserts below the queue's end while the next staged block would be appended
    layout = [4 * k + 1 for k in range(16)] + [65, 67, 69, 71, 300]
    hits += await staging_trials(h, layout, pop=1, frees=[(0, 10), (1, 14)], delays=delays, watch=67)
    # Fired around the load cycle of 65, so the insert of 10 arrives while the queue
    # holds 15 and 69 would be appended
    hits += await staging_trials(h, layout, pop=3, frees=[(0, 10)], delays=[None] + list(range(0, 8)), watch=65)
    dut._log.info("insert below staging: buddy staged at the probe in %d trials", hits)
    assert hits > 0
    cover = report_coverage(h, "insert below staging")
    assert cover["insert below the queue end while draining"] > 0


@cocotb.test()
async def test_free_into_empty_bitmap(dut):
    """A free into an order whose queue has room and whose bitmap is empty is queued at once."""
    h = await start(dut, "p16k_o0", 54)
    for layout in ([], [5], list(range(100, 110)), list(range(200, 215))):
        await restart(h)
        await h.load(layout)
        await h.settle()
        stream = FreeStream(h)
        block = 4000 if 4000 not in layout else 4002
        await stream.step(block=block)
        for _ in range(4):
            await stream.step()
        # The update was applied at the last edge, so the queue holds it now
        assert block in h.queue, f"block {block} not queued one cycle after its update, queue {h.queue}"
        await drain_all(h)


@cocotb.test()
async def test_sustained_frees_not_busy(dut):
    """A free every cycle whose update lands in the bitmap or the queue without an
    eviction never raises o_busy."""
    h = await start(dut, "p16k_o0", 55)
    await h.load(list(range(0, 32, 2)) + list(range(4096, 4096 + 600, 3)))
    await h.settle()
    stream = FreeStream(h)
    rng = random.Random(55)
    busy_cycles = 0
    candidates = [b for b in range(2048, 4096) if b not in h.model]
    rng.shuffle(candidates)
    for block in candidates[:1200]:
        if block in h.model or block in stream.blocks:
            block = None
        await stream.step(block=block)
        busy_cycles += int(h.busy)
    await stream.finish()
    assert busy_cycles == 0, f"o_busy high in {busy_cycles} cycles of frees without evictions"
    await drain_all(h)


@cocotb.test()
async def test_eviction_run_raises_busy(dut):
    """Frees of even pages in descending order, odd buddies live and the queue full:
    every insert evicts, the probes leave no read slot, and o_busy rises with the
    fourth waiting eviction."""
    h = await start(dut, "p16k_o0", 56)
    await h.load(list(range(1000, 1032, 2)) + [5000])
    await h.settle()
    assert h.count == QUEUE_DEPTH
    stream = FreeStream(h)
    evictions = 0
    rose_after = None
    block = 998
    while rose_after is None and block > 900:
        upd_due = stream.updates.get(h.cycle + 1)
        await stream.step(block=block if h.may_issue else None)
        if upd_due is not None:
            evictions += 1
            if h.busy:
                rose_after = evictions
        else:
            assert not h.busy, "o_busy high before any eviction"
        block -= 2
    await stream.finish()
    assert rose_after == 4, f"o_busy rose after {rose_after} evictions, the map keeps room for three"
    await drain_all(h)


@cocotb.test()
async def test_top_order_insert_run(dut):
    """Inserts into the top order in every cycle, all bound for the bitmap, never raise o_busy."""
    h = await start(dut, "p4k_o7", 57)
    await h.load(range(0, 16))
    await h.settle()
    assert h.count == QUEUE_DEPTH
    busy_cycles = 0
    for block in range(16, 32):
        await h.tick(upd=(UPD_INSERT, block), fired=True)
        busy_cycles += int(h.busy)
    for _ in range(8):
        await h.tick()
        busy_cycles += int(h.busy)
    assert busy_cycles == 0, f"o_busy high in {busy_cycles} cycles of top-order inserts"
    await drain_all(h)


@cocotb.test()
async def test_clear_under_traffic(dut):
    """A clear right after back-to-back frees, with evictions still pending and a walk
    in progress, leaves nothing behind: every probe of the used words answers not free,
    and a fresh load comes out exactly."""
    h = await start(dut, "p16k_o0", 58)
    inst = dut.u_p16k_o0
    busy_at_clear = 0
    for trial in range(6):
        await restart(h)
        await h.load(list(range(1000, 1032, 2)) + list(range(3000, 3400, 5)))
        await h.settle()
        await h.tick(pop=4 + trial)
        stream = FreeStream(h)
        block = 998
        for _ in range(6):
            await stream.step(block=block)
            block -= 2
        await stream.finish()
        await h.settle()
        # A pop starts the walker, then bitmap inserts without a probe of their
        # word wait while bare probes keep the leaf port busy
        await h.tick(pop=2 + trial, ahead=60)
        await h.tick(ahead=61)
        for i in range(5):
            await h.tick(probe=60 + i, upd=(UPD_INSERT, 5000 + 7 * i), fired=True, ahead=62 + i)
        # The clear port is registered, so the map clears in the cycle after it
        await h.tick(clear=True)
        pending = int(inst.u_pending.valid_r.value) != 0 or int(inst.u_pending.exec_valid_r.value)
        walking = int(inst.u_walker.walk_r.value) != 0 or int(inst.stage_r.value) != 0
        busy_at_clear += int(pending and walking)
        await h.tick()
        while h.busy:
            await h.tick()
        assert h.count == 0
        for name in ("rest_r", "stage_r", "direct_valid_r", "loading_r"):
            assert int(getattr(inst, name).value) == 0, f"{name} not cleared"
        assert int(inst.u_pending.valid_r.value) == 0 and int(inst.u_pending.exec_valid_r.value) == 0
        assert int(inst.u_walker.walk_r.value) == 0
        await h.tick(ahead=900)
        await h.tick(ahead=901)
        for probe in range(900, 5100):
            await h.tick(probe=probe, ahead=probe + 2 if probe + 2 < 5100 else None)
        layout = [7, 2000, 3001]
        await h.load(layout)
        await h.settle()
        assert h.queue == layout
        await drain_all(h)
    dut._log.info("clear under traffic: %d of 6 clears met pending writes and a walk", busy_at_clear)
    assert busy_at_clear > 0


@cocotb.test()
async def test_walker_under_probes(dut):
    """Refill progress under a probe in every cycle, and with two probe-free cycles two
    apart in every eight, which is what a take needs."""
    h = await start(dut, "p16k_o0", 59)
    await h.load([64 * word + 3 for word in range(64)])
    await h.settle()
    await h.tick(pop=QUEUE_DEPTH, ahead=10000)
    await h.tick(ahead=10000)
    for _ in range(200):
        await h.tick(probe=10000, ahead=10000)
    stalled = h.count
    periods = 12

    def probed(t):
        return t % 8 not in (3, 5)

    for t in range(8 * periods):
        await h.tick(probe=10000 if probed(t) else None, ahead=10000 if probed(t + 2) else None)
    gained = h.count - stalled
    dut._log.info(
        "walker under probes: %d blocks refilled in 200 cycles with a probe every cycle, "
        "%d in %d cycles with two probe-free cycles in every eight",
        stalled,
        gained,
        8 * periods,
    )
    assert gained >= periods - 1, f"only {gained} blocks in {periods} periods with room for a take"
    await drain_all(h)


@cocotb.test()
async def test_busy_soon_drain(dut):
    """After an eviction run raises o_busy, the frees stop. With no probes in the
    drain, o_busy_soon must fall exactly one cycle before o_busy does, and it must
    never be low while o_busy is still to rise."""
    h = await start(dut, "p16k_o0", 60)
    exact = 0
    for run in range(4):
        await restart(h)
        await h.load(list(range(1000, 1032, 2)) + [5000])
        await h.settle()
        stream = FreeStream(h)
        block = 998
        while not h.busy:
            await stream.step(block=block if h.may_issue else None)
            block -= 2
        # A few more evictions that fired before the flag rose, as in the engine
        for _ in range(run):
            await stream.step()
        await stream.finish()
        soon_fell = None
        busy_fell = None
        for _ in range(40):
            if soon_fell is None and not h.soon:
                soon_fell = h.cycle
            if busy_fell is None and not h.busy:
                busy_fell = h.cycle
                break
            await h.tick()
        assert busy_fell is not None, "o_busy did not fall in the drain"
        assert soon_fell is not None and busy_fell == soon_fell + 1, (
            f"run {run}: o_busy_soon fell in {soon_fell} and o_busy in {busy_fell}"
        )
        exact += 1
        await drain_all(h)
    dut._log.info("busy-soon drain: %d drains, %d promises checked", exact, h.promises)


@cocotb.test()
async def test_unfollowed_reads_leave_proposals(dut):
    """Early reads that no probe follows take only their own port cycle. With a
    read in every third cycle, pending writes are proposed in the other two and
    start two cycles later, where the old rule left one cycle in three."""
    h = await start(dut, "p16k_o0", 61)
    pending = h.dut.u_p16k_o0.u_pending
    await h.load(list(range(0, 32, 2)) + [9000])
    await h.settle()
    assert h.count == QUEUE_DEPTH
    # Bitmap inserts that no probe read wait in the pending buffer, and reads in
    # every cycle let the proposals already in flight finish
    for block in (3001, 3077, 3150, 3222, 4001, 4100, 4200, 4300):
        await h.tick(upd=(UPD_INSERT, block), fired=True)
    for _ in range(4):
        await h.tick(ahead=7000)
    waiting = bin(int(pending.valid_r.value)).count("1")
    assert waiting >= 4, f"only {waiting} pending writes left for the pattern"
    starts = []
    for t in range(40):
        await h.tick(ahead=7000 if t % 3 == 0 else None)
        # The write register shows a start of cycle t in cycle t+1
        if int(pending.exec_valid_r.value):
            starts.append(t)
        if len(starts) == waiting:
            break
    expected = [p + 2 for p in range(40) if p % 3 != 0][:waiting]
    dut._log.info("unfollowed reads: %d pending writes started at %s, expected %s", waiting, starts, expected)
    assert starts == expected, f"pending writes started at {starts}, expected {expected}"
    await drain_all(h)


# Refill register


async def until_refill_step(harness, step, limit=80):
    """Tick until the coming cycle is the refill register's load cycle (step
    "load": the staging hands a block over) or its append cycle (step
    "append": the register is appended). Returns the ticks taken, or None if
    it never came."""
    inst = getattr(harness.dut, f"u_{harness.prefix}")
    for waited in range(limit):
        if step == "append" and int(inst.refill_valid_r.value):
            return waited
        if step == "load" and int(inst.drain.value):
            return waited
        await harness.tick()
    return None


async def clear_refill(harness, step):
    """Drive the clear port in this cycle, so that the map clears in the next
    one, and check that the refill state is gone. Returns whether the map's
    clear cycle was the load cycle of a take (step "load") or held the refill
    register (step "append")."""
    h = harness
    inst = getattr(h.dut, f"u_{h.prefix}")
    await h.tick(clear=True)
    if step == "load":
        hit = bool(int(inst.loading_r.value)) and int(inst.stage_r.value) == 0
    else:
        hit = bool(int(inst.refill_valid_r.value))
    await h.tick()
    while h.busy:
        await h.tick()
    for name in ("refill_valid_r", "rest_r", "stage_r", "loading_r"):
        assert int(getattr(inst, name).value) == 0, f"{name} not cleared"
    assert h.count == 0
    return hit


async def refill_trial(harness, layout, pop, action):
    """Load the layout, pop to start a refill, and run one action in the first
    cycle in which the refill register is loaded or appended. Returns whether
    that cycle came."""
    h = harness
    inst = getattr(h.dut, f"u_{h.prefix}")
    await restart(h)
    await h.load(layout)
    await h.settle()
    await h.tick(pop=pop)
    kind, block = action
    if kind in ("clear_load", "clear_append"):
        # The clear port is registered, so we find the cycle first and then
        # run the same trial again with the clear driven one cycle ahead of it
        step = "load" if kind == "clear_load" else "append"
        waited = await until_refill_step(h, step)
        if not waited:
            return False
        await restart(h)
        await h.load(layout)
        await h.settle()
        await h.tick(pop=pop)
        for _ in range(waited - 1):
            await h.tick()
        return await clear_refill(h, step)
    if kind == "probe":
        # The early read goes out in the take's nominal cycle, two cycles
        # before the append, so the probe meets the register there
        for _ in range(80):
            if int(inst.take_flight_r.value) & 2:
                break
            await h.tick()
        await h.tick(ahead=block)
        await h.tick()
        hit = bool(int(inst.refill_valid_r.value)) and int(inst.refill_block_r.value) == block
        await h.tick(probe=block)
        return hit
    if await until_refill_step(h, "append") is None:
        return False
    hit = h.count == QUEUE_DEPTH - 1 and int(inst.refill_block_r.value) == 69
    upd = (UPD_INSERT, block) if kind == "insert" else (UPD_REMOVE, block)
    await h.tick(upd=upd, fired=True)
    if hit and kind == "insert" and block < 69:
        # The view was full, so the appended 69 was evicted back to its word
        assert staged(h, 69) and 69 not in h.queue, f"69 not evicted to the staging, queue {h.queue}"
    if hit and kind == "insert" and block > 69:
        assert staged(h, block) and h.queue[-1] == 69, f"{block} not staged beside the append of 69"
    return hit


@cocotb.test()
async def test_refill_register_races(dut):
    """Queue of 15 ending at 30 and leaf word 1 holding 69 and 73. In 69's append
    cycle a free inserts 50 (below it, 69 is evicted back to the staging), 71
    (above it, into the staging), or 5 (below the whole queue), removes 69, or
    probes it, and a clear comes in the cycle in which 69 is loaded or appended.
    The queue is checked against the model in every cycle and drained at the end."""
    h = await start(dut, "p16k_o0", 62)
    layout = list(range(0, 32, 2)) + [69, 73, 200, 300, 4100]
    actions = [
        ("insert", 50),
        ("insert", 71),
        ("insert", 5),
        ("remove", 69),
        ("probe", 69),
        ("clear_load", None),
        ("clear_append", None),
    ]
    hits = {}
    for action in actions:
        hit = await refill_trial(h, layout, pop=1, action=action)
        hits[action] = hit
        if action[0].startswith("clear"):
            # A fresh load after the clear must come out exactly
            await h.load([7, 2000, 3001])
            await h.settle()
            assert h.queue == [7, 2000, 3001], f"queue {h.queue} after a clear around the refill register"
        await drain_all(h)
    dut._log.info("refill register: %s", ", ".join(f"{k} {b}: {int(v)}" for (k, b), v in hits.items()))
    missed = [action for action, hit in hits.items() if not hit]
    assert not missed, f"the refill register was not in the intended cycle for {missed}"
