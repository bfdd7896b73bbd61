"""Directed unit tests of the translation unit's lookup pipeline at the default build.

The bench plays the pick register, the directory and the miss unit. Expected
answers follow the stage timing of the microarchitecture (a lookup in the pick
register in cycle k is in compare in k+1 and leaves resolve in k+2) and the
TLB rules of the interface specification, never the RTL.
"""

from collections import defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

# Default build
SEQ_W = 8
BLOCK_W = 16
TLB_SETS = 64
SET_W = 6
TLB_WAYS = 4
NUM_MSHR = 8
ADDR_W = 40
GEN_W = 4

# Field widths of the package structures, sized for the largest build
SEQ_MAX = 10
BLOCK_MAX = 20
PAIR_MAX = 19
GEN_MAX = 4
KEY_W = SEQ_MAX + PAIR_MAX + GEN_MAX

PICK = [("valid", 1), ("item", 3), ("port", 3), ("entry", 4), ("seq", SEQ_MAX), ("block", BLOCK_MAX), ("set", 8)]
DIR = [("base", 42), ("capacity", 21), ("enable", 1), ("gen", GEN_MAX)]
ITEM = [("valid", 1), ("item", 3), ("seq", SEQ_MAX), ("block", BLOCK_MAX)]
KEY = [("seq", SEQ_MAX), ("pair", PAIR_MAX), ("gen", GEN_MAX)]
TAKER = [("valid", 1), ("key", KEY_W), ("mshr", 4)]
BCAST = [("valid", 1), ("mshr", 4), ("error", 1), ("data", 64)]
FILL = [("valid", 1), ("key", KEY_W), ("hint_valid", 1), ("hint", 2), ("data", 64)]
RESOLVE = [
    ("valid", 1),
    ("port", 3),
    ("entry", 4),
    ("kind", 2),
    ("status", 3),
    ("page", 20),
    ("mshr", 4),
    ("alloc", 1),
    ("key", KEY_W),
    ("addr", 45),
    ("hint_valid", 1),
    ("hint", 2),
]

ITEM_LOOKUP, ITEM_PAIR, ITEM_SEQ, ITEM_ALL, ITEM_WRITE = 0, 1, 2, 3, 4
OK, NOT_MAPPED, RANGE, SEQ_OFF, BUS_ERROR = 0, 1, 2, 3, 4
DONE, WAIT, UNISSUED = 0, 1, 2


