"""Summary of a soak of the translation unit's random tests, one folder per seed."""

from __future__ import annotations

import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def read_counts(folder: Path) -> dict[str, dict[str, int]]:
    counts = {}
    path = folder / "counts.txt"
    if not path.exists():
        return counts
    for line in path.read_text(encoding="ascii").splitlines():
        test, _, _, cycles, text = line.split("\t")
        values = {"cycles": int(cycles)}
        for item in text.split():
            name, _, value = item.partition("=")
            values[name] = int(value)
        counts[test.split(" seed ")[0]] = values
    return counts


def main(build: str, folders: list[str]) -> int:
    failures = []
    rows = []
    totals: dict[str, dict[str, int]] = {}
    for name in folders:
        folder = Path(name)
        results = folder / "results.xml"
        if not results.exists():
            failures.append(f"{folder.name}: no results.xml, see {folder / 'sim.log'}")
            continue
        counts = read_counts(folder)
        cases = list(ElementTree.parse(results).getroot().iter("testcase"))
        if not cases:
            failures.append(f"{folder.name}: results.xml holds no test")
        for case in cases:
            test = case.get("name").split("/")[0]
            seconds = float(case.get("time", "0"))
            problem = case.find("failure")
            if problem is None:
                problem = case.find("error")
            verdict = "PASS" if problem is None and case.find("skipped") is None else "FAIL"
            if verdict == "FAIL":
                message = (problem.get("message") if problem is not None else "skipped") or ""
                failures.append(f"{folder.name} {case.get('name')}: {message.splitlines()[0] if message else 'no message'}")
            rows.append((folder.name, test, verdict, seconds))
            for count, value in counts.get(test, {}).items():
                summed = totals.setdefault(test, {})
                summed[count] = max(summed.get(count, 0), value) if count == "most_held" else summed.get(count, 0) + value
            totals.setdefault(test, {}).setdefault("runs", 0)
            totals[test]["runs"] += 1

    print(f"soak of {build}: {len(rows)} test runs over {len(folders)} seeds")
    for folder, test, verdict, seconds in rows:
        print(f"{folder}\t{test}\t{verdict}\t{seconds:.1f} s")
    print("traffic counts summed over the seeds, most_held the largest")
    for test, values in sorted(totals.items()):
        print(f"{test}\t" + " ".join(f"{name}={value}" for name, value in values.items()))
    if failures:
        print(f"{len(failures)} failures")
        for line in failures:
            print(f"FAIL {line}")
        return 1
    return 0


if __name__ == "__main__":
    if len(sys.argv) < 3:
        raise SystemExit("usage: tkv_xlate_soak.py BUILD FOLDER...")
    sys.exit(main(sys.argv[1], sys.argv[2:]))
