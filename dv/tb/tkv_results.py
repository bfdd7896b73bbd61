"""Collect the figures of every build into one table."""

from __future__ import annotations

import os
import sys
import xml.etree.ElementTree as ElementTree

from tkv_targets import ANY, FIGURES, KNOWN_MISSES

STATUSES = ("pass", "known", "fail", "listed-pass", "measured")


def read_build(path: str) -> list[list[str]]:
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) != 5 or fields[1] not in FIGURES or fields[4] not in STATUSES:
                raise SystemExit(f"{path}:{number}: cannot parse {line!r}")
            rows.append(fields)
    return rows


def read_tests(path: str) -> tuple[int, list[str], list[str]]:
    """Number of tests in a cocotb results file and the names of those that
    failed and of those that were skipped."""
    cases = ElementTree.parse(path).getroot().iter("testcase")
    count = 0
    failed = []
    skipped = []
    for case in cases:
        count += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
        elif case.find("skipped") is not None:
            skipped.append(case.get("name"))
    return count, failed, skipped


def main(root: str, builds: list[str]) -> int:
    problems = []
    table = []
    for build in builds:
        # cocotb writes the results file only when the run ends, so a crash or a kill leaves none
        results = os.path.join(root, f"sim_{build}", "results.xml")
        if not os.path.exists(results):
            problems.append(f"build {build} has no {results}, so its last run did not finish")
        else:
            count, failed, skipped = read_tests(results)
            if count == len(skipped):
                problems.append(f"build {build} ran no test")
            for test in failed:
                problems.append(f"{test} on {build} failed")
            for test in skipped:
                print(f"NOT RUN: {test} on {build} does not apply to the build (its reason is in the log)")
        path = os.path.join(root, f"sim_{build}", "targets.txt")
        if not os.path.exists(path):
            problems.append(f"build {build} has no {path}, so its figures were not measured")
            continue
        rows = read_build(path)
        if not rows:
            problems.append(f"{path} holds no figure")
        for test, figure, value, bound, status in rows:
            table.append((build, test, figure, value, bound, status))
            if status == "fail":
                problems.append(f"{test} on {build}: {figure} {value} against {bound}")

    widths = [max(len(str(row[i])) for row in table + [("build", "test", "figure", "value", "bound", "status")]) for i in range(6)]
    header = ("build", "test", "figure", "value", "bound", "status")
    for row in [header] + sorted(table):
        print("  ".join(str(field).ljust(width) for field, width in zip(row, widths)).rstrip())
    for row in table:
        if row[5] == "listed-pass":
            print(f"LISTED KNOWN MISS NOW PASSES: {row[1]} on {row[0]}, {row[2]}. Remove its row from KNOWN_MISSES.")
    # A row for every test or build counts as passing once no figure it covers missed
    for entry in KNOWN_MISSES:
        if ANY in (entry.test, entry.build):
            covered = [row for row in table if row[2] == entry.figure and entry.test in (row[1], ANY) and entry.build in (row[0], ANY)]
            if covered and not any(row[5] == "known" for row in covered):
                print(f"LISTED KNOWN MISS NOW PASSES: {entry.test} on {entry.build}, {entry.figure}, over {len(covered)} figures. Remove its row.")
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2:]))
