"""Unit tests of tkv_refill_walker and tkv_free_levels against a model of the leaf words."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

CLOCK_NS = 10
WORD_BITS = 64
QUEUE_DEPTH = 16

# Unit name, its field in the harness vectors, leaf words, summary levels
UNITS = {
    "w4k_o9": (0, 1, 1),
    "w4k_o3": (1, 8, 1),
    "w16k_o3": (2, 32, 2),
    "w16k_o0": (3, 256, 2),
    "w1m_o0": (4, 16384, 3),
}
WORD_FIELD = 14
WORD_PORTS = ("change_word", "insert_word", "take_word")
OUTPUTS = ("take", "take_word", "idle", "busy", "set_pending", "rd_en", "rd_grant")
INPUTS = ("clear", "change_valid", "change_word", "change_nonzero", "start_ok", "take_ok", "drop",
          "insert_valid", "insert_word")

# Cycles a quiet walker may take per nonzero leaf word, plus its start
DRAIN_CYCLES_PER_WORD = 8
DRAIN_START = 64

RATE_LOG = os.path.join(os.environ.get("COCOTB_TEST_DIR", "."), "walker_refill_cycles.txt")


class LeafModel:
    """The leaf words of one map and a small free map around the walker.

    Taken words go through a load stage and a staging register that hands one
    block per cycle to a queue of 16, as in the free map. A take while the
    staging still holds blocks is cancelled and the walker is dropped.
    """

    def __init__(self, dut, prefix, seed):
        self.dut = dut
        self.prefix = prefix
        self.index, self.leaf_words, self.levels = UNITS[prefix]
        self.rng = random.Random(seed)
        self.words = [0] * self.leaf_words
        self.queue = []
        self.stage_word = None
        self.stage_bits = 0
        self.loading = None
        self.cycle = 0
        self.takes = 0
        self.empty_takes = 0
        self.restarts = 0
        self.busy = True
        self.set_pending = True
        self.idle = True
        self.history = []

    def port(self, name):
        return getattr(self.dut, f"{'o' if name in OUTPUTS else 'i'}_{name}")

    def drive(self, name, value):
        """Only one unit runs per test, so its field is the whole vector."""
        width = WORD_FIELD if name in WORD_PORTS else 1
        self.port(name).value = value << (self.index * width)

    def read(self, name):
        width = WORD_FIELD if name in WORD_PORTS else 1
        return int(self.port(name).value) >> (self.index * width) & ((1 << width) - 1)

    def drive_idle(self):
        for name in INPUTS:
            self.port(name).value = 0

    def live_words(self):
        return [w for w, bits in enumerate(self.words) if bits]

    def free_blocks(self):
        return sum(bin(bits).count("1") for bits in self.words)

    async def cycle_step(self, op=None, take_ok=True, start_ok=True, drop=False, consume=0):
        """One clock cycle. op is ("insert" | "remove", word, bit) or None."""
        self.drive_idle()
        change = None
        insert_word = None
        cancel = False
        staged_before = bool(self.stage_bits)
        loading_before = self.loading is not None

        # Load of the word taken in the previous cycle
        if self.loading is not None:
            word = self.loading
            self.loading = None
            if self.stage_bits:
                cancel = True
            else:
                bits = self.words[word]
                self.words[word] = 0
                if bits:
                    change = (word, 0)
                else:
                    self.empty_takes += 1
                self.stage_word = word
                self.stage_bits = bits

        # Staged blocks go back when the queue is full
        write_back = False
        if change is None and self.stage_bits and len(self.queue) >= QUEUE_DEPTH:
            word = self.stage_word
            if self.words[word] == 0:
                change = (word, 1)
            self.words[word] |= self.stage_bits
            self.stage_bits = 0
            write_back = True

        # Bit operation of this cycle, one change per cycle at most
        if op is not None and change is None and not cancel:
            kind, word, bit = op
            busy_word = word == self.stage_word and self.stage_bits
            if not busy_word:
                before = self.words[word]
                if kind == "insert" and not before >> bit & 1:
                    self.words[word] |= 1 << bit
                    insert_word = word
                    if before == 0:
                        change = (word, 1)
                elif kind == "remove" and before >> bit & 1:
                    self.words[word] &= ~(1 << bit)
                    if self.words[word] == 0:
                        change = (word, 0)

        # Walker controls as the free map derives them from its registers
        bitmap_empty = not any(self.words)
        walker_drop = drop or cancel or write_back or len(self.queue) >= QUEUE_DEPTH or bitmap_empty
        may_start = (start_ok and not self.set_pending and not staged_before and not loading_before
                     and len(self.queue) < QUEUE_DEPTH and not bitmap_empty)
        may_take = take_ok and not staged_before

        if change is not None:
            self.drive("change_valid", 1)
            self.drive("change_word", change[0])
            self.drive("change_nonzero", change[1])
        if insert_word is not None:
            self.drive("insert_valid", 1)
            self.drive("insert_word", insert_word)
        self.drive("start_ok", int(may_start))
        self.drive("take_ok", int(may_take))
        self.drive("drop", int(walker_drop))

        await ReadOnly()
        take = bool(self.read("take"))
        take_word = self.read("take_word") if take else None
        self.history.append((self.cycle, op, change, insert_word, take_word, cancel, write_back))
        self.history = self.history[-12:]
        if take:
            assert may_take and not walker_drop, f"{self.prefix}: take without take_ok or with drop"
            assert take_word < self.leaf_words, f"{self.prefix}: take of word {take_word}"
            lower = [w for w in range(take_word) if self.words[w]]
            assert not lower, (
                f"{self.prefix} cycle {self.cycle}: take of word {take_word} while word {lower[0]} "
                f"holds {self.words[lower[0]]:#x}, last cycles {self.history}"
            )
            self.takes += 1
            self.loading = take_word

        await RisingEdge(self.dut.i_clk)
        self.cycle += 1

        # Staging hands one block per cycle to the queue
        for _ in range(min(consume, len(self.queue))):
            self.queue.pop(0)
        if self.stage_bits and len(self.queue) < QUEUE_DEPTH:
            low = self.stage_bits & -self.stage_bits
            self.queue.append(self.stage_word * WORD_BITS + low.bit_length() - 1)
            self.stage_bits &= ~low

        await FallingEdge(self.dut.i_clk)
        self.busy = bool(self.read("busy"))
        self.set_pending = bool(self.read("set_pending"))
        self.idle = bool(self.read("idle"))
        return take

    async def clear(self):
        self.drive_idle()
        self.drive("clear", 1)
        await RisingEdge(self.dut.i_clk)
        await FallingEdge(self.dut.i_clk)
        self.drive_idle()
        self.words = [0] * self.leaf_words
        self.queue = []
        self.stage_bits = 0
        self.loading = None
        while True:
            self.busy = bool(self.read("busy"))
            if not self.busy:
                break
            await RisingEdge(self.dut.i_clk)
            await FallingEdge(self.dut.i_clk)
        self.set_pending = bool(self.read("set_pending"))

    async def load(self, blocks):
        """Initializer-style inserts in ascending order with the walker held off."""
        for block in sorted(blocks):
            await self.cycle_step(op=("insert", block // WORD_BITS, block % WORD_BITS), start_ok=False,
                                  take_ok=False)
        for _ in range(4 * self.levels + 4):
            await self.cycle_step(start_ok=False, take_ok=False)

    async def drain(self):
        """Consume everything and check that the walker hands out every leaf block in order."""
        while self.stage_bits or self.loading is not None:
            self.queue = []
            await self.cycle_step(take_ok=False)
        self.queue = []
        expected = sorted(w * WORD_BITS + b for w in range(self.leaf_words) for b in range(WORD_BITS)
                          if self.words[w] >> b & 1)
        handed = []
        limit = DRAIN_START + DRAIN_CYCLES_PER_WORD * (len(self.live_words()) + 2)
        for _ in range(limit):
            if not any(self.words) and not self.stage_bits and self.loading is None:
                break
            before = len(self.queue)
            await self.cycle_step(consume=0)
            handed.extend(self.queue[before:])
            del self.queue[:]
        else:
            raise AssertionError(f"{self.prefix}: {len(self.live_words())} leaf words left after {limit} cycles")
        assert handed == expected, f"{self.prefix}: blocks handed out of order or lost"


async def start(dut, prefix, seed):
    model = LeafModel(dut, prefix, seed)
    model.drive_idle()
    dut.i_rst_n.value = 0
    cocotb.start_soon(Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False))
    await ClockCycles(dut.i_clk, 4)
    await FallingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await FallingEdge(dut.i_clk)
    # Level RAM contents are unknown after reset
    await model.clear()
    return model


def random_op(model, near):
    """An insert or remove, mostly close to the walker's frontier."""
    rng = model.rng
    if near and rng.random() < 0.6:
        live = model.live_words()
        centre = live[0] if live else rng.randrange(model.leaf_words)
        word = max(0, min(model.leaf_words - 1, centre + rng.randrange(-3, 5)))
    else:
        word = rng.randrange(model.leaf_words)
    bit = rng.randrange(WORD_BITS)
    if model.words[word] >> bit & 1:
        return ("remove", word, bit)
    return ("insert", word, bit) if rng.random() < 0.55 else None


