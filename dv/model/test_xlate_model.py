"""Hand-worked checks of the translation unit's reference model."""

from __future__ import annotations

import pytest

from tkv_xlate_model import (
    CTRL_ENABLE,
    CTRL_RESET,
    ID_VALUE,
    IRQ_BUS_ERROR,
    IRQ_CMD_DONE,
    IRQ_DROPPED,
    IRQ_PROTOCOL,
    REG_CMD,
    REG_CNT_LOOKUP,
    REG_CTRL,
    REG_DIR_BASE_HI,
    REG_DIR_BASE_LO,
    REG_DIR_CAPACITY,
    REG_DIR_CTRL,
    REG_DIR_GEN,
    REG_DIR_INDEX,
    REG_ERR_BLOCK,
    REG_ERR_DROPPED,
    REG_ERR_INFO,
    REG_ERR_LEVEL,
    REG_ERR_POP,
    REG_ID,
    REG_INV_BLOCK,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PARAMS,
    REG_STATUS,
    REG_TLB_PARAMS,
    STATUS_BUSY,
    CmdOp,
    ErrKind,
    InvKind,
    ModelError,
    Params,
    Resp,
    Status,
    TableMemory,
    XlateModel,
    command_word,
    entry_value,
    pair_address,
    set_hash,
    set_index,
    write_entry_fields,
)

OK = Status.OK
NOT_MAPPED = Status.NOT_MAPPED
RANGE = Status.RANGE
SEQ_OFF = Status.SEQ_OFF
BUS_ERROR = Status.BUS_ERROR


def pair_data(even: int, odd: int) -> int:
    return even | odd << 32


class Bench:
    """The model with an edge count and the register steps that software
    takes, each APB access on its own edge."""

    def __init__(self, params: Params = Params()):
        self.params = params
        self.model = XlateModel(params)
        self.edge = 10
        self.last_beat = 0
        self.model.reset(self.edge)

    def step(self, edges: int = 1) -> int:
        for _ in range(edges):
            self.model.end_edge(self.edge)
            self.edge += 1
        return self.edge

    def write(self, address: int, data: int, error: int = 0, strobe: int = 0xF) -> int:
        self.step(2)
        self.model.apb_write(self.edge, address, data, strobe, error)
        return self.edge

    def read(self, address: int, value: int, error: int = 0) -> None:
        """The setup cycle ends at the next edge, and sees every edge before it."""
        self.step()
        self.model.check_read(self.edge, address, value, error)
        self.step()

    def status(self, busy: bool, outstanding: int = 0, idle: bool = False) -> None:
        self.read(REG_STATUS, int(idle) | int(busy) << 1 | outstanding << 8)

    def command(self, op: CmdOp, kind: int = 0) -> int:
        """A command, then STATUS polled until BUSY reads 0. Returns the command edge."""
        edge = self.write(REG_CMD, command_word(op, kind))
        outstanding = self.model.outstanding_in_cycle
        self.status(busy=True, outstanding=outstanding(self.edge))
        self.status(busy=False, outstanding=outstanding(self.edge))
        return edge

    def enable(self) -> int:
        return self.write(REG_CTRL, CTRL_RESET | CTRL_ENABLE)

    def directory(self, seq: int, base: int, capacity: int, enabled: bool = True) -> int:
        """A WRITE command, then STATUS polled until BUSY reads 0. Returns the command edge."""
        self.write(REG_DIR_INDEX, seq)
        for address, value in write_entry_fields(self.params, base, capacity, enabled):
            self.write(address, value)
        return self.command(CmdOp.WRITE)

    def lookup(self, port: int, tag: int, seq: int, block: int):
        self.step()
        return self.model.accept_lookup(self.edge, port, tag, seq, block)

    def ar(self, arid: int, address: int):
        self.step()
        return self.model.ar_handshake(self.edge, arid, address)

    def beat(self, rid: int, data: int, resp: int = Resp.OKAY, last: int = 1):
        self.step()
        self.last_beat = self.edge
        return self.model.r_beat(self.edge, rid, data, resp, last)

    def answer(self, lookup, status: Status, page: int = 0, hold: int = 0):
        """The response at the earliest edge that the pipeline allows: the
        hit latency after acceptance, and 3 edges after the last beat."""
        self.step()
        while self.edge < max(lookup.accept_edge + 6, self.last_beat + 3) or not self.model.enabled_between(
            lookup.accept_edge + 1, self.edge - 5
        ):
            self.step()
        self.model.show_response(self.edge, lookup.port, lookup.tag, int(status), page)
        self.step(hold)
        return self.model.take_response(self.edge, lookup.port, lookup.tag)


@pytest.fixture
def bench() -> Bench:
    b = Bench()
    b.enable()
    return b


# Addressing and set index


def test_spec_examples_of_address_and_set():
    params = Params()
    assert pair_address(params, 0x1000, 11) == 0x1028
    assert set_hash(params, 3) == 0b110000
    assert set_index(params, 3, 5) == 53


def test_set_hash_folds_past_set_width():
    # SET_W 4 and SEQ_W 10: bits 0, 4 and 8 of the sequence all land on bit 3
    params = Params(tlb_sets=16, seq_w=10)
    assert set_hash(params, 1 << 0) == 0b1000
    assert set_hash(params, 1 << 4) == 0b1000
    assert set_hash(params, (1 << 0) | (1 << 4)) == 0
    assert set_hash(params, 1 << 9) == 0b0100


def test_pair_address_wraps_at_addr_width():
    params = Params(addr_w=32)
    assert pair_address(params, 0xFFFF_FFC0, 16) == 0x0000_0000


def test_memory_pair_is_little_endian():
    memory = TableMemory(40)
    memory.map(0x1000, 10, 0x12345)
    memory.write_entry(0x1000, 11, entry_value(0x54321, mapped=False, ignored=0x7FF))
    data = memory.read_pair(0x1028)
    assert data & 0xFFFF_FFFF == 0x8001_2345
    assert data >> 32 == 0x7FF5_4321
    with pytest.raises(ValueError):
        memory.read_pair(0x1004)


def test_parameter_ranges():
    with pytest.raises(ValueError):
        Params(tlb_sets=48)
    with pytest.raises(ValueError):
        Params(num_mshr=1)
    with pytest.raises(ValueError):
        Params(tlb_ways=3)


# Registers


