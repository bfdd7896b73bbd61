"""Line and branch coverage of every RTL unit, merged over the top-level builds of one block."""

from __future__ import annotations

import fnmatch
import os
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import defaultdict
from dataclasses import dataclass

from tkv_coverage_list import BRANCH_BOUND, EXCLUSIONS, KNOWN_MISSES, LINE_BOUND, NOT_JUDGED, XLATE_EXCLUSIONS, Exclusion

HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '((?:\x01[^\x02]*\x02[^\x01']*)+)' (\d+)$")
FIELD = re.compile(r"\x01([^\x02]*)\x02([^\x01]*)")
KEYS = ("f", "l", "n", "t", "o")


@dataclass(frozen=True)
class Block:
    # Synthesis file list, which holds every source of the block
    listing: str
    # Name prefix of the units judged here. The other sources of the list are
    # shared with the allocator and judged with its builds.
    prefix: str
    exclusions: list
    out_dir: str


BLOCKS = {
    "allocator": Block("tkv_rtl.f", "", EXCLUSIONS, "coverage"),
    "xlate": Block("tkv_xlate_rtl.f", "tkv_xlate_", XLATE_EXCLUSIONS, "coverage_xlate"),
}


class CoverageError(Exception):
    pass


@dataclass
class Point:
    path: str
    line: int
    column: int
    kind: str
    comment: str
    lines: frozenset[int]
    count: int = 0

    @property
    def branch(self) -> bool:
        # If and else arms, both arms of every ?:, case items and elsif arms
        return self.kind == "branch" or (self.kind == "line" and self.comment != "block")

    def where(self) -> str:
        return f"{self.path}:{self.line}:{self.column} {self.kind} {self.comment}"


