"""Performance bounds of the specification and the misses listed as known issues."""

from __future__ import annotations

import os
from dataclasses import dataclass
from typing import Optional

from tkv_config import BUILDS

ALLOC_BOUND = 20
DELAY_BOUND = 4
CYCLES_PER_REQUEST_BOUND = 2.0
THROUGHPUT_FIGURES = ("cycles per request", "accepted per cycle")


def free_bound(max_order: int) -> int:
    return 2 * max_order + 8


def fairness_bound(num_streams: int) -> int:
    return num_streams - 1


# Refill of one leaf word per block
# The walker reads down one summary level per cycle and then takes one leaf
# word per cycle. The other 5 cycles are its start, the lead of the leaf
# read and the refill register, so 2^20 pages with three summary levels take
# 24 cycles. Every order has the summary levels of order 0.
REFILL_BLOCKS = 16
REFILL_START = 5
WORD_BITS = 64
MARK_DRAIN = 144


def summary_levels(num_pages: int) -> int:
    words = max(1, num_pages // WORD_BITS)
    levels = 0
    while words > 1:
        words = -(-words // WORD_BITS)
        levels += 1
    return max(1, levels)


def leaf_word_refill(num_pages: int) -> int:
    """Cycles to refill 16 blocks that sit one per leaf word."""
    return REFILL_BLOCKS + summary_levels(num_pages) + REFILL_START


# Over one free block in every level-1 word the walker takes two cycles a
# block, 39 cycles at 2^20 pages in the interface. We read that as the
# leaf-word refill plus one cycle for every block after the first, whose
# level-1 word comes with the descent, and take it at every size. The
# REINIT drain bound uses it as the slowest refill.
LEVEL1_WORD_REFILL_STATED = {1 << 20: 39}


def level1_word_refill(num_pages: int) -> int:
    """Cycles to refill 16 blocks that sit one per level-1 word."""
    return leaf_word_refill(num_pages) + REFILL_BLOCKS - 1


for _pages, _cycles in LEVEL1_WORD_REFILL_STATED.items():
    if level1_word_refill(_pages) != _cycles:
        raise ValueError(f"the level-1 word refill gives {level1_word_refill(_pages)} cycles at {_pages} pages, the interface {_cycles}")


# After the last response of a REINIT's older requests the engine can still
# drain a free map (16 cycles), refill a queue and empty the mark buffer.
# The sum bounds the time until it is idle, as if the three ran one after
# the other.
MAP_DRAIN = 16


def idle_drain_bound(num_pages: int) -> int:
    return MAP_DRAIN + level1_word_refill(num_pages) + MARK_DRAIN


def turn_hold_bound(num_streams: int, max_order: int, refills: list[int], table: bool) -> int:
    """Longest hold at the port of a request that holds the allocation turn,
    for the refill or drain time of every order it waits at and a wait for
    the order table."""
    older = max(ALLOC_BOUND, free_bound(max_order))
    return 3 + (num_streams - 1) + sum(older + wait for wait in refills) + (older + MARK_DRAIN if table else 0)


# Figures, with True where a higher value is better
FIGURES = {
    "alloc latency": False,
    "batch latency": False,
    "batch latency behind batch": False,
    "no space latency": False,
    "free latency": False,
    "alloc delay by free": False,
    "cycles per request": False,
    "accepted per cycle": True,
    "fairness": False,
    "allocation hold": False,
    "responses": False,
    # Measured with no bound until the specification states one
    "port hold": False,
    "valid to response": False,
    "free valid to response": False,
    # A FREE's wait at the port from its first valid cycle, and the ALLOCs
    # accepted past it in that time
    "free port hold": False,
    "allocations past held free": False,
    # H of the state that the test builds, and H plus the allocation bound
    # for a request that holds the turn from its first valid cycle. On a
    # quiet engine the request waits for nothing, and over one free block
    # per level-1 word the refill takes longer.
    "turn hold": False,
    "turn valid to response": False,
    "turn hold, quiet engine": False,
    "turn valid to response, quiet engine": False,
    "turn hold, level-1 words": False,
    "turn valid to response, level-1 words": False,
    # The batch behind a spilled queue from its first valid cycle, beside its
    # latency from acceptance, against H plus the allocation bound
    "batch valid to response": False,
    "batch valid to response, level-1 words": False,
}


@dataclass(frozen=True)
class KnownMiss:
    test: str
    build: str
    figure: str
    reason: str
    # For "responses", text that the failure message must contain
    symptom: str = ""


# A listed miss is reported with its figure and does not fail the test. A
# listed figure that meets its bound is reported loudly, so that its row can
# be removed. The figure "responses" stands for a wrong response or a broken
# rule of the specification anywhere in the test.
ANY = "*"

# One stream is granted from its payload of the cycle before, so it is
# accepted at most once every two cycles unless a repeat grant is given, and
# every cycle in which it is held for queue entries or a busy map puts it
# below the bound
LONE_STREAM = "one stream is accepted at most every other cycle by the registered port hold"

KNOWN_MISSES: list[KnownMiss] = [
    KnownMiss("test_random_mixed", "small", "cycles per request", LONE_STREAM),
    KnownMiss("test_batch_heavy_throughput", "small", "cycles per request", LONE_STREAM),
    KnownMiss(
        "test_free_behind_alloc_among_evicting_frees",
        "chain",
        "free latency",
        "review row Y3: an order-1 FREE accepted right behind an order-1 ALLOC, which waits for order-0 FREEs "
        "held in the issue unit by map 0's drain, is answered after 17 cycles against 16",
    ),
]

# The one-stream corners of make -C dv sweep miss for the same reason, with
# the worst values of their builds from 2^12 to 2^20 pages. test_random_mixed
# meets the bound at 2^12 pages with MAX_ORDER 10.
SWEEP_ONE_STREAM = (
    ("test_random_mixed", "2.008 to 2.076 cycles per request at 2^12 to 2^20 pages"),
    ("test_lone_stream_back_to_back", "2.874 to 2.884 cycles per request at 2^12 to 2^20 pages"),
)
SWEEP_ONE_STREAM_MET = {("test_random_mixed", "sweep_p12_o10_s1")}
for _build in BUILDS.values():
    if _build.sweep and _build.num_streams == 1:
        for _test, _seen in SWEEP_ONE_STREAM:
            if _test in _build.tests and (_test, _build.name) not in SWEEP_ONE_STREAM_MET:
                KNOWN_MISSES.append(KnownMiss(_test, _build.name, "cycles per request", f"{LONE_STREAM} ({_seen})"))


def add_known_misses(rows) -> None:
    """Rows from a test module of its own, as (test, build, figure, reason[, symptom])."""
    KNOWN_MISSES.extend(KnownMiss(*row) for row in rows)


def known_miss(test: str, build: str, figure: str) -> Optional[KnownMiss]:
    for entry in KNOWN_MISSES:
        if entry.test in (test, ANY) and entry.build in (build, ANY) and entry.figure == figure:
            return entry
    return None


def results_path() -> Optional[str]:
    return os.environ.get("TKV_RESULTS")


def format_value(value: float) -> str:
    return str(value) if isinstance(value, int) else f"{value:.3f}"


@dataclass
class Outcome:
    test: str
    figure: str
    value: float
    bound: float
    status: str
    note: str = ""

    def line(self) -> str:
        bound = "-" if self.bound is None else format_value(self.bound)
        return "\t".join([self.test, self.figure, format_value(self.value), bound, self.status])


def judge(test: str, build: str, figure: str, value: float, bound: float, note: str = "") -> Outcome:
    if figure not in FIGURES:
        raise ValueError(f"unknown figure {figure!r}")
    higher_is_better = FIGURES[figure]
    if bound is None:
        return Outcome(test, figure, value, bound, "measured", note)
    met = value >= bound if higher_is_better else value <= bound
    listed = known_miss(test, build, figure)
    if met:
        # A row for every test is only seen to pass over a whole run, so the
        # results table reports that
        status = "pass" if listed is None or listed.test == ANY else "listed-pass"
    else:
        status = "fail" if listed is None else "known"
    return Outcome(test, figure, value, bound, status, note)


# One simulation runs every test of a build, so the file is started afresh
# when the first test module imports this one.
_started = False


def record(outcome: Outcome) -> None:
    global _started
    path = results_path()
    if path is None:
        raise RuntimeError("TKV_RESULTS is not set, so the figures cannot be written")
    mode = "a" if _started else "w"
    with open(path, mode, encoding="utf-8") as handle:
        if not _started:
            handle.write("# test\tfigure\tvalue\tbound\tstatus\n")
        handle.write(outcome.line() + "\n")
    _started = True