def test_reset_values_and_identity():
    b = Bench(Params(num_ports=1, tlb_sets=16, num_mshr=2, rsp_depth=4))
    b.read(REG_ID, ID_VALUE)
    b.read(REG_PARAMS, 0x0 | 7 << 4 | 8 << 8 | 16 << 16 | 40 << 24)
    b.read(REG_TLB_PARAMS, 4 | 4 << 4 | 1 << 8 | 3 << 12 | 4 << 16)
    b.read(REG_CTRL, 0x30)
    b.read(REG_IRQ_ENABLE, 0)
    b.read(REG_DIR_INDEX, 0)
    b.read(REG_ERR_LEVEL, 0)
    b.read(REG_ERR_INFO, 0)
    b.status(busy=False)
    with pytest.raises(ModelError):
        b.read(REG_CTRL, 0x31)


def test_bad_accesses_return_pslverr():
    b = Bench()
    b.write(REG_ID, 1, error=1)
    b.write(REG_STATUS, 1, error=1)
    b.write(0x01C, 1, error=1)
    b.write(REG_CTRL + 2, 1, error=1)
    b.read(0x054, 0, error=1)
    # OP 3 with KIND 3 is refused, OP 3 with KIND 2 is ALL
    b.write(REG_CMD, command_word(CmdOp.INVALIDATE, 3), error=1)
    with pytest.raises(ModelError):
        b.write(REG_ID, 1, error=0)


def test_strobes_and_field_masks():
    b = Bench(Params(addr_w=36, block_w=10))
    b.write(REG_DIR_BASE_LO, 0xFFFF_FFFF)
    b.read(REG_DIR_BASE_LO, 0xFFFF_FFC0)
    b.write(REG_DIR_BASE_HI, 0xFF)
    b.read(REG_DIR_BASE_HI, 0xF)
    b.write(REG_DIR_CAPACITY, 0xFFFF)
    b.read(REG_DIR_CAPACITY, 0x7FF)
    b.write(REG_CTRL, 0x0000_0571, strobe=0x1)
    b.read(REG_CTRL, 0x71)
    b.write(REG_CTRL, 0x0000_0571, strobe=0x2)
    b.read(REG_CTRL, 0x571)


def test_commands_while_busy_are_refused(bench):
    b = bench
    b.write(REG_DIR_INDEX, 4)
    cmd = b.write(REG_CMD, command_word(CmdOp.INVALIDATE, InvKind.SEQ))
    assert cmd == b.edge
    # The next access cycle is the second after the command, and BUSY reads
    # 1 from the first, but the done time of a command is not known to the
    # testbench, so only the PSLVERR it sees tells whether it is done
    b.write(REG_DIR_INDEX, 5, error=1)
    b.read(REG_DIR_INDEX, 4)
    b.status(busy=True)
    b.status(busy=False)
    b.write(REG_DIR_INDEX, 5)
    b.read(REG_DIR_INDEX, 5)


def test_guarded_write_in_cycle_after_command_is_refused(bench):
    b = bench
    edge = b.write(REG_CMD, command_word(CmdOp.INVALIDATE, InvKind.ALL))
    b.step()
    with pytest.raises(ModelError):
        b.model.apb_write(edge + 1, REG_INV_BLOCK, 3, 0xF, 0)


def test_channel_invalidation_busy_window(bench):
    b = bench
    b.step()
    t = b.edge
    b.model.accept_invalidation(t, InvKind.ALL, 0, 0)
    # BUSY is 0 in the acceptance cycle and 1 from the next
    b.model.apb_write(t, REG_DIR_INDEX, 1, 0xF, 0)
    b.step(2)
    b.model.apb_write(b.edge, REG_CMD, command_word(CmdOp.INVALIDATE, InvKind.ALL), 0xF, 1)
    with pytest.raises(ModelError):
        b.model.apb_write(b.edge, REG_DIR_INDEX, 1, 0xF, 0)
    b.step()
    b.model.inv_done(b.edge)
    # BUSY is 0 in the cycle of the pulse
    with pytest.raises(ModelError):
        b.model.apb_write(b.edge, REG_DIR_INDEX, 2, 0xF, 1)
    b.model.apb_write(b.edge, REG_DIR_INDEX, 2, 0xF, 0)
    b.read(REG_DIR_INDEX, 2)


def test_read_command_loads_entry_and_generation(bench):
    b = bench
    b.directory(6, 0x12_3456_7840, 300)
    b.write(REG_DIR_INDEX, 6)
    b.command(CmdOp.INVALIDATE, InvKind.SEQ)
    for address in (REG_DIR_BASE_LO, REG_DIR_BASE_HI, REG_DIR_CAPACITY, REG_DIR_CTRL):
        b.write(address, 0)
    b.command(CmdOp.READ)
    b.read(REG_DIR_BASE_LO, 0x3456_7840)
    b.read(REG_DIR_BASE_HI, 0x12)
    b.read(REG_DIR_CAPACITY, 300)
    b.read(REG_DIR_CTRL, 1)
    # The WRITE and the SEQ each stepped the generation
    b.read(REG_DIR_GEN, 2)
    with pytest.raises(ModelError):
        b.read(REG_DIR_GEN, 1)


def test_read_command_is_done_within_six_cycles(bench):
    b = bench
    b.write(REG_DIR_INDEX, 9)
    edge = b.write(REG_CMD, command_word(CmdOp.READ))
    # An unwritten entry reads ENABLE 0 and its generation
    b.step(8)
    b.model.check_read(edge + 7, REG_DIR_GEN, 0, 0)
    b.model.check_read(edge + 7, REG_DIR_CTRL, 0, 0)
    with pytest.raises(ModelError):
        b.model.check_read(edge + 7, REG_STATUS, STATUS_BUSY, 0)


# Lookups, statuses and reads


def test_miss_is_answered_from_its_read(bench):
    b = bench
    b.directory(2, 0x4000, 64)
    lookup = b.lookup(0, 7, 2, 11)
    read = b.ar(0, 0x4028)
    assert read.keys == {(2, 5)}
    kind, _ = b.beat(0, pair_data(entry_value(0x100), entry_value(0x2ABCD)))
    assert kind == ErrKind.NONE
    b.answer(lookup, OK, 0x2ABCD)


def test_wrong_page_and_wrong_half_are_caught(bench):
    b = bench
    b.directory(2, 0x4000, 64)
    lookup = b.lookup(0, 7, 2, 11)
    b.ar(0, 0x4028)
    b.beat(0, pair_data(entry_value(0x100), entry_value(0x200)))
    with pytest.raises(ModelError):
        b.answer(lookup, OK, 0x100)


