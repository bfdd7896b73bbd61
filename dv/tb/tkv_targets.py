"""Performance bounds of the specification and the misses listed as known issues."""

from __future__ import annotations

import os
from dataclasses import dataclass
from typing import Optional

ALLOC_BOUND = 20
DELAY_BOUND = 4
CYCLES_PER_REQUEST_BOUND = 2.0
THROUGHPUT_SLOTS = 2
THROUGHPUT_FIGURES = ("cycles per request", "accepted per cycle")


def free_bound(max_order: int) -> int:
    return 2 * max_order + 8


def fairness_bound(num_streams: int) -> int:
    return num_streams - 1


# Figures, with True where a higher value is better
FIGURES = {
    "alloc latency": False,
    "batch latency": False,
    "batch latency behind batch": False,
    "free latency": False,
    "alloc delay by free": False,
    "cycles per request": False,
    "accepted per cycle": True,
    "fairness": False,
    "responses": False,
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

REFILL = "back-to-back batches at one order wait for the refill walker (109 cycles at 2^20 in test_batch_scattered)"
ONE_STREAM = "one stream is not accepted in consecutive cycles"
CHAIN_FREE = "frees with MAX_ORDER 4 and 8 streams run over 2*MAX_ORDER+8"
MIXED_LOAD = "batch-heavy traffic runs frees and allocations over their bounds"

KNOWN_MISSES = list(
    KnownMiss(*row)
    for row in (
        (ANY, ANY, "batch latency behind batch", REFILL),
        ("test_lone_stream_back_to_back", ANY, "responses", ONE_STREAM, "requests of an idle stream were accepted"),
        ("test_random_mixed", "mid", "alloc latency", "one allocation took 21 cycles"),
        ("test_random_mixed", "xinit", "alloc latency", "one allocation took 21 cycles, as on mid"),
        ("test_random_mixed", "small", "cycles per request", ONE_STREAM + " (2.70 cycles per request)"),
        ("test_random_mixed", "chain", "free latency", CHAIN_FREE + " (17 cycles)"),
        ("test_alternating_alloc_free", "mid", "accepted per cycle", "an allocation waits for an older free (0.476)"),
        ("test_alternating_alloc_free", "default", "accepted per cycle", "an allocation waits for an older free (0.426)"),
        ("test_alternating_alloc_free", "small", "accepted per cycle", ONE_STREAM + " (0.334)"),
        ("test_alternating_alloc_free", "chain", "accepted per cycle", "an allocation waits for an older free (0.426)"),
        ("test_alternating_alloc_free", "chain", "free latency", CHAIN_FREE + " (17 cycles)"),
        ("test_batch_not_starved", "chain", "free latency", CHAIN_FREE + " (43 to 61 cycles)"),
        ("test_batch_not_starved", "edge", "free latency", "frees among back-to-back batches (27 cycles against 22)"),
        ("test_batch_not_starved", "default", "free latency", "frees among back-to-back batches (49 cycles against 28)"),
        ("test_reset_under_full_traffic", "chain", "free latency", CHAIN_FREE + " (18 cycles)"),
        ("test_batch_heavy_throughput", "small", "cycles per request", ONE_STREAM + " (2.89 cycles per request)"),
        ("test_batch_heavy_throughput", "mid", "alloc latency", "an allocation behind two frees took 22 cycles"),
        ("test_batch_heavy_throughput", "chain", "cycles per request", MIXED_LOAD + " (2.24)"),
        ("test_batch_heavy_throughput", "chain", "alloc latency", MIXED_LOAD + " (25 cycles)"),
        ("test_batch_heavy_throughput", "chain", "batch latency", MIXED_LOAD + " (32 cycles)"),
        ("test_batch_heavy_throughput", "chain", "free latency", MIXED_LOAD + " (33 cycles)"),
        ("test_batch_heavy_throughput", "edge", "alloc latency", MIXED_LOAD + " (34 cycles)"),
        ("test_batch_heavy_throughput", "edge", "free latency", MIXED_LOAD + " (33 cycles)"),
    )
)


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
        return "\t".join([self.test, self.figure, format_value(self.value), format_value(self.bound), self.status])


def judge(test: str, build: str, figure: str, value: float, bound: float, note: str = "") -> Outcome:
    if figure not in FIGURES:
        raise ValueError(f"unknown figure {figure!r}")
    higher_is_better = FIGURES[figure]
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
