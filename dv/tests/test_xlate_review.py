"""Directed tests of the translation unit's review rows."""

from __future__ import annotations

import random
from typing import Optional

from test_xlate_basic import distinct_set_pairs, spaced_gap, warm
from tkv_xlate_axi import Beat, PendingRead
from tkv_xlate_env import AR_AFTER_ACCEPT, INV_DONE_BOUND, MERGED_AFTER_BEAT, MISS_OVER_READ, TrafficMix, XlateEnv, fill_tables, random_traffic, xlate_test
from tkv_xlate_model import REG_CMD, REG_CNT_BUS_ERROR, REG_CNT_HIT, REG_STATUS, STATUS_IDLE, REG_CNT_MERGE, REG_CTRL, REG_DIR_GEN, COUNTERS, CmdOp, InvKind, Resp, Status, command_word, mask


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


# Stage of the second lookup at the beat, by beat edge minus pick edge
STAGE_NAMES = {-1: "before the pick", 0: "at the pick", 1: "compare", 2: "resolve"}
PICK_TO_COMPLETE = 3
COMPLETE_TO_VALID = 2


def stage_name(lead: int) -> str:
    if lead <= -1:
        return STAGE_NAMES[-1]
    return STAGE_NAMES.get(lead, "waiting")


@xlate_test()
async def test_xlate_beat_at_each_stage_of_a_merged_lookup(dut):
    """Port 0 sends blocks 2i and 2i+1 from 1 to 6 cycles apart, and the
    read latency is swept from 1 to 7 so that the beat of 2i falls before
    the pick of 2i+1, at it, in its compare, in its resolve and after it
    attached. 2i+1 is always answered from that one read, never left
    waiting, at the edges that the interface gives."""
    env = await XlateEnv.create(dut, seed=19, budget=40000)
    s = 5
    spacings = range(1, 7)
    latencies = range(1, 8)
    pairs = len(spacings) * len(latencies)
    for block in range(2 * pairs):
        env.map(s, block, 0x5000 + block)
    await env.start({s: 2 * pairs})
    env.axi.hold_arready(1)

    stages: dict[str, int] = {}
    evens = []
    before = await env.check_counters()
    pair = 0
    for spacing in spacings:
        for latency in latencies:
            env.axi.config.latency = (latency, latency)
            even = env.lookup(0, s, 2 * pair)
            odd = env.lookup(0, s, 2 * pair + 1, spacing - 1)
            await env.until(lambda: odd.taken_cycle is not None and even.taken_cycle is not None, 200, f"pair {pair} answered")
            label = f"pair {pair}, {spacing} cycles apart, read latency {latency}"
            if odd.accept_cycle - even.accept_cycle != spacing:
                env.fail(f"{label}: the lookups were accepted at {even.accept_cycle} and {odd.accept_cycle}, port 0 was not ready")
            if (even.status, even.page, odd.status, odd.page) != (Status.OK, 0x5000 + 2 * pair, Status.OK, 0x5001 + 2 * pair):
                env.fail(f"{label}: the halves gave {even.status} 0x{even.page:x} and {odd.status} 0x{odd.page:x}")
            address = env.address_of(s, 2 * pair)
            if reads_of(env, address, even.accept_cycle) != 1:
                env.fail(f"{label}: the pair was read {reads_of(env, address, even.accept_cycle)} times")
            read = even.lookup.from_read
            if read is None or odd.lookup.from_read is not read:
                env.fail(f"{label}: the two halves were not answered from the one read")
            if read.ar_edge != even.accept_cycle + AR_AFTER_ACCEPT:
                env.fail(f"{label}: AR handshake at {read.ar_edge} for a miss accepted at {even.accept_cycle}")

            # Edges from the interface's completion and show rules
            lead = read.r_edge - (odd.accept_cycle + 1)
            stage = stage_name(lead)
            stages[stage] = stages.get(stage, 0) + 1
            even_valid = even.accept_cycle + (read.r_edge - read.ar_edge) + MISS_OVER_READ
            if even.shown_cycle != even_valid:
                env.fail(f"{label}: block {2 * pair} valid at {even.shown_cycle}, the miss figure gives {even_valid}")
            odd_complete = odd.accept_cycle + 1 + PICK_TO_COMPLETE if lead <= 2 else read.r_edge + 1
            odd_valid = max(odd_complete + COMPLETE_TO_VALID, even_valid + 1)
            if odd.shown_cycle != odd_valid:
                env.fail(f"{label}: beat {lead} edges after the pick of block {2 * pair + 1} ({stage}), valid at {odd.shown_cycle}, not {odd_valid}")

            after = await env.check_counters()
            delta = {name: after[name] - before[name] for name in after}
            expected = {"lookup": 2, "hit": 0, "miss": 2, "merge": 1, "bus_error": 0}
            if lead <= 0:
                expected.update(hit=1, miss=1, merge=0)
            if delta != expected:
                env.fail(f"{label}: beat {lead} edges after the pick ({stage}), counters moved by {delta}, not {expected}")
            before = after
            evens.append(even)
            pair += 1

    dut._log.info("beats by stage of the second lookup: %s", stages)
    missing = [name for name in ("compare", "resolve", "waiting") if name not in stages]
    if STAGE_NAMES[0] not in stages and STAGE_NAMES[-1] not in stages:
        missing.append("at or before the pick")
    if missing:
        env.fail(f"the sweep put no beat in these stages of the second lookup: {', '.join(missing)}")
    env.measure_misses(evens)
    await env.finish()