def test_ar_address_must_serve_a_waiting_lookup(bench):
    b = bench
    b.directory(2, 0x4000, 64)
    b.lookup(0, 7, 2, 11)
    with pytest.raises(ModelError):
        b.ar(0, 0x4020)


def test_ar_id_rules(bench):
    b = bench
    b.directory(2, 0x4000, 64)
    b.lookup(0, 1, 2, 0)
    b.lookup(0, 2, 2, 2)
    b.ar(1, 0x4000)
    with pytest.raises(ModelError):
        b.ar(1, 0x4008)
    with pytest.raises(ModelError):
        b.ar(8, 0x4008)


def test_status_precedence(bench):
    b = bench
    b.directory(1, 0x8000, 10, enabled=False)
    b.directory(2, 0x9000, 10)
    off = b.lookup(0, 1, 1, 20)
    b.answer(off, SEQ_OFF)
    edge = b.lookup(0, 2, 2, 10)
    b.answer(edge, RANGE)
    inside = b.lookup(0, 3, 2, 9)
    with pytest.raises(ModelError):
        b.answer(inside, RANGE)


def test_capacity_above_limit_acts_as_limit():
    b = Bench(Params(block_w=8))
    b.enable()
    b.directory(0, 0x0, 0x1FF)
    last = b.lookup(0, 1, 0, 255)
    b.ar(0, 8 * 127)
    b.beat(0, pair_data(0, entry_value(5)))
    b.answer(last, OK, 5)


def test_disabled_sequence_answers_without_page(bench):
    b = bench
    lookup = b.lookup(0, 1, 3, 3)
    with pytest.raises(ModelError):
        b.answer(lookup, SEQ_OFF, 0x10)


def test_not_mapped_and_both_halves(bench):
    b = bench
    b.directory(0, 0x0, 16)
    even = b.lookup(0, 1, 0, 4)
    odd = b.lookup(1, 1, 0, 5)
    b.ar(0, 0x10)
    b.beat(0, pair_data(entry_value(0, mapped=False), entry_value(0x77)))
    b.answer(even, NOT_MAPPED)
    b.answer(odd, OK, 0x77)


@pytest.mark.parametrize(
    "resp,last,kind",
    [
        (Resp.SLVERR, 1, ErrKind.SLVERR),
        (Resp.DECERR, 1, ErrKind.DECERR),
        (Resp.EXOKAY, 1, ErrKind.EXOKAY),
        (Resp.OKAY, 0, ErrKind.NO_LAST),
        (Resp.SLVERR, 0, ErrKind.NO_LAST),
    ],
)
def test_error_beats_answer_every_waiter(bench, resp, last, kind):
    b = bench
    b.directory(3, 0x2000, 64)
    waiters = [b.lookup(port, 9, 3, 20 + (port & 1)) for port in range(4)]
    b.ar(2, 0x2050)
    seen, _ = b.beat(2, pair_data(entry_value(1), entry_value(2)), resp, last)
    assert seen == kind
    for lookup in waiters:
        b.answer(lookup, BUS_ERROR)
    b.read(REG_ERR_LEVEL, 1)
    b.read(REG_ERR_INFO, kind | 2 << 4 | 3 << 16)
    b.read(REG_ERR_BLOCK, 20)
    bit = IRQ_BUS_ERROR if kind in (ErrKind.SLVERR, ErrKind.DECERR) else IRQ_PROTOCOL
    # The WRITE command of the directory set CMD_DONE
    b.read(REG_IRQ_STATUS, bit | IRQ_CMD_DONE)


def test_error_read_is_not_an_answer_after_it(bench):
    b = bench
    b.directory(3, 0x2000, 64)
    first = b.lookup(0, 1, 3, 4)
    b.ar(0, 0x2010)
    b.beat(0, 0, Resp.SLVERR)
    b.answer(first, BUS_ERROR)
    # A lookup accepted after the error beat needs a read of its own
    again = b.lookup(0, 2, 3, 4)
    with pytest.raises(ModelError):
        b.answer(again, BUS_ERROR)


def test_bad_id_beat_is_logged_only(bench):
    b = bench
    b.directory(3, 0x2000, 64)
    lookup = b.lookup(0, 1, 3, 4)
    b.ar(0, 0x2010)
    kind, read = b.beat(5, pair_data(entry_value(1), 0))
    assert kind == ErrKind.BAD_ID and read is None
    # The record arrives at the edge after the beat
    b.read(REG_ERR_LEVEL, 0)
    b.read(REG_ERR_INFO, ErrKind.BAD_ID | 5 << 4)
    b.read(REG_ERR_BLOCK, 0)
    b.read(REG_IRQ_STATUS, IRQ_PROTOCOL | IRQ_CMD_DONE)
    # The lookup still waits, and its read still answers it
    b.beat(0, pair_data(entry_value(0x33), 0))
    b.answer(lookup, OK, 0x33)


def test_unused_status_codes_are_never_legal(bench):
    b = bench
    lookup = b.lookup(0, 1, 3, 3)
    with pytest.raises(ModelError):
        b.answer(lookup, 5)


def test_response_rules(bench):
    b = bench
    b.directory(0, 0x0, 8)
    lookup = b.lookup(0, 1, 0, 0)
    with pytest.raises(ModelError):
        b.model.accept_lookup(b.edge + 1, 0, 1, 0, 2)
    with pytest.raises(ModelError):
        b.model.show_response(b.edge + 2, 0, 2, 0, 0)
    with pytest.raises(ModelError):
        b.model.take_response(b.edge + 2, 0, 1)
    assert lookup.shown_edge is None


# Legal answers around invalidations


def cached_block_seven(b: Bench) -> None:
    """Block 7 of sequence 2 maps to 0x100 and a lookup has read it."""
    b.directory(2, 0x1000, 64)
    warm = b.lookup(0, 0, 2, 7)
    b.ar(0, 0x1018)
    b.beat(0, pair_data(0, entry_value(0x100)))
    b.answer(warm, OK, 0x100)


