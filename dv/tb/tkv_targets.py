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
    "allocation hold": False,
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

ONE_STREAM = "one stream with two response slots is bound by its slots, and one request per two cycles needs RSP_SLOTS 3"

KNOWN_MISSES = list(
    KnownMiss(*row)
    for row in (
        ("test_random_mixed", "small", "cycles per request", ONE_STREAM + " (2.64 cycles per request)"),
        ("test_alternating_alloc_free", "small", "accepted per cycle", ONE_STREAM + " (0.335)"),
        ("test_batch_heavy_throughput", "small", "cycles per request", ONE_STREAM + " (2.84 cycles per request)"),
        (
            "test_lone_stream_back_to_back",
            ANY,
            "responses",
            "the test expects back-to-back acceptance in pools where the specification keeps a lone stream's ready"
            " only when every queue can give a full batch",
            "requests of an idle stream were accepted",
        ),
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
