"""Directed tests of the translation unit's review rows X1 to X5."""

from __future__ import annotations

import random
from typing import Optional

from test_xlate_basic import distinct_set_pairs, spaced_gap, warm
from tkv_xlate_env import INV_DONE_BOUND, MERGED_AFTER_BEAT, XlateEnv, xlate_test
from tkv_xlate_model import REG_CNT_HIT, REG_CNT_MERGE, REG_CTRL, REG_DIR_GEN, COUNTERS, CmdOp, InvKind, Status


def reads_of(env: XlateEnv, address: int, since: Optional[int] = 0) -> int:
    """AR handshakes of address at or after cycle since, none while since is not known."""
    if since is None:
        return 0
    return sum(1 for cycle, _, seen in env.axi.ar_log if seen == address and cycle >= since)


async def busy_every_mshr(env: XlateEnv, seq: int, ports: list[int]) -> list:
    """Cold misses of seq that hold every MSHR, with their beats held back."""
    params = env.params
    env.axi.hold_beats = True
    misses = [env.lookup(ports[index % len(ports)], seq, 2 * index) for index in range(params.num_mshr)]
    await env.until(lambda: env.axi.outstanding() == params.num_mshr, 300, "every MSHR outstanding")
    return misses


def release_beats(env: XlateEnv) -> None:
    env.axi.hold_beats = False
    env.axi.allow_beats = 0
    env.axi.pass_addresses = set()


