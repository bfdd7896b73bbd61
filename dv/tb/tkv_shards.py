"""Merges the shards of a split build into the files of one run of the build."""

from __future__ import annotations

import os
import shutil
import subprocess
import sys
from xml.etree import ElementTree

from tkv_cover import LONGEST, POINTS, read_covers
from tkv_coverage import CoverageError, check_records

RESULTS = "results.xml"
TARGETS = "targets.txt"
COVERS = "covers.txt"
COVERAGE = "coverage.dat"


def merge_results(shards: list[str], out: str) -> int:
    """One test suite list of every shard. Returns the number of tests."""
    root = ElementTree.Element("testsuites")
    count = 0
    for shard in shards:
        path = os.path.join(shard, RESULTS)
        if not os.path.exists(path):
            raise SystemExit(f"{path} is missing, so the shard did not finish")
        suites = ElementTree.parse(path).getroot()
        cases = list(suites.iter("testcase"))
        if not cases:
            raise SystemExit(f"{path} holds no test, so its group of modules ran nothing")
        count += len(cases)
        root.extend(list(suites) if suites.tag == "testsuites" else [suites])
    ElementTree.ElementTree(root).write(out, encoding="utf-8", xml_declaration=True)
    return count


def merge_targets(shards: list[str], out: str) -> None:
    """The figures of every shard under one header. A shard that measured no
    figure writes no file."""
    rows = []
    header = None
    for shard in shards:
        path = os.path.join(shard, TARGETS)
        if not os.path.exists(path):
            continue
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
        if lines and lines[0].startswith("#"):
            header = lines[0]
            lines = lines[1:]
        rows += [line for line in lines if line.strip()]
    if header is None:
        return
    with open(out, "w", encoding="utf-8") as handle:
        handle.write("\n".join([header] + rows) + "\n")


def merge_covers(shards: list[str], out: str) -> None:
    """Hits summed and the longest latency taken over the shards. Every shard
    must have its file, because a lower longest latency requires fewer points."""
    total = {name: 0 for name in POINTS}
    longest = 0
    for shard in shards:
        path = os.path.join(shard, COVERS)
        if not os.path.exists(path):
            raise SystemExit(f"{path} is missing, so the cover points of the shard were not written")
        hits, shard_longest = read_covers(path)
        for name, count in hits.items():
            total[name] += count
        longest = max(longest, shard_longest)
    with open(out, "w", encoding="utf-8") as handle:
        handle.write("# point\thits\n")
        handle.write(f"{LONGEST}\t{longest}\n")
        for name, hits in total.items():
            handle.write(f"{name}\t{hits}\n")


def merge_coverage(shards: list[str], out: str) -> None:
    """Line coverage of the shards, which is absent from every shard of a
    build run without it"""
    inputs = [os.path.join(shard, COVERAGE) for shard in shards]
    present = [path for path in inputs if os.path.exists(path)]
    if not present:
        return
    if len(present) != len(inputs):
        missing = sorted(set(inputs) - set(present))
        raise SystemExit(f"{' '.join(missing)} is missing, so the line coverage of the build is partial")
    tool = shutil.which("verilator_coverage")
    if tool is None:
        raise SystemExit("verilator_coverage is not on PATH")
    try:
        for path in present:
            check_records(path)
    except CoverageError as error:
        raise SystemExit(str(error)) from error
    subprocess.run([tool, "--write", out] + present, check=True, stdout=subprocess.DEVNULL)
    if not os.path.exists(out):
        raise SystemExit(f"verilator_coverage did not write {out}")


def main(build_dir: str, shards: list[str]) -> int:
    # Targets and coverage go first, so a results file is only written for a
    # build whose other files are complete
    merge_targets(shards, os.path.join(build_dir, TARGETS))
    merge_covers(shards, os.path.join(build_dir, COVERS))
    merge_coverage(shards, os.path.join(build_dir, COVERAGE))
    count = merge_results(shards, os.path.join(build_dir, RESULTS))
    print(f"{os.path.basename(build_dir)}: {count} tests merged from {len(shards)} shards")
    return 0


if __name__ == "__main__":
    if len(sys.argv) < 3:
        raise SystemExit("usage: tkv_shards.py BUILD_DIR SHARD_DIR...")
    sys.exit(main(sys.argv[1], sys.argv[2:]))
