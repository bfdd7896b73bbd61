"""Test-plan cover points of the top-level testbench, and their check over builds."""

from __future__ import annotations

import bisect
import logging
import os
import sys
from typing import Optional

MAX_STREAMS = 8
MAX_ORDERS = 10
BATCH_MAX = 16
# Age of an operation at a reset or REINIT edge, 0 for the edge after its
# acceptance edge. An operation answered after L cycles is inside at ages 0
# to L-2, so those ages are required for the longest latency L seen over the
# builds.
MAX_AGE = 64
LONGEST = "longest-latency"

OP_STATUSES = {
    "alloc": ("ok", "no_space", "bad_request"),
    "batch": ("ok", "no_space", "bad_request"),
    "free": ("ok", "bad_request", "bad_range", "misaligned", "not_allocated", "wrong_order"),
    "reserved": ("bad_request",),
}

# Design review rows with the top-level test that makes each one's situation
REVIEW_ROWS = {
    "R1": ("test_free_below_queue_head", "a free below the lowest queued blocks of its order, answered by the next allocation"),
    "R2": ("test_frees_back_to_back_all_streams", "FREEs accepted in 8 consecutive cycles"),
    "R3": ("test_batch_free_alloc_sequence", "a BATCH, a FREE of another order and an ALLOC accepted within 4 cycles in that order"),
    "R4": ("test_batch_scattered", "a BATCH of 16 at order 0 whose blocks lie in 16 different leaf words"),
    "R5": ("test_double_free_back_to_back", "two FREEs of one block in consecutive cycles, the second NOT_ALLOCATED"),
    "R6": ("test_frees_behind_batch", "a FREE accepted within 2 cycles of a BATCH of 16"),
    "R7": ("test_reg_watermark_thresholds", "a watermark above 16 blocks that clears with AVAIL above it"),
    "R8": ("make synth-pnr", "area of the arrays"),
    "R9": ("test_batch_capacity", "a BATCH that fits only on the capacity of three or more orders"),
    "R10": ("test_free_judged_before_younger_alloc", "a FREE answered NOT_ALLOCATED and, in the next cycle, an allocation of a block holding its page"),
    "R11": ("test_free_merges_with_split_tails", "an ALLOC that splits a larger block, and a FREE of its block in the next cycle"),
    "S1": ("test_queue_tail_pair_merge", "a free that pushes the queue's last block out, and a free of its buddy within a cycle"),
    "S2": ("test_free_meets_bitmap_head", "a free whose buddy is the first block beyond the queue, with a BATCH of 16 within 8 cycles"),
    "S3": ("test_full_pool_free_then_alloc", "a FREE into an empty order, and an ALLOC of that order within 2 cycles that returns it"),
    "S4": ("test_batch_not_starved", "a BATCH of 16 granted while other streams take batches from one free page per leaf word"),
    "S5": ("test_chained_frees", "frees on several streams back to back over one region, merged to the top order"),
    "S6": ("test_free_wrong_order_pair", "FREEs of one page at two orders in consecutive cycles, one OK and one refused"),
    "T1": ("order table unit test", "a second FREE of a block right after the FREE that takes it out of the mark buffer"),
    "T2": ("test_batch_heavy_throughput", "batches of 64 blocks or more within 32 cycles, and a request right behind them"),
    "T3": ("test_batch_scattered", "on one stream, a BATCH of 16 within 2 cycles of a BATCH of 15 or 16 at its order"),
    "T4": ("free map unit test", "a remove or probe in the cycle a walker word loads"),
    "T5": ("free map unit test", "a staging append in the cycle of an update"),
    "T6": ("free map unit test", "a pending bitmap write in flight meets a remove of its block"),
    "T7": ("test_reg_reinit", "a REINIT written with an operation in flight"),
    "T8": ("test_full_pool_free_then_alloc", "a FREE that merges with the only free block of its order, and an ALLOC of that order within 2 cycles"),
    "T9": ("test_refill_under_frees", "an allocation held for a refill while frees on other streams probe its order"),
    "T10": ("test_batch_refused_behind_higher_batch", "a BATCH refused in the cycle after a BATCH of a higher order that it would have fitted before"),
    "T11": ("test_random_mixed", "an allocation accepted while another stream presents one and holds back its own response"),
    "T12": ("bank RAM unit test", "a documentation fault"),
    "T13": ("test_registers", "initialization in exactly C + 2 * (B + J) + 17 cycles, within the polling slack"),
    "U1": ("test_free_behind_waiting_batch", "a FREE into the bitmap of a full queue, an ALLOC and a BATCH of 16 at its order, and a FREE accepted while that BATCH is inside"),
    "U2": ("test_alloc_among_free_flood", "an allocation presented for 4 cycles or more while six other streams present checked FREEs in every one of them"),
    "U3": ("test_lone_stream_slots_full", "a lone stream presenting with RSP_SLOTS requests outstanding and its oldest response held"),
    "U4": ("test_lone_batch_after_repeat", "on a lone stream, a BATCH on a repeat grant and a BATCH of its order presented right behind it, 16 blocks or more between them"),
    "U5": ("order table unit test", "marks arriving at the order table after its busy fell"),
    "U6": ("assertion stocked_is_exact", "the room of a split tail of an allocation waiting in the issue slot"),
    "U7": ("test_port_reinit_behind_requests", "CTRL.REINIT written in the cycle that accepts an allocation, with another stream's allocation presented and accepted after the rebuild"),
    "V1": ("test_reset_on_decode_error", "a request that fails decoding accepted at the first edge with i_rst_n low"),
    "V2": ("test_reset_lengths_init_time", "a reset of one edge, followed by an initialization timed against the interface"),
    "V3": ("test_status_idle_after_acceptance", "a STATUS read whose setup cycle is the cycle after an acceptance, with that request not yet answered"),
    "V4": ("test_free_behind_refill_wait", "on a lone stream, a FREE that pushes the last block of a full queue out, an allocation of its order presented in the next cycle, and a FREE accepted while that allocation is inside"),
    "W1": ("test_free_behind_refill_wait", "on a lone stream, a FREE with a live buddy below the queue of an order with 19 free blocks or more, and an allocation of its order presented in the next cycle"),
    "W2": ("test_reinit_turn_among_free_flood", "CTRL.REINIT written in the cycle after an allocation rose, with every other stream presenting a FREE, and the allocation accepted after the rebuild"),
    "W3": ("test_reinit_with_alloc_in_write_cycle", "a REINIT written on a busy engine, whose rebuild fits the idle wait bounded from the ports"),
    "W4": ("test_refill_wait_grows", "an allocation held 8 cycles or more at the port, with two FREEs of other streams at its order or above accepted from its fourth cycle on"),
    "W5": ("test_free_behind_refill_wait", "on a lone stream, a FREE whose buddy is among the 16 lowest free blocks of an order with more than 16, and a BATCH of 16 at its order presented in the next cycle"),
    "W6": ("test_reinit_turn_fairness", "an allocation presented across a REINIT, and a checked FREE of another stream that probes its order accepted within 2 cycles of the resumed acceptance"),
    "W7": ("not applicable", "a naming finding"),
    "W8": ("assertion a_stopped_grants_nothing", "an assertion finding, whose assertion runs in every test"),
    "W9": ("bank RAM unit test fifo_random", "a unit bench connection and a comment"),
    "W10": ("test_free_behind_spilled_refill", "a BATCH of 16 presented while a FREE that pushes a queued block out and a FREE that merges with a queued block of its order, both accepted before it, are in flight"),
}