@xlate_test()
async def test_xlate_fill_keeps_the_way_of_its_pair(dut):
    """A pair cached with one half unmapped. A lookup of that half reads the
    pair again, before and after software appends it, and each fill goes
    back into the pair's own way. The other half goes on hitting, no
    neighbour in the set is evicted, and after a remap and a PAIR
    invalidation no old page is left in a second way. Run in a set with
    free ways and in a full one, with either half unmapped."""
    env = await XlateEnv.create(dut, seed=20, budget=60000)
    params = env.params
    s = 6
    latency = 10
    env.axi.config.latency = (latency, latency)
    env.axi.hold_arready(1)
    variants = [(fillers, missing) for fillers in (0, params.tlb_ways - 1) for missing in (1, 0)]
    pairs = distinct_set_pairs(env, s, len(variants))
    highest = max(pairs) + (params.tlb_ways - 1) * params.tlb_sets
    await env.start({s: 2 * highest + 2})

    for index, ((fillers, missing), pair) in enumerate(zip(variants, pairs)):
        label = f"pair {pair} with {fillers} neighbours, block {2 * pair + missing} unmapped"
        page = 0x10000 + 0x100 * index
        kept = 2 * pair + (missing ^ 1)
        appended = 2 * pair + missing
        address = env.address_of(s, kept)
        env.map(s, kept, page)
        env.unmap(s, appended)
        neighbours = [pair + k * params.tlb_sets for k in range(1, fillers + 1)]
        for k, other in enumerate(neighbours):
            env.map(s, 2 * other, page + 0x10 + 2 * k)
            env.map(s, 2 * other + 1, page + 0x11 + 2 * k)

        # Neighbours first, so the pair's way is the one used last
        for other in neighbours:
            env.lookup(0, s, 2 * other)
        await env.settle()
        env.lookup(0, s, kept)
        await env.settle()
        since = env.cycle
        warm_hit = env.lookup(0, s, kept)
        await env.settle()
        if warm_hit.page != page or reads_of(env, address, since):
            env.fail(f"{label}: the cached half gave 0x{warm_hit.page:x} with {reads_of(env, address, since)} reads")

        # The unmapped half, with the other half one cycle behind it
        since = env.cycle
        unmapped = env.lookup(0, s, appended)
        beside = env.lookup(0, s, kept)
        await env.settle()
        if unmapped.status != Status.NOT_MAPPED or reads_of(env, address, since) != 1:
            env.fail(f"{label}: the unmapped half gave {unmapped.status} with {reads_of(env, address, since)} reads")
        if beside.page != page or not env.is_hit(beside):
            env.fail(f"{label}: the mapped half behind the miss gave 0x{beside.page:x}, hit {env.is_hit(beside)}")

        # Software appends the half and looks it up
        env.map(s, appended, page + 1)
        since = env.cycle
        appended_miss = env.lookup(0, s, appended)
        beside = env.lookup(0, s, kept)
        await env.settle()
        if appended_miss.page != page + 1 or reads_of(env, address, since) != 1:
            env.fail(f"{label}: the appended half gave 0x{appended_miss.page:x} with {reads_of(env, address, since)} reads")
        if beside.page != page or not env.is_hit(beside):
            env.fail(f"{label}: the other half beside the append gave 0x{beside.page:x}, hit {env.is_hit(beside)}")

        # Both halves and every neighbour hit
        since = env.cycle
        hits = [env.lookup(0, s, kept), env.lookup(0, s, appended)]
        hits += [env.lookup(0, s, 2 * other + k % 2) for k, other in enumerate(neighbours)]
        await env.settle()
        if (hits[0].page, hits[1].page) != (page, page + 1):
            env.fail(f"{label}: after the append the halves gave 0x{hits[0].page:x} and 0x{hits[1].page:x}")
        evicted = [other for other in neighbours if reads_of(env, env.address_of(s, 2 * other), since)]
        if reads_of(env, address, since) or evicted:
            env.fail(f"{label}: after the append the pair was read {reads_of(env, address, since)} times and neighbours {evicted} missed")
        env.measure_hits(hits)

        # A remap of the kept half and its PAIR invalidation leave no old page
        env.map(s, kept, page + 2)
        inv = env.invalidate(InvKind.PAIR, s, appended)
        await env.wait_inv(inv)
        since = env.cycle
        later = [env.lookup(port, s, kept) for port in range(params.num_ports)] + [env.lookup(0, s, appended)]
        await env.settle()
        for ticket in later:
            wanted = page + 2 if ticket.block == kept else page + 1
            if ticket.page != wanted:
                env.fail(f"{label}: {ticket.describe()} after the PAIR invalidation gave 0x{ticket.page:x}, not 0x{wanted:x}")
        if reads_of(env, address, since) != 1:
            env.fail(f"{label}: the pair was read {reads_of(env, address, since)} times after the PAIR invalidation, once expected")
    await env.finish()


