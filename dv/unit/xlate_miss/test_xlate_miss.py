"""Unit tests of the translation unit's miss unit.

The bench plays the lookup pipeline's resolve stage, the item bus, the
directory's generations and the AXI subordinate. A cycle model of the miss unit,
written from the rules of the microarchitecture's miss unit section and the
interface specification's misses, errors and invalidation sections, predicts
every output in every cycle. The directed tests also check their key timings
against numbers worked out by hand from those rules.
"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

# Build under test, from the runner
BUILD = {"NUM_PORTS": 8, "SEQ_W": 8, "BLOCK_W": 16, "NUM_MSHR": 8, "RSP_DEPTH": 8, "ADDR_W": 40, "GEN_W": 4}
for item in filter(None, os.environ.get("XLATE_MISS_BUILD", "").split(",")):
    name, value = item.split("=")
    BUILD[name] = int(value)

NUM_PORTS = BUILD["NUM_PORTS"]
RSP_DEPTH = BUILD["RSP_DEPTH"]
NUM_MSHR = BUILD["NUM_MSHR"]
SEQ_W = BUILD["SEQ_W"]
BLOCK_W = BUILD["BLOCK_W"]
ADDR_W = BUILD["ADDR_W"]
GEN_W = BUILD["GEN_W"]
SLOTS = NUM_PORTS * RSP_DEPTH
PAIR_ADDR_W = ADDR_W - 3

# Package structures, sized for the largest build, most significant field first
SEQ_MAX, BLOCK_MAX, PAIR_MAX, GEN_MAX = 10, 20, 19, 4
KEY = [("seq", SEQ_MAX), ("pair", PAIR_MAX), ("gen", GEN_MAX)]
KEY_W = SEQ_MAX + PAIR_MAX + GEN_MAX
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
ITEM = [("valid", 1), ("item", 3), ("seq", SEQ_MAX), ("block", BLOCK_MAX)]
CTRL = [("zero_31", 21), ("arprot", 3), ("arcache", 4), ("zero_3", 3), ("enable", 1)]
TAKER = [("valid", 1), ("key", KEY_W), ("mshr", 4)]
BCAST = [("valid", 1), ("mshr", 4), ("error", 1), ("data", 64)]
FILL = [("valid", 1), ("key", KEY_W), ("hint_valid", 1), ("hint", 2), ("data", 64)]
ERR_REC = [("kind", 3), ("id", 4), ("seq", SEQ_MAX), ("block", BLOCK_MAX)]

RES_DONE, RES_WAIT, RES_UNISSUED = 0, 1, 2
ITEM_PAIR, ITEM_SEQ, ITEM_ALL, ITEM_WRITE, ITEM_READ = 1, 2, 3, 4, 5
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
ERR_NONE, ERR_SLVERR, ERR_DECERR, ERR_BAD_ID, ERR_NO_LAST, ERR_EXOKAY = 0, 1, 2, 3, 4, 5
MAPPED = 1 << 31

OUTPUTS = [
    "o_axi_arvalid",
    "o_axi_arid",
    "o_axi_araddr",
    "o_axi_arcache",
    "o_axi_arprot",
    "o_mshr_busy",
    "o_mshr_stale",
    "o_mshr_free",
    "o_unissued",
    "o_taker",
    "o_attach",
    "o_take_merges",
    "o_bcast",
    "o_fill",
    "o_err_valid",
    "o_err_rec",
    "o_outstanding",
    "o_busy",
]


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


def key_word(key):
    seq, pair, gen = key
    return pack(KEY, seq=seq, pair=pair, gen=gen)


def mask(width):
    return (1 << width) - 1


class Beat:
    def __init__(self, rid, data, resp, last):
        self.rid, self.data, self.resp, self.last = rid, data, resp, last


class Model:
    """The miss unit's state after an edge, and what it shows in the cycle that follows."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.busy = [False] * NUM_MSHR
        self.key = [None] * NUM_MSHR
        self.addr = [0] * NUM_MSHR
        self.hint = [(0, 0)] * NUM_MSHR
        self.stale = [False] * NUM_MSHR
        self.outstanding = [False] * NUM_MSHR
        # Unissued misses in resolve order: (slot, key, addr, hint)
        self.unissued = []
        self.ar_queue = []
        self.ar = None  # (id, addr, cache, prot)
        self.beat = None

    # What the cycle shows, before its inputs
    def show(self):
        shown = {}
        beat = self.beat
        known = beat is not None and beat.rid < NUM_MSHR and self.outstanding[beat.rid]
        if beat is None:
            kind = None
        elif not known:
            kind = ERR_BAD_ID
        elif not beat.last:
            kind = ERR_NO_LAST
        elif beat.resp == SLVERR:
            kind = ERR_SLVERR
        elif beat.resp == DECERR:
            kind = ERR_DECERR
        elif beat.resp == EXOKAY:
            kind = ERR_EXOKAY
        else:
            kind = ERR_NONE
        shown["known"] = known
        shown["kind"] = kind
        free = [not self.busy[m] or (known and beat.rid == m) for m in range(NUM_MSHR)]
        shown["free"] = free
        shown["taker"] = None
        if self.unissued and any(free):
            taker_key = self.unissued[0][1]
            attach = [slot for slot, key, _, _ in self.unissued if key == taker_key]
            shown["taker"] = {
                "key": taker_key,
                "mshr": free.index(True),
                "attach": attach,
                "addr": self.unissued[0][2],
                "hint": self.unissued[0][3],
            }
        return shown

    def fill(self, shown, item, wrap, current_gen):
        """Whether this cycle's beat fills, with the item picked at the edge and the generation of its sequence."""
        if not shown["known"] or shown["kind"] != ERR_NONE:
            return False
        beat = self.beat
        if not (beat.data & MAPPED or (beat.data >> 32) & MAPPED):
            return False
        seq, pair, gen = self.key[beat.rid]
        if self.stale[beat.rid] or gen != current_gen:
            return False
        if item is not None:
            kind, item_seq, item_block = item
            if kind == ITEM_ALL or (kind in (ITEM_SEQ, ITEM_WRITE) and (wrap or item_seq == seq)):
                return False
            if kind == ITEM_PAIR and item_seq == seq and item_block >> 1 == pair:
                return False
        return True

    # The edge at the end of the cycle
    def edge(self, shown, resolve, item, wrap, ctrl, arready, beat):
        taker = shown["taker"]
        alloc = None
        if taker is not None:
            alloc = (taker["mshr"], taker["key"], taker["addr"], taker["hint"])
            self.unissued = [entry for entry in self.unissued if entry[1] != taker["key"]]
        if resolve is not None and resolve["alloc"]:
            assert alloc is None, "resolve allocates in a take cycle"
            alloc = (resolve["mshr"], resolve["key"], resolve["addr"], resolve["hint"])
        if resolve is not None and resolve["kind"] == RES_UNISSUED:
            self.unissued.append((resolve["slot"], resolve["key"], resolve["addr"], resolve["hint"]))

        # Stale marking of the MSHRs busy before the edge
        if item is not None:
            kind, item_seq, item_block = item
            for m in range(NUM_MSHR):
                if not self.busy[m]:
                    continue
                seq, pair, _ = self.key[m]
                if kind == ITEM_ALL or (kind in (ITEM_SEQ, ITEM_WRITE) and wrap):
                    self.stale[m] = True
                elif kind == ITEM_PAIR and item_seq == seq and item_block >> 1 == pair:
                    self.stale[m] = True

        if shown["known"]:
            self.busy[self.beat.rid] = False
            self.outstanding[self.beat.rid] = False

        if alloc is not None:
            m, key, addr, hint = alloc
            self.busy[m] = True
            self.key[m] = key
            self.addr[m] = addr
            self.hint[m] = hint
            self.stale[m] = False

        # AR register and queue
        taken = self.ar is not None and arready
        if taken:
            self.outstanding[self.ar[0]] = True
        if self.ar is None or taken:
            if self.ar_queue:
                head = self.ar_queue.pop(0)
                self.ar = (head, self.addr[head], ctrl[0], ctrl[1])
                if alloc is not None:
                    self.ar_queue.append(alloc[0])
            elif alloc is not None:
                self.ar = (alloc[0], alloc[2], ctrl[0], ctrl[1])
            else:
                self.ar = None
        elif alloc is not None:
            self.ar_queue.append(alloc[0])

        self.beat = beat
        return taken


