#!/usr/bin/env python3
"""Candidate lines of the deliberate test bugs: candidates.py control|data [allocator|xlate]"""

import re
import sys
from pathlib import Path

RTL = Path(__file__).resolve().parents[2] / "rtl"

# Each block draws from its own files only, so that lines added to one block
# never move the draw of the other. The allocator's list is that of the RTL
# before the translation unit existed.
XLATE_PREFIX = "tkv_xlate_"
UNITS = {
    "allocator": lambda name: not name.startswith(XLATE_PREFIX),
    "xlate": lambda name: name.startswith(XLATE_PREFIX),
}

# Structure only, never a fault site
SKIP = re.compile(
    r"^(module|endmodule|package|endpackage|import|parameter|localparam|typedef|input|output|inout"
    r"|logic|wire|reg|bit|int|genvar|function|endfunction|task|endtask|generate|endgenerate|always_ff"
    r"|always_comb|always_latch|begin|end|endcase|else( begin)?$|for\b|\)|\}|\.|`|[a-z_0-9]+\s+(#\(|u_)"
    r"|[a-z_0-9]+_[te]\s|status_e|slot_t|count_t|page_t|block_t|order_t|tag_t|pages_t|[A-Z_0-9]+\s*=\s*\d+'[bdh]\w+,?$)"
)
CONDITION = re.compile(r"^(if|else if|end else if|unique case|priority case|case)\b")
# A logic expression or a state name on the right makes a condition too
DECISION = re.compile(r"&&|\|\||=\s*!|\bS_[A-Z]")
CONTROL = re.compile(
    r"valid|ready|fire|hold|busy|state|ptr|head|tail|count|cnt|used|filled|pend|full|empty|grant"
    r"|turn|claim|stall|wait|start|done|_en\b|we\b|release|accept|push|pop"
)
TARGET = re.compile(r"^(?:assign\s+|[A-Z_0-9]+\s*:\s*|default\s*:\s*|return\s+)?([A-Za-z_][\w.\[\]\s:+-]*?)\s*(<=|=)")


def candidates(unit="allocator"):
    for path in sorted(path for path in RTL.glob("*.sv") if UNITS[unit](path.name)):
        kind = None
        in_assertions = in_header = False
        for number, raw in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
            text = raw.strip()
            if text.startswith("`ifndef SYNTHESIS"):
                in_assertions = True
            if in_assertions:
                in_assertions = not text.startswith("`endif")
                continue
            if text.startswith("module"):
                in_header = True
            if in_header:
                in_header = not text.endswith(");")
                continue
            if not text or text.startswith(("//", "/*", "*")) or SKIP.match(text):
                kind = None
                continue
            # A continued statement keeps the kind of its first line
            if kind is None:
                target = TARGET.match(text)
                if CONDITION.match(text):
                    kind = "control"
                elif target:
                    decides = CONTROL.search(target.group(1)) or DECISION.search(text)
                    kind = "control" if decides else "data"
                elif text.startswith("return"):
                    kind = "data"
                else:
                    kind = "control" if CONTROL.search(text) else "data"
            yield kind, f"rtl/{path.name}:{number}\t{text}"
            if text.endswith((";", "begin", ")", ":")) or re.search(r"begin\s*:\s*\w+$", text):
                kind = None


if __name__ == "__main__":
    wanted = sys.argv[1] if len(sys.argv) > 1 else ""
    unit = sys.argv[2] if len(sys.argv) > 2 else "allocator"
    if wanted not in ("control", "data") or unit not in UNITS or len(sys.argv) > 3:
        raise SystemExit(__doc__)
    for kind, line in candidates(unit):
        if kind == wanted:
            print(line)
