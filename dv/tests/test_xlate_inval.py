"""Invalidations against misses, fills and queued lookups of the translation unit."""

from __future__ import annotations

from test_xlate_review import reads_of
from tkv_xlate_env import XlateEnv, xlate_test
from tkv_xlate_model import (
    REG_CMD,
    REG_DIR_BASE_LO,
    REG_DIR_CAPACITY,
    REG_DIR_CTRL,
    REG_DIR_INDEX,
    REG_INV_BLOCK,
    CmdOp,
    InvKind,
    Status,
    command_word,
)


@xlate_test()
async def test_xlate_pair_invalidation_against_miss_in_flight(dut):
    """A remap and its PAIR invalidation while the pair's read is out. The
    lookup behind the invalidation reads the pair again and gets the new page."""
    env = await XlateEnv.create(dut, seed=21, budget=20000)
    params = env.params
    env.map(1, 12, 0x0A0A)
    env.map(1, 13, 0x0B0B)
    await env.start({1: 64})
    env.axi.config.latency = (60, 60)
    address = env.address_of(1, 12)
    for kind in (InvKind.PAIR, InvKind.SEQ, InvKind.ALL):
        older = env.lookup(0, 1, 12)
        await env.until(lambda: reads_of(env, address, older.accept_cycle) == 1, 50, "the older read issued")
        env.map(1, 12, 0x0C0C)
        inv = env.invalidate(kind, 1, 13)
        await env.until(lambda: inv.accept_cycle is not None, 20, "the invalidation accepted")
        newer = env.lookup(1 % params.num_ports, 1, 12)
        await env.settle()
        if newer.page != 0x0C0C:
            env.fail(f"{kind.name}: the lookup after the invalidation gave 0x{newer.page:x}")
        if reads_of(env, address, older.accept_cycle) != 2:
            env.fail(f"{kind.name}: the pair was read {reads_of(env, address, older.accept_cycle)} times, twice expected")
        if older.page not in (0x0A0A, 0x0C0C):
            env.fail(f"{kind.name}: the older lookup gave 0x{older.page:x}")
        env.map(1, 12, 0x0A0A)
        await env.command(CmdOp.INVALIDATE, InvKind.PAIR, seq=1, block=12)
    await env.finish()


@xlate_test()
async def test_xlate_pair_invalidation_against_fill(dut):
    """The invalidation accepted at every cycle around the R beat of its pair."""
    env = await XlateEnv.create(dut, seed=22, budget=40000)
    params = env.params
    await env.start({1: 64})
    latency = 10
    env.axi.config.latency = (latency, latency)
    env.axi.hold_arready(1)
    for offset in range(-4, 6):
        env.map(1, 20, 0x100 + offset + 4)
        older = env.lookup(0, 1, 20)
        await env.until(lambda: older.accept_cycle is not None, 20, "the lookup accepted")
        beat = older.accept_cycle + 5 + latency
        await env.until(lambda: env.cycle >= beat + offset - 1, 100, "the offset cycle")
        env.map(1, 20, 0x200 + offset + 4)
        inv = env.invalidate(InvKind.PAIR, 1, 21)
        await env.wait_inv(inv)
        after = [env.lookup(port, 1, 20) for port in range(params.num_ports)]
        await env.settle()
        for ticket in after:
            if ticket.page != 0x200 + offset + 4:
                env.fail(f"offset {offset}: {ticket.describe()} after the done gave 0x{ticket.page:x}")
    await env.finish()


