"""Reference model of the register block of the Tilefish-KVPA allocator."""

from __future__ import annotations

from dataclasses import dataclass
from enum import Enum
from typing import Iterable, Optional, Sequence

from tkv_model import BuddyModel, Status

DATA_W = 32
ADDR_SPACE = 1 << 12
WORD_MASK = (1 << DATA_W) - 1

# Register map
ID = 0x000
PARAMS = 0x004
STATUS = 0x008
CTRL = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
WMARK_STATUS = 0x018
ERR_LEVEL = 0x020
ERR_DROPPED = 0x024
ERR_INFO = 0x028
ERR_PAGE = 0x02C
ERR_POP = 0x030
RSV_BASE = 0x040
RSV_COUNT = 0x060
FREE = 0x100
WMARK = 0x140
AVAIL = 0x180

# ID fields, with the release of the interface
ID_BLOCK_SHIFT = 16
ID_MAJOR_SHIFT = 8
ID_MINOR_SHIFT = 0
ID_BLOCK = 0x544B
VERSION_MAJOR = 0
VERSION_MINOR = 9
ID_VALUE = ID_BLOCK << ID_BLOCK_SHIFT | VERSION_MAJOR << ID_MAJOR_SHIFT | VERSION_MINOR << ID_MINOR_SHIFT

STATUS_INIT_BUSY = 1 << 0
STATUS_IDLE = 1 << 1
CTRL_REINIT = 1 << 0

# Interrupt events
IRQ_ERROR = 1 << 0
IRQ_DROPPED = 1 << 1
IRQ_LOW_WATER = 1 << 2
IRQ_INIT_DONE = 1 << 3
IRQ_ALL = IRQ_ERROR | IRQ_DROPPED | IRQ_LOW_WATER | IRQ_INIT_DONE

LOG_DEPTH = 8
DROPPED_MAX = 255
RSV_MAX = 8
ORDER_SLOTS = 16

# Statuses that leave a record, and where the block finds them
DECODE_ERRORS = (Status.BAD_REQUEST, Status.BAD_RANGE, Status.MISALIGNED)
CHECK_ERRORS = (Status.NOT_ALLOCATED, Status.WRONG_ORDER)


class Access(Enum):
    RO = "RO"
    RW = "RW"
    W1C = "W1C"


def strobe_mask(strobe: int) -> int:
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


def merge_bytes(old: int, data: int, strobe: int) -> int:
    lanes = strobe_mask(strobe)
    return (old & ~lanes | data & lanes) & WORD_MASK


@dataclass(frozen=True)
class Register:
    name: str
    address: int
    access: Access
    # Bits that hold state or read back, zero for registers that only act
    mask: int


@dataclass(frozen=True)
class ErrorRecord:
    status: int
    stream: int
    order: int
    tag: int
    page: int
    accept_cycle: int
    # First cycle the response was valid, an upper bound on when a check error is found
    response_cycle: int

    @property
    def decode(self) -> bool:
        return self.status in DECODE_ERRORS

    @property
    def info(self) -> int:
        return (self.status & 0x7) | (self.stream & 0x7) << 4 | (self.order & 0xF) << 8 | (self.tag & 0xFFFF) << 16

    def describe(self) -> str:
        return (
            f"{Status(self.status).name} stream {self.stream} order {self.order} tag {self.tag} "
            f"page 0x{self.page:x} accepted at cycle {self.accept_cycle}"
        )


def precedes(first: ErrorRecord, second: ErrorRecord) -> bool:
    """True when the first record must be found ahead of the second. Decode
    errors are found at acceptance and check errors after it, by the cycle
    their response is valid at the latest."""
    if first.decode == second.decode or first.decode:
        return first.accept_cycle < second.accept_cycle
    return first.response_cycle < second.accept_cycle


def decode_info(value: int) -> tuple[int, int, int, int]:
    return value & 0x7, value >> 4 & 0x7, value >> 8 & 0xF, value >> 16 & 0xFFFF