def _registry() -> dict[str, str]:
    points = {}
    for op in OP_STATUSES:
        points[f"op.{op}"] = f"{op} request accepted"
    for op, statuses in OP_STATUSES.items():
        for status in statuses:
            points[f"status.{op}.{status}"] = f"{op} answered {status}"
    for op in ("alloc", "batch", "free"):
        for order in range(MAX_ORDERS):
            points[f"order.{op}.{order}"] = f"{op} of order {order} answered OK"
    points["order.above_max"] = "request of an order at or above MAX_ORDER"
    for count in range(1, BATCH_MAX + 1):
        points[f"batch.count.{count}"] = f"BATCH of {count} answered OK"
    points["batch.partial_find"] = "BATCH answered NO_SPACE while some but not all of its blocks were free"
    points["corner.free_buddy_alloc"] = "FREE and an allocation of its buddy pair accepted in consecutive cycles"
    points["corner.batch_fails_after_find"] = "partial-find NO_SPACE BATCH, then an allocation of its order answered OK within 4 cycles"
    points["corner.exhaustion_mid_coalesce"] = "allocation at an exhausted order accepted while a FREE that refills it is coalescing"
    points["corner.reserved_unaligned_alloc"] = "allocated block that ends or starts at an unaligned reserved boundary"
    points["corner.reserved_free"] = "FREE of a reserved page, answered NOT_ALLOCATED"
    points["corner.reset_full_traffic"] = "reset while every stream presents a request and an operation is in flight"
    for row, (test, situation) in REVIEW_ROWS.items():
        points[f"review.{row}"] = f"{situation} ({test})"
    for level in range(1, MAX_STREAMS + 1):
        points[f"contention.{level}"] = f"{level} requests in flight{' or more' if level == MAX_STREAMS else ''}, in cycles"
    for stream in range(MAX_STREAMS):
        points[f"held_response.{stream}"] = f"stream {stream} response valid with i_rsp_ready low, in cycles"
    points["walker.bubble"] = "walker bubble of the issue unit started, seen through a probe of bubble_r (test_refill_behind_early_frees)"
    for age in range(MAX_AGE + 1):
        points[f"in_flight_at_reset.{age}"] = f"reset or REINIT at the edge {age} cycles after an operation's acceptance edge"
    return points