class Read:
    def __init__(self, arid, addr, ar_edge, due):
        self.arid, self.addr, self.ar_edge, self.due = arid, addr, ar_edge, due
        self.r_edge = None


class Bench:
    """Drives the miss unit a cycle at a time and checks every output against the model.

    Cycle n runs from rising edge n to rising edge n+1, so a handshake driven in
    cycle n happens at edge n+1.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model()
        self.cycle = 0
        self.gen = [0] * (1 << SEQ_W)
        self.base = [self.rng.getrandbits(ADDR_W - 6) << 6 for _ in range(1 << SEQ_W)]
        self.ctrl = (0x3, 0)
        self.entries = ["free"] * SLOTS
        self.reads = []
        self.live_reads = {}
        self.last_end = {}
        self.presented = None
        self.stats = {}

    def count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    async def start(self):
        cocotb.start_soon(Clock(self.dut.i_clk, 10, unit="ns").start())
        await self.reset(3)

    async def reset(self, cycles):
        dut = self.dut
        self.drive_idle()
        dut.i_rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            self.cycle += 1
        dut.i_rst_n.value = 1
        self.model.reset()
        self.gen = [0] * (1 << SEQ_W)
        self.entries = ["free"] * SLOTS
        self.live_reads = {}
        self.reads = []
        self.last_end = {}
        self.presented = None

    def drive_idle(self):
        dut = self.dut
        dut.i_resolve.value = 0
        dut.i_item.value = 0
        dut.i_wrap.value = 0
        dut.i_ctrl.value = pack(CTRL, arcache=self.ctrl[0], arprot=self.ctrl[1])
        dut.i_axi_arready.value = 0
        dut.i_axi_rvalid.value = 0
        dut.i_axi_rid.value = 0
        dut.i_axi_rdata.value = 0
        dut.i_axi_rresp.value = 0
        dut.i_axi_rlast.value = 0
        dut.i_fill_gen.value = 0

    def pair_addr(self, seq, pair):
        return ((self.base[seq] + 8 * pair) % (1 << ADDR_W)) >> 3

    # The resolve stage's decision, by the lookup pipeline's rules
    def resolve_miss(self, shown, slot, key, hint):
        model = self.model
        seq, pair, _ = key
        record = {"slot": slot, "key": key, "addr": self.pair_addr(seq, pair), "hint": hint, "alloc": 0, "mshr": 0}
        live = [m for m in range(NUM_MSHR) if model.busy[m] and not model.stale[m] and model.key[m] == key]
        taker = shown["taker"]
        if live:
            record["mshr"] = live[0]
            if shown["known"] and model.beat.rid == live[0]:
                record["kind"] = RES_DONE
                self.count("resolve_from_beat")
            else:
                record["kind"] = RES_WAIT
                self.count("resolve_attach")
        elif taker is not None and taker["key"] == key:
            record["kind"] = RES_WAIT
            record["mshr"] = taker["mshr"]
            self.count("resolve_attach_taker")
        elif not model.unissued and any(shown["free"]):
            record["kind"] = RES_WAIT
            record["mshr"] = shown["free"].index(True)
            record["alloc"] = 1
            self.count("resolve_alloc")
        else:
            record["kind"] = RES_UNISSUED
            self.count("resolve_unissued")
        return record

    def resolve_word(self, record):
        port, entry = divmod(record["slot"], RSP_DEPTH)
        hint_valid, hint = record["hint"]
        return pack(
            RESOLVE,
            valid=1,
            port=port,
            entry=entry,
            kind=record["kind"],
            mshr=record["mshr"],
            alloc=record["alloc"],
            key=key_word(record["key"]),
            addr=record["addr"],
            hint_valid=hint_valid,
            hint=hint,
        )

    async def step(self, lookup=None, item=None, arready=1, beat=None, ctrl=None, hit=None):
        """Run one cycle. lookup is (slot, key, hint) of a miss leaving resolve,
        hit a slot answered in resolve, item is (kind, seq, block), beat a Beat
        driven in this cycle. Returns the outputs seen in this cycle."""
        dut = self.dut
        model = self.model
        shown = model.show()
        if ctrl is not None:
            self.ctrl = ctrl

        resolve = None
        if lookup is not None:
            slot, key, hint = lookup
            assert self.entries[slot] == "free", f"slot {slot} is in use"
            resolve = self.resolve_miss(shown, slot, key, hint)
            dut.i_resolve.value = self.resolve_word(resolve)
        elif hit is not None:
            port, entry = divmod(hit, RSP_DEPTH)
            dut.i_resolve.value = pack(RESOLVE, valid=1, port=port, entry=entry, kind=RES_DONE, mshr=self.rng.randrange(NUM_MSHR))
        else:
            dut.i_resolve.value = 0

        wrap = False
        if item is not None:
            kind, seq, block = item
            wrap = kind in (ITEM_SEQ, ITEM_WRITE) and self.gen[seq] == mask(GEN_W)
            dut.i_item.value = pack(ITEM, valid=1, item=kind, seq=seq, block=block)
        else:
            dut.i_item.value = pack(ITEM, valid=0, item=self.rng.randrange(1, 6), seq=self.rng.getrandbits(SEQ_W))
        dut.i_wrap.value = int(wrap)
        dut.i_ctrl.value = pack(CTRL, arcache=self.ctrl[0], arprot=self.ctrl[1])
        dut.i_axi_arready.value = int(arready)

        if beat is not None:
            dut.i_axi_rvalid.value = 1
            dut.i_axi_rid.value = beat.rid
            dut.i_axi_rdata.value = beat.data
            dut.i_axi_rresp.value = beat.resp
            dut.i_axi_rlast.value = int(beat.last)
        else:
            dut.i_axi_rvalid.value = 0
            dut.i_axi_rid.value = self.rng.getrandbits(4)
            dut.i_axi_rdata.value = self.rng.getrandbits(64)

        fill_gen = 0
        if shown["known"]:
            fill_gen = self.gen[model.key[model.beat.rid][0]]
        dut.i_fill_gen.value = fill_gen

        await Timer(1, unit="ns")
        shown["fill"] = model.fill(shown, item, wrap, fill_gen)
        seen = {name: int(getattr(dut, name).value) for name in OUTPUTS}
        self.check(shown)

        # Entries, before the edge changes them
        taker = shown["taker"]
        if shown["known"]:
            for slot in range(SLOTS):
                if self.entries[slot] == ("wait", model.beat.rid):
                    self.entries[slot] = "free"
        if taker is not None:
            for slot in taker["attach"]:
                self.entries[slot] = ("wait", taker["mshr"])
        if resolve is not None:
            if resolve["kind"] == RES_WAIT:
                self.entries[resolve["slot"]] = ("wait", resolve["mshr"])
            elif resolve["kind"] == RES_UNISSUED:
                self.entries[resolve["slot"]] = "unissued"

        self.account(shown, item, wrap)
        ar_before = model.ar
        edge = self.cycle + 1
        taken = model.edge(shown, resolve, item, wrap, self.ctrl, arready, beat)
        if taken:
            self.ar_handshake(edge, ar_before)
        if beat is not None:
            self.r_handshake(edge, beat)
        if item is not None and item[0] in (ITEM_SEQ, ITEM_WRITE):
            self.gen[item[1]] = (self.gen[item[1]] + 1) & mask(GEN_W)

        await FallingEdge(dut.i_clk)
        self.cycle += 1

        # Every waiting entry has a read to answer it
        for slot, state in enumerate(self.entries):
            if isinstance(state, tuple):
                assert model.busy[state[1]], f"cycle {self.cycle}: slot {slot} waits on MSHR {state[1]}, which holds no read"
        unissued = sorted(slot for slot, state in enumerate(self.entries) if state == "unissued")
        assert unissued == sorted(entry[0] for entry in model.unissued)
        return seen

    def account(self, shown, item, wrap):
        taker = shown["taker"]
        if taker is not None:
            self.count("take")
            if len(taker["attach"]) > 1:
                self.count("take_merge")
        self.stats["unissued_max"] = max(self.stats.get("unissued_max", 0), len(self.model.unissued))
        if shown["kind"] is not None:
            self.count(f"kind_{shown['kind']}")
        if shown["known"] and shown["kind"] == ERR_NONE and not shown["fill"]:
            self.count("fill_dropped")
        if shown["fill"]:
            self.count("fill")
        if wrap:
            self.count("wrap")
        if item is not None and shown["known"] and not shown["fill"] and shown["kind"] == ERR_NONE:
            self.count("fill_dropped_with_item")

    # Subordinate
    def ar_handshake(self, edge, ar):
        arid, addr, _, _ = ar
        assert arid not in self.live_reads, f"edge {edge}: ARID {arid} is outstanding"
        read = Read(arid, addr, edge, edge + self.rng.randrange(1, 24))
        self.live_reads[arid] = read
        self.reads.append(read)
        self.count("ar")

    def r_handshake(self, edge, beat):
        read = self.live_reads.pop(beat.rid, None)
        if read is not None:
            read.r_edge = edge
            self.last_end[beat.rid] = edge

    def outstanding_in_cycle(self, cycle):
        return sum(1 for read in self.live_reads.values() if read.ar_edge <= cycle) + sum(
            1 for read in self.reads if read.r_edge is not None and read.ar_edge <= cycle < read.r_edge
        )

    # Output checks
    def check(self, shown):
        dut = self.dut
        model = self.model
        where = f"cycle {self.cycle}"

        def expect(name, got, want):
            assert got == want, f"{where}: {name} is {got}, the model gives {want}"

        busy_mask = sum(1 << m for m in range(NUM_MSHR) if model.busy[m])
        expect("o_mshr_busy", int(dut.o_mshr_busy.value), busy_mask)
        keys = int(dut.o_mshr_key.value)
        stale = int(dut.o_mshr_stale.value)
        for m in range(NUM_MSHR):
            if model.busy[m]:
                expect(f"o_mshr_key[{m}]", keys >> (KEY_W * m) & mask(KEY_W), key_word(model.key[m]))
                expect(f"o_mshr_stale[{m}]", stale >> m & 1, int(model.stale[m]))
        expect("o_mshr_free", int(dut.o_mshr_free.value), sum(1 << m for m in range(NUM_MSHR) if shown["free"][m]))
        expect("o_unissued", int(dut.o_unissued.value), int(bool(model.unissued)))
        expect("o_busy", int(dut.o_busy.value), int(bool(model.unissued) or any(model.busy)))

        taker = unpack(TAKER, int(dut.o_taker.value))
        want = shown["taker"]
        expect("o_taker.valid", taker["valid"], int(want is not None))
        attach = int(dut.o_attach.value)
        merges = int(dut.o_take_merges.value)
        if want is not None:
            expect("o_taker.key", taker["key"], key_word(want["key"]))
            expect("o_taker.mshr", taker["mshr"], want["mshr"])
            expect("o_attach", attach, sum(1 << slot for slot in want["attach"]))
            expect("o_take_merges", merges, len(want["attach"]) - 1)
        else:
            expect("o_attach", attach, 0)
            expect("o_take_merges", merges, 0)

        bcast = unpack(BCAST, int(dut.o_bcast.value))
        expect("o_bcast.valid", bcast["valid"], int(shown["known"]))
        if shown["known"]:
            expect("o_bcast.mshr", bcast["mshr"], model.beat.rid)
            expect("o_bcast.error", bcast["error"], int(shown["kind"] != ERR_NONE))
            expect("o_bcast.data", bcast["data"], model.beat.data)
            expect("o_fill_seq", int(dut.o_fill_seq.value), model.key[model.beat.rid][0])

        error = shown["kind"] not in (None, ERR_NONE)
        expect("o_err_valid", int(dut.o_err_valid.value), int(error))
        if error:
            record = unpack(ERR_REC, int(dut.o_err_rec.value))
            seq, block = 0, 0
            if shown["known"]:
                seq, pair, _ = model.key[model.beat.rid]
                block = 2 * pair
            expect("o_err_rec", record, {"kind": shown["kind"], "id": model.beat.rid, "seq": seq, "block": block})

        fill = unpack(FILL, int(dut.o_fill.value))
        expect("o_fill.valid", fill["valid"], int(shown["fill"]))
        if shown["fill"]:
            rid = model.beat.rid
            expect("o_fill.key", fill["key"], key_word(model.key[rid]))
            expect("o_fill.hint", (fill["hint_valid"], fill["hint"]), model.hint[rid])
            expect("o_fill.data", fill["data"], model.beat.data)

        expect("o_axi_arvalid", int(dut.o_axi_arvalid.value), int(model.ar is not None))
        if model.ar is not None:
            arid, addr, cache, prot = model.ar
            expect("o_axi_arid", int(dut.o_axi_arid.value), arid)
            expect("o_axi_araddr", int(dut.o_axi_araddr.value), addr << 3)
            expect("o_axi_arcache", int(dut.o_axi_arcache.value), cache)
            expect("o_axi_arprot", int(dut.o_axi_arprot.value), prot)
            expect("o_axi_arlen", int(dut.o_axi_arlen.value), 0)
            expect("o_axi_arsize", int(dut.o_axi_arsize.value), 3)
            expect("o_axi_arburst", int(dut.o_axi_arburst.value), 1)
            expect("o_axi_arlock", int(dut.o_axi_arlock.value), 0)
            # An ID is presented again from the cycle that starts after its last beat's edge
            if self.presented != arid and arid in self.last_end:
                assert self.cycle >= self.last_end[arid] + 1, f"{where}: ARID {arid} presented before the edge after its beat"
            self.presented = arid
        else:
            self.presented = None

        # STATUS.OUTSTANDING is the count of the cycle before
        expect("o_outstanding", int(dut.o_outstanding.value), self.outstanding_in_cycle(self.cycle - 1))


def random_data(rng):
    even = (rng.random() < 0.7) << 31 | rng.getrandbits(20)
    odd = (rng.random() < 0.7) << 31 | rng.getrandbits(20)
    return odd << 32 | even


class Traffic:
    """Random misses, invalidations and a subordinate with random latency and faults."""

    def __init__(self, bench, seqs, pairs, miss_rate, item_rate, fault_rate, arready_rate):
        self.bench = bench
        self.rng = bench.rng
        self.seqs = seqs
        self.pairs = pairs
        self.miss_rate = miss_rate
        self.item_rate = item_rate
        self.fault_rate = fault_rate
        self.arready_rate = arready_rate

    def choose_beat(self, arready):
        bench = self.bench
        rng = self.rng
        due = [read for read in bench.live_reads.values() if read.due <= bench.cycle]
        roll = rng.random()
        if roll < self.fault_rate / 2:
            idle = [rid for rid in range(16) if rid not in bench.live_reads]
            if bench.model.ar is not None and arready:
                idle = [rid for rid in idle if rid != bench.model.ar[0]]
            if idle:
                return Beat(rng.choice(idle), rng.getrandbits(64), rng.randrange(4), rng.random() < 0.5)
        if bench.model.ar is not None and arready and roll < 0.05:
            bench.count("beat_at_ar_edge")
            return Beat(bench.model.ar[0], random_data(rng), OKAY, 1)
        if due and rng.random() < 0.6:
            read = rng.choice(due)
            resp, last = OKAY, 1
            if rng.random() < self.fault_rate:
                resp = rng.choice([SLVERR, DECERR, EXOKAY, OKAY])
                last = int(rng.random() < 0.6)
            return Beat(read.arid, random_data(rng), resp, last)
        return None

    def choose_item(self):
        rng = self.rng
        if rng.random() >= self.item_rate:
            return None
        kind = rng.choice([ITEM_PAIR, ITEM_PAIR, ITEM_SEQ, ITEM_SEQ, ITEM_ALL, ITEM_WRITE, ITEM_READ])
        seq = rng.choice(self.seqs)
        block = 2 * rng.choice(self.pairs) + rng.randrange(2)
        return (kind, seq, block)

    def choose_lookup(self):
        bench = self.bench
        rng = self.rng
        if rng.random() >= self.miss_rate:
            return None, None
        free = [slot for slot, state in enumerate(bench.entries) if state == "free"]
        if not free:
            return None, None
        slot = rng.choice(free)
        if rng.random() < 0.15:
            return None, slot
        seq = rng.choice(self.seqs)
        gen = bench.gen[seq]
        if rng.random() < 0.1:
            gen = rng.randrange(1 << GEN_W)
        key = (seq, rng.choice(self.pairs), gen)
        hint = (int(rng.random() < 0.5), rng.randrange(4))
        return (slot, key, hint), None

    async def run(self, cycles, reset_at=()):
        bench = self.bench
        rng = self.rng
        for index in range(cycles):
            if index in reset_at:
                await bench.reset(2)
                bench.count("reset")
            arready = rng.random() < self.arready_rate
            beat = self.choose_beat(arready)
            item = self.choose_item()
            lookup, hit = self.choose_lookup()
            ctrl = None
            if rng.random() < 0.01:
                ctrl = (rng.randrange(16), rng.randrange(8))
            await bench.step(lookup=lookup, hit=hit, item=item, arready=arready, beat=beat, ctrl=ctrl)


def require(bench, names):
    missing = [name for name in names if bench.stats.get(name, 0) == 0]
    assert not missing, f"cases never reached: {missing}, stats {bench.stats}"
    bench.dut._log.info("stats %s", dict(sorted(bench.stats.items())))


@cocotb.test()
async def test_idle_miss_timing(dut):
    """A lone miss that allocates in resolve in cycle c is presented on AR from
    cycle c+1 with the read's attributes, held while ARREADY is low. Its beat,
    taken at edge c+5, is broadcast and filled in cycle c+5, which frees its
    MSHR, and STATUS.OUTSTANDING follows one cycle behind the handshakes."""
    bench = Bench(dut)
    await bench.start()
    await bench.step()
    seen = await bench.step(lookup=(0, (3, 5, 0), (1, 2)), arready=0, ctrl=(0xA, 5))
    assert seen["o_mshr_free"] == mask(NUM_MSHR) and seen["o_axi_arvalid"] == 0
    seen = await bench.step(arready=0, ctrl=(0x3, 0))
    assert seen["o_axi_arvalid"] == 1 and seen["o_axi_arid"] == 0
    assert seen["o_axi_araddr"] == (bench.base[3] + 8 * 5) % (1 << ADDR_W)
    assert seen["o_axi_arcache"] == 0xA and seen["o_axi_arprot"] == 5
    seen = await bench.step(arready=1)
    assert seen["o_axi_arvalid"] == 1 and seen["o_axi_arcache"] == 0xA
    seen = await bench.step()
    assert seen["o_axi_arvalid"] == 0 and seen["o_outstanding"] == 0
    data = (MAPPED | 0x12345) << 32 | 0x777
    seen = await bench.step(beat=Beat(0, data, OKAY, 1))
    assert seen["o_outstanding"] == 1
    seen = await bench.step()
    bcast = unpack(BCAST, seen["o_bcast"])
    fill = unpack(FILL, seen["o_fill"])
    assert seen["o_mshr_free"] == mask(NUM_MSHR) and seen["o_mshr_busy"] == 1
    assert bcast == {"valid": 1, "mshr": 0, "error": 0, "data": data}
    assert fill["valid"] == 1 and fill["hint_valid"] == 1 and fill["hint"] == 2 and fill["key"] == key_word((3, 5, 0))
    assert seen["o_outstanding"] == 1
    seen = await bench.step()
    assert seen["o_mshr_busy"] == 0 and seen["o_busy"] == 0 and seen["o_outstanding"] == 0


@cocotb.test()
async def test_unissued_take_order(dut):
    """With every MSHR busy, misses of keys A, B, A go unissued. The beat that
    frees an MSHR gives it to the oldest, A, in the beat's broadcast cycle,
    with both A entries attached and one merge, and B is the next taker."""
    bench = Bench(dut)
    await bench.start()
    for m in range(NUM_MSHR):
        await bench.step(lookup=(m, (1, m, 0), (0, 0)))
    for _ in range(NUM_MSHR + 2):
        seen = await bench.step()
    assert seen["o_mshr_busy"] == mask(NUM_MSHR)
    key_a, key_b = (2, 1, 0), (2, 2, 0)
    slot_a, slot_b, slot_c = SLOTS - 1, SLOTS - 2, SLOTS - 3
    await bench.step(lookup=(slot_a, key_a, (0, 0)))
    await bench.step(lookup=(slot_b, key_b, (0, 0)))
    await bench.step(lookup=(slot_c, key_a, (0, 0)))
    victim = NUM_MSHR - 1
    seen = await bench.step(beat=Beat(victim, random_data(bench.rng), OKAY, 1))
    assert seen["o_unissued"] == 1 and unpack(TAKER, seen["o_taker"])["valid"] == 0
    seen = await bench.step()
    taker = unpack(TAKER, seen["o_taker"])
    assert taker == {"valid": 1, "key": key_word(key_a), "mshr": victim}
    assert seen["o_attach"] == (1 << slot_a) | (1 << slot_c) and seen["o_take_merges"] == 1
    await bench.step(beat=Beat(0, random_data(bench.rng), SLVERR, 1))
    seen = await bench.step()
    taker = unpack(TAKER, seen["o_taker"])
    assert taker == {"valid": 1, "key": key_word(key_b), "mshr": 0}
    assert seen["o_attach"] == 1 << slot_b and seen["o_take_merges"] == 0
    seen = await bench.step()
    assert seen["o_unissued"] == 0


@cocotb.test()
async def test_beat_errors(dut):
    """BAD_ID for a beat whose read is allocated but not taken on AR, NO_LAST
    ahead of SLVERR, an MSHR freed by an error beat taken again in that cycle,
    and EXOKAY, each with one record and no fill."""
    bench = Bench(dut)
    await bench.start()
    await bench.step(lookup=(1, (4, 9, 0), (0, 0)), arready=0)
    await bench.step(arready=0, beat=Beat(0, 0, OKAY, 1))
    seen = await bench.step(arready=1)
    assert seen["o_err_valid"] == 1
    assert unpack(ERR_REC, seen["o_err_rec"]) == {"kind": ERR_BAD_ID, "id": 0, "seq": 0, "block": 0}
    assert unpack(BCAST, seen["o_bcast"])["valid"] == 0
    await bench.step(beat=Beat(0, 0, SLVERR, 0))
    seen = await bench.step(lookup=(2, (4, 10, 0), (0, 0)))
    assert unpack(ERR_REC, seen["o_err_rec"]) == {"kind": ERR_NO_LAST, "id": 0, "seq": 4, "block": 18}
    assert unpack(BCAST, seen["o_bcast"])["error"] == 1 and seen["o_mshr_free"] & 1 == 1
    seen = await bench.step()
    assert seen["o_axi_arvalid"] == 1 and seen["o_axi_arid"] == 0
    await bench.step(beat=Beat(0, MAPPED, EXOKAY, 1))
    seen = await bench.step()
    assert unpack(ERR_REC, seen["o_err_rec"])["kind"] == ERR_EXOKAY
    assert unpack(FILL, seen["o_fill"])["valid"] == 0


@cocotb.test()
async def test_fill_against_item(dut):
    """A clean mapped beat fills unless the item picked at the end of its
    broadcast cycle is an ALL, a SEQ of its sequence or a PAIR of its pair. A
    PAIR marks the MSHRs of its pair stale, but not one allocated at its own
    pick edge."""
    bench = Bench(dut)
    await bench.start()
    cases = [
        ((ITEM_ALL, 0, 0), False),
        ((ITEM_SEQ, 5, 0), False),
        ((ITEM_SEQ, 6, 0), True),
        ((ITEM_PAIR, 5, 15), False),
        ((ITEM_PAIR, 5, 17), True),
        ((ITEM_READ, 5, 14), True),
    ]
    for item, fills in cases:
        await bench.step(lookup=(0, (5, 7, bench.gen[5]), (0, 0)))
        await bench.step()
        await bench.step(beat=Beat(0, MAPPED | 1, OKAY, 1))
        seen = await bench.step(item=item)
        assert unpack(FILL, seen["o_fill"])["valid"] == int(fills), f"item {item}"
    await bench.step(lookup=(0, (5, 7, bench.gen[5]), (0, 0)), item=(ITEM_PAIR, 5, 14))
    seen = await bench.step(lookup=(1, (5, 8, bench.gen[5]), (0, 0)))
    assert seen["o_mshr_stale"] & 1 == 0
    await bench.step(item=(ITEM_PAIR, 5, 14))
    seen = await bench.step()
    assert seen["o_mshr_stale"] & 3 == 1
    await bench.step(beat=Beat(0, MAPPED | 1, OKAY, 1))
    seen = await bench.step()
    assert unpack(BCAST, seen["o_bcast"])["valid"] == 1 and unpack(FILL, seen["o_fill"])["valid"] == 0


async def random_run(dut, seed, cycles, **traffic):
    bench = Bench(dut, seed)
    await bench.start()
    await Traffic(bench, **traffic).run(cycles, reset_at=(cycles // 2,))
    for _ in range(40):
        await bench.step(beat=None)
    return bench


@cocotb.test()
async def test_random_heavy(dut):
    """Misses on most cycles over few pairs, slow reads and ARREADY stalls,
    so that the unissued queue fills, merges and wraps, with invalidations,
    faults and a reset in the middle."""
    pairs = list(range(6))
    bench = await random_run(
        dut, 11, 12000, seqs=[0, 1, 2], pairs=pairs, miss_rate=0.7, item_rate=0.05, fault_rate=0.08, arready_rate=0.6
    )
    require(
        bench,
        [
            "take",
            "take_merge",
            "resolve_alloc",
            "resolve_unissued",
            "resolve_attach",
            "resolve_attach_taker",
            "resolve_from_beat",
            "fill",
            "fill_dropped",
            "wrap",
            "beat_at_ar_edge",
            "reset",
            f"kind_{ERR_BAD_ID}",
            f"kind_{ERR_NO_LAST}",
            f"kind_{ERR_SLVERR}",
            f"kind_{ERR_DECERR}",
            f"kind_{ERR_EXOKAY}",
        ],
    )
    assert bench.stats["unissued_max"] >= min(SLOTS - NUM_MSHR, 8), f"queue reached only {bench.stats['unissued_max']}"


@cocotb.test()
async def test_random_light(dut):
    """Sparse misses over many pairs with ARREADY high, where most misses
    allocate in resolve and the AR register is loaded directly."""
    bench = await random_run(
        dut, 23, 8000, seqs=list(range(4)), pairs=list(range(64)), miss_rate=0.2, item_rate=0.02, fault_rate=0.02, arready_rate=0.95
    )
    require(bench, ["resolve_alloc", "fill", "ar"])


class Unissued:
    """The take rule applied by the test itself to what it pushed: a take goes
    to the key of the oldest miss still unissued, and every unissued miss of
    that key attaches to it."""

    def __init__(self, bench):
        self.bench = bench
        self.pending = []  # (slot, key), oldest first
        self.pushed = []
        self.takes = []
        self.most = 0

    async def step(self, lookup=None, beat=None):
        bench = self.bench
        seen = await bench.step(lookup=lookup, beat=beat)
        where = f"cycle {bench.cycle}"
        taker = unpack(TAKER, seen["o_taker"])
        if self.pending and seen["o_mshr_free"]:
            assert taker["valid"], f"{where}: {len(self.pending)} misses unissued beside a free MSHR"
        if taker["valid"]:
            assert self.pending, f"{where}: take with no miss unissued"
            key = self.pending[0][1]
            attached = [slot for slot, other in self.pending if other == key]
            assert taker["key"] == key_word(key), f"{where}: take of {unpack(KEY, taker['key'])}, oldest unissued is {key}"
            assert seen["o_attach"] == sum(1 << slot for slot in attached), f"{where}: attach {seen['o_attach']:#x}, want slots {attached}"
            assert seen["o_take_merges"] == len(attached) - 1
            self.pending = [(slot, other) for slot, other in self.pending if other != key]
            self.takes.append((key, attached))
        else:
            assert seen["o_attach"] == 0
        if lookup is not None:
            slot, key, _ = lookup
            assert bench.entries[slot] == "unissued", f"{where}: miss at slot {slot} was not left unissued"
            self.pending.append((slot, key))
            self.pushed.append((slot, key))
        self.most = max(self.most, len(self.pending))
        return seen

    async def answer(self, largest=False):
        """Return the beat of the oldest outstanding read, or of the one with
        the most waiting entries, then let the read of the MSHR's new occupant
        reach AR."""
        bench = self.bench

        def waiting(read):
            return sum(1 for state in bench.entries if state == ("wait", read.arid))

        reads = sorted(bench.live_reads.values(), key=lambda read: read.ar_edge)
        read = max(reads, key=waiting) if largest else reads[0]
        await self.step(beat=Beat(read.arid, random_data(bench.rng), OKAY, 1))
        for _ in range(3):
            await self.step()

    async def fill(self, fresh):
        """A miss in every free entry, in a shuffled order, with one key on every second miss."""
        bench = self.bench
        shared = next(fresh)
        free = [slot for slot, state in enumerate(bench.entries) if state == "free"]
        bench.rng.shuffle(free)
        for index, slot in enumerate(free):
            key = shared if index % 2 == 0 else next(fresh)
            await self.step(lookup=(slot, key, (index % 2, index % 4)))
        waiting = sum(1 for state in bench.entries if isinstance(state, tuple))
        assert len(self.pending) == SLOTS - waiting
        return shared


@cocotb.test()
async def test_unissued_every_slot_with_merges(dut):
    """Every MSHR busy and every other response entry unissued, with one key
    on every second miss, so that its take leaves holes between the misses
    behind it. The entries freed by each beat are refilled the same way, and
    the beats go to the reads with the most waiting entries, so that many
    more misses pass through the queue than it has slots while it stays
    nearly full. Every miss is attached exactly once, by a take of its own
    key, and every take goes to the oldest miss still unissued."""
    assert SLOTS > NUM_MSHR
    bench = Bench(dut, 5)
    await bench.start()
    queue = Unissued(bench)
    fresh = iter((1 + index // 100, index % 100, 0) for index in range(100000))
    room = SLOTS - NUM_MSHR

    # Every MSHR holds a read, and every other entry is unissued
    for m in range(NUM_MSHR):
        await bench.step(lookup=(m, next(fresh), (0, 0)))
    for _ in range(3):
        await queue.step()
    assert len(bench.live_reads) == NUM_MSHR
    shared = await queue.fill(fresh)
    assert len(queue.pending) == room

    # Worked by hand: the shared key goes first with every second miss, then
    # the first of the others on its own
    await queue.answer()
    assert queue.takes[0] == (shared, [slot for slot, _ in queue.pushed[0::2]])
    assert queue.takes[0][1] == [slot for slot, key in queue.pushed if key == shared]
    await queue.answer()
    assert queue.takes[1] == (queue.pushed[1][1], [queue.pushed[1][0]])

    # Refill after every beat
    while len(queue.pushed) < 6 * SLOTS:
        await queue.answer(largest=True)
        await queue.fill(fresh)

    # Drain
    for _ in range(4 * SLOTS):
        if not bench.live_reads:
            break
        await queue.answer()
    for _ in range(4):
        await queue.step()
    assert not bench.live_reads and not queue.pending and not bench.model.unissued
    assert int(dut.o_unissued.value) == 0 and int(dut.o_mshr_busy.value) == 0

    # Nothing lost, nothing attached twice
    attached = sorted((slot, key) for key, slots in queue.takes for slot in slots)
    assert attached == sorted(queue.pushed), f"{len(queue.pushed)} pushed, {len(attached)} attached"
    assert {slot for slot, _ in queue.pushed} == set(range(SLOTS)), "some entry was never unissued"
    assert queue.most == room
    dut._log.info("%d misses through the queue in %d takes", len(queue.pushed), len(queue.takes))
