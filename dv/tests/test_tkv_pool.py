"""Reserved ranges and the initial pool at the top level."""

from __future__ import annotations

from tkv_env import BATCH_MAX, Env, Request, tkv_test
from tkv_model import Op, Status
from tkv_traffic import drain_pool


def edge_pages(env: Env) -> list[int]:
    """Pages just inside and just outside every range, within the pool."""
    pages = set()
    for base, count in env.build.reserved:
        end = base + count
        for page in (base - 1, base, base + 1, end - 2, end - 1, end):
            if 0 <= page < env.build.num_pages:
                pages.add(page)
    return sorted(pages)


@tkv_test()
async def test_reserved_pool(dut):
    """The pool around the reserved ranges, allocated to the last page and given back."""
    env = await Env.create(dut, seed=81, budget=400_000, name="reserved pool")
    build = env.build
    model = env.model
    dut._log.info(
        "%d reserved pages, initial pool of %d blocks: %s",
        model.reserved_pages,
        len(model.initial_blocks),
        model.initial_blocks[:12],
    )

    # Frees at the range edges before anything is allocated
    probes = []
    for index, page in enumerate(edge_pages(env)):
        probes.append(env.send(Request(Op.FREE, order=0, page=page), index % env.streams))
    await env.settle()
    for ticket in probes:
        env.expect(ticket, Status.NOT_ALLOCATED)

    # Everything, largest first, then nothing more at any order
    await drain_pool(env)
    for ticket in env.scoreboard.history:
        if ticket.request.op in (Op.ALLOC, Op.BATCH) and ticket.status == Status.OK:
            for page in ticket.pages:
                covered = [p for p in range(page, page + (1 << ticket.request.order)) if model.is_reserved(p)]
                if covered:
                    env.fail(f"{ticket.request.describe()} returned block {page}, which covers reserved pages {covered[:4]}")
    allocated = sum(1 << order for order in model.live.values())
    if allocated != build.num_pages - model.reserved_pages:
        env.fail(f"{allocated} pages allocated, the pool holds {build.num_pages - model.reserved_pages}")
    refused = []
    for order in range(build.max_order):
        refused.append(env.send(Request(Op.ALLOC, order=order), order % env.streams))
        refused.append(env.send(Request(Op.BATCH, order=order, count=BATCH_MAX), (order + 1) % env.streams))
    await env.settle()
    for ticket in refused:
        env.expect(ticket, Status.NO_SPACE, [])

    # Reserved pages stay unallocated on a full pool
    probes = []
    for index, page in enumerate(edge_pages(env)):
        if model.is_reserved(page):
            probes.append(env.send(Request(Op.FREE, order=0, page=page), index % env.streams))
    await env.settle()
    for ticket in probes:
        env.expect(ticket, Status.NOT_ALLOCATED)
    await env.check_free_counts()

    await env.free_all()
    await env.finish()