class ErrorLog:
    """FIFO of error records with its drop counter. Records that arrive
    together may enter in any order that respects precedes(), so the tail of
    the log can hold one of several sets until it is read."""

    def __init__(self) -> None:
        self.entries: list[ErrorRecord] = []
        self.pool: list[ErrorRecord] = []
        self.pool_admitted = 0
        self.dropped = 0

    @property
    def level(self) -> int:
        return len(self.entries) + self.pool_admitted

    def arrive(self, records: Sequence[ErrorRecord]) -> tuple[int, int]:
        """Add every record found since the last call and return how many
        entered the log and how many were dropped."""
        if self.pool and records:
            raise ValueError("read the records of the last arrival before adding more")
        records = sorted(records, key=lambda record: record.accept_cycle)
        admitted = min(len(records), LOG_DEPTH - self.level)
        dropped = len(records) - admitted
        self.dropped = min(DROPPED_MAX, self.dropped + dropped)
        if admitted == 0:
            return admitted, dropped
        if self._totally_ordered(records):
            self.entries.extend(records[:admitted])
            return admitted, dropped
        self.pool = list(records)
        self.pool_admitted = admitted
        return admitted, dropped

    @staticmethod
    def _totally_ordered(records: Sequence[ErrorRecord]) -> bool:
        return all(precedes(a, b) for a, b in zip(records, records[1:]))

    def head_options(self) -> list[ErrorRecord]:
        if self.entries:
            return [self.entries[0]]
        if self.pool_admitted == 0:
            return []
        return [r for r in self.pool if not any(precedes(other, r) for other in self.pool if other is not r)]

    def pop(self, info: int, page: int) -> Optional[str]:
        """Remove the head that matches what ERR_INFO and ERR_PAGE showed.
        Returns a description of the mismatch, or None."""
        options = self.head_options()
        if not options:
            if info or page:
                return f"empty log shows ERR_INFO 0x{info:08x} ERR_PAGE 0x{page:08x}, both should read zero"
            return None
        for record in options:
            if record.info == info and record.page == page:
                if self.entries:
                    self.entries.pop(0)
                else:
                    self.pool.remove(record)
                    self.pool_admitted -= 1
                    if self.pool_admitted == 0:
                        self.pool = []
                return None
        status, stream, order, tag = decode_info(info)
        wanted = "; ".join(f"0x{r.info:08x}/0x{r.page:08x} ({r.describe()})" for r in options)
        return (
            f"ERR_INFO 0x{info:08x} (status {status} stream {stream} order {order} tag {tag}) ERR_PAGE 0x{page:08x}, "
            f"expected one of {wanted}"
        )

    def pop_head(self) -> ErrorRecord:
        options = self.head_options()
        if len(options) != 1:
            raise ValueError(f"the head of the log is not known: {len(options)} candidates")
        record = options[0]
        if self.pop(record.info, record.page) is not None:
            raise AssertionError("the known head did not pop")
        return record

    def clear_dropped(self) -> None:
        self.dropped = 0

    def reset(self) -> None:
        self.__init__()


