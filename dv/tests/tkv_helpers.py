"""Shared pieces of the top-level test modules."""

from __future__ import annotations

from tkv_env import Env, Request, Ticket


def other_stream(env: Env, stream: int) -> int:
    return (stream + 1) % env.streams


async def race(env: Env, first: Request, second: Request, offset: int, stream: int = 0) -> tuple[Ticket, Ticket]:
    """Present two requests on two streams, the second one offset cycles
    later (earlier when negative). With one stream they go back to back."""
    await env.settle()
    partner = other_stream(env, stream)
    if partner == stream:
        if offset < 0:
            later = env.send(Request(second.op, second.order, second.count, second.page, gap=0), stream)
            earlier = env.send(Request(first.op, first.order, first.count, first.page, gap=0), stream)
            await env.settle()
            return earlier, later
        one = env.send(Request(first.op, first.order, first.count, first.page, gap=0), stream)
        two = env.send(Request(second.op, second.order, second.count, second.page, gap=0), stream)
        await env.settle()
        return one, two
    one = env.send(Request(first.op, first.order, first.count, first.page, gap=max(0, -offset)), stream)
    two = env.send(Request(second.op, second.order, second.count, second.page, gap=max(0, offset)), partner)
    await env.settle()
    return one, two


def first_of(one: Ticket, two: Ticket) -> Ticket:
    return one if one.sequence < two.sequence else two