def test_spec_example_of_a_pair_invalidation(bench):
    b = bench
    cached_block_seven(b)
    m = b.model
    m.accept_lookup(998, 1, 1, 2, 7)
    m.accept_lookup(998, 4, 1, 2, 7)
    # Software has written 0x200 into the entry before the invalidation
    m.accept_invalidation(1000, InvKind.PAIR, 2, 6)
    m.accept_lookup(1000, 2, 1, 2, 7)
    m.accept_lookup(1000, 3, 1, 2, 7)
    m.ar_handshake(1001, 1, 0x1018)
    m.r_beat(1002, 1, pair_data(0, entry_value(0x200)), Resp.OKAY, 1)

    # A lookup accepted at 998 may return the old page while not yet done
    m.show_response(1004, 1, 1, int(OK), 0x100)
    m.take_response(1004, 1, 1)
    # A lookup accepted at 1000 must return the new one
    m.show_response(1006, 2, 1, int(OK), 0x100)
    with pytest.raises(ModelError):
        m.take_response(1006, 2, 1)
    m.show_response(1006, 3, 1, int(OK), 0x200)
    m.take_response(1006, 3, 1)

    # Done at 1009, so the second lookup of 998 taken then has the new page
    m.inv_done(1009)
    m.show_response(1009, 4, 1, int(OK), 0x100)
    with pytest.raises(ModelError):
        m.take_response(1009, 4, 1)


def test_no_old_page_after_done(bench):
    b = bench
    cached_block_seven(b)
    m = b.model
    a = b.edge + 1
    m.accept_lookup(a, 1, 1, 2, 7)
    m.accept_invalidation(a + 1, InvKind.PAIR, 2, 7)
    m.ar_handshake(a + 2, 1, 0x1018)
    m.r_beat(a + 3, 1, pair_data(0, entry_value(0x200)), Resp.OKAY, 1)
    m.show_response(a + 6, 1, 1, int(OK), 0x100)
    # The lookup was valid within five edges of the acceptance, so it was
    # picked before the invalidation, which cannot be done before it is taken
    with pytest.raises(ModelError):
        m.inv_done(a + 8)


def test_old_page_taken_at_done_edge_is_caught(bench):
    b = bench
    cached_block_seven(b)
    m = b.model
    a = b.edge + 1
    m.accept_lookup(a, 1, 1, 2, 7)
    m.accept_invalidation(a + 1, InvKind.PAIR, 2, 7)
    m.ar_handshake(a + 2, 1, 0x1018)
    m.r_beat(a + 3, 1, pair_data(0, entry_value(0x200)), Resp.OKAY, 1)
    m.show_response(a + 10, 1, 1, int(OK), 0x100)
    m.inv_done(a + 12)
    with pytest.raises(ModelError):
        m.take_response(a + 12, 1, 1)


def test_done_before_older_lookup_taken_is_caught(bench):
    b = bench
    cached_block_seven(b)
    m = b.model
    a = b.edge + 1
    m.accept_lookup(a, 1, 1, 2, 7)
    m.show_response(a + 6, 1, 1, int(OK), 0x100)
    m.accept_invalidation(a + 6, InvKind.ALL, 0, 0)
    with pytest.raises(ModelError):
        m.inv_done(a + 9)


def test_old_page_after_done_from_lookup_in_fifo(bench):
    """A lookup accepted before the invalidation, still in its FIFO at the
    pick, is not waited for and must see the new page if taken after done."""
    b = bench
    cached_block_seven(b)
    held = b.lookup(1, 1, 2, 7)
    b.step()
    b.model.accept_invalidation(b.edge, InvKind.PAIR, 2, 7)
    b.step(3)
    inv = b.model.inv_done(b.edge)
    assert b.model.done_bound(inv) >= b.edge
    b.ar(1, 0x1018)
    b.beat(1, pair_data(0, entry_value(0x200)))
    with pytest.raises(ModelError):
        b.answer(held, OK, 0x100)


def test_response_valid_before_invalidation_keeps_old_window(bench):
    b = bench
    cached_block_seven(b)
    m = b.model
    a = b.edge + 1
    lookup = m.accept_lookup(a, 1, 1, 2, 7)
    m.show_response(a + 6, 1, 1, int(OK), 0x100)
    # An invalidation accepted in the valid edge does not reach the lookup
    m.accept_invalidation(a + 6, InvKind.SEQ, 2, 0)
    assert lookup.last == lookup.first
    m.take_response(a + 8, 1, 1)


def test_done_bound_from_last_older_handshake(bench):
    b = bench
    cached_block_seven(b)
    m = b.model
    a = b.edge + 1
    lookup = m.accept_lookup(a, 1, 1, 2, 7)
    m.accept_invalidation(a + 1, InvKind.ALL, 0, 0)
    m.show_response(a + 6, 1, 1, int(OK), 0x100)
    m.take_response(a + 16, 1, 1)
    inv = m.inv_done(a + 19)
    assert inv.older_handshake == a + 16
    assert m.done_bound(inv) == a + 20
    assert lookup.answered_under is not None


def test_only_one_invalidation_at_a_time(bench):
    b = bench
    b.step()
    b.model.accept_invalidation(b.edge, InvKind.ALL, 0, 0)
    b.step()
    with pytest.raises(ModelError):
        b.model.accept_invalidation(b.edge, InvKind.ALL, 0, 0)
    with pytest.raises(ModelError):
        Bench().model.inv_done(50)


def test_entry_invalidation_against_miss_in_flight(bench):
    b = bench
    b.directory(4, 0x8000, 64)
    older = b.lookup(0, 1, 4, 12)
    b.ar(0, 0x8030)
    b.step()
    b.model.accept_invalidation(b.edge, InvKind.PAIR, 4, 13)
    newer = b.lookup(1, 1, 4, 13)
    # The lookup accepted after the invalidation starts a read of its own,
    # so two reads of the pair are outstanding together
    b.ar(1, 0x8030)
    b.beat(0, pair_data(entry_value(0xA), entry_value(0xB)))
    b.answer(older, OK, 0xA)
    with pytest.raises(ModelError):
        b.answer(newer, OK, 0xB)


def test_entry_invalidation_against_its_fill(bench):
    b = bench
    b.directory(4, 0x8000, 64)
    older = b.lookup(0, 1, 4, 12)
    b.ar(0, 0x8030)
    b.beat(0, pair_data(entry_value(0xA), entry_value(0xB)))
    # The invalidation meets the fill, and a lookup behind it reads again
    b.model.accept_invalidation(b.edge, InvKind.PAIR, 4, 12)
    newer = b.lookup(1, 1, 4, 12)
    b.ar(1, 0x8030)
    b.beat(1, pair_data(entry_value(0xC), entry_value(0xB)))
    b.answer(older, OK, 0xA)
    b.answer(newer, OK, 0xC)


