"""Unit tests of the issue unit's early reads and walker bubble, checked against a model of the bubble rule."""

import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

NUM_PAGES = 4096
MAX_ORDER = 4
TOP_ORDER = MAX_ORDER - 1
QUEUE_DEPTH = 4
QCOUNT_W = 5
OP_FREE = 1

# The bubble rule of the issue unit: the fifth early read of a free that
# probes a hungry map starts a bubble, which holds every such free for the
# next three decisions
STARVE_READS = 5
BUBBLE_CYCLES = 3


def probes(order):
    """Maps that a free of this order probes: its own order up to the one below the top."""
    return {m for m in range(order, TOP_ORDER)}


@dataclass
class Free:
    order: int
    page: int
    pushed: int = -1
    read: int = -1
    fired: int = -1


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.hungry = 0
        self.hungry_history = {}
        self.frees = []
        self.reads = []
        self.fires = []
        self.used = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        dut = self.dut
        dut.i_rst_n.value = 0
        dut.i_push.value = 0
        dut.i_push_code.value = 0
        dut.i_push_order.value = 0
        dut.i_push_count.value = 0
        dut.i_push_page.value = 0
        dut.i_queue_count.value = sum(16 << (QCOUNT_W * m) for m in range(MAX_ORDER))
        dut.i_map_busy.value = 0
        dut.i_short.value = 0
        dut.i_busy_soon.value = 0
        await ClockCycles(dut.i_clk, 3)
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        """Samples the registered read and the fire after every edge."""
        while True:
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
            self.cycle += 1
            if int(self.dut.o_ahead_valid.value):
                self.reads.append((self.cycle, int(self.dut.o_ahead_order.value), int(self.dut.o_ahead_page.value)))
            if int(self.dut.o_free_fire.value):
                self.fires.append((self.cycle, int(self.dut.o_fire_order.value), int(self.dut.o_fire_page.value)))
            self.used = int(self.dut.o_queue_used.value)

    def new_free(self, order):
        page = self.rng.randrange(NUM_PAGES >> order) << order
        return Free(order, page)

    async def run(self, frees, hungry_at):
        """Pushes the frees back to back while the queue has room. hungry_at
        gives the i_short mask for a cycle."""
        queue = list(frees)
        idle = 0
        while idle < 12:
            await FallingEdge(self.dut.i_clk)
            self.hungry = hungry_at(self.cycle)
            self.dut.i_short.value = self.hungry
            self.hungry_history[self.cycle] = self.hungry
            if queue and self.used < QUEUE_DEPTH:
                free = queue.pop(0)
                free.pushed = self.cycle
                self.frees.append(free)
                self.dut.i_push.value = 1
                self.dut.i_push_code.value = OP_FREE
                self.dut.i_push_order.value = free.order
                self.dut.i_push_page.value = free.page
            else:
                self.dut.i_push.value = 0
            idle = 0 if queue or len(self.fires) < len(self.frees) else idle + 1
        self.dut.i_push.value = 0


def starving(order, hungry):
    return any(hungry >> m & 1 for m in probes(order))


def check_order(bench):
    """Every free fires once, in push order, one cycle after its read."""
    assert len(bench.fires) == len(bench.frees), f"{len(bench.fires)} fires for {len(bench.frees)} frees"
    reads = {cycle: (order, page) for cycle, order, page in bench.reads}
    for free, (cycle, order, page) in zip(bench.frees, bench.fires):
        assert (order, page) == (free.order, free.page), f"fire at cycle {cycle} is out of order"
        assert reads.get(cycle - 1) == (order, page), f"free of page {page} fired at {cycle} without its read"
        free.fired = cycle
        free.read = cycle - 1


def bubble_model(bench):
    """Walks the decisions in cycle order with the rule written from the
    specification and returns the decisions that a bubble holds and the
    problems found. A decision reads the oldest free that has not fired."""
    read_at = {free.read - 1: free for free in bench.frees}
    first = min(read_at) if read_at else 0
    last = max(read_at) if read_at else 0
    count = 0
    bubble = 0
    held = []
    bubbles = 0
    problems = []
    for decision in range(first, last + 1):
        hungry = bench.hungry_history.get(decision - 1, 0)
        free = read_at.get(decision)
        waiting = [f for f in bench.frees if f.pushed < decision and f.read - 1 >= decision]
        if bubble:
            if free is not None and starving(free.order, hungry):
                problems.append(f"decision {decision} read a starving free inside a bubble")
            if free is None and waiting and not starving(waiting[0].order, hungry):
                problems.append(f"decision {decision} held a free that probes no hungry map")
            held.append(decision)
            bubble -= 1
            count = 0
            continue
        if hungry == 0:
            count = 0
        if free is not None and starving(free.order, hungry):
            count += 1
            if count == STARVE_READS:
                bubble = BUBBLE_CYCLES
                bubbles += 1
                count = 0
        elif free is None and waiting and hungry and starving(waiting[0].order, hungry):
            problems.append(f"decision {decision} held a starving free outside a bubble")
    return held, bubbles, problems