@xlate_test()
async def test_xlate_fill_at_the_pick_of_an_all(dut):
    """A read is outstanding when software changes its pair, and an ALL
    (kind 2 or 3, or a SEQ that wraps the generation) is accepted so that
    the read's beat falls at every edge from two before its acceptance to
    three after. The fill of the old data never survives, so lookups
    accepted with the invalidation or after its done get the new page."""
    env = await XlateEnv.create(dut, seed=21, budget=60000)
    params = env.params
    s = 7
    top = mask(params.gen_w)
    latency = 12
    env.axi.hold_arready(1)
    env.axi.config.latency = (latency, latency)
    kinds = (InvKind.ALL, InvKind.RSVD, InvKind.SEQ)
    offsets = range(-2, 4)
    await env.start({s: 2 * len(kinds) * len(offsets) + 2})
    other_port = 1 % params.num_ports
    older_lookups = []
    index = 0
    for kind in kinds:
        for offset in offsets:
            label = f"{kind.name} with the beat {offset} edges after its acceptance"
            block = 2 * index + (index & 1)
            old_page, new_page = 0x20000 + index, 0x30000 + index
            env.map(s, block, old_page)
            env.map(s, block ^ 1, 0x40000 + index)
            while kind == InvKind.SEQ and env.model.gen_of(s) != top:
                await env.wait_inv(env.invalidate(InvKind.SEQ, s))

            address = env.address_of(s, block)
            since = env.cycle
            older = env.lookup(0, s, block)
            await env.until(lambda: reads_of(env, address, since) == 1, 50, "the read of the pair issued")
            ar = max(cycle for cycle, _, seen in env.axi.ar_log if seen == address)
            # The subordinate took the data at the AR handshake, so the read returns the old page
            env.map(s, block, new_page)
            beat = ar + latency
            accept = beat - offset
            await env.until(lambda: env.cycle >= accept - 1, 50, "the cycle before the invalidation")
            inv = env.invalidate(kind, s, block)
            behind = []
            if kind != InvKind.SEQ:
                behind = [env.lookup(other_port, s, block), env.lookup(other_port, s, block ^ 1)]
            await env.wait_inv(inv)
            if inv.accept_cycle != accept:
                env.fail(f"{label}: accepted at {inv.accept_cycle}, not {accept}, o_inv_ready was low")
            seen_beat = next(b.cycle for b in reversed(env.axi.history) if b.read is not None and b.read.address == address)
            if seen_beat != beat:
                env.fail(f"{label}: the beat came at {seen_beat}, not {beat}")

            # A fill of generation top that survived the wrap is hit once the generation is back
            if kind == InvKind.SEQ:
                for _ in range(top):
                    await env.wait_inv(env.invalidate(InvKind.SEQ, s))
            after = [env.lookup(port, s, block) for port in range(params.num_ports)]
            await env.settle()
            for ticket in behind + after:
                wanted = new_page if ticket.block == block else 0x40000 + index
                if ticket.status != Status.OK or ticket.page != wanted:
                    env.fail(f"{label}: {ticket.describe()} gave {ticket.status} 0x{ticket.page:x}, not 0x{wanted:x}")
            if older.page not in (old_page, new_page):
                env.fail(f"{label}: the lookup before the invalidation gave 0x{older.page:x}")
            older_lookups.append(older)
            index += 1
    env.measure_misses(older_lookups)
    await env.finish()


