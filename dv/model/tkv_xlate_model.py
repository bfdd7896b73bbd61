"""Transaction-level reference model of the block-table translation unit."""

from __future__ import annotations

from dataclasses import dataclass, field
from enum import IntEnum
from typing import Optional

PAGE_W = 20
ENTRY_W = 32
AXI_ID_W = 4
AXI_DATA_BYTES = 8
MAPPED_BIT = 31
BASE_ALIGN = 64
COUNTER_W = 32
ERR_LOG_DEPTH = 8
ERR_DROPPED_MAX = 255
READ_DONE_BOUND = 6
INV_DONE_BOUND = 4

# A completed response is valid 2 edges after its completion at the
# earliest, and nothing completes earlier than 3 edges after its pick.
PICK_TO_VALID_MIN = 5

ID_VALUE = 0x5458_0001


class Status(IntEnum):
    OK = 0
    NOT_MAPPED = 1
    RANGE = 2
    SEQ_OFF = 3
    BUS_ERROR = 4


class InvKind(IntEnum):
    PAIR = 0
    SEQ = 1
    ALL = 2
    RSVD = 3


class Resp(IntEnum):
    OKAY = 0
    EXOKAY = 1
    SLVERR = 2
    DECERR = 3


class ErrKind(IntEnum):
    NONE = 0
    SLVERR = 1
    DECERR = 2
    BAD_ID = 3
    NO_LAST = 4
    EXOKAY = 5


class CmdOp(IntEnum):
    NONE = 0
    WRITE = 1
    READ = 2
    INVALIDATE = 3


# Register map
REG_ID = 0x000
REG_PARAMS = 0x004
REG_TLB_PARAMS = 0x008
REG_CTRL = 0x00C
REG_STATUS = 0x010
REG_IRQ_STATUS = 0x014
REG_IRQ_ENABLE = 0x018
REG_DIR_INDEX = 0x020
REG_DIR_BASE_LO = 0x024
REG_DIR_BASE_HI = 0x028
REG_DIR_CAPACITY = 0x02C
REG_DIR_CTRL = 0x030
REG_DIR_GEN = 0x034
REG_INV_BLOCK = 0x038
REG_CMD = 0x03C
REG_CNT_LOOKUP = 0x040
REG_CNT_HIT = 0x044
REG_CNT_MISS = 0x048
REG_CNT_MERGE = 0x04C
REG_CNT_BUS_ERROR = 0x050
REG_ERR_LEVEL = 0x060
REG_ERR_DROPPED = 0x064
REG_ERR_INFO = 0x068
REG_ERR_BLOCK = 0x06C
REG_ERR_POP = 0x070

COUNTERS = {
    REG_CNT_LOOKUP: "lookup",
    REG_CNT_HIT: "hit",
    REG_CNT_MISS: "miss",
    REG_CNT_MERGE: "merge",
    REG_CNT_BUS_ERROR: "bus_error",
}
READ_ONLY = {REG_ID, REG_PARAMS, REG_TLB_PARAMS, REG_STATUS, REG_DIR_GEN, REG_ERR_LEVEL, REG_ERR_INFO, REG_ERR_BLOCK}
# Writes to these return PSLVERR while BUSY is 1
BUSY_GUARDED = {REG_CMD, REG_DIR_INDEX, REG_DIR_BASE_LO, REG_DIR_BASE_HI, REG_DIR_CAPACITY, REG_DIR_CTRL, REG_INV_BLOCK}
REGISTERS = (
    READ_ONLY
    | BUSY_GUARDED
    | set(COUNTERS)
    | {REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERR_DROPPED, REG_ERR_POP}
)

STATUS_IDLE = 1 << 0
STATUS_BUSY = 1 << 1
STATUS_OUTSTANDING_SHIFT = 8
STATUS_OUTSTANDING_MASK = 0x1F

CTRL_ENABLE = 1 << 0
CTRL_ARCACHE_SHIFT = 4
CTRL_ARPROT_SHIFT = 8
CTRL_MASK = 0x7F1
CTRL_RESET = 0x3 << CTRL_ARCACHE_SHIFT

IRQ_BUS_ERROR = 1 << 0
IRQ_PROTOCOL = 1 << 1
IRQ_DROPPED = 1 << 2
IRQ_CMD_DONE = 1 << 3
IRQ_MASK = 0xF

CMD_KIND_SHIFT = 4


class ModelError(AssertionError):
    """An observation that no legal behavior of the unit explains."""


def mask(width: int) -> int:
    return (1 << width) - 1


def log2(value: int) -> int:
    return value.bit_length() - 1


@dataclass(frozen=True)
class Params:
    num_ports: int = 8
    tag_w: int = 8
    seq_w: int = 8
    block_w: int = 16
    tlb_sets: int = 64
    tlb_ways: int = 4
    num_mshr: int = 8
    rsp_depth: int = 8
    addr_w: int = 40
    gen_w: int = 4

    def __post_init__(self) -> None:
        ranges = {
            "num_ports": (1, 8),
            "tag_w": (1, 16),
            "seq_w": (4, 10),
            "block_w": (8, 20),
            "tlb_sets": (16, 256),
            "tlb_ways": (2, 4),
            "num_mshr": (2, 16),
            "rsp_depth": (4, 16),
            "addr_w": (32, 48),
            "gen_w": (2, 4),
        }
        for name, (low, high) in ranges.items():
            value = getattr(self, name)
            if not isinstance(value, int) or not low <= value <= high:
                raise ValueError(f"{name.upper()} must be {low} to {high}, got {value!r}")
        if self.tlb_sets & (self.tlb_sets - 1):
            raise ValueError(f"TLB_SETS must be a power of two, got {self.tlb_sets}")
        if self.tlb_ways not in (2, 4):
            raise ValueError(f"TLB_WAYS must be 2 or 4, got {self.tlb_ways}")

    @property
    def set_w(self) -> int:
        return log2(self.tlb_sets)

    @property
    def pair_w(self) -> int:
        return self.block_w - 1

    @property
    def sequences(self) -> int:
        return 1 << self.seq_w

    @property
    def capacity_limit(self) -> int:
        return 1 << self.block_w

    def params_reg(self) -> int:
        return (self.num_ports - 1) | (self.tag_w - 1) << 4 | self.seq_w << 8 | self.block_w << 16 | self.addr_w << 24

    def tlb_params_reg(self) -> int:
        return (
            self.set_w
            | self.tlb_ways << 4
            | (self.num_mshr - 1) << 8
            | (self.rsp_depth - 1) << 12
            | self.gen_w << 16
        )


