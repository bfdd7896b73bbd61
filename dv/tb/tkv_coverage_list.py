"""Coverage bounds, the points left out of the figures and the misses listed as known issues."""

from __future__ import annotations

from dataclasses import dataclass
from typing import Optional

LINE_BOUND = 90.0
BRANCH_BOUND = 90.0


@dataclass(frozen=True)
class Exclusion:
    # File pattern relative to the top of the repository
    path: str
    # Regular expression searched in each source line, or None for the whole file
    pattern: Optional[str]
    reason: str
    # End of a region that the pattern opens, or None for the matching lines only
    until: Optional[str] = None
    # Point comments to drop on the matching lines (case, if, else, block,
    # cond_then, ...), or None for every point there
    kinds: Optional[tuple[str, ...]] = None
    # Regular expression that one of the other lines spanned by the point must match
    spans: Optional[str] = None
    # The points must never be hit, and the target fails when one is
    never_hit: bool = False


# Every exclusion matches by content, so a row follows its code when lines
# move. A row that matches no point fails the target, to be refreshed.
MODELS = Exclusion(
    "rtl/models/*.sv",
    None,
    "behavioral models of the ASAP7 register-file macros, which are not part of the design",
)
ASSERTIONS = Exclusion(
    "rtl/*.sv",
    r"^`ifndef SYNTHESIS",
    "assertions and the shadow state and functions that only the assertions read",
    until=r"^`endif",
)

# Allocator builds
EXCLUSIONS = [
    MODELS,
    ASSERTIONS,
    Exclusion(
        "rtl/*.sv",
        r"^(end else )?if \(.*\) begin$",
        "Verilator 5.052 never counts an if arm that returns from a function, although the arm runs",
        kinds=("if",),
        spans=r"^return\b",
        never_hit=True,
    ),
    Exclusion(
        "rtl/tkv_free_levels.sv",
        r"^function automatic int unsigned level_words\(",
        "sizes the summary levels in localparams, so it runs at elaboration and never in simulation",
        until=r"^endfunction",
        never_hit=True,
    ),
    Exclusion(
        "rtl/tkv_order_table.sv",
        r"^function automatic int unsigned table_depth\(",
        "sizes the bitmap RAMs in localparams, so it runs at elaboration and never in simulation",
        until=r"^endfunction",
        never_hit=True,
    ),
    Exclusion(
        "rtl/tkv_refill_walker.sv",
        r"^default: walk_nxt = W_IDLE;",
        "the walker state is one bit and both of its values have their own arms",
        kinds=("case",),
        never_hit=True,
    ),
    Exclusion(
        "rtl/tkv_init.sv",
        r"^default: begin",
        "the reset and every arm leave the initializer state at one of its six named values",
        kinds=("case",),
        never_hit=True,
    ),
]

# Translation unit builds
XLATE_EXCLUSIONS = [
    MODELS,
    ASSERTIONS,
    Exclusion(
        "rtl/tkv_xlate_inval.sv",
        r"^function automatic xl_item_e item_of_kind\(",
        "Verilator 5.052 never counts a case item that returns from a function, although the item runs",
        until=r"^endfunction",
        kinds=("case",),
        never_hit=True,
    ),
    Exclusion(
        "rtl/tkv_xlate_inval.sv",
        r"^function automatic xl_item_e item_of_cmd\(",
        "Verilator 5.052 never counts a case item that returns from a function, although the item runs",
        until=r"^endfunction",
        kinds=("case",),
        never_hit=True,
    ),
    Exclusion(
        "rtl/tkv_xlate_inval.sv",
        r"^default: begin$",
        "the reset and every arm leave the invalidation state at one of its five named values",
        kinds=("case",),
        never_hit=True,
    ),
]

# Units whose figures are shown but not judged, each with its reason
NOT_JUDGED: dict[str, str] = {}

# Known misses, by (unit, "lines" or "branches"), each with its reason and
# the figure measured, such as "the bubble is never started (87.3%)". A listed
# miss is reported and does not fail, and a listed unit that meets the bound
# is reported so that its row can be removed.
KNOWN_MISSES: dict[tuple[str, str], str] = {}