# Cases found in the review of the RTL against the specification


def answer_at_ar_edge(env: XlateEnv, share: float, seed: int) -> None:
    """Let the subordinate send a read's beat at the edge of its own AR
    handshake, which the specification allows and the stock subordinate
    never does, because it picks its beat before it samples AR."""
    axi = env.axi
    stock = axi._choose_beat
    rng = random.Random(seed)

    def choose(cycle: int) -> Optional[Beat]:
        dut = env.dut
        if axi.arready and not axi.hold_beats and rng.random() < share:
            valid = dut.o_axi_arvalid.value
            if valid.is_resolvable and int(valid):
                arid = int(dut.o_axi_arid.value)
                address = int(dut.o_axi_araddr.value)
                if arid not in axi.reads:
                    read = PendingRead(arid, address, cycle, cycle, axi.memory.read_pair(address))
                    return Beat(cycle, arid, read.data, int(Resp.OKAY), 1, read)
        return stock(cycle)

    axi._choose_beat = choose


@xlate_test()
async def test_xlate_beat_at_its_ar_edge(dut):
    """Every read answered at the edge of its AR handshake. A cold miss is
    then valid exactly 8 cycles after acceptance, and random traffic with
    invalidations racing those beats gets only legal answers."""
    env = await XlateEnv.create(dut, seed=61, budget=60000)
    params = env.params
    s = 2
    for block in range(64):
        env.map(s, block, 0x5000 + block)
    await env.start({s: 64})
    env.axi.hold_arready(1)
    answer_at_ar_edge(env, 1.0, 61)

    # Cold misses one at a time, so no older response waits
    cold = []
    for pair in range(min(8, params.tlb_sets)):
        ticket = env.lookup(0, s, 2 * pair + (pair & 1))
        await env.settle()
        cold.append(ticket)
    for ticket in cold:
        read = ticket.lookup.from_read
        if read is None or read.r_edge != read.ar_edge:
            env.fail(f"{ticket.describe()} was not answered by a beat at its AR edge")
        if ticket.latency != MISS_OVER_READ:
            env.fail(f"{ticket.describe()} valid {ticket.latency} cycles after acceptance with a read latency of 0, not {MISS_OVER_READ}")

    # Racing traffic, half of the beats at their AR edge
    env.axi.hold_arready(None)
    env.axi.config.arready_probability = 0.7
    env.axi.config.latency = (1, 6)
    answer_at_ar_edge(env, 0.5, 62)
    rng = random.Random(61)
    fill_tables(env, (1, 2, 3), 48, rng)
    for seq in (1, 3):
        await env.write_directory(seq, 48)
    await env.write_directory(s, 48)
    mix = TrafficMix(lookups=1500, sequences=(1, 2, 3), blocks=48, remap_rate=0.08, pair_inv_rate=0.05, seq_inv_rate=0.02, all_inv_rate=0.01)
    await random_traffic(env, mix, rng)
    await env.settle()
    same_edge = sum(1 for beat in env.axi.history if beat.read is not None and beat.read.ar_cycle == beat.cycle)
    if same_edge < 100:
        env.fail(f"only {same_edge} beats fell at their AR edge, so the race was hardly reached")
    await env.finish()


