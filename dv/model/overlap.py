"""Interval-overlap statistic of Development of Scenario-Based Fault Injection
Platform and Its Application Study, Section 3, over request lifetimes."""

from __future__ import annotations

from collections import defaultdict
from typing import Iterable, Mapping


def overlap_times(intervals: Iterable[tuple[int, int]]) -> dict[int, int]:
    """T_i, the time with exactly i lifetimes in flight, for every i >= 1 that
    occurs. Every distinct start or end time bounds an elementary interval
    (x, y), and a lifetime covers it when start <= x and end >= y. We get the
    same sums from one sweep over the sorted events as from testing every
    lifetime against every interval."""
    delta: dict[int, int] = defaultdict(int)
    for entry in intervals:
        start, end = entry
        if end < start:
            raise ValueError(f"lifetime ends before it starts: ({start}, {end})")
        delta[start] += 1
        delta[end] -= 1

    times: dict[int, int] = defaultdict(int)
    level = 0
    previous = None
    for now in sorted(delta):
        # The level set at the previous time holds over (previous, now).
        if previous is not None and level > 0:
            times[level] += now - previous
        level += delta[now]
        previous = now
    return dict(times)


def overlap_shares(intervals: Iterable[tuple[int, int]], max_level: int = 8) -> dict[int, float]:
    """P_i = T_i / LT for i from 1 to max_level, where LT is the sum of every
    T_i. The share at max_level counts all time with max_level or more
    requests in flight. With no time in flight every share is zero."""
    if max_level < 1:
        raise ValueError(f"max_level must be at least 1, got {max_level}")

    folded = {level: 0 for level in range(1, max_level + 1)}
    for level, duration in overlap_times(intervals).items():
        folded[min(level, max_level)] += duration

    total = sum(folded.values())
    if total == 0:
        return {level: 0.0 for level in folded}
    return {level: duration / total for level, duration in folded.items()}


def format_overlap(shares: Mapping[int, float]) -> str:
    """One line such as 'in flight 1: 41.0%  2: 30.2% ... 8+: 0.4%'. The top
    level carries a plus sign because it includes every higher level."""
    if not shares:
        raise ValueError("no overlap levels to format")
    if not any(shares.values()):
        return "in flight: no request lifetimes recorded"
    top = max(shares)
    fields = []
    for level in sorted(shares):
        label = f"{level}+" if level == top else f"{level}"
        fields.append(f"{label}: {100.0 * shares[level]:.1f}%")
    return "in flight " + "  ".join(fields)
