"""Random traffic, resets under traffic and back-pressure on every channel of the translation unit."""

from __future__ import annotations

import random

import cocotb

from tkv_xlate_config import current
from tkv_xlate_env import TrafficMix, XlateEnv, fill_tables, random_traffic, soak_length, xlate_test
from tkv_xlate_model import CmdOp, InvKind

SEQUENCES = (1, 2, 3, 5)
BLOCKS = 48


async def bring_up(env: XlateEnv, rng: random.Random, disabled: tuple[int, ...] = (7,)) -> None:
    fill_tables(env, SEQUENCES, BLOCKS, rng)
    for seq in SEQUENCES:
        await env.write_directory(seq, BLOCKS - rng.randrange(4))
    for seq in disabled:
        await env.write_directory(seq, BLOCKS, enabled=False)
    await env.write_ctrl(True, arcache=rng.randrange(16), arprot=rng.randrange(8))


async def run_mixed(dut, seed: int, mix: TrafficMix, arready: float, latency: tuple[int, int], reach: dict[str, int]) -> None:
    # The budget grows with a soak's length, because slow memory takes more than 40 cycles a lookup on one port
    env = await XlateEnv.create(dut, seed=seed, budget=(40 * mix.lookups + 20000) * soak_length())
    rng = random.Random(seed)
    await bring_up(env, rng)
    env.axi.config.arready_probability = arready
    env.axi.config.latency = latency
    await random_traffic(env, mix, rng, disabled=(7,))
    await env.settle()
    await env.finish(reach=reach)


@xlate_test(seed=41)
async def test_xlate_random_mixed(dut, seed):
    """Lookups on every port with remaps, appends and every kind of
    invalidation, so misses merge and invalidations race reads in flight."""
    lookups = current().random_lookups * soak_length()
    await run_mixed(dut, seed, TrafficMix(lookups=lookups, sequences=SEQUENCES, blocks=BLOCKS), 0.8, (2, 20), {"cnt_merge": 1, "raced_reads": 1})


@xlate_test(seed=42)
async def test_xlate_random_heavy_invalidation(dut, seed):
    """Remaps and invalidations several times as often, so that many
    invalidations race reads in flight."""
    mix = TrafficMix(
        lookups=1500 * soak_length(),
        sequences=SEQUENCES,
        blocks=BLOCKS,
        remap_rate=0.08,
        pair_inv_rate=0.05,
        seq_inv_rate=0.02,
        all_inv_rate=0.01,
    )
    await run_mixed(dut, seed, mix, 0.5, (1, 40), {"raced_reads": 1})


@xlate_test(seed=43)
async def test_xlate_random_slow_memory(dut, seed):
    """Long reads and rare ARREADY, so misses queue unissued behind busy MSHRs."""
    mix = TrafficMix(lookups=1200 * soak_length(), sequences=SEQUENCES, blocks=BLOCKS, gap=(0, 1), ready=(0.1, 0.9))
    await run_mixed(dut, seed, mix, 0.2, (50, 200), {"unissued": 1})


@xlate_test(seed=44)
async def test_xlate_random_in_order_memory(dut, seed):
    """Beats in AR order, with the table read when the beat is sent."""
    lookups = 1200 * soak_length()
    env = await XlateEnv.create(dut, seed=seed, budget=40 * lookups + 12000)
    rng = random.Random(seed)
    await bring_up(env, rng)
    env.axi.config.out_of_order = False
    env.axi.config.sample_at_ar = False
    await random_traffic(env, TrafficMix(lookups=lookups, sequences=SEQUENCES, blocks=BLOCKS), rng, disabled=(7,))
    await env.settle()
    await env.finish()


