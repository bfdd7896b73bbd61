#!/usr/bin/env python3
"""Run every deliberate test bug of the mutant tables on its own copy of the design."""

from __future__ import annotations

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent


@dataclass(frozen=True)
class Table:
    path: Path
    rows: int
    max_waived: int


# The allocator's table and the translation unit's, each with its own count
TABLES = (Table(HERE / "mutants.tsv", 30, 2), Table(HERE / "xlate_mutants.tsv", 16, 2))

# A run past this wall-clock time is an error, never a kill
RUN_TIMEOUT = 1500

SUMMARY = re.compile(r"TESTS=(\d+)\s+PASS=(\d+)\s+FAIL=(\d+)")

# A test that failed, or an RTL assertion that stopped the simulation, before
# the run could print its summary
FAILED_TEST = re.compile(r"cocotb\.regression\s+\S+ failed|%Error: \S+: Assertion failed in ")

# Rough run times in seconds of a test on CI, so that the longest runs start
# first. Anything not listed counts as a short run.
COST = {"unit:free_map": 600, "top:chain": 200, "unit:order_table": 190, "unit:split_plan": 190,
        "unit:init": 190, "unit:regs": 180, "top:small": 150, "top:xl_mid": 90, "top:xl_small": 80}


@dataclass(frozen=True)
class Mutant:
    ident: str
    path: str
    line: int
    kind: str
    test: str
    old: str
    new: str
    note: str


def load(table: Path) -> list[Mutant]:
    rows = []
    for number, text in enumerate(table.read_text(encoding="utf-8").splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) not in (7, 8):
            raise SystemExit(f"{table}:{number}: expected 7 or 8 tab-separated fields, found {len(fields)}")
        ident, path, line, kind, test, old, new = fields[:7]
        note = fields[7] if len(fields) == 8 else ""
        if kind not in ("control", "data"):
            raise SystemExit(f"{table}:{number}: kind must be control or data, not {kind!r}")
        rows.append(Mutant(ident, path, int(line), kind, test, old, new, note))
    return rows


def copy_tree(dest: Path) -> None:
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "results.xml")
    for name in ("rtl", "dv"):
        shutil.copytree(ROOT / name, dest / name, ignore=ignore)


def apply(mutant: Mutant, dest: Path) -> str | None:
    """Replace the old text on the mutant's line. Returns an error or None."""
    target = dest / mutant.path
    lines = target.read_text(encoding="utf-8").split("\n")
    if mutant.line < 1 or mutant.line > len(lines):
        return f"{mutant.path} has no line {mutant.line}"
    if lines[mutant.line - 1].count(mutant.old) != 1:
        return f"{mutant.path}:{mutant.line} does not hold the old text exactly once"
    lines[mutant.line - 1] = lines[mutant.line - 1].replace(mutant.old, mutant.new)
    target.write_text("\n".join(lines), encoding="utf-8")
    return None


def test_command(test: str, dest: Path, first_failure: bool = False) -> tuple[list[str], dict[str, str]]:
    """A test is top:BUILD:REGEX or unit:NAME[:TESTCASE]. With first_failure
    the run stops at its first failed test, which is all a kill needs."""
    parts = test.split(":")
    # Each run holds one job of the make that started us, so its own make
    # must not join that job server, and it compiles on one core
    env = {name: value for name, value in os.environ.items() if name not in ("MAKEFLAGS", "MFLAGS")}
    # Pytest must show the cocotb summary of a passing run too
    env.update(TMPDIR="/tmp", PYTEST_ADDOPTS="-s")
    stop = ""
    if first_failure:
        env["COCOTB_MAX_FAILURES"] = "1"
        stop = " -x"
        env["PYTEST_ADDOPTS"] += stop
    if parts[0] == "top" and len(parts) == 3:
        command = ["make", "--no-print-directory", "-C", str(dest / "dv"), f"test-{parts[1]}",
                   f"COCOTB_TEST_FILTER='{parts[2]}'", "TKV_COVERAGE=0", "COMPILE_JOBS=1"]
        return command, env
    if parts[0] == "unit" and len(parts) in (2, 3):
        if len(parts) == 3:
            env["TESTCASE"] = parts[2]
            env["PYTEST_ADDOPTS"] = f"-s{stop} -k {parts[2]}"
        command = ["make", "--no-print-directory", "-C", str(dest / "dv" / "unit" / parts[1]), "test",
                   f"BUILD_DIR={dest / 'build' / 'unit' / parts[1]}"]
        return command, env
    raise SystemExit(f"cannot read the test {test!r}")