def set_hash(params: Params, seq: int) -> int:
    """The sequence bit-reversed and folded into SET_W bits."""
    set_w = params.set_w
    value = 0
    for k in range(params.seq_w):
        if seq >> k & 1:
            value ^= 1 << (set_w - 1 - (k % set_w))
    return value


def set_index(params: Params, seq: int, pair: int) -> int:
    return (pair & mask(params.set_w)) ^ set_hash(params, seq)


def pair_address(params: Params, base: int, block: int) -> int:
    return (base + AXI_DATA_BYTES * (block >> 1)) & mask(params.addr_w)


def entry_value(page: int, mapped: bool = True, ignored: int = 0) -> int:
    return (int(mapped) << MAPPED_BIT) | (ignored & mask(11)) << PAGE_W | (page & mask(PAGE_W))


class TableMemory:
    """Sparse 32-bit words of HBM. A word never written reads as zero, an
    entry with MAPPED 0."""

    def __init__(self, addr_w: int):
        self.addr_w = addr_w
        self.words: dict[int, int] = {}

    def _word(self, address: int) -> int:
        if address & 3:
            raise ValueError(f"word address 0x{address:x} is not a multiple of 4")
        return address & mask(self.addr_w)

    def write_word(self, address: int, value: int) -> None:
        self.words[self._word(address)] = value & mask(ENTRY_W)

    def read_word(self, address: int) -> int:
        return self.words.get(self._word(address), 0)

    def write_entry(self, base: int, block: int, value: int) -> None:
        self.write_word(base + 4 * block, value)

    def map(self, base: int, block: int, page: int) -> None:
        self.write_entry(base, block, entry_value(page))

    def unmap(self, base: int, block: int) -> None:
        self.write_entry(base, block, entry_value(0, mapped=False))

    def read_pair(self, address: int) -> int:
        """Eight bytes, little-endian, so the even entry is the low word."""
        if address & 7:
            raise ValueError(f"pair address 0x{address:x} is not a multiple of 8")
        return self.read_word(address) | self.read_word(address + 4) << 32


@dataclass(frozen=True)
class DirEntry:
    enabled: bool = False
    # None while undefined, after reset and before the first WRITE
    base: Optional[int] = None
    capacity: Optional[int] = None

    def answer(self, params: Params, block: int) -> Optional[Status]:
        """SEQ_OFF or RANGE where the directory decides, else None."""
        if not self.enabled:
            return Status.SEQ_OFF
        if self.capacity is None or self.base is None:
            raise ModelError("an enabled directory entry with an undefined BASE or CAPACITY")
        if block >= min(self.capacity, params.capacity_limit):
            return Status.RANGE
        return None


@dataclass
class Invalidation:
    index: int
    op: str  # RESET, PAIR, SEQ, ALL or WRITE
    accept_edge: int
    source: str  # reset, channel or command
    seq: int = 0
    block: int = 0
    entry: Optional[DirEntry] = None
    done_edge: Optional[int] = None
    # For the done figure: last handshake of the lookups accepted before it
    # that were answered before its done
    older_handshake: Optional[int] = None
    # A SEQ or WRITE that takes its sequence's generation from the top back
    # to 0, which does what ALL does
    wraps: bool = False

    def covers(self, seq: int, block: int) -> bool:
        if self.op in ("RESET", "ALL") or self.wraps:
            return True
        if self.op in ("SEQ", "WRITE"):
            return seq == self.seq
        return seq == self.seq and block >> 1 == self.block >> 1

    def describe(self) -> str:
        what = {"PAIR": f"PAIR ({self.seq}, {self.block})", "SEQ": f"SEQ {self.seq}", "WRITE": f"WRITE {self.seq}"}.get(
            self.op, self.op
        )
        if self.wraps:
            what += " (its generation wraps, so it covers every pair)"
        done = "not done" if self.done_edge is None else f"done at edge {self.done_edge}"
        return f"invalidation {self.index} {what} from the {self.source}, accepted at edge {self.accept_edge}, {done}"


@dataclass
class Read:
    serial: int
    arid: int
    address: int
    ar_edge: int
    present_cycle: Optional[int] = None
    r_edge: Optional[int] = None
    kind: Optional[ErrKind] = None
    data: int = 0
    # (sequence, pair) keys of the lookups that can have started it
    keys: set = field(default_factory=set)
    # Earliest acceptance among the lookups waiting when it was issued
    earliest_waiter: int = 0

    def half(self, block: int) -> int:
        return self.data >> (32 * (block & 1)) & mask(ENTRY_W)

    def answer(self, block: int) -> tuple[Status, int]:
        if self.kind != ErrKind.NONE:
            return Status.BUS_ERROR, 0
        entry = self.half(block)
        if entry >> MAPPED_BIT & 1:
            return Status.OK, entry & mask(PAGE_W)
        return Status.NOT_MAPPED, 0


@dataclass
class Lookup:
    serial: int
    port: int
    tag: int
    seq: int
    block: int
    accept_edge: int
    # Range of covering invalidations it may be answered under
    first: int = 0
    last: int = 0
    shown_edge: Optional[int] = None
    taken_edge: Optional[int] = None
    status: Optional[Status] = None
    page: int = 0
    # Filled in at the check
    answered_under: Optional[int] = None
    from_read: Optional[Read] = None

    def describe(self) -> str:
        return f"lookup tag {self.tag} of ({self.seq}, {self.block}) on port {self.port} accepted at edge {self.accept_edge}"