@xlate_test(seed=45)
async def test_xlate_random_commands(dut, seed):
    """Directory WRITEs, READs and INVALIDATE commands from APB between
    bursts of traffic, with remaps done through them."""
    bursts = 20 * soak_length()
    env = await XlateEnv.create(dut, seed=seed, budget=6000 * bursts)
    rng = random.Random(seed)
    await bring_up(env, rng)
    for _ in range(bursts):
        await random_traffic(env, TrafficMix(lookups=80, sequences=SEQUENCES, blocks=BLOCKS), rng, disabled=(7,))
        seq = rng.choice(SEQUENCES)
        choice = rng.randrange(4)
        if choice == 0:
            await env.write_directory(seq, rng.randrange(BLOCKS // 2, BLOCKS + 1))
        elif choice == 1:
            block = rng.randrange(BLOCKS)
            env.map(seq, block, rng.getrandbits(20))
            await env.command(CmdOp.INVALIDATE, InvKind.PAIR, seq=seq, block=block)
        elif choice == 2:
            await env.command(CmdOp.INVALIDATE, rng.choice((InvKind.SEQ, InvKind.ALL)), seq=seq)
        else:
            await env.command(CmdOp.READ, seq=seq)
    await env.settle()
    await env.finish()


@xlate_test(seed=46)
async def test_xlate_reset_under_traffic(dut, seed):
    """Resets at random points of random traffic, each followed by a fresh
    directory. Lookups in flight at the reset get no response."""
    rounds = current().reset_rounds * soak_length()
    env = await XlateEnv.create(dut, seed=seed, budget=200000 * soak_length())
    rng = random.Random(seed)
    await bring_up(env, rng)
    for round_index in range(rounds):
        env.axi.config.latency = (1, rng.choice((5, 30, 120)))
        env.axi.config.arready_probability = rng.uniform(0.3, 1.0)
        traffic = random_traffic(env, TrafficMix(lookups=400, sequences=SEQUENCES, blocks=BLOCKS), rng, disabled=(7,))
        task = cocotb.start_soon(traffic)
        await env.cycles(rng.randrange(50, 400))
        await env.reset(rng.randint(1, 4))
        # The traffic goes on into the FIFOs, held until the directory is back
        await bring_up(env, rng)
        await task
        await env.settle()
        discarded = sum(1 for t in env.history if t.discarded)
        dut._log.info("reset round %d: %d accepted lookups discarded so far", round_index, discarded)
    await env.finish(reach={"discarded": 1})


# In both runs below a miss of a pair waited unissued behind busy MSHRs, its
# read went out, a SEQ of another sequence that wrapped its generation was
# accepted, and a later lookup of the other block of the pair read it again.
# The testbench once took that second read for a fault, because it did not
# count a wrap as covering every pair.

HEAVY_INVALIDATION = TrafficMix(
    lookups=1500, sequences=SEQUENCES, blocks=BLOCKS, remap_rate=0.08, pair_inv_rate=0.05, seq_inv_rate=0.02, all_inv_rate=0.01
)


# Seeds of the soak runs that read a pair a second time after a SEQ of
# another sequence wrapped its generation, which covers every pair. Each runs
# on the build that found it only, because another build draws other traffic
# from the seed.
if current().name == "xl_small":

    @xlate_test()
    async def test_xlate_second_read_after_wrap_heavy_invalidation_seed_1011(dut):
        """On xl_small at cycle 3969. Lookups (3, 12) at 3906 and
        (3, 13) at 3915 on port 0, read of pair 6 with ARID 0 at AR edge 3940,
        SEQ 5 accepted at 3943, and a second read of 0x3000030 at 3969."""
        await run_mixed(dut, 1011, HEAVY_INVALIDATION, 0.5, (1, 40), {})


if current().name == "xl_mid":

    @xlate_test()
    async def test_xlate_second_read_after_wrap_mixed_seed_1029(dut):
        """On xl_mid at cycle 2519. Lookups (3, 5) at 2503 and
        (3, 4) at 2507 on port 1, read of pair 2 with ARID 5 at AR edge 2514,
        SEQ 5 accepted at 2513, and a second read of 0x3000010 at 2519."""
        mix = TrafficMix(lookups=current().random_lookups, sequences=SEQUENCES, blocks=BLOCKS)
        await run_mixed(dut, 1029, mix, 0.8, (2, 20), {})