def test_sequence_invalidation_with_lookups_in_fifo_and_in_flight(bench):
    b = bench
    b.directory(5, 0xA000, 64)
    flight = b.lookup(0, 1, 5, 2)
    b.ar(0, 0xA008)
    fifo = b.lookup(1, 1, 5, 3)
    b.step()
    edge = b.model.accept_invalidation(b.edge, InvKind.SEQ, 5, 0).accept_edge
    assert b.model.gen_of(5) == 2
    b.beat(0, pair_data(entry_value(0x10), entry_value(0x11)))
    b.answer(flight, OK, 0x10)
    # The lookup taken before the done may still come from the older read
    b.answer(fifo, OK, 0x11)
    b.step()
    b.model.inv_done(b.edge)
    assert b.edge > edge


def test_directory_write_disables_with_reads_outstanding(bench):
    b = bench
    b.directory(5, 0xA000, 64)
    waiting = b.lookup(0, 1, 5, 2)
    b.ar(0, 0xA008)
    b.write(REG_DIR_INDEX, 5)
    b.write(REG_DIR_CTRL, 0)
    b.write(REG_CMD, command_word(CmdOp.WRITE))
    after = b.lookup(1, 1, 5, 2)
    b.beat(0, pair_data(entry_value(0x10), 0))
    b.answer(waiting, OK, 0x10)
    with pytest.raises(ModelError):
        b.answer(after, OK, 0x10)


def test_append_is_seen_by_the_next_read(bench):
    """An unmapped half is never cached, so a NOT_MAPPED answer comes only
    from a read that ended after the lookup was accepted."""
    b = bench
    b.directory(0, 0x0, 16)
    first = b.lookup(0, 1, 0, 6)
    b.ar(0, 0x18)
    b.beat(0, pair_data(entry_value(0x44), 0))
    b.answer(first, OK, 0x44)
    later = b.lookup(0, 2, 0, 7)
    with pytest.raises(ModelError):
        b.answer(later, NOT_MAPPED)


# Review rows


def test_x1_slow_port_delays_only_invalidations(bench):
    """Port 0 holds its response, port 1 goes on, and an invalidation waits
    for the held response."""
    b = bench
    b.directory(1, 0x1000, 256)
    m = b.model
    a = b.edge + 1
    m.accept_lookup(a, 0, 1, 1, 0)
    m.ar_handshake(a + 5, 0, 0x1000)
    m.r_beat(a + 10, 0, pair_data(entry_value(0x50), entry_value(0x51)), Resp.OKAY, 1)
    m.show_response(a + 13, 0, 1, int(OK), 0x50)
    for tag in range(6):
        lookup = m.accept_lookup(a + 14 + tag, 1, tag, 1, 1)
        m.show_response(a + 20 + tag, 1, tag, int(OK), 0x51)
        m.take_response(a + 20 + tag, 1, tag)
        assert lookup.answered_under is not None
    m.accept_invalidation(a + 30, InvKind.ALL, 0, 0)
    m.take_response(a + 60, 0, 1)
    inv = m.inv_done(a + 62)
    assert m.done_bound(inv) == a + 64


def test_x1_cold_pairs_on_every_port(bench):
    b = bench
    b.directory(1, 0x1000, 256)
    lookups = [b.lookup(port, 0, 1, 2 * port) for port in range(8)]
    for port in range(8):
        b.ar(port, 0x1000 + 8 * port)
    b.step(2)
    b.model.check_read(b.edge, REG_STATUS, 8 << 8, 0)
    for port in reversed(range(8)):
        b.beat(port, pair_data(entry_value(port), 0))
    for lookup in lookups:
        b.answer(lookup, OK, lookup.port)


def test_x2_two_misses_to_one_pair_share_a_read(bench):
    b = bench
    b.directory(6, 0x6000, 64)
    first = b.lookup(0, 1, 6, 20)
    second = b.lookup(1, 1, 6, 21)
    b.ar(0, 0x6050)
    with pytest.raises(ModelError):
        b.ar(1, 0x6050)
    b.beat(0, pair_data(entry_value(0x20), entry_value(0x21)))
    b.answer(first, OK, 0x20)
    b.answer(second, OK, 0x21)


def test_x2_fill_and_lookup_in_one_cycle(bench):
    b = bench
    b.directory(6, 0x6000, 64)
    first = b.lookup(0, 1, 6, 20)
    b.ar(0, 0x6050)
    b.step()
    # The beat and the acceptance of a lookup of the same pair in one edge
    edge = b.edge
    b.model.r_beat(edge, 0, pair_data(entry_value(0x20), entry_value(0x21)), Resp.OKAY, 1)
    second = b.model.accept_lookup(edge, 1, 1, 6, 21)
    b.answer(first, OK, 0x20)
    # Served by the fill, no second read
    b.answer(second, OK, 0x21)
    assert second.from_read is first.from_read


def test_x3_generation_wrap_with_unissued_miss():
    params = Params(gen_w=2, num_mshr=2)
    b = Bench(params)
    b.enable()
    b.directory(1, 0x3000, 64)
    b.write(REG_DIR_INDEX, 1)
    for _ in range(2):
        b.command(CmdOp.INVALIDATE, InvKind.SEQ)
    assert b.model.gen_of(1) == 3

    # Both MSHRs busy with other pairs, and U left unissued
    busy = [b.lookup(0, tag, 1, 2 * tag) for tag in range(2)]
    b.ar(0, 0x3000)
    b.ar(1, 0x3008)
    unissued = b.lookup(1, 0, 1, 10)

    # The wrap, then U takes a freed MSHR with its old key
    b.write(REG_CMD, command_word(CmdOp.INVALIDATE, InvKind.SEQ))
    assert b.model.gen_of(1) == 0
    b.beat(0, pair_data(entry_value(0x100), 0))
    b.ar(0, 0x3028)
    b.beat(0, pair_data(entry_value(0xAAA), 0))
    b.beat(1, 0)
    b.answer(busy[0], OK, 0x100)
    b.answer(busy[1], NOT_MAPPED)
    b.answer(unissued, OK, 0xAAA)

    # Software remaps block 10 and steps the generation back to 3
    for _ in range(3):
        b.command(CmdOp.INVALIDATE, InvKind.SEQ)
    assert b.model.gen_of(1) == 3
    b.command(CmdOp.READ)
    b.read(REG_DIR_GEN, 3)
    stale = b.lookup(0, 5, 1, 10)
    later = b.lookup(1, 5, 1, 10)
    b.ar(0, 0x3028)
    b.beat(0, pair_data(entry_value(0xBBB), 0))
    with pytest.raises(ModelError):
        b.answer(stale, OK, 0xAAA)
    b.answer(later, OK, 0xBBB)