@xlate_test()
async def test_xlate_write_wrap_against_fill(dut):
    """The directory WRITE counterpart of the ALL test above: a WRITE of a
    sequence whose generation is at its top wraps it, and is accepted so
    that an outstanding read's beat falls at every edge from two before its
    acceptance to three after. The old data never survives the wrap, so
    lookups accepted after the WRITE get the new page, also once the
    generation has come back to the read's value."""
    env = await XlateEnv.create(dut, seed=63, budget=80000)
    params = env.params
    s = 6
    top = mask(params.gen_w)
    latency = 12
    env.axi.hold_arready(1)
    env.axi.config.latency = (latency, latency)
    offsets = range(-2, 4)
    # The data registers keep this entry, so each WRITE below only writes CMD
    await env.start({s: 2 * len(offsets) + 2})
    other_port = 1 % params.num_ports
    older_lookups = []
    for index, offset in enumerate(offsets):
        label = f"WRITE with the beat {offset} edges after its acceptance"
        block = 2 * index + (index & 1)
        old_page, new_page = 0x50000 + index, 0x60000 + index
        env.map(s, block, old_page)
        env.map(s, block ^ 1, 0x70000 + index)
        while env.model.gen_of(s) != top:
            await env.wait_inv(env.invalidate(InvKind.SEQ, s))

        address = env.address_of(s, block)
        since = env.cycle
        older = env.lookup(0, s, block)
        await env.until(lambda: reads_of(env, address, since) == 1, 50, "the read of the pair issued")
        ar = max(cycle for cycle, _, seen in env.axi.ar_log if seen == address)
        env.map(s, block, new_page)
        beat = ar + latency
        accept = beat - offset
        transfer = await env.regs.access(REG_CMD, write=True, data=command_word(CmdOp.WRITE), at=accept)
        if transfer.error:
            env.fail(f"{label}: the CMD write returned PSLVERR")
        behind = [env.lookup(other_port, s, block), env.lookup(other_port, s, block ^ 1)]
        await env.wait_command(transfer.cycle)
        seen_beat = next(b.cycle for b in reversed(env.axi.history) if b.read is not None and b.read.address == address)
        if seen_beat != beat:
            env.fail(f"{label}: the beat came at {seen_beat}, not {beat}")
        if env.model.gen_of(s) != 0:
            env.fail(f"{label}: the WRITE did not wrap the generation")

        # A fill of generation top that survived the wrap would be hit once the generation is back
        for _ in range(top):
            await env.wait_inv(env.invalidate(InvKind.SEQ, s))
        after = [env.lookup(port, s, block) for port in range(params.num_ports)]
        await env.settle()
        for ticket in behind + after:
            wanted = new_page if ticket.block == block else 0x70000 + index
            if ticket.status != Status.OK or ticket.page != wanted:
                env.fail(f"{label}: {ticket.describe()} gave {ticket.status} 0x{ticket.page:x}, not 0x{wanted:x}")
        if older.page not in (old_page, new_page):
            env.fail(f"{label}: the lookup before the WRITE gave 0x{older.page:x}")
        older_lookups.append(older)
    await env.finish()


@xlate_test()
async def test_xlate_idle_after_bad_id_beat(dut):
    """A BAD_ID beat on an idle unit. STATUS.IDLE includes every counter
    holding all its events, so a STATUS read whose setup cycle starts at
    the beat's edge reads IDLE 0, because CNT_BUS_ERROR takes the beat two
    edges later (review row X6)."""
    env = await XlateEnv.create(dut, seed=64, budget=4000)
    await env.start({1: 16})
    await env.settle()
    await env.wait_idle()
    before = await env.regs.read(REG_CNT_BUS_ERROR)

    # The stray beat is driven in the next testbench cycle
    await env.cycles(2)
    env.axi.inject("bad_id")
    beat = env.cycle + 1
    status = await env.regs.access(REG_STATUS, at=beat + 2)
    count = await env.regs.access(REG_CNT_BUS_ERROR)
    seen = [b.cycle for b in env.axi.history if b.read is None]
    if seen != [beat]:
        env.fail(f"the stray beat came at {seen}, not at {beat}")
    if count.value != before + 1:
        env.fail(f"CNT_BUS_ERROR reads {count.value} after the beat, not {before + 1}")
    await env.finish()
    assert not status.value & STATUS_IDLE, (
        f"STATUS read with its setup cycle {beat + 1}, right after the beat at edge {beat}, gave IDLE 1 "
        "while CNT_BUS_ERROR did not yet hold the beat"
    )
