"""Reference model of the order table, one allocated bit per (order, block)."""

from __future__ import annotations

ST_OK = 0
ST_NOT_ALLOCATED = 5
ST_WRONG_ORDER = 6

STATUS_NAMES = {ST_OK: "OK", ST_NOT_ALLOCATED: "NOT_ALLOCATED", ST_WRONG_ORDER: "WRONG_ORDER"}


class OrderTableModel:
    """Applies marks and checks one at a time, in the order they are given."""

    def __init__(self, num_pages: int, max_order: int) -> None:
        self.num_pages = num_pages
        self.max_order = max_order
        self.allocated: set[tuple[int, int]] = set()

    def clear(self) -> None:
        self.allocated.clear()

    def mark(self, order: int, blocks: list[int]) -> None:
        for block in blocks:
            assert 0 <= block < self.num_pages >> order
            self.allocated.add((order, block))

    def check(self, order: int, page: int) -> int:
        assert 0 <= page < self.num_pages and page % (1 << order) == 0
        own = (order, page >> order)
        if own in self.allocated:
            self.allocated.remove(own)
            return ST_OK
        for other in range(self.max_order):
            if other == order or page % (1 << other):
                continue
            if (other, page >> other) in self.allocated:
                return ST_WRONG_ORDER
        return ST_NOT_ALLOCATED