def covered_lines(fields: dict[str, str]) -> frozenset[int]:
    lines = {int(fields["l"])}
    for part in filter(None, fields.get("S", "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return frozenset(lines)


def check_records(path: str) -> None:
    """verilator_coverage skips a line it cannot read, so every input is read here first."""
    with open(path, encoding="utf-8") as handle:
        if handle.readline().rstrip("\n") != HEADER:
            raise CoverageError(f"{path}: expected {HEADER!r} on the first line")
        for number, text in enumerate(handle, 2):
            if RECORD.match(text.rstrip("\n")) is None:
                raise CoverageError(f"{path}:{number}: cannot parse {text.rstrip()!r}")


def read_points(path: str, root: str) -> dict[tuple, Point]:
    """Points of a merged file, summed over the specializations of each module."""
    points: dict[tuple, Point] = {}
    with open(path, encoding="utf-8", errors="strict") as handle:
        first = handle.readline().rstrip("\n")
        if first != HEADER:
            raise CoverageError(f"{path}: expected {HEADER!r} on the first line, found {first!r}")
        for number, text in enumerate(handle, 2):
            match = RECORD.match(text.rstrip("\n"))
            if match is None:
                raise CoverageError(f"{path}:{number}: cannot parse {text.rstrip()!r}")
            fields = dict(FIELD.findall(match.group(1)))
            if any(key not in fields for key in KEYS):
                raise CoverageError(f"{path}:{number}: a record lacks one of the fields {KEYS}")
            if fields["t"] not in ("line", "branch"):
                raise CoverageError(f"{path}:{number}: unexpected point type {fields['t']!r}")
            source = os.path.relpath(fields["f"], root)
            key = (source, int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
            point = points.get(key)
            if point is None:
                point = points[key] = Point(*key, covered_lines(fields))
            point.count += int(match.group(2))
    if not points:
        raise CoverageError(f"{path} holds no coverage point")
    return points


def read_info_lines(path: str, root: str) -> dict[tuple[str, int], bool]:
    lines = {}
    source = None
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text.startswith("SF:"):
                source = os.path.relpath(text[3:], root)
            elif text.startswith("DA:"):
                line, _, count = text[3:].partition(",")
                if source is None or not line.isdigit() or not count.isdigit():
                    raise CoverageError(f"{path}:{number}: cannot parse {text!r}")
                lines[(source, int(line))] = int(count) > 0
            elif not (text.startswith(("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:")) or text == "end_of_record"):
                raise CoverageError(f"{path}:{number}: cannot parse {text!r}")
    return lines


def line_hits(points) -> dict[tuple[str, int], bool]:
    hits: dict[tuple[str, int], bool] = {}
    for point in points:
        for line in point.lines:
            key = (point.path, line)
            hits[key] = hits.get(key, False) or point.count > 0
    return hits


def region_lines(text: list[str], start: str, until: str) -> set[int]:
    """Lines from each match of start to the next match of until. An `endif
    closes its own `ifdef or `ifndef, so nested ones are counted."""
    lines: set[int] = set()
    depth = 0
    nested = until == "^`endif"
    for number, line in enumerate(text, 1):
        stripped = line.strip()
        if depth == 0:
            if re.search(start, stripped):
                depth = 1
                lines.add(number)
            continue
        lines.add(number)
        if nested and stripped.startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif re.search(until, stripped):
            depth -= 1
    if depth:
        raise CoverageError(f"a region from {start!r} does not end with {until!r}")
    return lines


def excluded_lines(entry: Exclusion, text: list[str]) -> set[int]:
    if entry.until is not None:
        return region_lines(text, entry.pattern, entry.until)
    return {number for number, line in enumerate(text, 1) if re.search(entry.pattern, line.strip())}


def apply_exclusions(points: dict[tuple, Point], root: str, exclusions: list[Exclusion], problems: list[str]) -> tuple[list[Point], list[str]]:
    sources: dict[str, list[str]] = {}
    for path in {point.path for point in points.values()}:
        with open(os.path.join(root, path), encoding="utf-8") as handle:
            sources[path] = handle.read().split("\n")

    kept = []
    matched: dict[int, list[Point]] = defaultdict(list)
    masks = {}
    for index, entry in enumerate(exclusions):
        for path, text in sources.items():
            if fnmatch.fnmatch(path, entry.path):
                masks[(index, path)] = None if entry.pattern is None else excluded_lines(entry, text)
    for point in points.values():
        hit = None
        for index, entry in enumerate(exclusions):
            if (index, point.path) not in masks:
                continue
            mask = masks[(index, point.path)]
            if mask is not None and point.line not in mask:
                continue
            if entry.kinds is not None and point.comment not in entry.kinds:
                continue
            text = sources[point.path]
            if entry.spans is None or any(re.search(entry.spans, text[line - 1].strip()) for line in point.lines - {point.line}):
                hit = index
                break
        if hit is None:
            kept.append(point)
        else:
            matched[hit].append(point)

    notes = []
    for index, entry in enumerate(exclusions):
        found = matched[index]
        if not found:
            problems.append(f"exclusion {entry.path} {entry.pattern!r} matches no coverage point, so the RTL has changed under it")
        elif entry.never_hit:
            for point in found:
                if point.count:
                    problems.append(f"excluded as never hit but hit {point.count} times: {point.where()}")
        notes.append(f"{len(found):5d} points  {entry.path}  {entry.pattern or '(whole file)'}  {entry.reason}")
    return kept, notes


def percent(hit: int, total: int) -> float:
    return 100.0 * hit / total if total else 100.0


def merge(root: str, builds: list[str], out_dir: str) -> tuple[str, str]:
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise CoverageError("verilator_coverage is not on PATH")
    inputs = []
    for build in builds:
        build_dir = os.path.join(root, f"sim_{build}")
        data = os.path.join(build_dir, "coverage.dat")
        binary = os.path.join(build_dir, "Vtop")
        if not os.path.exists(data):
            raise CoverageError(f"build {build} has no {data}, so its simulation did not finish or ran without coverage")
        if not os.path.exists(binary) or os.path.getmtime(data) < os.path.getmtime(binary):
            raise CoverageError(f"{data} is older than the simulation binary of its build")
        check_records(data)
        inputs.append(data)
    os.makedirs(out_dir, exist_ok=True)
    merged = os.path.join(out_dir, "merged.dat")
    info = os.path.join(out_dir, "merged.info")
    for path in (merged, info):
        if os.path.exists(path):
            os.remove(path)
    subprocess.run([tool, "--write", merged, "--write-info", info] + inputs, check=True, stdout=subprocess.DEVNULL)
    for path in (merged, info):
        if not os.path.exists(path):
            raise CoverageError(f"verilator_coverage did not write {path}")
    return merged, info


def failed_runs(root: str, builds: list[str]) -> list[str]:
    """Builds whose last run failed tests, so that their points come from a
    partial run. make test fails on them, so here they are only named."""
    notes = []
    for build in builds:
        path = os.path.join(root, f"sim_{build}", "results.xml")
        if not os.path.exists(path):
            notes.append(f"build {build} has no results.xml, so its run may not have finished")
            continue
        try:
            cases = list(ElementTree.parse(path).getroot().iter("testcase"))
        except ElementTree.ParseError as error:
            raise CoverageError(f"cannot parse {path}: {error}") from error
        failed = [case.get("name", "?") for case in cases if case.find("failure") is not None or case.find("error") is not None]
        if failed:
            notes.append(f"build {build} failed {len(failed)} of {len(cases)} tests ({', '.join(failed)}), so its points come from a partial run")
    return notes


def units_of(root: str, block: Block) -> tuple[list[str], list[str]]:
    """Sources of the block's synthesis file list, split into the units
    judged here and the shared ones."""
    listing = os.path.join(root, "rtl", block.listing)
    with open(listing, encoding="utf-8") as handle:
        names = [line.split("//")[0].strip() for line in handle]
    sources = [os.path.join("rtl", name) for name in names if name.endswith(".sv")]
    if not sources:
        raise CoverageError(f"{listing} names no source")
    judged = [path for path in sources if os.path.basename(path).startswith(block.prefix)]
    return judged, [path for path in sources if path not in judged]


def main(root: str, builds: list[str], block_name: str = "allocator") -> int:
    block = BLOCKS[block_name]
    out_dir = os.path.join(root, block.out_dir)
    problems: list[str] = []
    repo = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    try:
        units, shared = units_of(repo, block)
        merged, info = merge(root, builds, out_dir)
        points = read_points(merged, repo)
        if line_hits(points.values()) != read_info_lines(info, repo):
            raise CoverageError(f"the lines of {info} differ from those of the points in {merged}")
        kept, notes = apply_exclusions(points, repo, block.exclusions, problems)
        partial = failed_runs(root, builds)
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1

    by_unit: dict[str, list[Point]] = defaultdict(list)
    for point in kept:
        by_unit[point.path].append(point)

    rows = []
    report = [f"Merged coverage of builds {' '.join(builds)}", ""]
    for path in units + shared:
        unit = os.path.splitext(os.path.basename(path))[0]
        unit_points = by_unit.pop(path, [])
        judged = path in units
        lines = line_hits(unit_points)
        branches = [point for point in unit_points if point.branch]
        figures = {
            "lines": (sum(lines.values()), len(lines), LINE_BOUND),
            "branches": (sum(point.count > 0 for point in branches), len(branches), BRANCH_BOUND),
        }
        if not unit_points:
            with open(os.path.join(repo, path), encoding="utf-8") as handle:
                package = re.search(r"^package\s", handle.read(), re.MULTILINE)
            if package is None and judged:
                problems.append(f"{unit} has no coverage point, because no build ran it or it holds continuous assignments only")
            elif package is None:
                rows.append(f"{unit:20s} no coverage point, shared and judged with the allocator's builds")
            else:
                rows.append(f"{unit:20s} package with no statement")
            continue
        statuses = []
        for figure, (hit, total, bound) in figures.items():
            value = percent(hit, total)
            listed = KNOWN_MISSES.get((unit, figure))
            if not judged:
                status = "shared"
            elif unit in NOT_JUDGED:
                status = "not-judged"
            elif value >= bound:
                status = "pass"
                if listed:
                    status = "listed-pass"
                    print(f"LISTED KNOWN MISS NOW PASSES: {unit} {figure} at {value:.1f}%. Remove its row from KNOWN_MISSES.")
            elif listed:
                status = "known"
            else:
                status = "fail"
                problems.append(f"{unit}: {figure} {value:.1f}% ({hit} of {total}) against {bound}%")
            statuses.append(f"{value:5.1f}% {hit:4d}/{total:<4d} {status}")
        rows.append(f"{unit:20s} " + "   ".join(statuses))

        missed = [point for point in unit_points if point.count == 0]
        if missed:
            report.append(f"{unit}: points never hit")
            source = open(os.path.join(repo, path), encoding="utf-8").read().split("\n")
            for point in sorted(missed, key=lambda p: (p.line, p.column)):
                report.append(f"  {point.line:4d}:{point.column:<3d} {point.kind:6s} {point.comment:9s} {source[point.line - 1].strip()}")
    for path in sorted(by_unit):
        problems.append(f"{path} has coverage points but is not a source of rtl/{block.listing}")

    table = [f"{'unit':20s} {'lines':24s}   branches"] + rows
    if shared:
        table.append("Units marked shared are judged by the allocator's coverage and shown here for reference.")
    for unit, reason in NOT_JUDGED.items():
        if any(os.path.basename(path) == f"{unit}.sv" for path in units):
            table.append(f"{unit} is not judged, because {reason}.")
    table += [f"Note: {note}." for note in partial]
    report = table + ["", "Exclusions"] + notes + [""] + report
    with open(os.path.join(out_dir, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(table))
    print(f"Points never hit and the exclusions are listed in {os.path.join(out_dir, 'report.txt')}")
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    arguments = sys.argv[1:]
    block_name = "allocator"
    if arguments[:1] == ["--block"] and len(arguments) > 1:
        block_name = arguments[1]
        arguments = arguments[2:]
    if len(arguments) < 2 or block_name not in BLOCKS:
        raise SystemExit(f"usage: tkv_coverage.py [--block {'|'.join(BLOCKS)}] BUILD_ROOT BUILD...")
    sys.exit(main(arguments[0], arguments[1:], block_name))