@xlate_test()
async def test_xlate_x1_slow_consumer_beside_fast_ports(dut):
    """Port 0 never takes its responses. It fills its own entries and
    stops, while every other port goes on with hits and with cold pairs,
    and an invalidation waits only for port 0's older lookups."""
    env = await XlateEnv.create(dut, seed=11, budget=40000)
    params = env.params
    pairs = distinct_set_pairs(env, 1, min(8, params.tlb_sets // 2))
    for pair in pairs:
        env.map(1, 2 * pair, pair)
        env.map(1, 2 * pair + 1, pair | 0x100)
    for block in range(4 * params.num_ports):
        env.map(2, block, 0x2000 + block)
    await env.start({1: 2 * max(pairs) + 2, 2: 4 * params.num_ports})
    await warm(env, 1, pairs)

    env.stall(0)
    held = [env.lookup(0, 1, 2 * pairs[index % len(pairs)]) for index in range(params.rsp_depth + 2)]
    await env.cycles(40)
    if sum(1 for t in held if t.accept_cycle is not None) != params.rsp_depth + 2:
        env.fail("port 0 did not accept RSP_DEPTH lookups and a full FIFO before it stopped")

    # Hits on the other ports
    others = list(range(1, params.num_ports))
    fast = [env.lookup(port, 1, 2 * pairs[index % len(pairs)] + 1) for index in range(40) for port in others]
    # Cold pairs on every other port, with long reads
    env.axi.config.latency = (200, 260)
    cold = [env.lookup(port, 2, 2 * port) for port in others]
    await env.cycles(30)
    inv = env.invalidate(InvKind.ALL)
    more = [env.lookup(port, 1, 2 * pairs[index % len(pairs)], spaced_gap(params.rsp_depth - 1)) for index in range(20) for port in others]
    await env.until(lambda: all(t.taken_cycle is not None for t in fast + more), 4000, "the other ports answered")
    if inv.done_cycle is not None:
        env.fail("the invalidation was done while port 0 held an older response")
    if others and not all(t.taken_cycle is not None for t in fast):
        env.fail("a port was held back by port 0")

    await env.until(lambda: all(t.taken_cycle is not None for t in cold), 4000, "the cold pairs answered")
    env.stall(0, False)
    await env.wait_inv(inv)
    # The lookups still in port 0's FIFO at the pick are not waited for
    older = held + fast + cold
    last_older = max(t.taken_cycle for t in older if t.accept_cycle < inv.accept_cycle and t.taken_cycle is not None and t.taken_cycle < inv.done_cycle)
    if inv.done_cycle > max(inv.accept_cycle, last_older) + INV_DONE_BOUND:
        env.fail(f"invalidation done at {inv.done_cycle}, {inv.done_cycle - last_older} cycles after the last older answer")
    await env.finish()


@xlate_test()
async def test_xlate_x2_two_misses_to_one_pair(dut):
    """Blocks 2i and 2i+1 on consecutive cycles share one read, on one port
    and on two."""
    env = await XlateEnv.create(dut, seed=12, budget=30000)
    params = env.params
    for block in range(128):
        env.map(3, block, 0x3000 + block)
    await env.start({3: 128})
    env.axi.config.latency = (6, 6)
    second_port = 1 % params.num_ports
    for pair in range(16):
        first = env.lookup(0, 3, 2 * pair)
        second = env.lookup(second_port if pair & 1 else 0, 3, 2 * pair + 1, 0 if second_port == 0 or not pair & 1 else 1)
        await env.settle()
        address = env.address_of(3, 2 * pair)
        if reads_of(env, address) != 1:
            env.fail(f"pair {pair} was read {reads_of(env, address)} times for two lookups")
        if (first.page, second.page) != (0x3000 + 2 * pair, 0x3000 + 2 * pair + 1):
            env.fail(f"pair {pair} gave pages 0x{first.page:x} and 0x{second.page:x}")
        read = first.lookup.from_read
        merged = second.lookup.from_read is read and second.port != first.port
        if merged and second.accept_cycle + 6 < read.r_edge and second.shown_cycle != read.r_edge + MERGED_AFTER_BEAT:
            env.fail(f"merged miss of pair {pair} valid at {second.shown_cycle}, more than 3 edges after its beat at {read.r_edge}")
    await env.finish()


@xlate_test()
async def test_xlate_x2_fill_meets_lookup(dut):
    """A lookup of the same pair or of the same set at every cycle around
    the fill. A lookup of the pair never starts a second read."""
    env = await XlateEnv.create(dut, seed=13, budget=60000)
    params = env.params
    for block in range(2 * params.tlb_sets + 8):
        env.map(4, block, 0x4400 + block)
    await env.start({4: 2 * params.tlb_sets + 8})
    latency = 8
    env.axi.config.latency = (latency, latency)
    env.axi.hold_arready(1)
    for offset in range(-3, 6):
        for same_pair in (True, False):
            first = env.lookup(0, 4, 2)
            # The R beat falls at a+5+latency, and the second lookup is
            # accepted offset cycles from it
            delay = 5 + latency + offset
            pair_block = 3 if same_pair else 2 + 2 * params.tlb_sets
            second = env.lookup(1 % params.num_ports, 4, pair_block, delay if params.num_ports > 1 else delay - 1)
            await env.settle()
            if same_pair and reads_of(env, env.address_of(4, 2), first.accept_cycle) != 1:
                env.fail(f"offset {offset}: the pair was read twice")
            if second.page != 0x4400 + pair_block:
                env.fail(f"offset {offset}: block {pair_block} gave 0x{second.page:x}")
            await env.command(CmdOp.INVALIDATE, InvKind.ALL)
    await env.finish()


@xlate_test()
async def test_xlate_x3_generation_wrap_with_unissued_miss(dut):
    env = await XlateEnv.create(dut, seed=14, budget=60000)
    params = env.params
    top = (1 << params.gen_w) - 1
    s, other = 1, 2
    env.map(s, 10, 0x0AAAA)
    for block in range(2 * params.num_mshr):
        env.map(other, block, 0x100 + block)
    await env.start({s: 64, other: 2 * params.num_mshr})

    # The generation is 1 after the WRITE, and is brought to the top value
    for _ in range(top - 1):
        await env.command(CmdOp.INVALIDATE, InvKind.SEQ, seq=s)

    misses = await busy_every_mshr(env, other, list(range(params.num_ports)))
    unissued = env.lookup(0, s, 10)
    await env.until(lambda: unissued.accept_cycle is not None, 100, "U accepted")
    await env.cycles(10)
    address = env.address_of(s, 10)
    if reads_of(env, address):
        env.fail("U was issued while every MSHR was busy")

    # The wrap, while U is unissued
    wrap = env.invalidate(InvKind.SEQ, s)
    await env.until(lambda: wrap.accept_cycle is not None, 100, "the wrapping invalidation accepted")
    await env.cycles(10)
    release_beats(env)
    await env.wait_inv(wrap)
    await env.settle()
    if unissued.status != Status.OK or unissued.page != 0x0AAAA:
        env.fail(f"U gave {unissued.status} 0x{unissued.page:x}")
    if any(t.status != Status.OK for t in misses):
        env.fail("a miss that held an MSHR was not answered OK")

    # Software remaps block 10, frees the old page and steps back to the top
    env.map(s, 10, 0x0BBBB)
    for _ in range(top):
        ticket = env.invalidate(InvKind.SEQ, s)
        await env.wait_inv(ticket)
    await env.command(CmdOp.READ, seq=s)
    gen = await env.regs.read(REG_DIR_GEN)
    if gen != top:
        env.fail(f"DIR_GEN reads {gen} after the wrap and {top} more SEQ invalidations")
    later = [env.lookup(port, s, 10) for port in range(params.num_ports)]
    await env.settle()
    for ticket in later:
        if ticket.page != 0x0BBBB:
            env.fail(f"{ticket.describe()} gave the old page 0x{ticket.page:x} after the generation came back")
    await env.finish()


@xlate_test()
async def test_xlate_x4_enable_cleared_with_full_fifos(dut):
    env = await XlateEnv.create(dut, seed=15, budget=30000)
    params = env.params
    for block in range(32):
        env.map(2, block, 0x2200 + block)
    await env.start({2: 32})
    answered = [env.lookup(port, 2, port) for port in range(params.num_ports)]
    await env.settle()

    cleared = await env.regs.write(REG_CTRL, 0x30)
    held = [env.lookup(port, 2, 4 + (index & 1)) for port in range(params.num_ports) for index in range(3)]
    await env.cycles(30)
    for port in range(params.num_ports):
        accepted = [t for t in held if t.port == port and t.accept_cycle is not None]
        if len(accepted) != 2:
            env.fail(f"port {port} accepted {len(accepted)} lookups with CTRL.ENABLE 0, its FIFO holds 2")
    if any(t.shown_cycle is not None for t in held):
        env.fail("a lookup was answered while CTRL.ENABLE was 0")

    # A directory WRITE, then a channel invalidation, both done while the FIFOs are held
    env.map(2, 4, 0x9999, base=env.base_of(2) + 0x1000)
    env.map(2, 5, 0x9998, base=env.base_of(2) + 0x1000)
    issued, last_busy, _ = await env.write_directory(2, 32, base=env.base_of(2) + 0x1000)
    if last_busy + 1 > issued + INV_DONE_BOUND:
        env.fail(f"the WRITE of cycle {issued} with the FIFOs held still read BUSY in cycle {last_busy}")
    last_older = max(t.taken_cycle for t in answered)
    if last_older >= cleared.cycle:
        env.fail("a lookup picked before the clear was still unanswered")
    inv = env.invalidate(InvKind.SEQ, 2)
    await env.wait_inv(inv)
    if inv.done_cycle > inv.accept_cycle + INV_DONE_BOUND:
        env.fail(f"the invalidation accepted at {inv.accept_cycle} with the FIFOs held was done at {inv.done_cycle}")
    issued, last_busy, _ = await env.command(CmdOp.INVALIDATE, InvKind.ALL)
    if last_busy + 1 > issued + INV_DONE_BOUND:
        env.fail(f"the ALL command of cycle {issued} with the FIFOs held still read BUSY in cycle {last_busy}")

    await env.write_ctrl(True)
    await env.settle()
    for ticket in held:
        if ticket.accept_cycle is not None and ticket.page != (0x9999 if ticket.block == 4 else 0x9998):
            env.fail(f"{ticket.describe()} held in its FIFO gave 0x{ticket.page:x}, not the entry under the new BASE")
    await env.finish()


@xlate_test()
async def test_xlate_x5_pair_while_every_mshr_busy(dut):
    """Blocks 20 and 21 on consecutive cycles with every MSHR busy, and one
    MSHR freeing at each cycle around them. The pair is read once."""
    env = await XlateEnv.create(dut, seed=16, budget=80000)
    params = env.params
    s, other = 3, 4
    env.map(s, 20, 0x20)
    env.map(s, 21, 0x21)
    for block in range(2 * params.num_mshr):
        env.map(other, block, 0x500 + block)
    await env.start({s: 64, other: 2 * params.num_mshr})
    second_port = 1 % params.num_ports
    for offset in range(0, 8):
        misses = await busy_every_mshr(env, other, list(range(params.num_ports)))
        first = env.lookup(0, s, 20)
        second = env.lookup(second_port, s, 21, 1 if second_port else 0)
        await env.until(lambda: second.accept_cycle is not None, 100, "the second lookup accepted")
        await env.cycles(offset)
        env.axi.allow_beats = 1
        await env.cycles(20)
        release_beats(env)
        await env.settle()
        address = env.address_of(s, 20)
        if reads_of(env, address, first.accept_cycle) != 1:
            env.fail(f"offset {offset}: blocks 20 and 21 were read {reads_of(env, address, first.accept_cycle)} times")
        if (first.page, second.page) != (0x20, 0x21) or any(t.status != Status.OK for t in misses):
            env.fail(f"offset {offset}: the pair gave 0x{first.page:x} and 0x{second.page:x}")
        await env.command(CmdOp.INVALIDATE, InvKind.ALL)
    await env.finish()


@xlate_test()
async def test_xlate_x1_lone_port_stall(dut):
    """With one consumer that never takes, the port stops once its entries
    are full, and an invalidation waits for it alone."""
    env = await XlateEnv.create(dut, seed=17, budget=20000)
    params = env.params
    for block in range(16):
        env.map(1, block, block)
    await env.start({1: 16})
    env.stall(0)
    tickets = [env.lookup(0, 1, index % 16) for index in range(params.rsp_depth + 4)]
    await env.cycles(100)
    accepted = [t for t in tickets if t.accept_cycle is not None]
    if len(accepted) != params.rsp_depth + 2:
        env.fail(f"port 0 accepted {len(accepted)} lookups with its consumer stopped, RSP_DEPTH + 2 expected")
    inv = env.invalidate(InvKind.PAIR, 1, 0)
    await env.cycles(50)
    if inv.done_cycle is not None:
        env.fail("the invalidation was done while the stopped port held older lookups")
    rng = random.Random(17)
    while env.unanswered[0]:
        env.stall(0, False)
        await env.cycles(rng.randint(1, 3))
        env.stall(0)
        await env.cycles(rng.randint(1, 8))
    env.stall(0, False)
    await env.wait_inv(inv)
    await env.finish()


@xlate_test()
async def test_xlate_freed_mshr_taken_in_its_beat_cycle(dut):
    """Every MSHR but one is held. Lookup A misses into the last one, and
    around the cycle of its beat a lookup B of another pair takes the freed
    MSHR while a lookup C of A's other half matches A's read. C is answered
    from A's pair, never from B's, and reads nothing of its own. C is a
    merged miss when the beat comes 3 or more edges after its acceptance,
    and a hit when the beat is at or before it."""
    env = await XlateEnv.create(dut, seed=18, budget=80000)
    params = env.params
    s, other = 2, 3
    for block in range(64):
        env.map(s, block, 0x2000 + block)
    for block in range(2 * params.num_mshr):
        env.map(other, block, 0x3000 + block)
    await env.start({s: 64, other: 2 * params.num_mshr})
    latency = 12
    env.axi.config.latency = (latency, latency)
    env.axi.hold_arready(1)
    second_port = 1 % params.num_ports
    for offset in range(-4, 4):
        await env.wait_idle()
        for counter in COUNTERS:
            await env.regs.write(counter, 0, strobe=0x1)
        env.axi.hold_beats = True
        env.axi.pass_addresses = {env.address_of(s, 10), env.address_of(s, 40)}
        holders = [env.lookup(index % params.num_ports, other, 2 * index) for index in range(params.num_mshr - 1)]
        await env.until(lambda: env.axi.outstanding() == params.num_mshr - 1, 300, "every MSHR but one outstanding")
        first = env.lookup(0, s, 10)
        address = env.address_of(s, 10)
        await env.until(lambda: any(seen == address and cycle > env.cycle - 50 for cycle, _, seen in env.axi.ar_log), 100, "A's read issued")
        ar = max(cycle for cycle, _, seen in env.axi.ar_log if seen == address)
        beat = ar + latency

        await env.until(lambda: env.cycle >= beat - 4 + offset, 100, "B's cycle")
        b_ticket = env.lookup(second_port, s, 40)
        await env.cycles(1)
        c_ticket = env.lookup(0, s, 11)
        await env.until(lambda: all(t.taken_cycle is not None for t in (first, b_ticket, c_ticket)), 400, "A, B and C answered")
        if c_ticket.status != Status.OK or c_ticket.page != 0x2000 + 11:
            env.fail(f"offset {offset}: C gave {c_ticket.status} 0x{c_ticket.page:x}, A's pair holds 0x{0x2000 + 11:x}")
        if b_ticket.page != 0x2000 + 40 or first.page != 0x2000 + 10:
            env.fail(f"offset {offset}: A gave 0x{first.page:x} and B 0x{b_ticket.page:x}")
        if reads_of(env, address, first.accept_cycle) != 1:
            env.fail(f"offset {offset}: A's pair was read {reads_of(env, address, first.accept_cycle)} times")
        release_beats(env)
        await env.settle()
        if any(t.status != Status.OK for t in holders):
            env.fail(f"offset {offset}: a held read was not answered OK")
        await env.check_counters()
        beat_edge = next(b.cycle for b in reversed(env.axi.history) if b.read is not None and b.read.address == address)
        lead = beat_edge - c_ticket.accept_cycle
        merges, hits = await env.regs.read_many([REG_CNT_MERGE, REG_CNT_HIT])
        if lead >= 3 and (merges, hits) != (1, 0):
            env.fail(f"offset {offset}: beat {lead} edges after C's acceptance, CNT_MERGE {merges} and CNT_HIT {hits}, C is a merged miss")
        if lead <= 0 and (merges, hits) != (0, 1):
            env.fail(f"offset {offset}: beat {-lead} edges before C's acceptance, CNT_MERGE {merges} and CNT_HIT {hits}, C is a hit")
        await env.command(CmdOp.INVALIDATE, InvKind.ALL)
    await env.finish()