@dataclass
class ErrRecord:
    kind: ErrKind
    arid: int
    keys: set  # candidate (sequence, pair) of the MSHR, {(0, 0)} for BAD_ID
    edge: int


class XlateModel:
    """Applies what the testbench sees at the ports, edge by edge, and checks
    every response against the set of answers that the rules allow. A lookup
    keeps the range of covering invalidations that it may be answered under,
    widened by each new covering invalidation until its response is shown
    and narrowed by each covering done until it is taken. The answers under
    an invalidation come from the directory entry it left and from the
    observed table reads, never from the TLB or MSHR state."""

    def __init__(self, params: Params):
        self.params = params
        self.memory = TableMemory(params.addr_w)
        self.invalidations: list[Invalidation] = []
        self.reads: list[Read] = []
        self.reads_by_address: dict[int, list[Read]] = {}
        self.lookups: list[Lookup] = []
        self.serial = 0
        self.reset(0)

    # Reset

    def reset(self, edge: int) -> None:
        """Edge is the first edge with i_rst_n sampled high after the reset,
        invalidation 0 of every lookup after it."""
        params = self.params
        self.reset_edge = edge
        self.pending: dict[tuple[int, int], Lookup] = {}
        self.outstanding: dict[int, Read] = {}
        self.directory: dict[int, DirEntry] = {}
        self.written: set[int] = set()
        self.generation = [0] * params.sequences
        self.in_progress: Optional[Invalidation] = None
        self.command_op: Optional[CmdOp] = None
        self.command_edge: Optional[int] = None
        self.command_done_known = True
        self.read_load: Optional[dict[int, int]] = None
        self.inv_open: list[Invalidation] = []
        # Error records and their interrupt bits, each with its arrival edge
        self.arrivals: list[tuple[int, ErrRecord, int]] = []
        self.cmd_cleared_while_pending = False
        reset_inv = Invalidation(len(self.invalidations), "RESET", edge, "reset", done_edge=edge)
        self.invalidations.append(reset_inv)
        self.reset_index = reset_inv.index

        # Registers
        self.ctrl = CTRL_RESET
        self.ctrl_history: list[tuple[int, int]] = [(edge, CTRL_RESET)]
        self.irq_enable = 0
        self.irq_status = 0
        self.cmd_done_state = "clear"
        self.dir_index = 0
        self.dir_base_lo = 0
        self.dir_base_hi = 0
        self.dir_capacity = 0
        self.dir_ctrl = 0
        self.dir_gen = 0
        self.inv_block = 0
        self.totals = {"lookup": 0, "ar": 0, "bus_error": 0, "answered_tlb_or_read": 0, "answered_read_only": 0}
        self.cleared = {name: dict(self.totals) for name in COUNTERS.values()}
        self.error_log: list[ErrRecord] = []
        self.err_dropped = 0
        self.irq_timeline: dict[int, tuple[int, int, int]] = {}

    # Directory

    def entry_under(self, seq: int, index: int) -> DirEntry:
        """The entry of seq as the last WRITE at or before invalidation index left it."""
        for inv in reversed(self.invalidations[: index + 1]):
            if inv.op == "RESET":
                return DirEntry()
            if inv.op == "WRITE" and inv.seq == seq:
                return inv.entry
        return DirEntry()

    def current_entry(self, seq: int) -> DirEntry:
        return self.directory.get(seq, DirEntry())

    # Lookups

    def accept_lookup(self, edge: int, port: int, tag: int, seq: int, block: int) -> Lookup:
        params = self.params
        if not 0 <= port < params.num_ports:
            raise ModelError(f"lookup on port {port} of a build with {params.num_ports} ports")
        if (port, tag) in self.pending:
            raise ModelError(f"tag {tag} reused on port {port} while {self.pending[(port, tag)].describe()} is unanswered")
        lookup = Lookup(self.serial, port, tag & mask(params.tag_w), seq & mask(params.seq_w), block & mask(params.block_w), edge)
        self.serial += 1
        covering = [inv.index for inv in self.invalidations[self.reset_index :] if inv.accept_edge <= edge and inv.covers(lookup.seq, lookup.block)]
        lookup.first = lookup.last = covering[-1]
        self.pending[(port, lookup.tag)] = lookup
        self.lookups.append(lookup)
        self.totals["lookup"] += 1
        return lookup

    def show_response(self, edge: int, port: int, tag: int, status: int, page: int) -> Lookup:
        """The first edge with o_lr_valid high for this response."""
        lookup = self.pending.get((port, tag))
        if lookup is None:
            raise ModelError(f"response tag {tag} on port {port} at edge {edge} matches no unanswered lookup")
        if lookup.shown_edge is not None:
            raise ModelError(f"second response for {lookup.describe()} at edge {edge}")
        if edge < lookup.accept_edge + 1 + PICK_TO_VALID_MIN:
            raise ModelError(f"response for {lookup.describe()} valid at edge {edge}, earlier than a pick at the edge after acceptance allows")
        if status != Status.OK and page != 0:
            raise ModelError(f"response for {lookup.describe()} at edge {edge} has status {status} and page 0x{page:05x}, not zero")
        if not self.enabled_between(lookup.accept_edge + 1, edge - PICK_TO_VALID_MIN):
            raise ModelError(
                f"response for {lookup.describe()} valid at edge {edge}, but CTRL.ENABLE was 0 in every cycle in which it could have been picked"
            )
        lookup.shown_edge = edge
        lookup.status = Status(status) if status in Status._value2member_map_ else status
        lookup.page = page
        return lookup

    def enabled_between(self, first: int, last: int) -> bool:
        """Whether CTRL.ENABLE read 1 in some cycle from first to last."""
        if last < first:
            return False
        value = 0
        for edge, ctrl in self.ctrl_history:
            if edge <= first - 1:
                value = ctrl
        if value & CTRL_ENABLE:
            return True
        return any(ctrl & CTRL_ENABLE for edge, ctrl in self.ctrl_history if first <= edge <= last - 1)

    def take_response(self, edge: int, port: int, tag: int) -> Lookup:
        """The response handshake. The answer is judged here, when every
        event that bounds it is known."""
        lookup = self.pending.get((port, tag))
        if lookup is None or lookup.shown_edge is None:
            raise ModelError(f"response handshake of tag {tag} on port {port} at edge {edge} with no response shown")
        lookup.taken_edge = edge
        del self.pending[(port, tag)]
        self._judge(lookup)
        if lookup.status in (Status.OK, Status.NOT_MAPPED, Status.BUS_ERROR):
            self.totals["answered_tlb_or_read"] += 1
        if lookup.status in (Status.NOT_MAPPED, Status.BUS_ERROR):
            self.totals["answered_read_only"] += 1
        return lookup

    def candidates(self, lookup: Lookup, shown_edge: Optional[int] = None) -> dict[tuple[int, int], tuple[int, Optional[Read]]]:
        """Every legal (status, page), with the invalidation it comes under
        and the read that gives it. While the response is not yet valid the
        reads so far are used."""
        params = self.params
        limit = lookup.shown_edge if shown_edge is None else shown_edge
        answers: dict[tuple[int, int], tuple[int, Optional[Read]]] = {}
        for index in range(lookup.first, lookup.last + 1):
            inv = self.invalidations[index]
            if not inv.covers(lookup.seq, lookup.block):
                continue
            entry = self.entry_under(lookup.seq, index)
            decided = entry.answer(params, lookup.block)
            if decided is not None:
                answers.setdefault((int(decided), 0), (index, None))
                continue
            address = pair_address(params, entry.base, lookup.block)
            for read in self.reads_by_address.get(address, []):
                if read.r_edge is None or read.ar_edge <= inv.accept_edge:
                    continue
                if limit is not None and read.r_edge >= limit:
                    continue
                status, page = read.answer(lookup.block)
                # Unmapped halves and errors are never cached, so they come
                # only from a read that the lookup itself waited for
                if status != Status.OK and read.r_edge <= lookup.accept_edge:
                    continue
                answers.setdefault((int(status), page), (index, read))
        return answers

    def _judge(self, lookup: Lookup) -> None:
        if lookup.first > lookup.last:
            first = self.invalidations[lookup.first]
            raise ModelError(
                f"{lookup.describe()}, valid at edge {lookup.shown_edge} and taken at edge {lookup.taken_edge}, "
                f"is older than {first.describe()}, which was done before the lookup was answered"
            )
        answers = self.candidates(lookup)
        key = (int(lookup.status), lookup.page)
        if key not in answers:
            legal = ", ".join(f"{Status(s).name} 0x{p:05x}" for s, p in sorted(answers)) or "none"
            window = ", ".join(
                self.invalidations[i].describe() for i in range(lookup.first, lookup.last + 1) if self.invalidations[i].covers(lookup.seq, lookup.block)
            )
            name = Status(lookup.status).name if lookup.status in Status._value2member_map_ else str(lookup.status)
            raise ModelError(
                f"{lookup.describe()} returned {name} 0x{lookup.page:05x} valid at edge {lookup.shown_edge}, taken at edge "
                f"{lookup.taken_edge}; legal answers: {legal}; under {window}"
            )
        lookup.answered_under, lookup.from_read = answers[key]

    # Invalidations

    def _open(self, op: str, edge: int, source: str, seq: int = 0, block: int = 0, entry: Optional[DirEntry] = None) -> Invalidation:
        params = self.params
        # An acceptance on the channel shows that o_inv_ready was high, so a
        # command whose done was not yet seen is done by now
        if source == "channel" and self.command_op is not None and not self.command_done_known:
            self._command_finished(edge)
        if self.in_progress is not None:
            raise ModelError(f"an invalidation accepted at edge {edge} while {self.in_progress.describe()} is in progress")
        inv = Invalidation(len(self.invalidations), op, edge, source, seq & mask(params.seq_w), block & mask(params.block_w), entry)
        if op in ("SEQ", "WRITE"):
            self.generation[inv.seq] = (self.generation[inv.seq] + 1) & mask(params.gen_w)
            inv.wraps = self.generation[inv.seq] == 0
        self.invalidations.append(inv)
        self.in_progress = inv
        for lookup in self.pending.values():
            if lookup.shown_edge is None and inv.covers(lookup.seq, lookup.block):
                lookup.last = inv.index
        if op == "WRITE":
            self.directory[inv.seq] = entry
            self.written.add(inv.seq)
        if source == "channel":
            self.inv_open.append(inv)
        return inv

    def accept_invalidation(self, edge: int, kind: int, seq: int, block: int) -> Invalidation:
        """A handshake on the invalidation channel. Kind 3 acts as ALL."""
        op = {InvKind.PAIR: "PAIR", InvKind.SEQ: "SEQ"}.get(kind, "ALL")
        return self._open(op, edge, "channel", seq, block)

    def inv_done(self, edge: int) -> Invalidation:
        """A cycle with o_inv_done high, sampled at edge."""
        if not self.inv_open:
            raise ModelError(f"o_inv_done high at edge {edge} with no invalidation from the channel in progress")
        inv = self.inv_open.pop(0)
        if edge <= inv.accept_edge:
            raise ModelError(f"{inv.describe()} pulsed done at edge {edge}, not after its acceptance")
        self._close(inv, edge)
        return inv

    def _close(self, inv: Invalidation, edge: int) -> None:
        inv.done_edge = edge
        if self.in_progress is inv:
            self.in_progress = None
        for lookup in self.pending.values():
            if inv.covers(lookup.seq, lookup.block) and lookup.first < inv.index:
                lookup.first = inv.index
        # Every lookup picked before the invalidation is answered before its
        # done. One whose response was valid within PICK_TO_VALID_MIN edges
        # of the acceptance was picked before it.
        handshakes = []
        for lookup in self.lookups:
            if lookup.accept_edge >= inv.accept_edge or lookup.accept_edge <= self.reset_edge:
                continue
            if lookup.taken_edge is not None and lookup.taken_edge < edge:
                handshakes.append(lookup.taken_edge)
            elif lookup.shown_edge is not None and lookup.shown_edge <= inv.accept_edge + PICK_TO_VALID_MIN:
                raise ModelError(
                    f"{inv.describe()}, but {lookup.describe()}, valid at edge {lookup.shown_edge}, was picked before it "
                    "and had not been taken"
                )
        inv.older_handshake = max(handshakes) if handshakes else None

    def done_bound(self, inv: Invalidation) -> int:
        """Latest legal done edge, from the last handshake before the done of
        the lookups accepted before it."""
        start = inv.accept_edge if inv.older_handshake is None else max(inv.accept_edge, inv.older_handshake)
        return start + INV_DONE_BOUND

    # Table reads

    def ar_handshake(self, edge: int, arid: int, address: int, present_cycle: Optional[int] = None) -> Read:
        params = self.params
        if not 0 <= arid < params.num_mshr:
            raise ModelError(f"ARID {arid} at edge {edge} is not below NUM_MSHR {params.num_mshr}")
        if arid in self.outstanding:
            raise ModelError(f"ARID {arid} reused at edge {edge} while its read of edge {self.outstanding[arid].ar_edge} is outstanding")
        if address & 7:
            raise ModelError(f"AR address 0x{address:x} at edge {edge} is not 8-byte aligned")

        # The lookups this read can serve, under a BASE they can have read at their pick
        keys = set()
        earliest = None
        for lookup in self.pending.values():
            if lookup.shown_edge is not None or lookup.accept_edge >= edge:
                continue
            for index in range(lookup.first, lookup.last + 1):
                inv = self.invalidations[index]
                if not inv.covers(lookup.seq, lookup.block):
                    continue
                entry = self.entry_under(lookup.seq, index)
                if entry.answer(params, lookup.block) is not None:
                    continue
                if pair_address(params, entry.base, lookup.block) == address:
                    keys.add((lookup.seq, lookup.block >> 1))
                    earliest = lookup.accept_edge if earliest is None else min(earliest, lookup.accept_edge)
        if not keys:
            raise ModelError(f"AR of address 0x{address:x} at edge {edge} serves no lookup waiting for a read of that pair")

        # One outstanding read per key without a covering invalidation between
        if len({seq for seq, _ in keys}) == 1:
            for other in self.outstanding.values():
                if other.address != address:
                    continue
                covered = any(
                    other.earliest_waiter <= inv.accept_edge < edge and any(inv.covers(seq, 2 * pair) for seq, pair in keys)
                    for inv in self.invalidations[self.reset_index + 1 :]
                )
                if not covered:
                    seq, pair = sorted(keys)[0]
                    raise ModelError(
                        f"second read of pair {pair} of sequence {seq} (address 0x{address:x}) at edge {edge} while the read "
                        f"of ARID {other.arid} from edge {other.ar_edge} is outstanding, with no covering invalidation between"
                    )

        read = Read(len(self.reads), arid, address, edge, present_cycle, keys=keys, earliest_waiter=earliest)
        self.reads.append(read)
        self.reads_by_address.setdefault(address, []).append(read)
        self.outstanding[arid] = read
        self.totals["ar"] += 1
        return read

    def r_beat(self, edge: int, rid: int, data: int, resp: int, last: int) -> tuple[ErrKind, Optional[Read]]:
        """An R handshake. Returns the error kind of the beat and the read it ends."""
        read = self.outstanding.get(rid)
        if read is None:
            kind = ErrKind.BAD_ID
        elif not last:
            kind = ErrKind.NO_LAST
        elif resp == Resp.SLVERR:
            kind = ErrKind.SLVERR
        elif resp == Resp.DECERR:
            kind = ErrKind.DECERR
        elif resp == Resp.EXOKAY:
            kind = ErrKind.EXOKAY
        else:
            kind = ErrKind.NONE
        if read is not None:
            del self.outstanding[rid]
            read.r_edge = edge
            read.kind = kind
            read.data = data & mask(64)
        if kind != ErrKind.NONE:
            self.totals["bus_error"] += 1
            keys = {(0, 0)} if read is None else set(read.keys)
            bits = IRQ_BUS_ERROR if kind in (ErrKind.SLVERR, ErrKind.DECERR) else IRQ_PROTOCOL
            self.arrivals.append((edge + 1, ErrRecord(kind, rid, keys, edge), bits))
        return kind, read

    def outstanding_in_cycle(self, cycle: int) -> int:
        """Reads with the AR handshake at or before edge cycle-1 and the R beat not before edge cycle."""
        return sum(1 for read in self.reads if read.ar_edge >= self.reset_edge and read.ar_edge <= cycle - 1 and (read.r_edge is None or read.r_edge >= cycle))

    def ctrl_at(self, cycle: int) -> set[int]:
        """CTRL values that a read presented in cycle can carry."""
        values = set()
        current = self.ctrl_history[0][1]
        for edge, value in self.ctrl_history:
            if edge + 2 <= cycle:
                current = value
        values.add(current)
        for edge, value in self.ctrl_history:
            if edge + 1 == cycle:
                values.add(value)
        return values

    def check_ar_attributes(self, present_cycle: int, cache: int, prot: int) -> None:
        allowed = {(v >> CTRL_ARCACHE_SHIFT & 0xF, v >> CTRL_ARPROT_SHIFT & 0x7) for v in self.ctrl_at(present_cycle)}
        if (cache, prot) not in allowed:
            text = ", ".join(f"ARCACHE 0x{c:x} ARPROT {p}" for c, p in sorted(allowed))
            raise ModelError(f"read presented in cycle {present_cycle} carries ARCACHE 0x{cache:x} ARPROT {prot}, CTRL gives {text}")

    # Error log and interrupt

    def _apply_arrivals(self, edge: int) -> None:
        """Records and interrupt bits that arrive at or before edge."""
        while self.arrivals and self.arrivals[0][0] <= edge:
            _, record, bits = self.arrivals.pop(0)
            self._log(record)
            self._irq_event(bits)

    def _log(self, record: ErrRecord) -> None:
        if len(self.error_log) >= ERR_LOG_DEPTH:
            self.err_dropped = min(ERR_DROPPED_MAX, self.err_dropped + 1)
            self._irq_event(IRQ_DROPPED)
        else:
            self.error_log.append(record)

    def _irq_event(self, bits: int) -> None:
        self.irq_status |= bits

    def end_edge(self, edge: int) -> None:
        """Record the interrupt state that holds in the cycle after edge."""
        self._apply_arrivals(edge)
        # A command is done at the edge after its acceptance at the earliest
        started = self.command_edge is None or edge > self.command_edge
        uncertain = IRQ_CMD_DONE if self.cmd_done_state == "unknown" and started else 0
        status = self.irq_status | (IRQ_CMD_DONE if self.cmd_done_state == "set" else 0)
        self.irq_timeline[edge + 1] = (status, self.irq_enable, uncertain)
        self.irq_timeline.pop(edge - 8, None)

    def irq_expected(self, cycle: int) -> Optional[bool]:
        """o_irq in cycle, registered from the state of the cycle before, or None when it is not decided."""
        state = self.irq_timeline.get(cycle - 1)
        if state is None:
            return None
        status, enable, uncertain = state
        if status & enable:
            return True
        if uncertain & enable:
            return None
        return False

    # Commands

    def _busy_state(self, cycle: int) -> Optional[bool]:
        """BUSY in the cycle that ends at edge cycle, or None when the model
        cannot tell. The model has taken the events of every edge before it
        and the done pulse of the cycle itself, in which BUSY is 0."""
        if self.command_op is not None and not self.command_done_known:
            if cycle <= self.command_edge:
                return False
            if cycle == self.command_edge + 1:
                return True
            if self.command_op == CmdOp.READ and cycle > self.command_edge + READ_DONE_BOUND:
                return False
            return None
        inv = self.in_progress
        if inv is None or cycle <= inv.accept_edge:
            return False
        return True

    def _command_finished(self, edge: int) -> None:
        """A command known done at edge, from a STATUS read or the READ bound."""
        if self.command_op is None:
            return
        if self.command_op == CmdOp.READ and self.read_load is not None:
            self._apply_read_load()
        inv = self.in_progress
        if inv is not None and inv.source == "command":
            self._close(inv, edge)
        if self.cmd_done_state == "unknown":
            self.cmd_done_state = "set" if not self.cmd_cleared_while_pending else "unknown"
        self.command_op = None
        self.command_edge = None
        self.command_done_known = True

    def _apply_read_load(self) -> None:
        load = self.read_load
        self.read_load = None
        for name, value in load.items():
            setattr(self, name, value)

    def advance(self, cycle: int) -> None:
        """Retire a READ command past its done bound."""
        if self.command_op == CmdOp.READ and self.command_edge is not None and cycle > self.command_edge + READ_DONE_BOUND:
            self._command_finished(self.command_edge + READ_DONE_BOUND)

    def _start_command(self, edge: int, op: CmdOp, kind: int) -> None:
        params = self.params
        seq = self.dir_index & mask(params.seq_w)
        self.command_op = op
        self.command_edge = edge
        self.command_done_known = False
        self.cmd_cleared_while_pending = False
        if self.cmd_done_state != "set":
            self.cmd_done_state = "unknown"
        if op == CmdOp.WRITE:
            if None in (self.dir_base_lo, self.dir_base_hi, self.dir_capacity):
                raise ModelError(
                    f"WRITE at edge {edge} with data registers left undefined by a READ of an unwritten entry, "
                    "which the testbench must write first"
                )
            base = (self.dir_base_hi << 32 | self.dir_base_lo) & mask(params.addr_w) & ~(BASE_ALIGN - 1)
            entry = DirEntry(bool(self.dir_ctrl & 1), base, self.dir_capacity)
            self._open("WRITE", edge, "command", seq, 0, entry)
        elif op == CmdOp.INVALIDATE:
            name = {InvKind.PAIR: "PAIR", InvKind.SEQ: "SEQ"}.get(kind, "ALL")
            self._open(name, edge, "command", seq, self.inv_block)
        else:
            entry = self.current_entry(seq)
            load = {"dir_ctrl": int(entry.enabled), "dir_gen": self.generation[seq]}
            if seq in self.written:
                load["dir_base_lo"] = entry.base & 0xFFFF_FFC0
                load["dir_base_hi"] = entry.base >> 32
                load["dir_capacity"] = entry.capacity
            else:
                load["dir_base_lo"] = None
                # DIR_BASE_HI has no bits at ADDR_W 32
                load["dir_base_hi"] = None if params.addr_w > 32 else 0
                load["dir_capacity"] = None
            self.read_load = load

    # APB

    def apb_write(self, edge: int, address: int, data: int, strobe: int, error: int) -> None:
        """A write whose access cycle ends at edge, with the PSLVERR seen."""
        params = self.params
        self.advance(edge)
        # Records arriving at this edge come after the write
        self._apply_arrivals(edge - 1)
        expected = self._write_error(edge, address, data, strobe)
        if expected is None:
            # BUSY was not decided, so the error seen tells it
            if not error:
                self._command_finished(edge)
            expected = bool(error)
        if bool(error) != expected:
            raise ModelError(f"APB write of 0x{data:08x} to 0x{address:03x} at edge {edge} returned PSLVERR {error}, expected {int(expected)}")
        if expected:
            return

        byte_mask = sum(0xFF << (8 * i) for i in range(4) if strobe >> i & 1)

        def merge(old: Optional[int], width_mask: int) -> Optional[int]:
            # A register left undefined by a READ stays so until every byte is written
            if old is None:
                return data & width_mask if byte_mask == 0xFFFF_FFFF else None
            return ((old & ~byte_mask) | (data & byte_mask)) & width_mask

        if address == REG_CTRL:
            self.ctrl = merge(self.ctrl, CTRL_MASK)
            self.ctrl_history.append((edge, self.ctrl))
        elif address == REG_IRQ_STATUS:
            cleared = data & byte_mask & IRQ_MASK
            self.irq_status &= ~cleared
            if cleared & IRQ_CMD_DONE:
                if self.command_op is not None:
                    self.cmd_cleared_while_pending = True
                elif self.cmd_done_state == "set" or self.cmd_done_state == "unknown":
                    self.cmd_done_state = "clear"
        elif address == REG_IRQ_ENABLE:
            self.irq_enable = merge(self.irq_enable, IRQ_MASK)
        elif address == REG_DIR_INDEX:
            self.dir_index = merge(self.dir_index, mask(params.seq_w))
        elif address == REG_DIR_BASE_LO:
            self.dir_base_lo = merge(self.dir_base_lo, 0xFFFF_FFC0)
        elif address == REG_DIR_BASE_HI:
            self.dir_base_hi = merge(self.dir_base_hi, mask(params.addr_w - 32))
        elif address == REG_DIR_CAPACITY:
            self.dir_capacity = merge(self.dir_capacity, mask(params.block_w + 1))
        elif address == REG_DIR_CTRL:
            self.dir_ctrl = merge(self.dir_ctrl, 1)
        elif address == REG_INV_BLOCK:
            self.inv_block = merge(self.inv_block, mask(params.block_w))
        elif address == REG_CMD:
            if strobe & 1:
                op = CmdOp(data & 3)
                if op != CmdOp.NONE:
                    self._start_command(edge, op, data >> CMD_KIND_SHIFT & 3)
        elif address in COUNTERS:
            if strobe & 1:
                self.cleared[COUNTERS[address]] = dict(self.totals)
        elif address == REG_ERR_DROPPED:
            if strobe & 1:
                self.err_dropped = 0
        elif address == REG_ERR_POP:
            if strobe & 1 and data & 1 and self.error_log:
                self.error_log.pop(0)

    def _write_error(self, edge: int, address: int, data: int, strobe: int) -> Optional[bool]:
        if address & 3 or address not in REGISTERS or address in READ_ONLY:
            return True
        if address == REG_CMD and data & 3 == CmdOp.INVALIDATE and data >> CMD_KIND_SHIFT & 3 == InvKind.RSVD:
            if strobe & 1:
                return True
        if address in BUSY_GUARDED:
            busy = self._busy_state(edge)
            if busy is None:
                return None
            return busy
        return False

    def expect_read(self, setup_cycle: int, address: int) -> tuple[Optional[bool], object]:
        """Expected PSLVERR and value of a read whose setup cycle is given.
        The value is an int, None for any value, or a callable check."""
        params = self.params
        self.advance(setup_cycle)
        self._apply_arrivals(setup_cycle - 1)
        if address & 3 or address not in REGISTERS:
            return True, 0
        if address == REG_ID:
            return False, ID_VALUE
        if address == REG_PARAMS:
            return False, params.params_reg()
        if address == REG_TLB_PARAMS:
            return False, params.tlb_params_reg()
        if address == REG_CTRL:
            return False, self.ctrl
        if address == REG_STATUS:
            return False, self._status_check(setup_cycle)
        if address == REG_IRQ_STATUS:
            known = self.irq_status | (IRQ_CMD_DONE if self.cmd_done_state == "set" else 0)
            free = IRQ_CMD_DONE if self.cmd_done_state == "unknown" else 0
            return False, lambda value: value & ~free == known & ~free
        if address == REG_IRQ_ENABLE:
            return False, self.irq_enable
        if address in (REG_CMD, REG_ERR_POP):
            return False, 0
        names = {
            REG_DIR_INDEX: "dir_index",
            REG_DIR_BASE_LO: "dir_base_lo",
            REG_DIR_BASE_HI: "dir_base_hi",
            REG_DIR_CAPACITY: "dir_capacity",
            REG_DIR_CTRL: "dir_ctrl",
            REG_DIR_GEN: "dir_gen",
            REG_INV_BLOCK: "inv_block",
        }
        if address in names:
            name = names[address]
            old = getattr(self, name)
            if self.read_load is not None and name in self.read_load:
                new = self.read_load[name]
                return False, None if old is None or new is None else (lambda value, a=old, b=new: value in (a, b))
            return False, old
        if address in COUNTERS:
            return False, self._counter_check(COUNTERS[address])
        if address == REG_ERR_LEVEL:
            return False, len(self.error_log)
        if address == REG_ERR_DROPPED:
            return False, self.err_dropped
        if address == REG_ERR_INFO:
            if not self.error_log:
                return False, 0
            record = self.error_log[0]
            seqs = {seq for seq, _ in record.keys}
            return False, lambda value, r=record, s=seqs: (
                value & 7 == r.kind and value >> 4 & 0xF == r.arid and value >> 16 & 0x3FF in s and value & ~0x03FF_00F7 == 0
            )
        if address == REG_ERR_BLOCK:
            if not self.error_log:
                return False, 0
            blocks = {2 * pair for _, pair in self.error_log[0].keys}
            return False, lambda value, b=blocks: value in b
        raise ModelError(f"no read model for register 0x{address:03x}")

    def check_read(self, setup_cycle: int, address: int, value: int, error: int) -> None:
        self.judge_read(setup_cycle, address, self.expect_read(setup_cycle, address), value, error)

    def judge_read(self, setup_cycle: int, address: int, expectation: tuple[Optional[bool], object], value: int, error: int) -> None:
        """Compare a read with the expectation taken in its setup cycle."""
        expected_error, expected = expectation
        if bool(error) != expected_error:
            raise ModelError(f"APB read of 0x{address:03x} in setup cycle {setup_cycle} returned PSLVERR {error}, expected {int(expected_error)}")
        if error:
            return
        if expected is None:
            pass
        elif callable(expected):
            if not expected(value):
                raise ModelError(f"APB read of 0x{address:03x} in setup cycle {setup_cycle} returned 0x{value:08x}, which the model does not allow")
        elif value != expected:
            raise ModelError(f"APB read of 0x{address:03x} in setup cycle {setup_cycle} returned 0x{value:08x}, expected 0x{expected:08x}")
        self._narrow_after_read(setup_cycle, address, value)

    def _narrow_after_read(self, setup_cycle: int, address: int, value: int) -> None:
        if address == REG_STATUS and not value & STATUS_BUSY and self.command_op is not None and self.command_edge < setup_cycle:
            self._command_finished(setup_cycle)
        if address == REG_ERR_INFO and self.error_log:
            record = self.error_log[0]
            record.keys = {key for key in record.keys if key[0] == value >> 16 & 0x3FF}
        if address == REG_ERR_BLOCK and self.error_log:
            record = self.error_log[0]
            record.keys = {key for key in record.keys if 2 * key[1] == value}

    def _status_check(self, setup_cycle: int):
        outstanding = self.outstanding_in_cycle(setup_cycle - 1)
        busy = self._busy_state(setup_cycle)
        busy_now = self.outstanding_in_cycle(setup_cycle)

        def check(value: int) -> bool:
            if value >> STATUS_OUTSTANDING_SHIFT & STATUS_OUTSTANDING_MASK != outstanding:
                return False
            if value & ~(STATUS_IDLE | STATUS_BUSY | STATUS_OUTSTANDING_MASK << STATUS_OUTSTANDING_SHIFT):
                return False
            seen_busy = bool(value & STATUS_BUSY)
            if busy is not None and seen_busy != busy:
                return False
            if value & STATUS_IDLE and (seen_busy or outstanding or busy_now):
                return False
            return True

        return check

    # Counters

    def counter_value(self, name: str) -> Optional[int]:
        """Exact value at idle, or None where only the identities decide."""
        base = self.cleared[name]
        if name == "lookup":
            return (self.totals["lookup"] - base["lookup"]) & mask(COUNTER_W)
        if name == "bus_error":
            return (self.totals["bus_error"] - base["bus_error"]) & mask(COUNTER_W)
        return None

    def _counter_check(self, name: str):
        # Counters lag their events outside idle, so a single read is not
        # judged. check_counters takes the five at idle.
        return None

    def check_counters(self, values: dict[str, int]) -> None:
        """The five counters read while STATUS.IDLE is 1 with every response
        taken, and every clear made at idle too."""
        hit, miss, merge = values["hit"], values["miss"], values["merge"]
        for name in ("lookup", "bus_error"):
            if values[name] != self.counter_value(name):
                raise ModelError(f"CNT_{name.upper()} reads {values[name]}, the model counts {self.counter_value(name)}")

        def since(name: str, total: str) -> int:
            return self.totals[total] - self.cleared[name][total]

        answered = since("hit", "answered_tlb_or_read")
        if since("hit", "answered_tlb_or_read") != since("miss", "answered_tlb_or_read"):
            raise ModelError("CNT_HIT and CNT_MISS were cleared at different times, so their sum cannot be checked")
        if (hit + miss) & mask(COUNTER_W) != answered & mask(COUNTER_W):
            raise ModelError(f"CNT_HIT {hit} plus CNT_MISS {miss} is not the {answered} lookups answered OK, NOT_MAPPED or BUS_ERROR")
        if miss < since("miss", "answered_read_only"):
            raise ModelError(f"CNT_MISS {miss} is below the {since('miss', 'answered_read_only')} lookups answered NOT_MAPPED or BUS_ERROR")
        reads = since("miss", "ar")
        if since("merge", "ar") == reads and (miss - merge) & mask(COUNTER_W) != reads & mask(COUNTER_W):
            raise ModelError(f"CNT_MISS {miss} minus CNT_MERGE {merge} is not the {reads} AR handshakes")
        if merge > miss:
            raise ModelError(f"CNT_MERGE {merge} exceeds CNT_MISS {miss}")

    def check_log_identity(self, level: int, dropped: int, bus_errors: int) -> None:
        if dropped < ERR_DROPPED_MAX and level + dropped != bus_errors:
            raise ModelError(f"ERR_LEVEL {level} plus ERR_DROPPED {dropped} is not CNT_BUS_ERROR {bus_errors}")

    # Queries for the testbench

    def unanswered(self) -> list[Lookup]:
        return list(self.pending.values())

    def in_flight(self) -> bool:
        return bool(self.pending or self.outstanding or self.in_progress is not None or self.command_op is not None)

    def gen_of(self, seq: int) -> int:
        return self.generation[seq]

    def legal_addresses(self, lookup: Lookup) -> set[int]:
        """Pair addresses that a read for the lookup may carry."""
        params = self.params
        addresses = set()
        for index in range(lookup.first, lookup.last + 1):
            inv = self.invalidations[index]
            if inv.covers(lookup.seq, lookup.block):
                entry = self.entry_under(lookup.seq, index)
                if entry.answer(params, lookup.block) is None:
                    addresses.add(pair_address(params, entry.base, lookup.block))
        return addresses


def write_entry_fields(params: Params, base: int, capacity: int, enabled: bool) -> list[tuple[int, int]]:
    """APB writes of the data registers for a WRITE command, before CMD."""
    writes = [(REG_DIR_BASE_LO, base & 0xFFFF_FFC0)]
    if params.addr_w > 32:
        writes.append((REG_DIR_BASE_HI, base >> 32 & mask(params.addr_w - 32)))
    writes.append((REG_DIR_CAPACITY, capacity & mask(params.block_w + 1)))
    writes.append((REG_DIR_CTRL, int(enabled)))
    return writes


def command_word(op: CmdOp, kind: int = 0) -> int:
    return int(op) | (kind & 3) << CMD_KIND_SHIFT