def test_x4_invalidation_completes_with_fifos_held(bench):
    b = bench
    b.directory(2, 0x2000, 64)
    b.write(REG_CTRL, CTRL_RESET)
    held = [b.lookup(port, 1, 2, 4) for port in range(3)]
    b.write(REG_DIR_INDEX, 2)
    b.write(REG_DIR_CTRL, 0)
    t = b.command(CmdOp.WRITE)
    assert b.edge - 1 <= t + 4
    # Not picked while ENABLE is 0
    b.step()
    with pytest.raises(ModelError):
        b.model.show_response(b.edge, 0, 1, int(SEQ_OFF), 0)
    b.enable()
    for lookup in held:
        b.answer(lookup, SEQ_OFF)


def test_x4_held_lookup_may_not_see_old_entry_after_done(bench):
    b = bench
    b.directory(2, 0x2000, 64)
    b.write(REG_CTRL, CTRL_RESET)
    held = b.lookup(0, 1, 2, 4)
    b.write(REG_DIR_INDEX, 2)
    b.write(REG_DIR_BASE_LO, 0x7000)
    b.command(CmdOp.WRITE)
    b.enable()
    with pytest.raises(ModelError):
        b.ar(0, 0x2010)
    b.ar(0, 0x7010)
    b.beat(0, pair_data(entry_value(0x9), 0))
    b.answer(held, OK, 0x9)


def test_x5_unissued_pair_attaches_to_freed_mshr():
    b = Bench(Params(num_mshr=2))
    b.enable()
    b.directory(3, 0x5000, 64)
    others = [b.lookup(0, tag, 3, 2 * tag) for tag in range(2)]
    b.ar(0, 0x5000)
    b.ar(1, 0x5008)
    first = b.lookup(1, 0, 3, 20)
    second = b.lookup(1, 1, 3, 21)
    b.beat(1, pair_data(entry_value(0x1), entry_value(0x2)))
    b.ar(1, 0x5050)
    with pytest.raises(ModelError):
        b.ar(0, 0x5050)
    b.beat(0, pair_data(entry_value(0x3), 0))
    b.beat(1, pair_data(entry_value(0x20), entry_value(0x21)))
    b.answer(others[0], OK, 0x3)
    b.answer(others[1], OK, 0x1)
    b.answer(first, OK, 0x20)
    b.answer(second, OK, 0x21)


# Counters, error log and interrupt


def test_counter_identities_at_idle(bench):
    b = bench
    b.directory(1, 0x1000, 8)
    b.write(REG_CNT_LOOKUP, 0)
    lookups = [b.lookup(0, tag, 1, block) for tag, block in enumerate((0, 1, 2, 9))]
    b.ar(0, 0x1000)
    b.beat(0, pair_data(entry_value(0x10), entry_value(0x11)))
    b.ar(0, 0x1008)
    b.beat(0, 0, Resp.DECERR)
    b.answer(lookups[0], OK, 0x10)
    b.answer(lookups[1], OK, 0x11)
    b.answer(lookups[2], BUS_ERROR)
    b.answer(lookups[3], RANGE)
    values = {"lookup": 4, "hit": 0, "miss": 3, "merge": 1, "bus_error": 1}
    b.model.check_counters(values)
    with pytest.raises(ModelError):
        b.model.check_counters(dict(values, merge=0))
    with pytest.raises(ModelError):
        b.model.check_counters(dict(values, hit=1))
    with pytest.raises(ModelError):
        b.model.check_counters(dict(values, miss=0, hit=3, merge=0))
    b.model.check_log_identity(1, 0, 1)


def test_error_log_overflow_pop_and_dropped(bench):
    b = bench
    for rid in range(10):
        b.beat(rid % 8, 0)
    b.step()
    b.read(REG_ERR_LEVEL, 8)
    b.read(REG_ERR_DROPPED, 2)
    b.read(REG_IRQ_STATUS, IRQ_PROTOCOL | IRQ_DROPPED)
    b.read(REG_ERR_INFO, ErrKind.BAD_ID | 0 << 4)
    b.write(REG_ERR_POP, 1)
    b.read(REG_ERR_INFO, ErrKind.BAD_ID | 1 << 4)
    b.beat(12, 0)
    b.step()
    b.read(REG_ERR_LEVEL, 8)

    # A pop whose access cycle ends at the arrival edge makes room first
    b.step()
    beat = b.edge
    b.model.r_beat(beat, 9, 0, 0, 1)
    b.step()
    b.model.apb_write(beat + 1, REG_ERR_POP, 1, 0xF, 0)
    b.read(REG_ERR_LEVEL, 8)
    b.read(REG_ERR_DROPPED, 2)
    b.read(REG_ERR_INFO, ErrKind.BAD_ID | 2 << 4)

    # A drop at the edge of a clear is counted after it
    b.step()
    beat = b.edge
    b.model.r_beat(beat, 10, 0, 0, 1)
    b.step()
    b.model.apb_write(beat + 1, REG_ERR_DROPPED, 0, 0x1, 0)
    b.read(REG_ERR_DROPPED, 1)
    b.write(REG_ERR_DROPPED, 0xFFFF_FFFF)
    b.read(REG_ERR_DROPPED, 0)

    # A pop with the strobe of byte 0 low, or data bit 0 low, changes nothing
    b.write(REG_ERR_POP, 1, strobe=0x2)
    b.write(REG_ERR_POP, 2)
    b.read(REG_ERR_LEVEL, 8)
    b.model.check_log_identity(8, 0, 8)


def test_dropped_saturates(bench):
    b = bench
    for index in range(8 + 300):
        b.beat(index % 16, 0)
    b.read(REG_ERR_DROPPED, 255)


def test_irq_is_registered_one_cycle_after_status(bench):
    b = bench
    b.write(REG_IRQ_ENABLE, IRQ_BUS_ERROR | IRQ_PROTOCOL)
    b.step()
    beat = b.edge
    b.model.r_beat(beat, 3, 0, 0, 1)
    b.step(5)
    # The bit is set at beat+1, and o_irq is high from the cycle after
    assert b.model.irq_expected(beat + 2) is False
    assert b.model.irq_expected(beat + 3) is True
    clear = b.write(REG_IRQ_STATUS, IRQ_PROTOCOL)
    b.step(3)
    assert b.model.irq_expected(clear + 1) is True
    assert b.model.irq_expected(clear + 2) is False