@cocotb.test()
async def test_bubble_under_starving_frees(dut):
    """Order-0 frees back to back while map 2 is hungry. Every fifth read
    starts a bubble of three decisions, so the reads run five in every eight."""
    bench = Bench(dut, 11)
    await bench.start()
    frees = [bench.new_free(0) for _ in range(80)]
    await bench.run(frees, lambda cycle: 1 << 2)
    check_order(bench)
    held, bubbles, problems = bubble_model(bench)
    assert not problems, "; ".join(problems[:5])
    assert bubbles >= 8, f"only {bubbles} bubbles in 80 starving frees"
    # A read decided before i_short reached the unit starves nothing
    decisions = [free.read - 1 for free in bench.frees if bench.hungry_history.get(free.read - 2, 0)]
    gaps = [b - a for a, b in zip(decisions, decisions[1:])]
    # Five reads one decision apart, then the three held decisions
    pattern = [1] * (STARVE_READS - 1) + [BUBBLE_CYCLES + 1]
    expected = (pattern * len(gaps))[: len(gaps)]
    assert gaps == expected, f"read spacing {gaps[:24]}, expected {expected[:24]}"
    dut._log.info("%d bubbles, %d held decisions, read spacing %s", bubbles, len(held), gaps[:16])


async def back_to_back(dut, name, hungry, order):
    bench = Bench(dut, 12)
    await bench.start()
    frees = [bench.new_free(order) for _ in range(40)]
    await bench.run(frees, lambda cycle: hungry)
    check_order(bench)
    _, bubbles, problems = bubble_model(bench)
    assert not problems, "; ".join(problems[:5])
    assert bubbles == 0, f"{name}: {bubbles} bubbles"
    decisions = [free.read - 1 for free in bench.frees]
    gaps = {b - a for a, b in zip(decisions, decisions[1:])}
    assert gaps == {1}, f"{name}: read spacing {sorted(gaps)}"
    dut._log.info("%s: 40 frees read back to back", name)


@cocotb.test()
async def test_no_bubble_without_hunger(dut):
    """Order-0 frees with no hungry map read back to back."""
    await back_to_back(dut, "no hungry map", 0, 0)


@cocotb.test()
async def test_no_bubble_for_unprobed_map(dut):
    """Order-1 frees never probe map 0, so a hungry map 0 holds none of them."""
    await back_to_back(dut, "map 0 hungry, order-1 frees", 1, 1)


@cocotb.test()
async def test_bubble_among_mixed_frees(dut):
    """Random orders, with the top order probing nothing, while the hungry
    mask changes. A free that probes no hungry map passes a bubble, and the
    count restarts whenever no map is hungry."""
    bench = Bench(dut, 13)
    await bench.start()
    rng = random.Random(14)
    orders = [rng.choice([0, 0, 1, 2, TOP_ORDER]) for _ in range(300)]
    frees = [bench.new_free(order) for order in orders]
    masks = [1 << 2, 1 << 1, 1 << 0, 0, (1 << 1) | (1 << 2)]
    schedule = {}

    def hungry_at(cycle):
        if cycle // 37 not in schedule:
            schedule[cycle // 37] = rng.choice(masks)
        return schedule[cycle // 37]

    await bench.run(frees, hungry_at)
    check_order(bench)
    held, bubbles, problems = bubble_model(bench)
    assert not problems, "; ".join(problems[:5])
    assert bubbles >= 5, f"only {bubbles} bubbles"
    passed = [free for free in bench.frees if free.read - 1 in held]
    assert passed, "no free that probes no hungry map was read inside a bubble"
    dut._log.info("%d bubbles, %d held decisions, %d frees read inside them", bubbles, len(held), len(passed))