def pack(fields, **values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def key_word(seq, pair, gen):
    return pack(KEY, seq=seq, pair=pair, gen=gen)


def set_index(seq, pair):
    """Set of a pair: the low pair bits XOR the sequence bit-reversed and folded."""
    fold = 0
    for k in range(SEQ_W):
        if (seq >> k) & 1:
            fold ^= 1 << (SET_W - 1 - (k % SET_W))
    return (pair & (TLB_SETS - 1)) ^ fold


def entry(mapped, page):
    return (int(mapped) << 31) | page


def pair_data(even, odd):
    """Beat data from (mapped, page) of the even and the odd entry."""
    return (entry(*odd) << 32) | entry(*even)


def pair_address(base, pair):
    """Pair address without its three zero bits."""
    return ((base + 8 * pair) % (1 << ADDR_W)) >> 3


class Plru:
    """Pseudo-LRU state of one set as the interface specification gives it."""

    def __init__(self):
        self.root = 0
        self.low = 0
        self.high = 0

    def use(self, way):
        self.root = 0 if way >= 2 else 1
        if way >= 2:
            self.high = 3 - way
        else:
            self.low = 1 - way

    def victim(self):
        return 2 + self.high if self.root else self.low


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.dir = defaultdict(lambda: {"enable": 1, "base": 0, "capacity": 1 << BLOCK_W, "gen": 0})
        self.busy = [False] * NUM_MSHR
        self.stale = [False] * NUM_MSHR
        self.key = [(0, 0, 0)] * NUM_MSHR
        self.plan = defaultdict(dict)
        self.picked = {}
        self.res = {}
        self.cycle = 0
        self.errors = []

    async def reset(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        self.drive_idle()
        self.dut.i_rst_n.value = 0
        await ClockCycles(self.dut.i_clk, 3)
        await FallingEdge(self.dut.i_clk)
        self.dut.i_rst_n.value = 1

    def drive_idle(self):
        dut = self.dut
        for name in ("i_pick", "i_dir", "i_item", "i_wrap", "i_mshr_busy", "i_mshr_stale", "i_mshr_key"):
            getattr(dut, name).value = 0
        for name in ("i_mshr_free", "i_unissued", "i_taker", "i_bcast", "i_fill"):
            getattr(dut, name).value = 0

    # Schedule
    def lookup(self, cycle, seq, block, port=0, entry_index=0):
        self.plan[cycle]["pick"] = dict(item=ITEM_LOOKUP, seq=seq, block=block, port=port, entry=entry_index)

    def inval(self, cycle, item, seq=0, block=0, wrap=0):
        """Item on the bus in this cycle, so it is in the pick register in the next."""
        self.plan[cycle]["item"] = dict(item=item, seq=seq, block=block)
        self.plan[cycle]["wrap"] = wrap
        self.plan[cycle + 1]["pick"] = dict(item=item, seq=seq, block=block, port=0, entry=0)

    def fill(self, cycle, seq, pair, gen, data, hint=None):
        self.plan[cycle]["fill"] = dict(seq=seq, pair=pair, gen=gen, data=data, hint=hint)

    def beat(self, cycle, mshr, data=0, error=0):
        self.plan[cycle]["bcast"] = dict(mshr=mshr, data=data, error=error)

    def taker(self, cycle, key, mshr):
        self.plan[cycle]["taker"] = dict(key=key, mshr=mshr)

    def unissued(self, cycle):
        self.plan[cycle]["unissued"] = 1

    def occupy(self, mshr, key, stale=False):
        self.busy[mshr] = True
        self.stale[mshr] = stale
        self.key[mshr] = key

    # Cycle loop
    async def run(self, cycles):
        for _ in range(cycles):
            self.drive()
            await Timer(1, unit="ns")
            self.sample()
            await RisingEdge(self.dut.i_clk)
            await FallingEdge(self.dut.i_clk)
            self.cycle += 1

    def drive(self):
        dut = self.dut
        plan = self.plan[self.cycle]
        pick = plan.get("pick")
        if pick:
            pair = pick["block"] >> 1
            dut.i_pick.value = pack(PICK, valid=1, set=set_index(pick["seq"], pair), **pick)
            self.picked[self.cycle] = pick
        else:
            dut.i_pick.value = 0

        # Directory read of the item in compare
        ahead = self.picked.get(self.cycle - 1)
        if ahead:
            record = self.dir[ahead["seq"]]
            dut.i_dir.value = pack(
                DIR,
                base=record["base"] >> 6,
                capacity=min(record["capacity"], (1 << 21) - 1),
                enable=record["enable"],
                gen=record["gen"],
            )
        else:
            dut.i_dir.value = 0

        item = plan.get("item")
        dut.i_item.value = pack(ITEM, valid=1, **item) if item else 0
        dut.i_wrap.value = plan.get("wrap", 0)

        beat = plan.get("bcast")
        free = [not busy for busy in self.busy]
        if beat:
            free[beat["mshr"]] = True
        dut.i_mshr_busy.value = sum(1 << m for m in range(NUM_MSHR) if self.busy[m])
        dut.i_mshr_stale.value = sum(1 << m for m in range(NUM_MSHR) if self.stale[m])
        dut.i_mshr_key.value = sum(key_word(*self.key[m]) << (KEY_W * m) for m in range(NUM_MSHR))
        dut.i_mshr_free.value = sum(1 << m for m in range(NUM_MSHR) if free[m])
        dut.i_unissued.value = plan.get("unissued", 0)

        taker = plan.get("taker")
        dut.i_taker.value = pack(TAKER, valid=1, key=key_word(*taker["key"]), mshr=taker["mshr"]) if taker else 0
        dut.i_bcast.value = pack(BCAST, valid=1, **beat) if beat else 0

        fill = plan.get("fill")
        if fill:
            hint = fill["hint"]
            dut.i_fill.value = pack(
                FILL,
                valid=1,
                key=key_word(fill["seq"], fill["pair"], fill["gen"]),
                hint_valid=int(hint is not None),
                hint=hint or 0,
                data=fill["data"],
            )
        else:
            dut.i_fill.value = 0

    def sample(self):
        dut = self.dut
        plan = self.plan[self.cycle]
        resolve = unpack(RESOLVE, int(dut.o_resolve.value))
        events = (int(dut.o_hit.value), int(dut.o_miss.value), int(dut.o_merge.value))
        if resolve["valid"]:
            key = unpack(KEY, resolve["key"])
            resolve["key"] = (key["seq"], key["pair"], key["gen"])
            resolve["hit"], resolve["miss"], resolve["merge"] = events
            self.res[self.cycle] = resolve
        elif events != (0, 0, 0):
            self.errors.append(f"cycle {self.cycle}: counter events {events} without a lookup")

        # Miss unit state after the edge
        item = plan.get("item")
        if item and item["item"] == ITEM_ALL:
            self.stale = [True] * NUM_MSHR
        if item and item["item"] == ITEM_PAIR:
            for m in range(NUM_MSHR):
                if self.key[m][:2] == (item["seq"], item["block"] >> 1):
                    self.stale[m] = True
        beat = plan.get("bcast")
        if beat:
            self.busy[beat["mshr"]] = False
        taker = plan.get("taker")
        if taker:
            self.occupy(taker["mshr"], taker["key"])
        if resolve["valid"] and resolve["alloc"]:
            self.occupy(resolve["mshr"], resolve["key"])

    def expect(self, cycle, **fields):
        got = self.res.get(cycle)
        if got is None:
            self.errors.append(f"cycle {cycle}: no lookup left resolve, expected {fields}")
            return
        for name, value in fields.items():
            if got[name] != value:
                self.errors.append(f"cycle {cycle}: {name} is {got[name]}, expected {value} ({got})")

    def expect_none(self, *cycles):
        for cycle in cycles:
            if cycle in self.res:
                self.errors.append(f"cycle {cycle}: unexpected lookup {self.res[cycle]} left resolve")

    def check(self):
        assert not self.errors, "\n".join(self.errors)


def hit(page):
    return dict(kind=DONE, status=OK, page=page, hit=1, miss=0, merge=0)


async def start(dut):
    bench = Bench(dut)
    await bench.reset()
    return bench


@cocotb.test()
async def test_set_index_example(dut):
    """The set function of the bench gives the example of the specification."""
    await start(dut)
    assert set_index(3, 5) == 53


@cocotb.test()
async def test_hit_latency_and_miss_allocation(dut):
    """Hits leave resolve two cycles after the pick register, one per cycle, and a miss allocates."""
    bench = await start(dut)
    bench.dir[3] = {"enable": 1, "base": 0x1000, "capacity": 1000, "gen": 0}
    bench.fill(0, 3, 5, 0, pair_data((1, 0x111), (1, 0x222)))
    bench.lookup(2, 3, 11, port=1, entry_index=2)
    bench.lookup(3, 3, 10, port=5, entry_index=7)
    bench.lookup(4, 3, 12)
    bench.lookup(5, 3, 11, port=2, entry_index=3)
    await bench.run(10)
    bench.expect_none(2, 3)
    bench.expect(4, port=1, entry=2, **hit(0x222))
    bench.expect(5, port=5, entry=7, **hit(0x111))
    bench.expect(6, kind=WAIT, alloc=1, mshr=0, key=(3, 6, 0), addr=pair_address(0x1000, 6), hint_valid=0)
    bench.expect(6, hit=0, miss=1, merge=0)
    bench.expect(7, port=2, entry=3, **hit(0x222))
    bench.expect_none(8, 9)
    bench.check()


@cocotb.test()
async def test_seq_off_and_range(dut):
    """SEQ_OFF comes before RANGE, and a capacity above 2^BLOCK_W acts as 2^BLOCK_W."""
    bench = await start(dut)
    bench.dir[1] = {"enable": 0, "base": 0, "capacity": 4, "gen": 0}
    bench.dir[2] = {"enable": 1, "base": 0xFFFFFFFFC0, "capacity": 1000, "gen": 0}
    bench.dir[4] = {"enable": 1, "base": 0, "capacity": (1 << BLOCK_W) + 5, "gen": 0}
    bench.lookup(0, 1, 2)
    bench.lookup(1, 1, 9)
    bench.lookup(2, 2, 1000)
    bench.lookup(3, 2, 999)
    bench.lookup(4, 4, (1 << BLOCK_W) - 1)
    await bench.run(8)
    bench.expect(2, kind=DONE, status=SEQ_OFF, page=0, hit=0, miss=0, merge=0)
    bench.expect(3, kind=DONE, status=SEQ_OFF, page=0, hit=0, miss=0, merge=0)
    bench.expect(4, kind=DONE, status=RANGE, page=0, hit=0, miss=0, merge=0)
    # The pair address wraps modulo 2^ADDR_W
    bench.expect(5, kind=WAIT, alloc=1, mshr=0, addr=pair_address(0xFFFFFFFFC0, 499), miss=1)
    bench.expect(6, kind=WAIT, alloc=1, mshr=1, key=(4, (1 << (BLOCK_W - 1)) - 1, 0), miss=1)
    bench.check()


@cocotb.test()
async def test_x2_two_misses_to_one_pair(dut):
    """The second miss of a pair on the next pick attaches to the MSHR that the first allocates."""
    bench = await start(dut)
    bench.lookup(0, 5, 20)
    bench.lookup(1, 5, 21)
    bench.lookup(2, 5, 20)
    await bench.run(6)
    bench.expect(2, kind=WAIT, alloc=1, mshr=0, key=(5, 10, 0), miss=1, merge=0)
    bench.expect(3, kind=WAIT, alloc=0, mshr=0, miss=1, merge=1)
    bench.expect(4, kind=WAIT, alloc=0, mshr=0, miss=1, merge=1)
    bench.check()


@cocotb.test()
async def test_x5_pair_while_every_mshr_busy(dut):
    """Misses meet an unissued miss of their pair as it takes a freed MSHR, in resolve and in compare."""
    bench = await start(dut)
    for m in range(NUM_MSHR):
        bench.occupy(m, (9, m, 0))
    bench.lookup(0, 5, 40)
    bench.lookup(1, 5, 41)
    bench.lookup(2, 5, 40)
    bench.lookup(3, 7, 0)
    bench.lookup(5, 7, 2)
    # The first miss is now unissued and takes MSHR 3 as its beat frees it.
    # Later another unissued miss takes MSHR 5, and MSHR 6 frees while the
    # unissued queue is not empty.
    for cycle in (3, 4, 6, 7):
        bench.unissued(cycle)
    bench.beat(3, 3)
    bench.taker(3, (5, 20, 0), 3)
    bench.beat(5, 5)
    bench.taker(5, (5, 60, 0), 5)
    bench.beat(7, 6)
    await bench.run(10)
    bench.expect(2, kind=UNISSUED, alloc=0, key=(5, 20, 0), miss=1, merge=0)
    bench.expect(3, kind=WAIT, alloc=0, mshr=3, miss=1, merge=1)
    bench.expect(4, kind=WAIT, alloc=0, mshr=3, miss=1, merge=1)
    # A free MSHR is left to the taker of the cycle and to older unissued misses
    bench.expect(5, kind=UNISSUED, alloc=0, key=(7, 0, 0), miss=1, merge=0)
    bench.expect(7, kind=UNISSUED, alloc=0, key=(7, 1, 0), miss=1, merge=0)
    bench.check()


@cocotb.test()
async def test_beat_in_each_stage(dut):
    """A lookup of a pair being read finds the fill, the beat in compare or resolve, or the MSHR."""
    data = pair_data((1, 0x0AB), (0, 0))
    # Cycle of the beat against the pick register cycle k of the second lookup
    cases = [
        (0, hit(0x0AB)),
        (1, dict(kind=DONE, status=OK, page=0x0AB, hit=0, miss=1, merge=1)),
        (2, dict(kind=DONE, status=OK, page=0x0AB, hit=0, miss=1, merge=1)),
        (3, dict(kind=WAIT, alloc=0, mshr=0, hit=0, miss=1, merge=1)),
    ]
    bench = await start(dut)
    for index, (offset, expected) in enumerate(cases):
        seq = 10 + index
        base = 20 * index
        bench.lookup(base, seq, 4)
        k = base + 5
        bench.lookup(k, seq, 4, port=3)
        bench.beat(k + offset, 0, data)
        bench.fill(k + offset, seq, 2, 0, data)
    await bench.run(20 * len(cases))
    for index, (offset, expected) in enumerate(cases):
        base = 20 * index
        bench.expect(base + 2, kind=WAIT, alloc=1, mshr=0)
        bench.expect(base + 7, port=3, **expected)
    bench.check()


@cocotb.test()
async def test_beat_answers_unmapped_and_error(dut):
    """A beat in resolve answers NOT_MAPPED for an unmapped half and BUS_ERROR for an error."""
    bench = await start(dut)
    bench.lookup(0, 6, 1)
    bench.lookup(1, 7, 0)
    bench.lookup(5, 6, 1)
    bench.lookup(6, 7, 1)
    bench.beat(7, 0, pair_data((1, 5), (0, 9)))
    bench.beat(8, 1, pair_data((1, 5), (1, 9)), error=1)
    await bench.run(12)
    bench.expect(7, kind=DONE, status=NOT_MAPPED, page=0, miss=1, merge=1)
    bench.expect(8, kind=DONE, status=BUS_ERROR, page=0, miss=1, merge=1)
    bench.check()


@cocotb.test()
async def test_freed_mshr_taken_in_its_beat_cycle(dut):
    """A lookup in compare at its MSHR's beat takes the beat, while resolve allocates that MSHR again."""
    bench = await start(dut)
    bench.lookup(0, 6, 0)
    await bench.run(4)
    for m in range(1, NUM_MSHR):
        bench.occupy(m, (9, m, 0))
    bench.lookup(9, 7, 0)
    bench.lookup(10, 6, 1)
    bench.beat(11, 0, pair_data((1, 0x10), (1, 0x11)))
    await bench.run(12)
    bench.expect(2, kind=WAIT, alloc=1, mshr=0, key=(6, 0, 0))
    bench.expect(11, kind=WAIT, alloc=1, mshr=0, key=(7, 0, 0))
    bench.expect(12, kind=DONE, status=OK, page=0x11, hit=0, miss=1, merge=1)
    bench.check()


@cocotb.test()
async def test_pair_guard(dut):
    """The lookup behind a PAIR misses while the PAIR is in resolve, and other pairs of the set still hit."""
    bench = await start(dut)
    data = pair_data((1, 0x300), (1, 0x301))
    other = 3 + TLB_SETS
    bench.fill(0, 8, 3, 0, data)
    bench.fill(1, 8, other, 0, pair_data((1, 0x400), (1, 0x401)))
    k = 6
    bench.lookup(k - 2, 8, 6, entry_index=1)
    bench.lookup(k - 1, 8, 6)
    bench.inval(k - 1, ITEM_PAIR, seq=8, block=7)
    bench.lookup(k + 1, 8, 6)
    bench.lookup(k + 2, 8, 7)
    bench.lookup(k + 3, 8, 2 * other)
    await bench.run(k + 8)
    bench.expect(k, entry=1, **hit(0x300))
    bench.expect(k + 1, **hit(0x300))
    bench.expect_none(k + 2)
    bench.expect(k + 3, kind=WAIT, alloc=1, mshr=0, hit=0, miss=1, hint_valid=1, hint=0)
    bench.expect(k + 4, kind=WAIT, alloc=0, mshr=0, hit=0, miss=1, merge=1, hint_valid=0)
    bench.expect(k + 5, **hit(0x400))
    bench.check()


@cocotb.test()
async def test_all_and_wrap_clear(dut):
    """ALL, and a SEQ or WRITE that wraps, clear every way at the pick edge, and a SEQ that does not leaves them."""
    bench = await start(dut)
    data = pair_data((1, 0x55), (1, 0x56))
    bench.fill(0, 2, 1, 0, data)
    bench.fill(1, 3, 1, 0, data)
    bench.lookup(3, 2, 2)
    bench.inval(4, ITEM_ALL)
    bench.lookup(4, 3, 3)
    bench.lookup(6, 2, 3)
    await bench.run(10)
    bench.expect(5, **hit(0x55))
    bench.expect(6, kind=WAIT, alloc=1, hit=0, hint_valid=0)
    bench.expect(8, kind=WAIT, alloc=1, hit=0, hint_valid=0)

    start_cycle = bench.cycle
    bench.fill(start_cycle, 2, 7, 0, data)
    bench.fill(start_cycle + 1, 3, 7, 0, data)
    bench.inval(start_cycle + 2, ITEM_SEQ, seq=4, wrap=0)
    bench.lookup(start_cycle + 4, 2, 14)
    bench.inval(start_cycle + 5, ITEM_SEQ, seq=4, wrap=1)
    bench.lookup(start_cycle + 7, 3, 14)
    bench.fill(start_cycle + 10, 2, 9, 0, data)
    bench.inval(start_cycle + 11, ITEM_WRITE, seq=5, wrap=1)
    bench.lookup(start_cycle + 13, 2, 18)
    await bench.run(18)
    bench.expect(start_cycle + 6, **hit(0x55))
    bench.expect(start_cycle + 9, kind=WAIT, hit=0, hint_valid=0)
    bench.expect(start_cycle + 15, kind=WAIT, hit=0, hint_valid=0)
    bench.check()


@cocotb.test()
async def test_fill_way_choice(dut):
    """Fills take the lowest invalid way, then the pseudo-LRU victim, and a hint overrides both."""
    bench = await start(dut)
    seq = 1
    pairs = [4 + TLB_SETS * n for n in range(5)]
    plru = Plru()
    cycle = 0
    # Odd halves unmapped, so a lookup of one shows its way as the hint
    for n in range(4):
        bench.fill(cycle, seq, pairs[n], 0, pair_data((1, 0x700 + n), (0, 0)))
        plru.use(n)
        cycle += 1
    for n in range(4):
        bench.lookup(cycle, seq, 2 * pairs[n] + 1)
        cycle += 1
    bench.lookup(cycle, seq, 2 * pairs[0])
    cycle += 4
    await bench.run(cycle)
    for n in range(4):
        bench.expect(4 + n + 2, kind=WAIT, hit=0, hint_valid=1, hint=n)
    bench.expect(8 + 2, **hit(0x700))
    plru.use(0)
    victim = plru.victim()

    # Let the misses above end without filling
    for m in range(4):
        bench.beat(cycle + m, m, pair_data((0, 0), (0, 0)))
    bench.fill(cycle + 4, seq, pairs[4], 0, pair_data((1, 0x704), (0, 0)))
    bench.lookup(cycle + 6, seq, 2 * pairs[4] + 1)
    bench.lookup(cycle + 7, seq, 2 * pairs[victim])
    bench.fill(cycle + 8, seq, pairs[victim], 0, pair_data((1, 0x705), (0, 0)), hint=1)
    bench.lookup(cycle + 10, seq, 2 * pairs[victim] + 1)
    bench.lookup(cycle + 11, seq, 2 * pairs[1])
    await bench.run(16)
    bench.expect(cycle + 8, kind=WAIT, hit=0, hint_valid=1, hint=victim)
    bench.expect(cycle + 9, kind=WAIT, hit=0, hint_valid=0)
    bench.expect(cycle + 12, kind=WAIT, hit=0, hint_valid=1, hint=1)
    bench.expect(cycle + 13, kind=WAIT, hit=0, hint_valid=0)
    assert victim == 2, "the bench's pseudo-LRU model should pick way 2 here"
    bench.check()


@cocotb.test()
async def test_fill_wins_over_pair_clear(dut):
    """A fill into the way that a PAIR clears at the same edge stays valid."""
    bench = await start(dut)
    data = pair_data((1, 0x21), (1, 0x22))
    other = 2 + TLB_SETS
    bench.fill(0, 9, 2, 0, data)
    k = 4
    bench.inval(k - 1, ITEM_PAIR, seq=9, block=4)
    bench.fill(k + 2, 9, other, 0, pair_data((1, 0x31), (1, 0x32)), hint=0)
    bench.lookup(k + 3, 9, 2 * other + 1)
    bench.lookup(k + 4, 9, 5)
    await bench.run(k + 8)
    bench.expect(k + 5, **hit(0x32))
    bench.expect(k + 6, kind=WAIT, alloc=1, hit=0, hint_valid=0)
    bench.check()


@cocotb.test()
async def test_stale_and_old_generation_mshrs_not_matched(dut):
    """A miss never attaches to a stale MSHR or to one of another generation."""
    bench = await start(dut)
    bench.dir[4] = {"enable": 1, "base": 0, "capacity": 1 << BLOCK_W, "gen": 2}
    bench.occupy(0, (4, 8, 2), stale=True)
    bench.occupy(1, (4, 9, 1))
    bench.occupy(2, (4, 10, 2))
    bench.lookup(0, 4, 16)
    bench.lookup(1, 4, 18)
    bench.lookup(2, 4, 20)
    await bench.run(6)
    bench.expect(2, kind=WAIT, alloc=1, mshr=3, key=(4, 8, 2), merge=0)
    bench.expect(3, kind=WAIT, alloc=1, mshr=4, key=(4, 9, 2), merge=0)
    bench.expect(4, kind=WAIT, alloc=0, mshr=2, merge=1)
    bench.check()


@cocotb.test()
async def test_generation_mismatch_misses_with_hint(dut):
    """A way of an older generation is a miss that names that way as its hint."""
    bench = await start(dut)
    bench.fill(0, 6, 3, 0, pair_data((1, 0x61), (1, 0x62)))
    bench.lookup(2, 6, 6)
    await bench.run(5)
    bench.dir[6]["gen"] = 1
    bench.lookup(5, 6, 7)
    await bench.run(4)
    bench.expect(4, **hit(0x61))
    bench.expect(7, kind=WAIT, alloc=1, hit=0, hint_valid=1, hint=0, key=(6, 3, 1))
    bench.check()
