#!/usr/bin/env python3
"""Check that every reset and handshake copy of tkv_top is its own flop in a netlist."""

from __future__ import annotations

import argparse
import re
import sys
from pathlib import Path

# Units of the generated copies in tkv_top, in index order (RST_TABLE to
# RST_TOP and CLEAR_TABLE, CLEAR_ISSUE). One copy per map follows each list.
RESET_UNITS = ("table", "front", "issue", "split", "merge", "init", "regs", "top")
CLEAR_UNITS = ("table", "issue")

# A flop instance of the flow's netlist, named after the register it holds
FLOP = re.compile(r"^\s*(\S*DFF\S*)\s+\\?(\S+?)\$\S*\s*\(")
PIN = re.compile(r"\.(D|Q|QN)\((.*?)\)")


def expected(num_pages: int, max_order: int) -> dict[str, str | None]:
    """Each copy with the net its D pin must take, or None where logic may
    sit in front of it (a reset folded into the D input)."""
    copies: dict[str, str | None] = {"rst_in_r": "i_rst_n"}
    for index in range(len(RESET_UNITS) + max_order):
        copies[f"g_rst_copy[{index}].rst_n_r"] = "rst_in_r"
    for index in range(len(CLEAR_UNITS) + max_order):
        copies[f"g_clear_copy[{index}].clear_r"] = None
    pool_log2 = num_pages.bit_length() - 1
    for m in range(max_order):
        copies[f"g_map[{m}].init_valid_r"] = None
        for bit in range(pool_log2 - m):
            copies[f"g_map[{m}].init_block_r[{bit}]"] = None
    return copies


def flops(netlist: Path) -> dict[str, list[dict[str, str]]]:
    """Flop instances by register name, with their D and Q nets."""
    found: dict[str, list[dict[str, str]]] = {}
    current = None
    with netlist.open() as handle:
        for line in handle:
            match = FLOP.match(line)
            if match:
                current = {"cell": match.group(1)}
                found.setdefault(match.group(2), []).append(current)
                continue
            if current is not None:
                for pin, net in PIN.findall(line):
                    current[pin] = net.strip().lstrip("\\").strip()
                if ");" in line:
                    current = None
    return found


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--num-pages", type=int, required=True)
    parser.add_argument("--max-order", type=int, required=True)
    args = parser.parse_args()

    if not args.netlist.is_file():
        print(f"{args.netlist}: no such netlist", file=sys.stderr)
        return 1
    found = flops(args.netlist)
    if not found:
        print(f"{args.netlist}: no flop instance found", file=sys.stderr)
        return 1

    problems = []
    copies = expected(args.num_pages, args.max_order)
    for name, source in copies.items():
        instances = found.get(name, [])
        if len(instances) != 1:
            problems.append(f"{name}: {len(instances)} flops")
            continue
        if source is not None and instances[0].get("D") != source:
            problems.append(f"{name}: D pin on {instances[0].get('D')}, expected {source}")

    for problem in problems:
        print(f"check_copies: {problem}", file=sys.stderr)
    print(f"check_copies: {len(copies) - len(problems)} of {len(copies)} copies are flops of their own "
          f"in {args.netlist.name}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