class RegisterModel:
    """Register contents that follow from the build, the writes and the
    buddy model. STATUS and CTRL are checked by the tests around each
    operation, so the model gives their values at rest only."""

    def __init__(self, num_pages: int, max_order: int, num_streams: int, num_rsv: int, rsp_slots: int, reserved: Iterable[tuple[int, int]] = ()):
        if not 1 <= num_rsv <= RSV_MAX:
            raise ValueError(f"NUM_RSV must be 1 to {RSV_MAX}, got {num_rsv}")
        self.num_pages = num_pages
        self.page_bits = num_pages.bit_length() - 1
        self.max_order = max_order
        self.num_streams = num_streams
        self.num_rsv = num_rsv
        self.rsp_slots = rsp_slots
        ranges = list(reserved)
        if len(ranges) > num_rsv:
            raise ValueError(f"{len(ranges)} reserved ranges do not fit NUM_RSV {num_rsv}")
        self.parameter_ranges = ranges + [(0, 0)] * (num_rsv - len(ranges))
        self.wmark_mask = (1 << (self.page_bits + 1)) - 1
        self.registers = self._build_map()
        self.by_address = {register.address: register for register in self.registers}
        self.log = ErrorLog()
        self.reset()

    def _build_map(self) -> list[Register]:
        registers = [
            Register("ID", ID, Access.RO, WORD_MASK),
            Register("PARAMS", PARAMS, Access.RO, WORD_MASK),
            Register("STATUS", STATUS, Access.RO, STATUS_INIT_BUSY | STATUS_IDLE),
            Register("CTRL", CTRL, Access.RW, CTRL_REINIT),
            Register("IRQ_STATUS", IRQ_STATUS, Access.W1C, IRQ_ALL),
            Register("IRQ_ENABLE", IRQ_ENABLE, Access.RW, IRQ_ALL),
            Register("WMARK_STATUS", WMARK_STATUS, Access.RO, (1 << self.max_order) - 1),
            Register("ERR_LEVEL", ERR_LEVEL, Access.RO, 0xF),
            Register("ERR_DROPPED", ERR_DROPPED, Access.RW, 0xFF),
            Register("ERR_INFO", ERR_INFO, Access.RO, WORD_MASK),
            Register("ERR_PAGE", ERR_PAGE, Access.RO, WORD_MASK),
            Register("ERR_POP", ERR_POP, Access.RW, 0),
        ]
        for i in range(self.num_rsv):
            registers.append(Register(f"RSV_BASE_{i}", RSV_BASE + 4 * i, Access.RW, WORD_MASK))
            registers.append(Register(f"RSV_COUNT_{i}", RSV_COUNT + 4 * i, Access.RW, WORD_MASK))
        for m in range(self.max_order):
            registers.append(Register(f"FREE_{m}", FREE + 4 * m, Access.RO, WORD_MASK))
            registers.append(Register(f"WMARK_{m}", WMARK + 4 * m, Access.RW, self.wmark_mask))
            registers.append(Register(f"AVAIL_{m}", AVAIL + 4 * m, Access.RO, WORD_MASK))
        return sorted(registers, key=lambda register: register.address)

    def reset(self) -> None:
        """State after a reset and the initialization that follows it."""
        self.irq_enable = 0
        self.wmark = [0] * self.max_order
        self.rsv_base = [base for base, _ in self.parameter_ranges]
        self.rsv_count = [count for _, count in self.parameter_ranges]
        # A build keeps the ranges of its start, so range writes during it
        # change the registers and not the pool
        self.build_ranges = list(self.parameter_ranges)
        self.building = False
        self.log.reset()
        # Interrupt bits that must be set, and those that may be set after traffic
        self.irq_must = IRQ_INIT_DONE
        self.irq_may = 0

    def reset_in_build(self) -> None:
        """State from a reset until the build that follows it ends, for a
        test that writes registers while that build runs. init_done() ends it."""
        self.reset()
        self.building = True
        self.irq_must = 0

    # Address decode

    def name(self, address: int) -> str:
        register = self.by_address.get(address)
        return register.name if register else f"0x{address:03x}"

    def mapped(self, address: int) -> bool:
        return address in self.by_address

    def unmapped_addresses(self) -> list[int]:
        return [address for address in range(0, ADDR_SPACE, 4) if address not in self.by_address]

    def slverr(self, address: int, write: bool) -> bool:
        if address % 4 or address not in self.by_address:
            return True
        return write and self.by_address[address].access == Access.RO

    # Derived values

    @property
    def params(self) -> int:
        return self.page_bits | self.max_order << 8 | (self.num_streams - 1) << 12 | self.num_rsv << 16 | self.rsp_slots << 20

    @property
    def ranges(self) -> list[tuple[int, int]]:
        return list(zip(self.rsv_base, self.rsv_count))

    def pool_model(self) -> BuddyModel:
        """Buddy model whose initial pool is the one the range registers give."""
        return BuddyModel(self.num_pages, self.max_order, reserved=self.ranges)

    def build_model(self) -> BuddyModel:
        """Buddy model whose initial pool is the one of the last build started."""
        return BuddyModel(self.num_pages, self.max_order, reserved=self.build_ranges)

    def avail(self, pool: BuddyModel, order: int) -> int:
        return sum(pool.free_count(j) << (j - order) for j in range(order, self.max_order))

    def wmark_status(self, pool: BuddyModel) -> int:
        value = 0
        for m in range(self.max_order):
            if self.avail(pool, m) < self.wmark[m]:
                value |= 1 << m
        return value

    def note_low_water(self, pool: BuddyModel) -> None:
        if self.wmark_status(pool):
            self.irq_must |= IRQ_LOW_WATER

    def expected(self, address: int, pool: BuddyModel) -> Optional[int]:
        """Value at rest (initialized, no request in the engine, AVAIL settled),
        or None where it is not a single value."""
        if address == ID:
            return ID_VALUE
        if address == PARAMS:
            return self.params
        if address == STATUS:
            return STATUS_IDLE
        if address in (CTRL, ERR_POP):
            return 0
        if address == IRQ_STATUS:
            return None
        if address == IRQ_ENABLE:
            return self.irq_enable
        if address == WMARK_STATUS:
            return self.wmark_status(pool)
        if address == ERR_LEVEL:
            return self.log.level
        if address == ERR_DROPPED:
            return self.log.dropped
        if address in (ERR_INFO, ERR_PAGE):
            options = self.log.head_options()
            if not options:
                return 0
            if len(options) > 1:
                return None
            return options[0].info if address == ERR_INFO else options[0].page
        if RSV_BASE <= address < RSV_BASE + 4 * self.num_rsv:
            return self.rsv_base[(address - RSV_BASE) // 4]
        if RSV_COUNT <= address < RSV_COUNT + 4 * self.num_rsv:
            return self.rsv_count[(address - RSV_COUNT) // 4]
        if FREE <= address < FREE + 4 * self.max_order:
            return pool.free_count((address - FREE) // 4)
        if WMARK <= address < WMARK + 4 * self.max_order:
            return self.wmark[(address - WMARK) // 4]
        if AVAIL <= address < AVAIL + 4 * self.max_order:
            return self.avail(pool, (address - AVAIL) // 4)
        raise ValueError(f"address 0x{address:03x} is not a register")

    def irq_check(self, value: int) -> Optional[str]:
        if value & ~IRQ_ALL:
            return f"IRQ_STATUS 0x{value:x} has bits above bit 3"
        missing = self.irq_must & ~value
        extra = value & ~(self.irq_must | self.irq_may)
        if missing or extra:
            return f"IRQ_STATUS 0x{value:x}, expected bits 0x{self.irq_must:x} set and no bit outside 0x{self.irq_must | self.irq_may:x}"
        return None

    # Writes

    def write(self, address: int, data: int, strobe: int, pool: BuddyModel) -> dict:
        """Apply a write that the block accepts and return its side effects:
        reinit, taken, pop and the interrupt bits it clears. The caller
        brings the model to the access cycle of the write first, with
        init_done() for a build that ended by then."""
        if self.slverr(address, write=True):
            return {}
        lanes = data & strobe_mask(strobe)
        effects: dict = {}
        if address == CTRL:
            effects["reinit"] = bool(lanes & CTRL_REINIT)
            # A REINIT whose access cycle finds INIT_BUSY at 1 is ignored, in
            # the build after a reset as in one started by a REINIT
            effects["taken"] = effects["reinit"] and not self.building
            if effects["taken"]:
                self.building = True
                self.build_ranges = self.ranges
        elif address == IRQ_STATUS:
            cleared = lanes & IRQ_ALL
            effects["cleared"] = cleared
            self.irq_must &= ~cleared
            self.irq_may &= ~cleared
            # A level that is still low reports again in the cycle of the write
            if cleared & IRQ_LOW_WATER and self.wmark_status(pool):
                self.irq_must |= IRQ_LOW_WATER
        elif address == IRQ_ENABLE:
            self.irq_enable = merge_bytes(self.irq_enable, data, strobe) & IRQ_ALL
        elif address == ERR_DROPPED:
            if strobe & 1:
                self.log.clear_dropped()
        elif address == ERR_POP:
            effects["pop"] = bool(lanes & 1)
        elif RSV_BASE <= address < RSV_BASE + 4 * self.num_rsv:
            i = (address - RSV_BASE) // 4
            self.rsv_base[i] = merge_bytes(self.rsv_base[i], data, strobe)
        elif RSV_COUNT <= address < RSV_COUNT + 4 * self.num_rsv:
            i = (address - RSV_COUNT) // 4
            self.rsv_count[i] = merge_bytes(self.rsv_count[i], data, strobe)
        elif WMARK <= address < WMARK + 4 * self.max_order:
            m = (address - WMARK) // 4
            self.wmark[m] = merge_bytes(self.wmark[m], data, strobe) & self.wmark_mask
            self.note_low_water(pool)
        return effects

    # Events

    def errors_found(self, records: Sequence[ErrorRecord]) -> tuple[int, int]:
        admitted, dropped = self.log.arrive(records)
        if admitted:
            self.irq_must |= IRQ_ERROR
        if dropped:
            self.irq_must |= IRQ_DROPPED
        return admitted, dropped

    def init_done(self) -> None:
        self.irq_must |= IRQ_INIT_DONE
        self.building = False


def error_record(ticket) -> Optional[ErrorRecord]:
    """Record that an answered ticket of the testbench leaves in the log."""
    if ticket.expected_status not in DECODE_ERRORS + CHECK_ERRORS:
        return None
    request = ticket.request
    return ErrorRecord(
        status=int(ticket.expected_status),
        stream=ticket.stream,
        order=request.order & 0xF,
        tag=request.tag,
        page=request.page & WORD_MASK,
        accept_cycle=ticket.accept_cycle,
        response_cycle=ticket.response_cycle,
    )