POINTS = _registry()

# Points that no top-level test can hit, with the reason
KNOWN_UNHIT = {
    "review.R8": "an area finding with no simulation situation, measured by make synth-pnr",
    "review.T1": "no top-level test frees a block twice right behind its own allocation, the order table unit test makes the race",
    "review.T4": "the walker load cycle cannot be placed from the ports, the free map unit tests make it",
    "review.T5": "the staging append cannot be placed from the ports, the free map unit tests make it",
    "review.T6": "the pending bitmap write cannot be placed from the ports, the free map unit test makes it",
    "review.T12": "a documentation fault with no simulation situation",
    "review.U1": "since the stocked-order limit and the busy-soon hold (review rows W10 and Y1 to Y4) the batch of this "
    "sequence is held at the port until the map is calm, so no FREE is accepted while it is inside. "
    "test_free_behind_waiting_batch still runs the sequence and checks every answer and bound",
    "review.U5": "the marks that reach the order table after its busy fell are not seen at the ports, the order table unit test "
    "order_table_batches_after_busy_low makes the case and a_no_overflow checks it in every simulation",
    "review.U6": "the room that the issue unit shows for a waiting plan is not seen at the ports, stocked_is_exact checks it in "
    "every simulation and no top-level test is named",
    "review.W7": "a naming finding with no simulation situation",
    "review.W8": "an assertion finding, and a_stopped_grants_nothing in tkv_frontend checks in every test that the grant it rules out never happens",
    "review.W9": "a unit bench connection and a comment, with no top-level situation, fifo_random in the bank RAM unit test covers it",
    "walker.bubble": "the bubble starts on the fifth early read of a free that probes a map the turn owner waits for, "
    "the front end holds every such free once the wait is known, and no test has left five unread ones past the port then. "
    "The issue unit testbench in dv/unit/issue starts it and checks it",
}
# A reset at age A needs a request that is answered A+2 or more cycles after
# its acceptance. Since the port holds of review row W10 the longest latency
# of make test is 16 cycles, and the burst of test_reset_at_long_ages is
# answered within 7, so that test makes no reset at age 14 or later and
# reports itself as skipped. Ages from 15 on are required only once a longer
# latency is seen, which the free bound allows up to age 2*MAX_ORDER+6.
for _age in range(14, 27):
    KNOWN_UNHIT[f"in_flight_at_reset.{_age}"] = (
        "no test resets while a request is this old, the longest request of make test is answered after 16 cycles "
        "and the long-age burst within 7"
    )
for _name in KNOWN_UNHIT:
    if _name not in POINTS:
        raise KeyError(f"known unhit point {_name!r} is not registered")


class Coverage:
    """Hits of one simulation, which runs every test of one build."""

    def __init__(self) -> None:
        self.hits = {name: 0 for name in POINTS}
        self.longest = 0
        self.seen: set[str] = set()

    def hit(self, name: str, count: int = 1) -> None:
        if name not in self.hits:
            raise KeyError(f"unknown cover point {name!r}")
        self.hits[name] += count

    def note_latency(self, cycles: int) -> None:
        if cycles > self.longest:
            self.longest = cycles

    def write(self, path: str) -> None:
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("# point\thits\n")
            handle.write(f"{LONGEST}\t{self.longest}\n")
            for name, hits in self.hits.items():
                handle.write(f"{name}\t{hits}\n")