def test_irq_event_at_edge_of_clear_wins(bench):
    b = bench
    b.write(REG_IRQ_ENABLE, IRQ_PROTOCOL)
    b.step()
    beat = b.edge
    b.model.r_beat(beat, 3, 0, 0, 1)
    b.step()
    b.model.apb_write(beat + 1, REG_IRQ_STATUS, IRQ_PROTOCOL, 0xF, 0)
    b.read(REG_IRQ_STATUS, IRQ_PROTOCOL)


def test_cmd_done_interrupt(bench):
    b = bench
    b.write(REG_IRQ_ENABLE, IRQ_CMD_DONE)
    edge = b.write(REG_CMD, command_word(CmdOp.INVALIDATE, InvKind.ALL))
    b.step(3)
    # The done comes at edge+1 at the earliest, so o_irq can rise from edge+3
    assert b.model.irq_expected(edge + 2) is False
    assert b.model.irq_expected(edge + 3) is None
    b.status(busy=False)
    b.read(REG_IRQ_STATUS, IRQ_CMD_DONE)
    b.step(2)
    assert b.model.irq_expected(b.edge) is True
    b.write(REG_IRQ_STATUS, IRQ_CMD_DONE)
    b.step(3)
    assert b.model.irq_expected(b.edge) is False


# Status, attributes, reset


def test_outstanding_is_sampled_the_cycle_before_setup(bench):
    b = bench
    b.directory(1, 0x1000, 8)
    b.lookup(0, 1, 1, 0)
    b.step()
    ar = b.edge
    b.model.ar_handshake(ar, 0, 0x1000)
    b.step(3)
    # Setup in ar+1 samples cycle ar, before the handshake took effect
    b.model.check_read(ar + 1, REG_STATUS, 0, 0)
    b.model.check_read(ar + 2, REG_STATUS, 1 << 8, 0)
    with pytest.raises(ModelError):
        b.model.check_read(ar + 2, REG_STATUS, 1 << 8 | 1, 0)
    with pytest.raises(ModelError):
        b.model.check_read(ar + 2, REG_STATUS, 0, 0)


def test_ar_attributes_follow_ctrl(bench):
    b = bench
    w = b.write(REG_CTRL, CTRL_ENABLE | 0xF << 4 | 0x5 << 8)
    b.model.check_ar_attributes(w, 0x3, 0)
    b.model.check_ar_attributes(w + 1, 0x3, 0)
    b.model.check_ar_attributes(w + 1, 0xF, 5)
    b.model.check_ar_attributes(w + 2, 0xF, 5)
    with pytest.raises(ModelError):
        b.model.check_ar_attributes(w + 2, 0x3, 0)
    with pytest.raises(ModelError):
        b.model.check_ar_attributes(w, 0xF, 5)


def test_reset_discards_everything(bench):
    b = bench
    b.directory(1, 0x1000, 8)
    b.lookup(0, 1, 1, 0)
    b.ar(0, 0x1000)
    b.step()
    b.model.reset(b.edge)
    b.step()
    with pytest.raises(ModelError):
        b.model.show_response(b.edge, 0, 1, int(OK), 0)
    kind, _ = b.beat(0, 0)
    assert kind == ErrKind.BAD_ID
    b.read(REG_CTRL, CTRL_RESET)
    # The directory entry is disabled again, and its generation is 0
    b.enable()
    after = b.lookup(0, 1, 1, 0)
    b.answer(after, SEQ_OFF)


def test_lookup_before_enable_is_never_answered():
    b = Bench()
    lookup = b.lookup(0, 1, 1, 0)
    b.step(10)
    with pytest.raises(ModelError):
        b.model.show_response(b.edge, 0, 1, int(SEQ_OFF), 0)
    b.enable()
    b.step(5)
    with pytest.raises(ModelError):
        b.model.show_response(b.edge, 0, 1, int(SEQ_OFF), 0)
    b.step()
    b.model.show_response(b.edge, 0, 1, int(SEQ_OFF), 0)
    b.model.take_response(b.edge, 0, 1)
    assert lookup.answered_under == b.model.reset_index


# Cases from the protocol model check


def test_append_seen_through_an_older_outstanding_read(bench):
    """A lookup of an entry appended while the pair's read is out attaches
    to that read and may be answered NOT_MAPPED from it. A lookup accepted
    after the beat must read again."""
    b = bench
    b.directory(0, 0x0, 16)
    m = b.model
    a = b.edge + 1
    first = m.accept_lookup(a, 0, 1, 0, 6)
    m.ar_handshake(a + 5, 0, 0x18)
    # The subordinate took the pair before software appended block 7
    b.model.memory.map(0x0, 7, 0x77)
    attached = m.accept_lookup(a + 7, 1, 1, 0, 7)
    m.r_beat(a + 20, 0, pair_data(entry_value(0x66), 0), Resp.OKAY, 1)
    m.show_response(a + 23, 0, 1, int(OK), 0x66)
    m.take_response(a + 23, 0, 1)
    m.show_response(a + 23, 1, 1, int(NOT_MAPPED), 0)
    m.take_response(a + 23, 1, 1)
    assert attached.from_read is first.from_read
    m.accept_lookup(a + 24, 1, 2, 0, 7)
    m.show_response(a + 30, 1, 2, int(NOT_MAPPED), 0)
    with pytest.raises(ModelError):
        m.take_response(a + 30, 1, 2)


def test_beat_in_the_resolve_cycle_answers_the_lookup(bench):
    """Picked at a+1, the lookup is in resolve when the beat of its pair's
    read arrives at a+3, takes the beat, completes at a+4 and is valid at a+6."""
    b = bench
    b.directory(0, 0x0, 16)
    m = b.model
    a = b.edge + 10
    m.accept_lookup(a - 8, 0, 1, 0, 2)
    m.ar_handshake(a - 3, 0, 0x8)
    late = m.accept_lookup(a, 1, 1, 0, 3)
    m.r_beat(a + 3, 0, pair_data(entry_value(0x20), entry_value(0x30)), Resp.OKAY, 1)
    m.show_response(a + 6, 1, 1, int(OK), 0x30)
    m.take_response(a + 6, 1, 1)
    assert late.from_read.r_edge == a + 3