@xlate_test()
async def test_xlate_sequence_invalidation_with_queued_lookups(dut):
    """A SEQ invalidation with lookups of its sequence in flight on the
    other ports and held in the FIFO of a port whose entries are full."""
    env = await XlateEnv.create(dut, seed=23, budget=40000)
    params = env.params
    for block in range(64):
        env.map(5, block, 0x500 + block)
    await env.start({5: 64})
    env.axi.config.latency = (40, 80)

    env.stall(0)
    entries = [env.lookup(0, 5, index) for index in range(params.rsp_depth)]
    queued = [env.lookup(0, 5, 40 + index) for index in range(2)]
    flight = [env.lookup(port, 5, 2 * port + 20) for port in range(1, params.num_ports)]
    await env.until(lambda: all(t.accept_cycle is not None for t in entries + queued + flight), 200, "every lookup accepted")

    for block in range(64):
        env.map(5, block, 0x5500 + block)
    inv = env.invalidate(InvKind.SEQ, 5)
    await env.until(lambda: inv.accept_cycle is not None, 50, "the invalidation accepted")
    await env.cycles(100)
    if inv.done_cycle is not None:
        env.fail("the SEQ invalidation was done while port 0 held older lookups")
    env.stall(0, False)
    await env.wait_inv(inv)
    await env.settle()
    for ticket in queued:
        if ticket.page != 0x5500 + ticket.block:
            env.fail(f"{ticket.describe()}, queued behind full entries, gave the old page 0x{ticket.page:x}")
    for ticket in entries + flight:
        if ticket.page not in (0x500 + ticket.block, 0x5500 + ticket.block):
            env.fail(f"{ticket.describe()} gave 0x{ticket.page:x}")
    await env.finish()


@xlate_test()
async def test_xlate_apb_command_while_channel_busy(dut):
    """Every write that BUSY guards returns PSLVERR while an invalidation of
    the channel waits for a held response, and changes nothing."""
    env = await XlateEnv.create(dut, seed=24, budget=20000)
    regs = env.regs
    env.map(1, 0, 0x11)
    await env.start({1: 8})
    await regs.write(REG_DIR_INDEX, 1)
    await regs.write(REG_INV_BLOCK, 2)

    env.stall(0)
    held = env.lookup(0, 1, 0)
    await env.until(lambda: held.shown_cycle is not None, 200, "the held response shown")
    inv = env.invalidate(InvKind.ALL)
    await env.until(lambda: inv.accept_cycle is not None, 20, "the invalidation accepted")
    guarded = [
        (REG_CMD, command_word(CmdOp.INVALIDATE, InvKind.ALL)),
        (REG_CMD, command_word(CmdOp.READ)),
        (REG_CMD, command_word(CmdOp.NONE)),
        (REG_DIR_INDEX, 3),
        (REG_DIR_BASE_LO, 0x4000),
        (REG_DIR_CAPACITY, 5),
        (REG_DIR_CTRL, 0),
        (REG_INV_BLOCK, 7),
    ]
    for address, data in guarded:
        transfer = await regs.access(address, write=True, data=data)
        if not transfer.error:
            env.fail(f"write of 0x{data:x} to 0x{address:03x} while the channel's invalidation was in progress returned no PSLVERR")
    if await regs.read(REG_DIR_INDEX) != 1 or await regs.read(REG_INV_BLOCK) != 2:
        env.fail("a refused write changed DIR_INDEX or INV_BLOCK")
    if inv.done_cycle is not None:
        env.fail("the invalidation was done before the held response was taken")

    env.stall(0, False)
    await env.wait_inv(inv)
    await env.command(CmdOp.INVALIDATE, InvKind.PAIR, seq=1, block=0)
    after = env.lookup(0, 1, 1)
    await env.settle()
    if after.status != Status.NOT_MAPPED:
        env.fail(f"block 1 gave {after.status}, it is not mapped")
    await env.finish()


@xlate_test()
async def test_xlate_directory_write_with_reads_out(dut):
    """A WRITE that disables the sequence, then one that lowers its
    CAPACITY, each with reads of it outstanding."""
    env = await XlateEnv.create(dut, seed=25, budget=30000)
    params = env.params
    for block in range(64):
        env.map(6, block, 0x600 + block)
    await env.start({6: 64})
    env.axi.config.latency = (80, 120)
    for enabled, capacity, expected in ((False, 64, Status.SEQ_OFF), (True, 10, Status.RANGE)):
        waiting = [env.lookup(port, 6, 40 + 2 * port) for port in range(params.num_ports)]
        await env.until(lambda: all(t.accept_cycle is not None for t in waiting), 50, "the lookups accepted")
        await env.cycles(10)
        await env.write_directory(6, capacity, enabled=enabled)
        after = [env.lookup(port, 6, 40 + 2 * port) for port in range(params.num_ports)]
        await env.settle()
        for ticket in after:
            if ticket.status != expected:
                env.fail(f"{ticket.describe()} after the WRITE gave {ticket.status}, not {expected.name}")
        await env.write_directory(6, 64)
    await env.finish()
