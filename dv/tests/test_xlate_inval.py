"""Invalidations against misses, fills and queued lookups of the translation unit."""

from __future__ import annotations

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from test_xlate_review import reads_of
from tkv_apb import Transfer
from tkv_xlate_env import INV_DONE_BOUND, READ_DONE_BOUND, XlateEnv, xlate_test
from tkv_xlate_model import (
    IRQ_CMD_DONE,
    REG_CMD,
    REG_DIR_BASE_LO,
    REG_DIR_CAPACITY,
    REG_DIR_CTRL,
    REG_DIR_GEN,
    REG_DIR_INDEX,
    REG_INV_BLOCK,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_STATUS,
    STATUS_BUSY,
    CmdOp,
    InvKind,
    Status,
    command_word,
    write_entry_fields,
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


class LevelTrace:
    """Chosen outputs in every testbench cycle."""

    def __init__(self, env: XlateEnv, names: tuple[str, ...]):
        self.env = env
        self.levels: dict[str, dict[int, int]] = {name: {} for name in names}
        self._task = cocotb.start_soon(self._run())

    async def _run(self) -> None:
        dut = self.env.dut
        while True:
            await FallingEdge(dut.i_clk)
            await ReadOnly()
            for name, levels in self.levels.items():
                value = getattr(dut, name).value
                levels[self.env.cycle] = int(value) if value.is_resolvable else -1

    def at(self, name: str, cycle: int) -> int:
        return self.levels[name].get(cycle, -1)

    def first_high(self, name: str, after: int, before: int) -> int | None:
        return next((cycle for cycle in range(after + 1, before) if self.at(name, cycle) == 1), None)


async def status_reads(env: XlateEnv, first_setup: int, count: int) -> list[tuple[int, int]]:
    """Back-to-back STATUS reads from a setup cycle, as (setup cycle, BUSY)."""
    transfers = await env.regs.run([Transfer(REG_STATUS) for _ in range(count)], at=first_setup + 1)
    return [(transfer.cycle - 1, transfer.value & STATUS_BUSY) for transfer in busy_checked(env, transfers)]


def busy_checked(env: XlateEnv, transfers: list[Transfer]) -> list[Transfer]:
    for transfer in transfers:
        if transfer.error:
            env.fail(f"STATUS read of access cycle {transfer.cycle} returned PSLVERR")
    return transfers


def check_busy(env: XlateEnv, what: str, samples: list[tuple[int, int]], first_busy: int, first_idle: int) -> None:
    for setup, busy in samples:
        expected = first_busy <= setup < first_idle
        if bool(busy) != expected:
            env.fail(
                f"{what}: STATUS read with setup cycle {setup} gave BUSY {int(bool(busy))}, and BUSY is 1 from cycle "
                f"{first_busy} to cycle {first_idle - 1} only"
            )


def labelled(samples: list[tuple[int, int]], marks: dict[str, int]) -> set[str]:
    setups = {setup for setup, _ in samples}
    return {label for label, cycle in marks.items() if cycle in setups}


@xlate_test()
async def test_xlate_busy_cycles_of_a_channel_invalidation(dut):
    """STATUS read back to back around an ALL from the channel, in both
    phases of the two-cycle transfer, with the older response taken at once
    and held for 12 cycles. BUSY is 0 in the acceptance cycle, 1 from the
    next cycle to the one before the o_inv_done pulse, and 0 in the pulse
    cycle and after."""
    env = await XlateEnv.create(dut, seed=27, budget=8000)
    for block in range(16):
        env.map(1, block, 0x700 + block)
    await env.start({1: 16})
    wanted = {"acceptance", "after acceptance", "before pulse", "pulse", "after pulse"}

    for hold in (0, 12):
        seen: set[str] = set()
        for phase in range(6):
            if phase >= 2 and wanted <= seen:
                break
            held = None
            if hold:
                env.stall(0)
                held = env.lookup(0, 1, 2 * phase)
                await env.until(lambda: held.shown_cycle is not None, 200, "the held response shown")
            accept = env.cycle + 4
            reads = cocotb.start_soon(status_reads(env, accept - 1 + phase % 2, hold // 2 + 7))
            await env.until(lambda: env.cycle >= accept - 1, 10, "the cycle before the acceptance")
            inv = env.invalidate(InvKind.ALL)
            if hold:
                await env.until(lambda: env.cycle >= accept + hold, 40, "the end of the hold")
                env.stall(0, False)
            samples = await reads
            await env.wait_inv(inv)
            if inv.accept_cycle != accept:
                env.fail(f"the ALL presented in cycle {accept} with nothing in progress was accepted in cycle {inv.accept_cycle}")
            pulse = inv.done_cycle
            if samples[-1][0] <= pulse:
                env.fail(f"hold {hold}: the STATUS reads ended at setup {samples[-1][0]}, before the pulse of cycle {pulse} was passed")
            what = f"ALL accepted at {accept} with its pulse in cycle {pulse}, older response held {hold} cycles"
            check_busy(env, what, samples, accept + 1, pulse)
            marks = {"acceptance": accept, "after acceptance": accept + 1, "before pulse": pulse - 1, "pulse": pulse, "after pulse": pulse + 1}
            seen |= labelled(samples, marks)
            env.dut._log.info("%s: setups %s", what, [setup for setup, _ in samples])
        if not wanted <= seen:
            env.fail(f"hold {hold}: no STATUS read had its setup in the cycles {sorted(wanted - seen)}")
    await env.finish()


@xlate_test()
async def test_xlate_busy_cycles_of_a_command(dut):
    """STATUS read back to back after INVALIDATE, WRITE and READ commands,
    in both phases. CMD_DONE is set at the edge that starts the first cycle
    with BUSY 0 and o_irq follows a cycle later, so with only CMD_DONE
    enabled the rise of o_irq gives the done edge d. BUSY must read 1 from
    the cycle after the access cycle to the cycle that ends at d, and 0 from
    the next, with d inside the done bound."""
    env = await XlateEnv.create(dut, seed=28, budget=12000)
    params = env.params
    regs = env.regs
    for block in range(16):
        env.map(1, block, 0x800 + block)
    await env.start({1: 16})
    await regs.write(REG_IRQ_ENABLE, IRQ_CMD_DONE)
    trace = LevelTrace(env, ("o_irq",))
    wanted = {"after acceptance", "before done", "first idle", "after done"}
    cases = (
        ("INVALIDATE SEQ", CmdOp.INVALIDATE, InvKind.SEQ, 0),
        ("INVALIDATE PAIR, older response held", CmdOp.INVALIDATE, InvKind.PAIR, 10),
        ("WRITE", CmdOp.WRITE, 0, 0),
        ("READ", CmdOp.READ, 0, 0),
    )

    for name, op, kind, hold in cases:
        seen: set[str] = set()
        for phase in range(6):
            if phase >= 2 and wanted <= seen:
                break
            await regs.write(REG_IRQ_STATUS, IRQ_CMD_DONE)
            await regs.write(REG_DIR_INDEX, 1)
            await regs.write(REG_INV_BLOCK, 4)
            if op == CmdOp.WRITE:
                for address, value in write_entry_fields(params, env.base_of(1), 16, True):
                    await regs.write(address, value)
            held = None
            if hold:
                env.stall(0)
                held = env.lookup(0, 1, 4)
                await env.until(lambda: held.shown_cycle is not None, 200, "the held response shown")
                release = cocotb.start_soon(unstall_at(env, env.cycle + 4 + hold))
            access = env.cycle + 4
            write = Transfer(REG_CMD, write=True, data=command_word(op, kind))
            count = hold // 2 + 6
            if phase % 2 == 0:
                transfers = await regs.run([write] + [Transfer(REG_STATUS) for _ in range(count)], at=access)
                samples = [(t.cycle - 1, t.value & STATUS_BUSY) for t in busy_checked(env, transfers[1:])]
            else:
                await regs.run([write], at=access)
                samples = await status_reads(env, access + 2, count)
            if write.error:
                env.fail(f"{name}: the CMD write of access cycle {access} returned PSLVERR")
            if hold:
                await release
            await env.cycles(4)

            rise = trace.first_high("o_irq", access, env.cycle)
            if rise is None:
                env.fail(f"{name}: o_irq did not rise after the command of access cycle {access} with CMD_DONE enabled")
            first_idle = rise - 1
            done = first_idle - 1
            older = held.taken_cycle if held is not None else None
            if op == CmdOp.READ:
                bound = access + READ_DONE_BOUND
            else:
                bound = max(access, older if older is not None else access) + INV_DONE_BOUND
            if done > bound:
                env.fail(f"{name}: done at edge {done} from the rise of o_irq in cycle {rise}, after the bound {bound}")
            if older is not None and done <= older:
                env.fail(f"{name}: done at edge {done}, not after the held response's handshake at {older}")
            if samples[-1][0] <= first_idle:
                env.fail(f"{name}: the STATUS reads ended at setup {samples[-1][0]}, before cycle {first_idle} was passed")
            what = f"{name} of access cycle {access}, done at edge {done} (o_irq from cycle {rise})"
            check_busy(env, what, samples, access + 1, first_idle)
            marks = {"after acceptance": access + 1, "before done": first_idle - 1, "first idle": first_idle, "after done": first_idle + 1}
            seen |= labelled(samples, marks)
            env.dut._log.info("%s: setups %s", what, [setup for setup, _ in samples])
        if not wanted <= seen:
            env.fail(f"{name}: no STATUS read had its setup in the cycles {sorted(wanted - seen)}")
    await regs.write(REG_IRQ_STATUS, IRQ_CMD_DONE)
    await env.finish()


async def unstall_at(env: XlateEnv, cycle: int) -> None:
    await env.until(lambda: env.cycle >= cycle - 1, 100, "the end of the hold")
    env.stall(0, False)


@xlate_test()
async def test_xlate_command_op_zero(dut):
    """CMD writes with OP 0, each KIND and strobe bit 0 set, start nothing.
    STATUS.BUSY reads 0 in the cycles after, in both read phases,
    IRQ_STATUS.CMD_DONE stays 0 and o_irq low with CMD_DONE enabled,
    o_inv_ready is low in the access cycle only, DIR_GEN and the data
    registers keep their values, and an invalidation presented in the access
    cycle is accepted at the next edge."""
    env = await XlateEnv.create(dut, seed=29, budget=8000)
    regs = env.regs
    await env.start({1: 16})
    await regs.write(REG_IRQ_ENABLE, IRQ_CMD_DONE)
    await env.command(CmdOp.READ, seq=1)
    await regs.write(REG_IRQ_STATUS, IRQ_CMD_DONE)
    registers = [REG_DIR_GEN, REG_DIR_BASE_LO, REG_DIR_CAPACITY, REG_DIR_CTRL]
    before = await regs.read_many(registers)
    trace = LevelTrace(env, ("o_irq", "o_inv_ready"))

    for kind in range(4):
        strobe = 0xF if kind < 2 else 0x1
        for phase in (0, 1):
            access = env.cycle + 4
            write = Transfer(REG_CMD, write=True, data=command_word(CmdOp.NONE, kind), strobe=strobe)
            if phase == 0:
                transfers = await regs.run([write] + [Transfer(REG_STATUS) for _ in range(4)], at=access)
                samples = [(t.cycle - 1, t.value & STATUS_BUSY) for t in busy_checked(env, transfers[1:])]
            else:
                await regs.run([write], at=access)
                samples = await status_reads(env, access + 2, 4)
            if write.error:
                env.fail(f"OP 0 KIND {kind} of access cycle {access} returned PSLVERR")
            what = f"OP 0 KIND {kind} with strobe 0x{strobe:x} in access cycle {access}"
            check_busy(env, what, samples, access + 1, access + 1)
            status = await regs.read(REG_IRQ_STATUS)
            if status & IRQ_CMD_DONE:
                env.fail(f"{what}: IRQ_STATUS reads 0x{status:x}, CMD_DONE set")
            high = [cycle for cycle in range(access, env.cycle) if trace.at("o_irq", cycle) != 0]
            if high:
                env.fail(f"{what}: o_irq not low in cycles {high}")
            if trace.at("o_inv_ready", access) != 0:
                env.fail(f"{what}: o_inv_ready high in the access cycle")
            low = [cycle for cycle in range(access + 1, env.cycle) if trace.at("o_inv_ready", cycle) != 1]
            if low:
                env.fail(f"{what}: o_inv_ready not high in cycles {low}, with nothing in progress")

    after = await regs.read_many(registers)
    if after != before:
        env.fail(f"DIR_GEN and the data registers read {[hex(v) for v in before]} before the OP 0 writes and {[hex(v) for v in after]} after")

    access = env.cycle + 4
    write = cocotb.start_soon(regs.access(REG_CMD, write=True, data=command_word(CmdOp.NONE), at=access))
    await env.until(lambda: env.cycle >= access - 1, 10, "the cycle before the access cycle")
    inv = env.invalidate(InvKind.ALL)
    transfer = await write
    await env.wait_inv(inv)
    if transfer.error or inv.accept_cycle != access + 1:
        env.fail(f"an ALL presented in the access cycle {access} of an OP 0 write was accepted in cycle {inv.accept_cycle}, not the next")
    await env.finish()


@xlate_test()
async def test_xlate_inv_ready_in_the_done_pulse(dut):
    """o_inv_ready sampled in every cycle around the o_inv_done pulse. With
    no CMD write it is high in the pulse cycle, and a second invalidation
    waiting on the channel is accepted at that edge. Then a CMD write (OP 0,
    then INVALIDATE ALL) is placed with its access cycle at each cycle from
    the one after an ALL's acceptance to the done bound, so that one falls on
    the pulse. There ready is low, the write is taken since BUSY reads 0,
    and the waiting invalidation is not accepted at that edge."""
    env = await XlateEnv.create(dut, seed=30, budget=8000)
    regs = env.regs
    await env.start({1: 16})
    trace = LevelTrace(env, ("o_inv_ready",))

    for kind in (InvKind.ALL, InvKind.SEQ, InvKind.PAIR):
        first = env.invalidate(kind, 1, 2)
        second = env.invalidate(InvKind.PAIR, 1, 6)
        await env.wait_inv(second)
        pulse = first.done_cycle
        if trace.at("o_inv_ready", pulse) != 1:
            env.fail(f"{kind.name} with its pulse in cycle {pulse}: o_inv_ready was {trace.at('o_inv_ready', pulse)} there, with no CMD write")
        if second.accept_cycle != pulse:
            env.fail(f"{kind.name} with its pulse in cycle {pulse}: the waiting PAIR was accepted in cycle {second.accept_cycle}")

    coincided = 0
    for op in (CmdOp.NONE, CmdOp.INVALIDATE):
        for offset in range(1, INV_DONE_BOUND + 1):
            accept = env.cycle + 4
            data = command_word(op, InvKind.ALL)
            write = cocotb.start_soon(regs.access(REG_CMD, write=True, data=data, at=accept + offset))
            await env.until(lambda: env.cycle >= accept - 1, 10, "the cycle before the acceptance")
            first = env.invalidate(InvKind.ALL)
            second = env.invalidate(InvKind.PAIR, 1, 6)
            transfer = await write
            await env.wait_inv(second)
            if first.accept_cycle != accept:
                env.fail(f"the ALL presented in cycle {accept} with nothing in progress was accepted in cycle {first.accept_cycle}")
            pulse = first.done_cycle
            ready = trace.at("o_inv_ready", pulse)
            what = f"{op.name} write in access cycle {transfer.cycle}, ALL accepted at {accept} with its pulse in cycle {pulse}"
            if transfer.cycle == pulse:
                coincided += 1
                if ready != 0:
                    env.fail(f"{what}: o_inv_ready was {ready} in the pulse cycle, which is the write's access cycle")
                if transfer.error:
                    env.fail(f"{what}: the write returned PSLVERR, but BUSY reads 0 in the pulse cycle")
                if second.accept_cycle == pulse:
                    env.fail(f"{what}: the waiting PAIR was accepted at the pulse edge together with the write")
            elif ready != 1:
                env.fail(f"{what}: o_inv_ready was {ready} in the pulse cycle, with no CMD write in its access cycle")
            env.dut._log.info("%s: o_inv_ready %s from cycle %d", what, [trace.at("o_inv_ready", c) for c in range(accept, pulse + 3)], accept)
    if coincided < 2:
        env.fail(f"a CMD write fell on the pulse cycle in {coincided} of the two sweeps of its access cycle over the done bound")
    await env.finish()