COVERAGE = Coverage()


def hit(name: str, count: int = 1) -> None:
    COVERAGE.hit(name, count)


def covers_path() -> Optional[str]:
    results = os.environ.get("TKV_RESULTS")
    return None if results is None else os.path.join(os.path.dirname(results), "covers.txt")


def save(test: str = "") -> None:
    """Write the hits so far. Every test of the build calls this at its end,
    and the points that the test hit first are logged."""
    path = covers_path()
    if path is None:
        raise RuntimeError("TKV_RESULTS is not set, so the cover points cannot be written")
    COVERAGE.write(path)
    new = [name for name, hits in COVERAGE.hits.items() if hits and name not in COVERAGE.seen]
    if new:
        COVERAGE.seen.update(new)
        logging.getLogger("cocotb.tkv_cover").info("cover points first hit%s: %s", f" by {test}" if test else "", " ".join(new))


# Port situations

OP_NAMES = {0: "alloc", 1: "free", 2: "batch", 3: "reserved"}
STATUS_NAMES = {0: "ok", 1: "no_space", 2: "bad_request", 3: "bad_range", 4: "misaligned", 5: "not_allocated", 6: "wrong_order"}
ALLOC, FREE, BATCH = 0, 1, 2
OK, NO_SPACE, NOT_ALLOCATED, WRONG_ORDER = 0, 1, 5, 6
LEAF_WORD = 64
QUEUE_DEPTH = 16
# FREEs that pass decoding reach the order table check and the probes
CHECKED = (OK, NOT_ALLOCATED, WRONG_ORDER)
# Accepted requests kept for the situations that span a few cycles
WINDOW_CYCLES = 32