def test_mshr_allocated_at_the_invalidation_pick_serves_newer_lookups(bench):
    """The MSHR of an older lookup, allocated in the cycle that a PAIR is
    picked, is not stale. Its AR is after the acceptance, so a newer lookup
    that attaches to it gets the page that software wrote before the PAIR."""
    b = bench
    b.directory(3, 0x300, 16)
    m = b.model
    t = b.edge + 10
    older = m.accept_lookup(t - 1, 0, 1, 3, 4)
    m.memory.map(0x300, 4, 0x444)
    m.accept_invalidation(t, InvKind.PAIR, 3, 4)
    newer = m.accept_lookup(t + 1, 1, 1, 3, 5)
    m.ar_handshake(t + 4, 0, 0x310)
    m.r_beat(t + 9, 0, pair_data(entry_value(0x444), entry_value(0x555)), Resp.OKAY, 1)
    m.show_response(t + 12, 0, 1, int(OK), 0x444)
    m.take_response(t + 12, 0, 1)
    m.show_response(t + 12, 1, 1, int(OK), 0x555)
    m.take_response(t + 12, 1, 1)
    m.inv_done(t + 13)
    assert older.from_read is newer.from_read


def test_invalidation_accepted_before_a_remap_does_not_fence_it(bench):
    """Only an invalidation accepted after a change of the table covers it.
    A lookup after both may still get the old page from a read that went out
    before the remap."""
    b = bench
    b.directory(3, 0x300, 16)
    m = b.model
    t = b.edge + 10
    fence = m.accept_invalidation(t, InvKind.PAIR, 3, 8)
    m.inv_done(t + 2)
    waiting = m.accept_lookup(t + 3, 0, 1, 3, 8)
    m.ar_handshake(t + 8, 0, 0x320)
    m.memory.map(0x300, 8, 0x888)
    after = m.accept_lookup(t + 9, 1, 1, 3, 8)
    m.r_beat(t + 12, 0, pair_data(entry_value(0x111), 0), Resp.OKAY, 1)
    for port, lookup in ((0, waiting), (1, after)):
        m.show_response(t + 15, port, 1, int(OK), 0x111)
        m.take_response(t + 15, port, 1)
        assert lookup.answered_under == fence.index


def test_fill_in_the_cycle_of_an_all_pick_is_not_a_source_after_it(bench):
    """The beat of a read issued before an ALL arrives in the cycle that the
    ALL is picked. Its fill must lose, so a lookup accepted with or after the
    ALL cannot be answered from it."""
    b = bench
    b.directory(2, 0x200, 16)
    m = b.model
    t = b.edge + 10
    older = m.accept_lookup(t - 8, 0, 1, 2, 0)
    m.ar_handshake(t - 3, 0, 0x200)
    m.accept_invalidation(t, InvKind.ALL, 0, 0)
    newer = m.accept_lookup(t + 1, 1, 1, 2, 1)
    m.r_beat(t + 1, 0, pair_data(entry_value(0xA0), entry_value(0xA1)), Resp.OKAY, 1)
    m.show_response(t + 4, 0, 1, int(OK), 0xA0)
    m.take_response(t + 4, 0, 1)
    m.inv_done(t + 5)
    m.show_response(t + 7, 1, 1, int(OK), 0xA1)
    with pytest.raises(ModelError):
        m.take_response(t + 7, 1, 1)
    assert older.from_read is not None and newer.from_read is None


def test_freed_mshr_index_taken_again_does_not_carry_old_waiters(bench):
    """MSHR 0 ends its read of pair 0 and is taken again for pair 1. A lookup
    of pair 0 that matched MSHR 0 before the beat must take that beat, not
    the beat of the next read on the same ID."""
    b = bench
    b.directory(2, 0x200, 16)
    m = b.model
    a = b.edge + 10
    m.accept_lookup(a, 0, 1, 2, 0)
    m.ar_handshake(a + 5, 0, 0x200)
    matched = m.accept_lookup(a + 6, 1, 1, 2, 1)
    m.accept_lookup(a + 8, 0, 2, 2, 2)
    m.r_beat(a + 9, 0, pair_data(entry_value(0x10), entry_value(0x11)), Resp.OKAY, 1)
    m.show_response(a + 12, 0, 1, int(OK), 0x10)
    m.take_response(a + 12, 0, 1)
    m.ar_handshake(a + 12, 0, 0x208)
    m.r_beat(a + 15, 0, pair_data(entry_value(0x20), entry_value(0x21)), Resp.OKAY, 1)
    m.show_response(a + 18, 1, 1, int(OK), 0x20)
    with pytest.raises(ModelError):
        m.take_response(a + 18, 1, 1)
    assert matched.from_read is None


def test_sequence_invalidation_of_another_sequence_keeps_one_read():
    """SEQs of sequence 5 that do not wrap its generation cover no pair of
    sequence 2, so its outstanding read stays the only one."""
    b = Bench(Params(gen_w=2))
    b.directory(2, 0x4000, 64)
    b.directory(5, 0x8000, 64)
    b.lookup(0, 1, 2, 0)
    b.ar(0, 0x4000)

    def seq_invalidation(seq: int) -> None:
        b.step()
        b.model.accept_invalidation(b.edge, InvKind.SEQ, seq, 0)
        b.step(3)
        b.model.inv_done(b.edge)

    # Generation of sequence 5 goes 1, 2, 3, so no pair of sequence 2 is covered yet
    for _ in range(2):
        seq_invalidation(5)
    b.lookup(0, 2, 2, 1)
    with pytest.raises(ModelError):
        b.ar(1, 0x4000)


def test_wrap_allows_second_read():
    """A SEQ that takes its sequence's generation back to 0 does what ALL
    does, so the read outstanding for another sequence is stale and a lookup
    after it may read the pair again."""
    b = Bench(Params(gen_w=2))
    b.directory(2, 0x4000, 64)
    b.directory(5, 0x8000, 64)
    b.lookup(0, 1, 2, 0)
    b.ar(0, 0x4000)
    for _ in range(3):
        b.step()
        b.model.accept_invalidation(b.edge, InvKind.SEQ, 5, 0)
        b.step(3)
        b.model.inv_done(b.edge)
    # The third SEQ takes the generation from 3 to 0, which covers every pair
    b.lookup(0, 2, 2, 1)
    b.ar(1, 0x4000)