async def random_run(dut, prefix, seed, cycles, fill):
    model = await start(dut, prefix, seed)
    rng = random.Random(seed + 1)
    total = model.leaf_words * WORD_BITS
    await model.load(rng.sample(range(total), min(fill, total)))
    for phase in range(3):
        for _ in range(cycles // 3):
            op = random_op(model, near=phase != 1) if rng.random() < 0.6 else None
            await model.cycle_step(
                op=op,
                take_ok=rng.random() < 0.8,
                start_ok=rng.random() < 0.9,
                drop=rng.random() < 0.01,
                consume=rng.randrange(3) if rng.random() < 0.4 else 0,
            )
    await model.drain()
    dut._log.info("%s: %d cycles, %d takes, %d of them of empty words", prefix, model.cycle, model.takes,
                  model.empty_takes)
    assert model.takes > 0


async def rate_run(dut, prefix, layout, blocks):
    """Cycles from the first free queue slot to 16 blocks in the queue."""
    model = await start(dut, prefix, 3)
    await model.load(blocks)
    cycles = 0
    while len(model.queue) < QUEUE_DEPTH:
        await model.cycle_step()
        cycles += 1
        assert cycles < 400, f"{prefix} {layout}: refill stalled"
    line = f"{prefix} {layout}: {cycles} cycles to queue 16 blocks"
    dut._log.info(line)
    with open(RATE_LOG, "a") as handle:
        handle.write(line + "\n")
    model.queue = []
    await model.drain()


@cocotb.test()
async def test_random_one_word(dut):
    await random_run(dut, "w4k_o9", 41, 1500, 5)


@cocotb.test()
async def test_random_one_level(dut):
    await random_run(dut, "w4k_o3", 42, 3000, 60)


@cocotb.test()
async def test_random_narrow_top(dut):
    await random_run(dut, "w16k_o3", 43, 3000, 120)


@cocotb.test()
async def test_random_16k(dut):
    await random_run(dut, "w16k_o0", 44, 5000, 400)


@cocotb.test()
async def test_random_1m(dut):
    await random_run(dut, "w1m_o0", 45, 5000, 300)


@cocotb.test()
async def test_rate_leaf_words(dut):
    for prefix in ("w16k_o0", "w1m_o0"):
        await rate_run(dut, prefix, "16 blocks one per leaf word", [64 * i + 5 for i in range(16)])


@cocotb.test()
async def test_rate_summary_words(dut):
    # 2^14 pages have only four level-1 words at order 0
    await rate_run(dut, "w16k_o0", "4 blocks one per level-1 word, then 12 one per leaf word",
                   [4096 * i + 7 for i in range(4)] + [4096 * 3 + 64 * (i + 1) for i in range(12)])
    await rate_run(dut, "w1m_o0", "16 blocks one per level-1 word", [4096 * i + 7 for i in range(16)])


@cocotb.test()
async def test_rate_one_leaf_word(dut):
    for prefix in ("w16k_o0", "w1m_o0"):
        await rate_run(dut, prefix, "16 blocks in one leaf word", [640 + i for i in range(16)])