def xlate_builds() -> set[str]:
    """Builds of the translation unit's testbench, from its own build table."""
    env = dict(os.environ, PYTHONPATH=str(ROOT / "dv" / "model"))
    command = [sys.executable, str(ROOT / "dv" / "tb" / "tkv_xlate_config.py"), "names"]
    result = subprocess.run(command, env=env, capture_output=True, text=True, check=False)
    if result.returncode != 0 or not result.stdout.split():
        raise SystemExit(f"cannot read the translation unit's builds: {result.stderr.strip()}")
    return set(result.stdout.split())


def top_of(test: str, xlate: set[str]) -> tuple[str, str]:
    """Top module and file list that a test simulates."""
    parts = test.split(":")
    if parts[0] == "top" and len(parts) == 3 and parts[1] in xlate:
        return "tkv_xlate_top", "tkv_xlate_sim.f"
    return "tkv_top", "tkv_sim.f"


def elaborates(dest: Path, top: tuple[str, str]) -> bool:
    command = ["verilator", "--lint-only", "-Wno-fatal", "--top-module", top[0], "-F",
               str(dest / "rtl" / top[1])]
    return subprocess.run(command, capture_output=True, check=False).returncode == 0


def run_test(test: str, dest: Path, log: Path, first_failure: bool = False) -> str:
    """Outcome of one test run: passed, failed or error."""
    command, env = test_command(test, dest, first_failure)
    # The run gets its own process group, so a time-out stops the simulator
    # under make too
    with subprocess.Popen(command, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=RUN_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            log.write_text(f"wall-clock time-out after {RUN_TIMEOUT} s\n{output}", encoding="utf-8")
            return "error"
    log.write_text(output, encoding="utf-8")
    summaries = SUMMARY.findall(output)
    if not summaries or sum(int(total) for total, _, _ in summaries) == 0:
        return "failed" if FAILED_TEST.search(output) else "error"
    if sum(int(failed) for _, _, failed in summaries) > 0:
        return "failed"
    return "passed" if process.returncode == 0 else "error"


def baseline_tests(tests) -> list[str]:
    groups: dict[str, set[str]] = {}
    for test in tests:
        parts = test.split(":")
        key = ":".join(parts[:2])
        groups.setdefault(key, set())
        if parts[0] == "top":
            groups[key].add(parts[2])
    return sorted(f"{key}:{'|'.join(sorted(filters))}" if key.startswith("top") else key
                  for key, filters in groups.items())


def run_mutant(mutant: Mutant, work: Path, xlate: set[str]) -> tuple[Mutant, str, str]:
    if mutant.test.startswith("waived"):
        return mutant, "waived", mutant.note
    dest = work / mutant.ident
    copy_tree(dest)
    problem = apply(mutant, dest)
    if problem:
        return mutant, "stale", problem
    if not elaborates(dest, top_of(mutant.test, xlate)):
        return mutant, "error", "the faulty copy does not elaborate, which is no kill"
    outcome = run_test(mutant.test, dest, dest / "run.log", first_failure=True)
    verdict = {"failed": "killed", "passed": "survived", "error": "error"}[outcome]
    detail = f"log in {dest / 'run.log'}"
    if verdict == "error":
        detail = f"build error, crash or time-out, which is no kill ({detail})"
    return mutant, verdict, detail


def cost(test: str) -> int:
    return COST.get(":".join(test.split(":")[:2]), 0)


class JobServer:
    """Job slots of the make that started us, from the job server FIFO named
    in MAKEFLAGS. We hold one slot already, the one make gave this recipe, and
    take one more from make for every further run at the same time. Without a
    FIFO every worker runs at once."""

    def __init__(self) -> None:
        self.fd = None
        self.own_free = True
        self.lock = threading.Lock()
        auth = [flag.split("=", 1)[1] for flag in os.environ.get("MAKEFLAGS", "").split()
                if flag.startswith("--jobserver-auth=")]
        if auth and auth[-1].startswith("fifo:"):
            self.fd = os.open(auth[-1][len("fifo:"):], os.O_RDWR)
        elif auth:
            # The pipe of an older make is closed for a recipe that is not a
            # make, and its descriptor numbers may name other files by now
            print("warning: make has no job server FIFO, so every worker runs at once", file=sys.stderr)

    def acquire(self) -> bytes | None:
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.fd is None:
            return b""
        return os.read(self.fd, 1)

    def release(self, token: bytes | None) -> None:
        if token is None:
            with self.lock:
                self.own_free = True
        elif token:
            os.write(self.fd, token)


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("MUTANT_JOBS", "3")))
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    args = parser.parse_args()

    mutants = []
    problems = []
    waived = []
    for table in TABLES:
        rows = load(table.path)
        if len(rows) != table.rows:
            problems.append(f"{table.path.name} holds {len(rows)} mutants, not {table.rows}")
        waived_here = [mutant for mutant in rows if mutant.test.startswith("waived")]
        if len(waived_here) > table.max_waived:
            problems.append(f"{len(waived_here)} mutants of {table.path.name} are waived, at most "
                            f"{table.max_waived} may be")
        mutants += rows
        waived += waived_here
    if len({mutant.ident for mutant in mutants}) != len(mutants):
        problems.append("mutant ids repeat")
    problems += [f"{mutant.ident} is waived without a reason" for mutant in waived if not mutant.note]
    xlate = xlate_builds()
    if args.only:
        unknown = sorted(set(args.only) - {mutant.ident for mutant in mutants})
        if unknown:
            raise SystemExit(f"no mutant has the id {', '.join(unknown)}")
        mutants = [mutant for mutant in mutants if mutant.ident in args.only]
        waived = [mutant for mutant in waived if mutant.ident in args.only]

    # Every test must pass on the design as it is, or a kill means nothing.
    # The baseline runs each build or unit once with every test it is named
    # with. It shares the pool with the mutants, and a verdict is only taken
    # once every run is done.
    tests = baseline_tests(mutant.test for mutant in mutants if not mutant.test.startswith("waived"))
    base = args.work / "base"
    copy_tree(base)
    slots = JobServer()

    def held(work):
        token = slots.acquire()
        try:
            return work()
        finally:
            slots.release(token)

    runs = [(cost(test), "base", index, test) for index, test in enumerate(tests)]
    runs += [(cost(mutant.test), "mutant", index, mutant) for index, mutant in enumerate(mutants)]
    runs.sort(key=lambda run: -run[0])
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {}
        for _, kind, index, item in runs:
            if kind == "base":
                work = (lambda index=index, item=item: run_test(item, base, base / f"{index:02d}.log"))
            else:
                work = (lambda item=item: run_mutant(item, args.work, xlate))
            futures[(kind, index)] = pool.submit(held, work)
        baselines = [(test, futures[("base", index)].result()) for index, test in enumerate(tests)]
        results = [futures[("mutant", index)].result() for index in range(len(mutants))]

    for test, outcome in baselines:
        print(f"baseline  {test:<50} {outcome}")
        if outcome != "passed":
            problems.append(f"the test {test} does not pass on the design as it is ({outcome})")

    for mutant, verdict, detail in results:
        print(f"{mutant.ident:<5} {mutant.kind:<8} {mutant.path}:{mutant.line:<5} {verdict:<9} {mutant.test}  {detail}")
        if verdict in ("survived", "error", "stale"):
            problems.append(f"{mutant.ident} {verdict}: {detail}")
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    print(f"mutants: {killed} killed, {len(waived)} waived, of {len(results)} run")
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