class PortCover:
    """Finds the situations of the cover points in the accepted requests of
    one environment. The scoreboard hands over every request at acceptance,
    with the model state before it and the model's answer."""

    def __init__(self, max_order: int, streams: int, free_bound: int):
        self.max_order = max_order
        self.streams = streams
        self.free_bound = free_bound
        self.recent: list = []
        self.free_run = 0
        self.last_free_cycle = None
        self.partial_find: dict[int, int] = {}
        # FREEs that merged up, with the orders that were exhausted before them
        self.coalescing: list[tuple[int, set[int]]] = []
        self.boundaries: dict[int, set[int]] = {}

    def reset(self) -> None:
        self.recent = []
        self.free_run = 0
        self.last_free_cycle = None
        self.partial_find = {}
        self.coalescing = []

    def unaligned_boundaries(self, model) -> set[int]:
        key = id(model)
        if key not in self.boundaries:
            align = 1 << (self.max_order - 1)
            edges = set()
            for start, end in model.reserved_ranges:
                edges.update(edge for edge in (start, end) if 0 < edge < model.num_pages and edge % align)
            self.boundaries = {key: edges}
        return self.boundaries[key]

    def before(self, model, op: int, order: int, page: int) -> dict:
        """Model facts that the situations need, taken before the request."""
        facts: dict = {}
        if order >= self.max_order:
            return facts
        if op in (ALLOC, BATCH):
            facts["capacity"] = model.capacity(order)
            facts["free"] = model.free_count(order)
            facts["orders"] = sum(1 for level in range(order, self.max_order) if model.free_count(level))
        elif op == FREE:
            facts["free"] = model.free_count(order)
            facts["buddy_free"] = model.free_order_of(page ^ (1 << order)) == order if page < model.num_pages else False
            facts["exhausted"] = {level for level in range(order + 1, self.max_order) if not model.capacity(level)}
            # Free blocks of the order below the page and below its buddy,
            # against the 16 lowest that the queue holds
            if facts["free"] >= QUEUE_DEPTH and page < model.num_pages:
                blocks = model.free_blocks(order)
                facts["rank"] = bisect.bisect_left(blocks, page)
                facts["buddy_rank"] = bisect.bisect_left(blocks, page ^ (1 << order))
        return facts

    def accept(self, model, ticket, facts: dict) -> None:
        request = ticket.request
        op, order, cycle = int(request.op), request.order, ticket.accept_cycle
        status = int(ticket.expected_status)
        pages = ticket.expected_pages
        name = OP_NAMES[op]
        hit(f"op.{name}")
        hit(f"status.{name}.{STATUS_NAMES[status]}")
        if order >= self.max_order:
            hit("order.above_max")
        elif status == OK:
            hit(f"order.{name}.{order}")
        self.recent = [t for t in self.recent if cycle - t[0].accept_cycle <= WINDOW_CYCLES]
        previous = self.recent[-1] if self.recent else None
        adjacent = previous if previous is not None and previous[0].accept_cycle == cycle - 1 else None
        if previous is not None and previous[0].accept_cycle >= cycle - 2:
            self.after_batches(ticket)

        if op == FREE:
            self.free_accepted(model, ticket, facts, adjacent)
        else:
            self.free_run = 0
        if op in (ALLOC, BATCH) and order < self.max_order:
            self.alloc_accepted(model, ticket, facts, adjacent)
        self.recent.append((ticket, facts))

    def free_accepted(self, model, ticket, facts: dict, adjacent) -> None:
        request = ticket.request
        order, page, cycle = request.order, request.page, ticket.accept_cycle
        status = int(ticket.expected_status)
        size = 1 << order
        if status == OK:
            self.free_run = self.free_run + 1 if self.last_free_cycle == cycle - 1 else 1
            self.last_free_cycle = cycle
            if self.free_run >= 8:
                hit("review.R2")
            merged = model.free_order_of(page)
            if merged is not None and merged > order and facts.get("exhausted"):
                self.coalescing.append((cycle, {level for level in facts["exhausted"] if level <= merged}))
        else:
            self.free_run = 0
        if status == NOT_ALLOCATED and order < self.max_order and page < model.num_pages and model.is_reserved(page):
            hit("corner.reserved_free")
        for other, other_facts in self.recent:
            other_request = other.request
            gap = cycle - other.accept_cycle
            other_status = int(other.expected_status)
            if other_request.op == BATCH and other_request.count == BATCH_MAX and other_status == OK and gap <= 2 and status == OK:
                hit("review.R6")
            if gap != 1:
                continue
            if other_request.op == FREE and other_request.page == page:
                if other_request.order == order and other_status == OK and status == NOT_ALLOCATED:
                    hit("review.R5")
                if other_request.order != order and OK in (status, other_status) and {status, other_status} & {WRONG_ORDER, NOT_ALLOCATED}:
                    hit("review.S6")
            if other_request.op in (ALLOC, BATCH) and other_status == OK and status == OK:
                if self.meets_pair(other, page, order):
                    hit("corner.free_buddy_alloc")
                if other_request.op == ALLOC and other.expected_pages == [page] and other_request.order == order and other_facts.get("free") == 0:
                    hit("review.R11")

    def alloc_accepted(self, model, ticket, facts: dict, adjacent) -> None:
        request = ticket.request
        op, order, cycle = request.op, request.order, ticket.accept_cycle
        status = int(ticket.expected_status)
        pages = ticket.expected_pages
        size = 1 << order
        wanted = 1 if op == ALLOC else request.count
        if op == BATCH and status == OK:
            hit(f"batch.count.{request.count}")
            if request.count == BATCH_MAX and order == 0 and len({p // LEAF_WORD for p in pages}) == BATCH_MAX:
                hit("review.R4")
            if facts["orders"] >= 3 and request.count > facts["free"]:
                hit("review.R9")
        if op == BATCH and status == NO_SPACE and 0 < facts["capacity"] < wanted:
            hit("batch.partial_find")
            self.partial_find[order] = cycle
        if status == OK:
            started = self.partial_find.get(order)
            if started is not None and 0 < cycle - started <= 4:
                hit("corner.batch_fails_after_find")
            edges = self.unaligned_boundaries(model)
            if edges and any(p in edges or p + size in edges for p in pages):
                hit("corner.reserved_unaligned_alloc")
            self.coalescing = [entry for entry in self.coalescing if cycle - entry[0] <= self.free_bound]
            if any(order in exhausted for _, exhausted in self.coalescing):
                hit("corner.exhaustion_mid_coalesce")

        for other, other_facts in self.recent:
            other_request = other.request
            gap = cycle - other.accept_cycle
            other_status = int(other.expected_status)
            if other_request.op != FREE or other_request.order >= self.max_order:
                if other_request.op == BATCH and gap <= 2 and self.streams == 1 and op == BATCH and status == OK:
                    if request.count == BATCH_MAX and other_request.order == order and other_request.count >= BATCH_MAX - 1 and other_status == OK:
                        hit("review.T3")
                if other_request.op == BATCH and gap == 1 and op == BATCH and status == NO_SPACE and other_status == OK:
                    # Capacity at this order before the older batch took its blocks
                    if other_request.order > order and facts["capacity"] + (other_request.count << (other_request.order - order)) >= wanted:
                        hit("review.T10")
                continue
            free_page, free_order = other_request.page, other_request.order
            if gap == 1 and other_status == OK and status == OK and self.meets_pair(ticket, free_page, free_order):
                hit("corner.free_buddy_alloc")
            if gap == 1 and other_status == NOT_ALLOCATED and status == OK and order >= free_order:
                if any(p <= free_page < p + size for p in pages):
                    hit("review.R10")
            if gap <= 2 and other_status == OK and free_order == order:
                if other_facts.get("free") == 0 and not other_facts.get("buddy_free") and pages[:1] == [free_page] and op == ALLOC:
                    hit("review.S3")
                if other_facts.get("free") == 1 and other_facts.get("buddy_free"):
                    hit("review.T8")

    def after_batches(self, ticket) -> None:
        blocks = sum(t.request.count for t, _ in self.recent if t.request.op == BATCH and int(t.expected_status) == OK)
        if blocks >= 4 * BATCH_MAX:
            hit("review.T2")

    @staticmethod
    def meets_pair(alloc, page: int, order: int) -> bool:
        """True when an allocated block overlaps the buddy pair of the block."""
        pair = 2 << order
        low = page & ~(pair - 1)
        size = 1 << alloc.request.order
        return any(p < low + pair and low < p + size for p in alloc.expected_pages)

    def event(self, tickets, cycle: int) -> int:
        """Hits for a reset or REINIT applied at the rising edge that ends the
        cycle, over the tickets in the engine at that edge. Age 0 is an edge
        right after the acceptance edge. Returns how many were in flight."""
        count = 0
        for ticket in tickets:
            age = cycle - ticket.accept_cycle - 1
            if 0 <= age <= MAX_AGE:
                hit(f"in_flight_at_reset.{age}")
                count += 1
        return count

    # Later review rows, found over the whole test once every response is known

    def review(self, history, reinits: list[int], status_setups: list[int]) -> None:
        tickets = sorted((t for t in history if t.accept_cycle is not None), key=lambda t: t.sequence)
        self.review_frees(tickets)
        self.review_spill(tickets)
        self.review_lone(tickets)
        self.review_flood(tickets)
        self.review_holds(tickets)
        self.review_reinits(tickets, reinits)
        accepted = {t.accept_cycle: t for t in tickets}
        for setup in status_setups:
            ticket = accepted.get(setup - 1)
            if ticket is not None and answered_after(ticket, setup):
                hit("review.V3")

    def review_frees(self, tickets: list) -> None:
        """A FREE accepted while an allocation accepted a few cycles before it is still inside."""
        for index, ticket in enumerate(tickets):
            if not is_ok(ticket, FREE):
                continue
            cycle, order = ticket.accept_cycle, ticket.request.order
            window = [t for t in reversed(tickets[max(0, index - 16) : index]) if cycle - t.accept_cycle <= 12]
            batch = next((t for t in window if is_ok(t, BATCH, order) and t.request.count == BATCH_MAX and answered_after(t, cycle)), None)
            alloc = batch and next((t for t in window if t.sequence < batch.sequence and is_ok(t, ALLOC, order)), None)
            if alloc and any(t.sequence < alloc.sequence and into_bitmap(t, order) for t in window):
                hit("review.U1")
            for alloc in window:
                if alloc.request.op not in (ALLOC, BATCH) or not is_ok(alloc) or not answered_after(alloc, cycle):
                    continue
                if any(
                    t.sequence < alloc.sequence and t.stream == alloc.stream and t.alone and alloc.present_cycle == t.accept_cycle + 1
                    and pushes_out(t, alloc.request.order)
                    for t in window
                ):
                    hit("review.V4")

    def review_spill(self, tickets: list) -> None:
        """A BATCH of 16 presented while a FREE that pushes a queued block
        out and a FREE that merges with a queued block of its order, both
        accepted before it, are still unanswered. The port holds such a
        batch, so it is counted from its first valid cycle."""
        for index, batch in enumerate(tickets):
            if not (is_ok(batch, BATCH) and batch.request.count == BATCH_MAX):
                continue
            cycle, order = batch.present_cycle, batch.request.order
            window = [t for t in tickets[max(0, index - 16) : index] if answered_after(t, cycle)]
            if any(merges_queued(t, order) for t in window) and any(pushes_out(t, order) for t in window):
                hit("review.W10")

    def review_lone(self, tickets: list) -> None:
        """Requests that follow each other on a stream with no other stream
        valid. A request presented in the cycle after an acceptance of its
        stream is the one that a repeat grant would take."""
        streams: dict[int, list] = {}
        for ticket in tickets:
            streams.setdefault(ticket.stream, []).append(ticket)
        for own in streams.values():
            for first, second in zip(own, own[1:]):
                close = first.alone and second.present_cycle == first.accept_cycle + 1
                order = first.request.order
                if close and second.request.op in (ALLOC, BATCH) and is_ok(second, order=order):
                    if pushes_out(first, order) and first.facts["free"] >= QUEUE_DEPTH + 3:
                        hit("review.W1")
                    if second.request.op == BATCH and second.request.count == BATCH_MAX and takes_queued_buddy(first, order):
                        hit("review.W5")
            for first, repeat, behind in zip(own, own[1:], own[2:]):
                if not (is_ok(repeat, BATCH) and is_ok(behind, BATCH, repeat.request.order) and repeat.alone and behind.alone):
                    continue
                if repeat.accept_cycle == first.accept_cycle + 1 and behind.present_cycle == repeat.accept_cycle + 1:
                    if repeat.request.count + behind.request.count >= BATCH_MAX:
                        hit("review.U4")

    def review_flood(self, tickets: list) -> None:
        """Allocations presented while six other streams present checked FREEs in every cycle."""
        if self.streams < 7:
            return
        spans: dict[int, list[list[int]]] = {}
        for ticket in tickets:
            if ticket.request.op != FREE or int(ticket.expected_status) not in CHECKED:
                continue
            own = spans.setdefault(ticket.stream, [])
            if own and ticket.present_cycle <= own[-1][1] + 1:
                own[-1][1] = max(own[-1][1], ticket.accept_cycle)
            else:
                own.append([ticket.present_cycle, ticket.accept_cycle])
        starts = {stream: [span[0] for span in own] for stream, own in spans.items()}
        for ticket in tickets:
            if ticket.request.op not in (ALLOC, BATCH) or ticket.accept_cycle - ticket.present_cycle < 4:
                continue
            covering = 0
            for stream, own in spans.items():
                place = bisect.bisect_right(starts[stream], ticket.present_cycle) - 1
                if stream != ticket.stream and place >= 0 and own[place][1] >= ticket.accept_cycle:
                    covering += 1
            if covering >= 6:
                hit("review.U2")

    def review_holds(self, tickets: list) -> None:
        """FREEs of other streams let through while an allocation is held at the port."""
        cycles = [t.accept_cycle for t in tickets]
        for ticket in tickets:
            order = ticket.request.order
            if ticket.request.op not in (ALLOC, BATCH) or order > self.max_order - 2 or ticket.port_hold < 8:
                continue
            start = bisect.bisect_left(cycles, ticket.present_cycle + 3)
            end = bisect.bisect_left(cycles, ticket.accept_cycle)
            frees = [
                t
                for t in tickets[start:end]
                if t.request.op == FREE and t.stream != ticket.stream and int(t.expected_status) in CHECKED and order <= t.request.order <= self.max_order - 2
            ]
            if len(frees) >= 2:
                hit("review.W4")

    def review_reinits(self, tickets: list, reinits: list[int]) -> None:
        cycles = [t.accept_cycle for t in tickets]
        allocations = [t for t in tickets if t.request.op in (ALLOC, BATCH)]
        for write in reinits:
            spanning = [t for t in allocations if t.present_cycle <= write < t.accept_cycle]
            taken = [t for t in allocations if t.accept_cycle == write]
            if any(a.stream != b.stream for a in taken for b in spanning):
                hit("review.U7")

            presenting = {t.stream for t in tickets if t.request.op == FREE and t.present_cycle <= write <= t.accept_cycle}
            for ticket in spanning:
                others = set(range(self.streams)) - {ticket.stream}
                if others and ticket.present_cycle == write - 1 and others <= presenting:
                    hit("review.W2")

            after = bisect.bisect_right(cycles, write)
            if after == len(tickets):
                continue
            resumed = tickets[after].accept_cycle
            for ticket in spanning:
                if ticket.request.order > self.max_order - 2:
                    continue
                for free in tickets[after:]:
                    if free.accept_cycle > min(resumed + 2, ticket.accept_cycle - 1):
                        break
                    if free.request.op == FREE and free.stream != ticket.stream and int(free.expected_status) in CHECKED:
                        if free.request.order <= self.max_order - 2:
                            hit("review.W6")


def is_ok(ticket, op: Optional[int] = None, order: Optional[int] = None) -> bool:
    request = ticket.request
    return int(ticket.expected_status) == OK and (op is None or request.op == op) and (order is None or request.order == order)


def answered_after(ticket, cycle: int) -> bool:
    """True when the response first shows valid after the cycle."""
    return ticket.response_cycle is not None and ticket.response_cycle > cycle


def into_bitmap(ticket, order: int) -> bool:
    """A FREE with a live buddy above the 16 lowest free blocks, so its block goes to the bitmap."""
    facts = ticket.facts
    return is_ok(ticket, FREE, order) and not facts["buddy_free"] and facts.get("rank", 0) >= QUEUE_DEPTH


def pushes_out(ticket, order: int) -> bool:
    """A FREE with a live buddy below the last of 16 or more free blocks, so the queue's last block goes to the bitmap."""
    facts = ticket.facts
    return is_ok(ticket, FREE, order) and not facts["buddy_free"] and facts.get("rank", QUEUE_DEPTH) < QUEUE_DEPTH


def merges_queued(ticket, order: int) -> bool:
    """A FREE whose buddy is one of the 16 lowest free blocks of an order with 16 or more."""
    facts = ticket.facts
    return is_ok(ticket, FREE, order) and facts["buddy_free"] and facts.get("buddy_rank", QUEUE_DEPTH) < QUEUE_DEPTH


def takes_queued_buddy(ticket, order: int) -> bool:
    """A FREE whose buddy is one of the 16 lowest free blocks of an order with more than 16."""
    return merges_queued(ticket, order) and ticket.facts["free"] > QUEUE_DEPTH


# Check over builds


def read_covers(path: str) -> tuple[dict[str, int], int]:
    hits: dict[str, int] = {}
    longest = None
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 2 or not fields[1].isdigit() or (fields[0] != LONGEST and fields[0] not in POINTS):
                raise ValueError(f"{path}:{number}: cannot parse {line!r}")
            if fields[0] == LONGEST:
                longest = int(fields[1])
            else:
                hits[fields[0]] = int(fields[1])
    missing = [name for name in POINTS if name not in hits]
    if longest is None or missing:
        raise ValueError(f"{path}: no {LONGEST} line or no line for {', '.join(missing[:4])}")
    return hits, longest


def required(longest: int) -> list[str]:
    ages = {f"in_flight_at_reset.{age}" for age in range(max(0, longest - 1), MAX_AGE + 1)}
    return [name for name in POINTS if name not in ages]


def check(root: str, builds: list[str]) -> int:
    problems = []
    total = {name: 0 for name in POINTS}
    longest = 0
    for build in builds:
        path = os.path.join(root, f"sim_{build}", "covers.txt")
        if not os.path.exists(path):
            problems.append(f"build {build} has no {path}")
            continue
        try:
            hits, build_longest = read_covers(path)
        except ValueError as error:
            problems.append(str(error))
            continue
        for name, count in hits.items():
            total[name] += count
        longest = max(longest, build_longest)
    if longest > MAX_AGE + 2:
        problems.append(f"the longest latency seen, {longest} cycles, is beyond the {MAX_AGE} ages registered")

    needed = set(required(longest))
    width = max(len(name) for name in POINTS)
    print(f"cover points over builds {' '.join(builds)}, longest latency {longest} cycles")
    for name, description in POINTS.items():
        if name not in needed:
            state = "not required"
        elif total[name]:
            state = "hit"
        elif name in KNOWN_UNHIT:
            state = "known: " + KNOWN_UNHIT[name]
        else:
            state = "NEVER HIT"
            problems.append(f"{name} ({description}) was never hit")
        print(f"{name.ljust(width)}  {total[name]:>9}  {state}")
    for name in KNOWN_UNHIT:
        if total[name]:
            print(f"LISTED UNHIT POINT NOW HIT: {name}. Remove its row from KNOWN_UNHIT.")
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    if len(sys.argv) < 4 or sys.argv[1] != "check":
        raise SystemExit("usage: tkv_cover.py check BUILD_ROOT BUILD...")
    sys.exit(check(sys.argv[2], sys.argv[3:]))
