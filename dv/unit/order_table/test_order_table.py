"""Order table unit test: random marks and checks against the reference model."""

from __future__ import annotations

import os
import random
from collections import Counter, deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from order_table_model import ST_NOT_ALLOCATED, ST_OK, STATUS_NAMES, OrderTableModel

BATCH_MAX = 16
PAGE_W = 20

# Marks the table must take from a cycle in which o_busy is low, whatever
# o_busy does after it. The bench commits that many slots ahead whenever it
# sees o_busy low.
MARK_RESERVE = 7

# The mark buffer holds two entries beyond the reserve, and the table is busy
# while more than two are filled
MARK_BUFFER_FREE = 2

HOT_WINDOW = 1024
PHASES = ("mixed", "mark_storm", "check_storm", "sparse")


def as_int(value):
    """Integer value of a signal, or None while any bit is unknown."""
    try:
        return int(value)
    except ValueError:
        return None


class Slot:
    """Traffic of one cycle: an optional mark, then an optional check."""

    __slots__ = ("mark", "check", "expect")

    def __init__(self, mark=None, check=None):
        self.mark = mark
        self.check = check
        self.expect = None


class Traffic:
    """Issue-side stimulus. Marks only take free pages, as the split engine
    would, and every slot is run through the model when it is committed."""

    def __init__(self, rng: random.Random, num_pages: int, max_order: int) -> None:
        self.rng = rng
        self.num_pages = num_pages
        self.max_order = max_order
        self.model = OrderTableModel(num_pages, max_order)
        self.used = bytearray(num_pages)
        self.used_pages = 0
        self.live: list[tuple[int, int]] = []
        self.live_index: dict[tuple[int, int], int] = {}
        self.freed: deque[tuple[int, int]] = deque(maxlen=64)
        self.stale: list[tuple[int, int]] = []
        self.pending: deque[Slot] = deque()
        self.phase = "mixed"
        self.phase_left = 0
        self.window = 0
        self.double_order = 0
        self.random_fill = True
        self.large_order = max(1, max_order - 3)
        self.large_base = num_pages - num_pages // 4

    # Page bookkeeping
    def block_free(self, order: int, block: int) -> bool:
        base = block << order
        return self.used.find(1, base, base + (1 << order)) < 0

    def take(self, order: int, block: int) -> None:
        base = block << order
        self.used[base : base + (1 << order)] = b"\x01" * (1 << order)
        self.used_pages += 1 << order
        self.live_index[(order, block)] = len(self.live)
        self.live.append((order, block))

    def release(self, order: int, block: int) -> None:
        base = block << order
        self.used[base : base + (1 << order)] = bytes(1 << order)
        self.used_pages -= 1 << order
        index = self.live_index.pop((order, block))
        last = self.live.pop()
        if index < len(self.live):
            self.live[index] = last
            self.live_index[last] = index

    def clear(self) -> None:
        self.stale = [(order, block << order) for order, block in self.live]
        self.model.clear()
        self.used = bytearray(self.num_pages)
        self.used_pages = 0
        self.live.clear()
        self.live_index.clear()
        self.freed.clear()
        self.pending.clear()

    def apply(self, slot: Slot) -> Slot:
        if slot.mark is not None:
            order, blocks = slot.mark
            self.model.mark(order, blocks)
            for block in blocks:
                self.take(order, block)
        if slot.check is not None:
            order, page = slot.check
            slot.expect = self.model.check(order, page)
            if slot.expect == ST_OK:
                self.release(order, page >> order)
                self.freed.append((order, page))
        return slot

    # Choices
    def pick_order(self) -> int:
        if self.rng.random() < 0.5:
            return self.rng.randrange(min(4, self.max_order))
        return self.rng.randrange(self.max_order)

    def random_block(self, order: int, spread: bool = False) -> int:
        # Small blocks stay out of the top quarter of the pool and only the top
        # order uses its last eighth, so the large orders always find room
        top = self.num_pages - self.num_pages // 8
        if order == self.max_order - 1 and self.rng.random() < 0.8:
            return self.rng.randrange(top >> order, self.num_pages >> order)
        if order >= self.large_order and self.rng.random() < 0.8:
            low = self.large_base >> order
            return self.rng.randrange(low, max(low + 1, top >> order))
        if not spread and self.rng.random() < 0.6:
            low = self.window >> order
            high = max(low + 1, (self.window + HOT_WINDOW) >> order)
            return self.rng.randrange(low, high)
        return self.rng.randrange(self.large_base >> order)

    def new_mark(self, order=None, count=None, style=None, spread=False):
        order = self.pick_order() if order is None else order
        count = self.rng.randint(1, BATCH_MAX) if count is None else count
        if style is None:
            style = "scattered" if self.rng.random() < 0.35 else "contiguous"
        limit = self.num_pages >> order
        blocks: list[int] = []
        if style == "contiguous":
            block = self.random_block(order)
            start = block
            while len(blocks) < count and block < limit and block - start < 4 * count:
                if self.block_free(order, block):
                    blocks.append(block)
                block += 1
        else:
            for _ in range(4 * count):
                if len(blocks) == count:
                    break
                block = self.random_block(order, spread)
                if block not in blocks and self.block_free(order, block):
                    blocks.append(block)
        return (order, blocks) if blocks else None

    def live_at(self, order: int):
        choices = [entry for entry in self.live if entry[0] == order]
        return self.rng.choice(choices) if choices else None

    def new_check(self, kind=None):
        rng = self.rng
        if kind is None:
            kind = rng.choices(
                ("live", "random", "freed", "wrong", "stale"), weights=(55, 20, 10, 10, 5)
            )[0]
        if kind == "live" and self.live:
            order, block = rng.choice(self.live)
            return (order, block << order)
        if kind == "freed" and self.freed:
            return rng.choice(self.freed)
        if kind == "stale" and self.stale:
            return rng.choice(self.stale)
        if kind == "wrong" and self.live:
            order, block = rng.choice(self.live)
            page = block << order
            others = [k for k in range(self.max_order) if k != order and page % (1 << k) == 0]
            if others:
                return (rng.choice(others), page)
        order = self.pick_order()
        return (order, self.random_block(order) << order)

    # Patterns
    def pattern(self) -> None:
        rng = self.rng
        choice = rng.random()
        if choice < 0.08:
            self.free_storm()
        elif choice < 0.25:
            # Back-to-back frees of one block, every order in turn
            order = self.double_order
            self.double_order = (self.double_order + 1) % self.max_order
            entry = self.live_at(order)
            if entry is None:
                mark = self.new_mark(order=order, count=1)
                if mark is None:
                    return
                self.pending.append(self.apply(Slot(mark=mark)))
                entry = (order, mark[1][0])
            page = entry[1] << order
            for _ in range(rng.choice((2, 2, 3))):
                self.pending.append(self.apply(Slot(check=(order, page))))
        elif choice < 0.35:
            # Frees of two blocks of one word back to back, then the first again
            order = rng.randrange(self.max_order)
            mark = self.new_mark(order=order, count=2, style="contiguous")
            if mark is not None and len(mark[1]) == 2:
                first, second = (block << order for block in mark[1])
                self.pending.append(self.apply(Slot(mark=mark)))
                for _ in range(rng.randint(0, 6)):
                    self.pending.append(self.apply(Slot()))
                for page in (first, second, first):
                    self.pending.append(self.apply(Slot(check=(order, page))))
        elif choice < 0.5:
            # Mark and check of one block in the same cycle
            mark = self.new_mark()
            if mark is not None:
                order, blocks = mark
                check = (order, rng.choice(blocks) << order)
                self.pending.append(self.apply(Slot(mark=mark, check=check)))
        elif choice < 0.65:
            # Check of a block marked one cycle earlier
            mark = self.new_mark()
            if mark is not None:
                order, blocks = mark
                self.pending.append(self.apply(Slot(mark=mark)))
                check = (order, rng.choice(blocks) << order)
                follow = self.new_mark() if rng.random() < 0.5 else None
                self.pending.append(self.apply(Slot(mark=follow, check=check)))
        elif choice < 0.8:
            # Scattered batch, then frees of its blocks while it drains
            mark = self.new_mark(order=rng.randrange(min(3, self.max_order)), style="scattered")
            if mark is not None:
                order, blocks = mark
                self.pending.append(self.apply(Slot(mark=mark)))
                for _ in range(rng.randint(1, 4)):
                    block = rng.choice(blocks)
                    page = block << order
                    others = [k for k in range(self.max_order) if page % (1 << k) == 0]
                    check_order = order if rng.random() < 0.7 else rng.choice(others)
                    self.pending.append(self.apply(Slot(check=(check_order, page))))
        else:
            # Free at the wrong order
            self.pending.append(self.apply(Slot(check=self.new_check("wrong"))))

    def free_storm(self) -> None:
        """Passed frees of one order in a different word every cycle, which
        fills that table's write buffer as fast as the port allows."""
        order = self.rng.randrange(self.max_order)
        words: dict[int, int] = {}
        for _ in range(3):
            for entry_order, block in self.live:
                if entry_order == order:
                    words.setdefault(block >> 6, block)
            if len(words) >= 16:
                break
            mark = self.new_mark(order=order, count=BATCH_MAX, style="scattered", spread=True)
            if mark is None:
                break
            self.pending.append(self.apply(Slot(mark=mark)))
            # Idle slots let the new marks reach the RAM, so that every free
            # below writes its word back
            for _ in range(2 * BATCH_MAX + 2):
                self.pending.append(self.apply(Slot()))
        for block in list(words.values())[:24]:
            self.pending.append(self.apply(Slot(check=(order, block << order))))

    def next_slot(self) -> Slot:
        if not self.pending:
            if not self.random_fill:
                return Slot()
            self.fill()
        return self.pending.popleft()

    def fill(self) -> None:
        rng = self.rng
        if self.phase_left == 0:
            self.phase = rng.choice(PHASES)
            self.phase_left = rng.randint(100, 300)
            self.window = rng.randrange(0, self.large_base - HOT_WINDOW + 1, HOT_WINDOW // 4)
        self.phase_left -= 1

        if rng.random() < 0.15:
            self.pattern()
            if self.pending:
                return

        mark_p, check_p = {
            "mixed": (0.4, 0.5),
            "mark_storm": (0.9, 0.3),
            "check_storm": (0.1, 1.0),
            "sparse": (0.1, 0.1),
        }[self.phase]
        if self.used_pages > 0.5 * self.num_pages:
            mark_p *= 0.2
        mark = None
        if rng.random() < mark_p:
            if self.phase == "mark_storm":
                mark = self.new_mark(order=rng.randrange(min(2, self.max_order)), style="scattered")
            else:
                mark = self.new_mark()
        check = None
        if rng.random() < check_p:
            check = self.new_check("live" if self.phase == "check_storm" else None)
        self.pending.append(self.apply(Slot(mark=mark, check=check)))


class Bench:
    """Drives one slot per cycle and checks each status in the cycle after."""

    def __init__(self, dut, traffic: Traffic) -> None:
        self.dut = dut
        self.traffic = traffic
        self.schedule: deque[Slot] = deque()
        self.cycle = 0
        self.inflight: Slot | None = None
        self.last_check = None
        self.last_mark: set[tuple[int, int]] = set()
        self.mark_cycle: dict[tuple[int, int], int] = {}
        self.cover = Counter()
        self.failures: list[str] = []
        self.busy_run = 0
        self.busy_longest = 0
        self.status_before = False

    def drive(self, slot: Slot | None, clear: bool = False) -> None:
        dut = self.dut
        dut.i_clear.value = int(clear)

        # Early read of the check two cycles ahead, as the issue unit sends it
        ahead = self.schedule[1].check if len(self.schedule) > 1 else None
        if ahead is not None and not clear:
            dut.i_ahead_valid.value = 1
            dut.i_ahead_order.value = ahead[0]
            dut.i_ahead_page.value = ahead[1]
            self.cover["ahead"] += 1
        else:
            dut.i_ahead_valid.value = 0
        mark = slot.mark if slot is not None else None
        check = slot.check if slot is not None else None

        if mark is not None:
            order, blocks = mark
            rng = self.traffic.rng
            positions = sorted(rng.sample(range(BATCH_MAX), len(blocks)))
            field = [rng.randrange(1 << PAGE_W) for _ in range(BATCH_MAX)]
            mask = 0
            for position, block in zip(positions, blocks):
                field[position] = block
                mask |= 1 << position
            packed = 0
            for position in range(BATCH_MAX):
                packed |= field[position] << (PAGE_W * position)
            dut.i_mark_valid.value = 1
            dut.i_mark_order.value = order
            dut.i_mark_mask.value = mask
            dut.i_mark_block.value = packed
        else:
            dut.i_mark_valid.value = 0
            dut.i_mark_mask.value = 0

        if check is not None:
            order, page = check
            dut.i_check_valid.value = 1
            dut.i_check_order.value = order
            dut.i_check_page.value = page
        else:
            dut.i_check_valid.value = 0

        self.record(mark, check, slot)

    def record(self, mark, check, slot) -> None:
        marked = set()
        if mark is not None:
            marked = {(mark[0], block) for block in mark[1]}
            for entry in marked:
                self.mark_cycle[entry] = self.cycle
        if check is not None:
            order, page = check
            key = (order, page >> order)
            if key in marked:
                self.cover["same_cycle_mark_check"] += 1
            if key in self.last_mark:
                self.cover["check_after_mark"] += 1
            if self.last_check == (self.cycle - 1, order, page, ST_OK) and slot.expect != ST_OK:
                self.cover[f"double_free_order_{order}"] += 1
            if self.last_check is not None:
                last_cycle, last_order, last_page, last_expect = self.last_check
                if (last_cycle == self.cycle - 1 and last_order == order and last_page != page
                        and last_expect == ST_OK and slot.expect == ST_OK
                        and (last_page >> order) >> 6 == (page >> order) >> 6):
                    self.cover["same_word_frees_back_to_back"] += 1
            if slot.expect == ST_OK and self.cycle - self.mark_cycle.get(key, -100) <= 8:
                self.cover["fresh_mark_freed"] += 1
            self.cover[f"status_{STATUS_NAMES[slot.expect]}"] += 1
            self.last_check = (self.cycle, order, page, slot.expect)
        self.last_mark = marked
        self.inflight = slot if check is not None else None

    async def step(self, generate: bool, clear: bool = False) -> None:
        dut = self.dut
        await RisingEdge(dut.i_clk)
        await ReadOnly()
        self.cycle += 1

        # o_idle shows the cycle before, so it is low in the cycle after the
        # status cycle of a check, whose write back is pending in that cycle
        if self.status_before and as_int(dut.o_idle.value) != 0:
            self.failures.append(f"cycle {self.cycle}: o_idle high in the cycle after the status cycle of a check")
        self.status_before = self.inflight is not None

        if self.inflight is not None:
            got = as_int(dut.o_check_status.value)
            expect = self.inflight.expect
            if got != expect:
                order, page = self.inflight.check
                self.failures.append(
                    f"cycle {self.cycle}: check order {order} page {page}: "
                    f"got {STATUS_NAMES.get(got, got)}, expected {STATUS_NAMES[expect]}"
                )

        # o_busy is a register of the clear and the mark buffer's fill of
        # the same cycle, with no lag
        busy = as_int(dut.o_busy.value)
        clearing = as_int(dut.u_table.clear_busy_r.value)
        fill = as_int(dut.u_table.u_mark_buffer.fill_r.value)
        if busy is None:
            self.failures.append(f"cycle {self.cycle}: o_busy unknown")
        elif clearing is not None and fill is not None and busy != int(clearing or fill > MARK_BUFFER_FREE):
            self.failures.append(
                f"cycle {self.cycle}: o_busy {busy} with the clear at {clearing} and {fill} mark buffer entries"
            )
        if busy:
            self.cover["busy_cycles"] += 1
            if not clearing:
                self.cover["busy_mark_buffer"] += 1
        if generate and as_int(dut.u_table.ram_busy.value):
            self.failures.append(f"cycle {self.cycle}: a table RAM raised o_busy outside a clear")
        self.busy_run = self.busy_run + 1 if busy else 0
        self.busy_longest = max(self.busy_longest, self.busy_run)
        if generate and not busy:
            # A new slot goes two cycles out at the earliest, so that its
            # check has an early read
            while len(self.schedule) < 2:
                self.schedule.append(Slot())
            while len(self.schedule) < MARK_RESERVE:
                self.schedule.append(self.traffic.next_slot())
        slot = self.schedule.popleft() if self.schedule else None

        await FallingEdge(dut.i_clk)
        self.drive(slot, clear)

    async def run(self, cycles: int) -> None:
        for _ in range(cycles):
            await self.step(generate=True)

    async def drain(self) -> None:
        while self.schedule:
            await self.step(generate=False)

    async def wait_until(self, signal: str, value: int, limit: int) -> int:
        for waited in range(limit):
            await self.step(generate=False)
            if as_int(getattr(self.dut, signal).value) == value:
                return waited
        self.failures.append(f"cycle {self.cycle}: {signal} not {value} within {limit} cycles")
        return limit

    def check_failures(self, log_cover: bool = False) -> None:
        """Log the first failures and fail the test if there were any."""
        if log_cover:
            for name in sorted(self.cover):
                self.dut._log.info(f"cover {name}: {self.cover[name]}")
        for failure in self.failures[:20]:
            self.dut._log.error(failure)
        assert not self.failures, f"{len(self.failures)} failures"

    async def clear(self) -> None:
        await self.drain()
        # The clear follows the last slot directly, so the last check's write
        # back falls into the clear cycle
        await self.step(generate=False, clear=True)
        self.traffic.clear()
        await self.wait_until("o_busy", 0, 4 * self.traffic.num_pages)

    async def sweep(self) -> None:
        """Free every live block, then expect every freed page to be gone."""
        traffic = self.traffic
        traffic.random_fill = False
        freed = []
        for order, block in list(traffic.live):
            traffic.pending.append(traffic.apply(Slot(check=(order, block << order))))
            freed.append((order, block << order))
        for check in freed[:64]:
            traffic.pending.append(traffic.apply(Slot(check=check)))
        while traffic.pending:
            await self.step(generate=True)
        await self.drain()


async def start_bench(dut, seed: int, random_fill: bool = False) -> Bench:
    """Reset the table and clear it, because its RAMs hold no reset value."""
    num_pages = int(os.environ["TB_NUM_PAGES"])
    max_order = int(os.environ["TB_MAX_ORDER"])
    traffic = Traffic(random.Random(seed), num_pages, max_order)
    traffic.random_fill = random_fill
    bench = Bench(dut, traffic)
    cocotb.start_soon(Clock(dut.i_clk, 2, unit="ns").start())
    dut.i_rst_n.value = 0
    bench.drive(None)
    for _ in range(5):
        await RisingEdge(dut.i_clk)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await bench.step(generate=False, clear=True)
    await bench.wait_until("o_busy", 0, 4 * num_pages)
    return bench


async def run_slots(bench: Bench, slots: list[Slot]) -> list[Slot]:
    """Run the slots on consecutive cycles and wait until the table is idle."""
    traffic = bench.traffic
    applied = [traffic.apply(slot) for slot in slots]
    traffic.pending.extend(applied)
    while traffic.pending:
        await bench.step(generate=True)
    await bench.drain()
    await bench.wait_until("o_idle", 1, 400)
    return applied


@cocotb.test()
async def order_table_random(dut):
    num_pages = int(os.environ["TB_NUM_PAGES"])
    max_order = int(os.environ["TB_MAX_ORDER"])
    cycles = int(os.environ.get("TB_CYCLES", "16000"))
    seed = int(os.environ.get("TB_SEED", "1"))
    dut._log.info(f"NUM_PAGES {num_pages} MAX_ORDER {max_order} seed {seed} cycles {cycles}")

    bench = await start_bench(dut, seed, random_fill=True)
    traffic = bench.traffic

    await bench.run(cycles // 2)
    await bench.clear()
    await bench.run(cycles - cycles // 2)
    await bench.drain()
    idle_wait = await bench.wait_until("o_idle", 1, 400)
    dut._log.info(f"idle {idle_wait} cycles after the last slot")
    await bench.sweep()
    await bench.wait_until("o_idle", 1, 400)

    bench.check_failures(log_cover=True)
    assert not traffic.live, "sweep left live blocks in the model"

    wanted = ["same_cycle_mark_check", "check_after_mark", "same_word_frees_back_to_back", "fresh_mark_freed", "status_OK",
              "status_WRONG_ORDER", "status_NOT_ALLOCATED", "busy_mark_buffer"]
    wanted += [f"double_free_order_{order}" for order in range(max_order)]
    missing = [name for name in wanted if bench.cover[name] == 0]
    assert not missing, f"cover points never hit: {missing}"


@cocotb.test()
async def order_table_free_burst(dut):
    """Back-to-back passed frees of one order, each in its own even word, while
    the marks are already in the RAM. Every free writes its word back in the
    cycle of the next free's read, which a table RAM must take without raising
    o_busy."""
    num_pages = int(os.environ["TB_NUM_PAGES"])
    order = 1
    bench = await start_bench(dut, 2)

    # One block in every even word
    words = (num_pages >> order) // 64
    blocks = [64 * word for word in range(0, words, 2)][:BATCH_MAX]
    for _ in range(2):
        await run_slots(bench, [Slot(mark=(order, blocks))])
        await run_slots(bench, [Slot(check=(order, block << order)) for block in blocks])

    bench.check_failures(log_cover=True)
    assert bench.cover["status_OK"] == 2 * len(blocks)


@cocotb.test()
async def order_table_live_block_other_order(dut):
    """A live order-2 block starts at page 64. A check of (64, order 0) and one
    cycle later a check of (64, order 2) must answer WRONG_ORDER, then OK. The
    mirror case is a failed check followed one cycle later by the mark of a
    younger allocation, which must not change the failed check's answer. Each
    case runs with the order-2 mark already in the RAM, still in the mark
    buffer, and in the cycle of the first check."""
    bench = await start_bench(dut, 3)
    page = 64
    ST_WRONG = 6
    ST_NOT = 5
    results = []

    # Mark in the RAM
    await run_slots(bench, [Slot(mark=(2, [page >> 2]))])
    first, second = (await run_slots(bench, [Slot(check=(0, page)), Slot(check=(2, page))]))
    results.append(("mark written", first.expect, second.expect))

    # Mark in the mark buffer, one cycle older than the first check
    slots = await run_slots(bench, [Slot(mark=(2, [page >> 2])), Slot(check=(0, page)),
                                    Slot(check=(2, page))])
    results.append(("mark buffered", slots[1].expect, slots[2].expect))

    # Mark in the cycle of the first check
    slots = await run_slots(bench, [Slot(mark=(2, [page >> 2]), check=(0, page)),
                                    Slot(check=(2, page))])
    results.append(("mark same cycle", slots[0].expect, slots[1].expect))

    # Mirror: the younger mark arrives one cycle after the failed check
    slots = await run_slots(bench, [Slot(check=(0, page)), Slot(mark=(2, [page >> 2])),
                                    Slot(check=(2, page))])
    results.append(("younger mark after check", slots[0].expect, slots[2].expect))

    # Mirror with the younger mark at order 0, which the check asks about
    slots = await run_slots(bench, [Slot(check=(0, page)), Slot(mark=(0, [page])),
                                    Slot(check=(0, page))])
    results.append(("younger own-order mark after check", slots[0].expect, slots[2].expect))

    bench.check_failures()
    expected = {
        "mark written": (ST_WRONG, ST_OK),
        "mark buffered": (ST_WRONG, ST_OK),
        "mark same cycle": (ST_WRONG, ST_OK),
        "younger mark after check": (ST_NOT, ST_OK),
        "younger own-order mark after check": (ST_NOT, ST_OK),
    }
    for name, first_status, second_status in results:
        dut._log.info(f"{name}: {STATUS_NAMES[first_status]}, then {STATUS_NAMES[second_status]}")
        assert (first_status, second_status) == expected[name], f"{name}: the model disagrees with the review case"

@cocotb.test()
async def order_table_one_word_marks(dut):
    """One-word marks on every cycle and no checks: every entry drains in the
    cycle after it arrives, so o_busy must stay low. Every block is then
    freed and must answer OK."""
    bench = await start_bench(dut, 4)
    num_pages = bench.traffic.num_pages
    marks = []
    for index in range(min(256, num_pages // 64)):
        word = index * 64
        count = 1 + index % 3
        marks.append(Slot(mark=(0, [word + 5 * k for k in range(count)])))
    busy_before = bench.cover["busy_cycles"]
    await run_slots(bench, marks)
    busy_with_marks = bench.cover["busy_cycles"] - busy_before

    checks = [Slot(check=(0, block)) for slot in marks for block in slot.mark[1]]
    applied = await run_slots(bench, checks)

    bench.check_failures()
    assert all(slot.expect == ST_OK for slot in applied)
    assert busy_with_marks == 0, f"o_busy high for {busy_with_marks} cycles under one-word marks"


class Monitor:
    """Samples the check input and the drain port in every cycle, after the
    inputs of the cycle have settled."""

    def __init__(self, dut) -> None:
        self.dut = dut
        self.samples: list[dict] = []

    async def run(self) -> None:
        dut = self.dut
        table = dut.u_table
        buffer = table.u_mark_buffer
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            self.samples.append({
                "check": (as_int(dut.i_check_order.value), as_int(dut.i_check_page.value))
                if as_int(dut.i_check_valid.value) else None,
                "drain": (as_int(table.drain_order.value), as_int(table.drain_word.value))
                if as_int(table.drain_grant.value) else None,
                # The head is a one-hot ring
                "head": as_int(buffer.head_r.value).bit_length() - 1,
                "clear": as_int(buffer.entry_clear.value),
                "stage": as_int(table.stage_match.value),
            })


def taken_entries(clear_bits: int) -> list[int]:
    return [e for e in range(64) if (clear_bits >> (BATCH_MAX * e)) & ((1 << BATCH_MAX) - 1)]


@cocotb.test()
async def order_table_take_out_races(dut):
    """Frees of a block X whose mark waits in the mark buffer, swept over the
    cycle of the first free so that it meets every drain timing: a second
    free of X in the next cycle while X's entry is behind the head, a drain
    of X's word in the cycle after the take-out, and a free of X in the cycle
    after its word was drained. The second free must answer NOT_ALLOCATED,
    X must stay free afterwards, and every other block must stay allocated."""
    bench = await start_bench(dut, 5)
    monitor = Monitor(dut)
    cocotb.start_soon(monitor.run())
    order = 0
    page = 64 * 20 + 3
    ahead = [64 * word + 1 for word in range(16)]
    entry = [64 * 22 + 5, 64 * 21 + 7, page, page + 1, page + 2, 64 * 23 + 9]

    for gap in range(40):
        for second in (True, False):
            slots = [Slot(mark=(order, ahead)), Slot(mark=(order, entry))]
            slots += [Slot() for _ in range(gap)]
            slots.append(Slot(check=(order, page)))
            slots.append(Slot(check=(order, page)) if second else Slot())
            applied = await run_slots(bench, slots)
            assert applied[-2].expect == ST_OK, "the model disagrees with the case"
            if second:
                assert applied[-1].expect == ST_NOT_ALLOCATED, "the model disagrees with the case"

            # X stays free and every other block is still allocated
            late = [Slot(check=(order, page))]
            late += [Slot(check=(order, block)) for block in ahead + entry if block != page]
            await run_slots(bench, late)

    bench.check_failures()

    # Each race timing must have occurred
    word = (page >> order) >> 6
    cover = Counter()
    samples = monitor.samples
    for i in range(len(samples) - 1):
        now, after = samples[i], samples[i + 1]
        if now["check"] == (order, page) and now["clear"]:
            if after["check"] == (order, page) and any(e != now["head"] for e in taken_entries(now["clear"])):
                cover["second_free_entry_behind_head"] += 1
            if after["drain"] == (order, word):
                cover["drain_after_take_out"] += 1
        if now["drain"] == (order, word) and after["check"] == (order, page):
            cover["free_after_drain_read"] += 1
        # Found in the drain stage of the cycle after the proposal
        if now["check"] == (order, page) and now["stage"]:
            cover["free_in_drain_stage"] += 1
        if i >= 3 and samples[i - 3]["drain"] == (order, word) and now["check"] == (order, page):
            cover["free_three_after_proposal"] += 1
    dut._log.info(f"cover {dict(cover)}")
    missing = [name for name in ("second_free_entry_behind_head", "drain_after_take_out",
                                 "free_after_drain_read", "free_in_drain_stage",
                                 "free_three_after_proposal")
               if cover[name] == 0]
    assert not missing, f"race timings never met: {missing}"


@cocotb.test()
async def order_table_clear_with_marks(dut):
    """A clear while the mark buffer still holds marks of many words must
    empty it. Before the clear o_idle must be low, after it the table must be
    idle, every block of those marks must answer NOT_ALLOCATED, and marking
    them again must give OK. The same is run with the clear in the cycle
    right after a mark."""
    bench = await start_bench(dut, 6)
    traffic = bench.traffic
    buffer = dut.u_table.u_mark_buffer
    marks = [(0, [64 * (16 * j + w) + j for w in range(16)]) for j in range(3)]

    for immediate in (False, True):
        for mark in marks:
            traffic.pending.append(traffic.apply(Slot(mark=mark)))
        while traffic.pending or any(slot is not None and slot.mark for slot in bench.schedule):
            await bench.step(generate=True)
        if not immediate:
            await bench.drain()
        await ReadOnly()
        busy_entries = as_int(buffer.fill_r.value)
        idle_before = as_int(dut.o_idle.value)
        await bench.step(generate=False, clear=True)
        bench.schedule.clear()
        traffic.clear()

        # One cycle after the clear, too soon for a 16-word entry to drain
        await bench.step(generate=False)
        await ReadOnly()
        fill_after = as_int(buffer.fill_r.value)
        await bench.wait_until("o_busy", 0, 4 * traffic.num_pages)
        await bench.wait_until("o_idle", 1, 400)
        dut._log.info(f"clear with {busy_entries} entries, o_idle {idle_before} before, "
                      f"{fill_after} entries after")
        assert busy_entries and busy_entries > 0, "the mark buffer was empty before the clear"
        assert idle_before == 0, "o_idle high with marks in the mark buffer"
        assert fill_after == 0, "the clear left entries in the mark buffer"

        checks = [Slot(check=(order, block << order)) for order, blocks in marks for block in blocks]
        stale = await run_slots(bench, checks)
        again = await run_slots(bench, [Slot(mark=mark) for mark in marks])
        fresh = await run_slots(bench, [Slot(check=slot.check) for slot in checks])
        assert all(slot.expect == ST_NOT_ALLOCATED for slot in stale)
        assert len(again) == len(marks)
        assert all(slot.expect == ST_OK for slot in fresh)

    bench.check_failures()


@cocotb.test()
async def order_table_batches_after_busy_low(dut):
    """Batches of 16 blocks in 16 table words at orders 0 to 3, two cycles
    apart, then a batch in every cycle the reserve allows and a free of a live
    block in every other cycle. The bench sends MARK_RESERVE marks from every
    cycle in which it sees o_busy low, as a front end that holds requests only
    at its port may, so the mark buffer must never overflow."""
    bench = await start_bench(dut, 7)
    traffic = bench.traffic
    num_pages = traffic.num_pages
    max_order = traffic.max_order
    orders = list(range(min(4, max_order)))
    rng = traffic.rng

    def spread_mark(order):
        words = (num_pages >> order) // 64
        picked = rng.sample(range(words), min(BATCH_MAX, words))
        blocks = []
        for word in picked:
            for _ in range(8):
                block = 64 * word + rng.randrange(64)
                if traffic.block_free(order, block) and block not in blocks:
                    blocks.append(block)
                    break
        return (order, blocks) if blocks else None

    for index, order in enumerate(orders):
        traffic.pending.append(traffic.apply(Slot(mark=spread_mark(order))))
        if index + 1 < len(orders):
            traffic.pending.append(traffic.apply(Slot()))

    # Bursts of a batch in every cycle, then frees of live blocks
    state = {"left": 1500, "marks": len(orders)}

    def fill():
        if state["left"] == 0:
            traffic.pending.append(traffic.apply(Slot()))
            return
        state["left"] -= 1
        mark = None
        check = None
        if state["left"] % 120 < 40:
            if traffic.used_pages < num_pages // 2:
                mark = spread_mark(rng.choice(orders))
        elif traffic.live:
            live_order, block = rng.choice(traffic.live)
            check = (live_order, block << live_order)
        state["marks"] += mark is not None
        traffic.pending.append(traffic.apply(Slot(mark=mark, check=check)))

    traffic.fill = fill
    traffic.random_fill = True
    while state["left"] > 0 or traffic.pending:
        await bench.step(generate=True)
    traffic.random_fill = False
    await bench.drain()
    await bench.wait_until("o_idle", 1, 4000)
    await bench.sweep()
    await bench.wait_until("o_idle", 1, 4000)

    dut._log.info(f"{state['marks']} marks, o_busy high {bench.cover['busy_cycles']} cycles, "
                  f"longest stretch {bench.busy_longest}")
    bench.check_failures()
    assert bench.cover["busy_mark_buffer"] > 0, "the batches never raised o_busy"
    assert not traffic.live, "sweep left live blocks in the model"


# Builds
ROOT = Path(__file__).resolve().parents[3]
BUILDS = {
    "p4096_o4": {"NUM_PAGES": 4096, "MAX_ORDER": 4},
    "p16384_o10": {"NUM_PAGES": 16384, "MAX_ORDER": 10},
}
SOURCES = [
    "rtl/tkv_pkg.sv",
    "rtl/models/fakeregfile_64x64.sv",
    "rtl/models/fakeregfile_128x64.sv",
    "rtl/tkv_ram.sv",
    "rtl/tkv_bank_ram.sv",
    "rtl/tkv_mark_buffer.sv",
    "rtl/tkv_order_table.sv",
    "dv/unit/order_table/tb_order_table.sv",
]


@pytest.mark.parametrize("build", sorted(BUILDS))
def test_order_table(build):
    from cocotb_tools import runner as cocotb_runner

    # The machine is shared, so the C++ build runs on two jobs
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    params = BUILDS[build]
    build_dir = Path(os.environ.get("TKV_UNIT_BUILD", ROOT / "build" / "order_table")) / build
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[ROOT / source for source in SOURCES],
        hdl_toplevel="tb_order_table",
        parameters=params,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    sim.test(
        test_module="test_order_table",
        hdl_toplevel="tb_order_table",
        build_dir=build_dir,
        test_dir=build_dir,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+7"],
        extra_env={
            "TB_NUM_PAGES": str(params["NUM_PAGES"]),
            "TB_MAX_ORDER": str(params["MAX_ORDER"]),
        },
    )
