#!/usr/bin/env python3
"""Mutation check run"""

import argparse
import re
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from draw import read_table  # noqa: E402
from jobs import JobSlots, Limits, cores, stop_on_signals  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent.parent
WAIVERS = ROOT / "dv" / "mutants" / "waivers.tsv"
RUNNER = Path("dv") / "run_tests.py"
MAX_WAIVERS = 2

# Units whose rows all have a catching test or a waiver, so they run in CI
CI_UNITS = (
    "apl_data",
    "apl_amo",
    "apl_ingress",
    "apl_tagpipe",
    "apl_home",
    "apl_trk",
    "apl_mem",
    "apl_evict",
    "apl_stash",
    "apl_regs",
    "apl_maint",
)

# The runner builds from the tree it sits in, so each mutant gets a whole copy, with the
# register header that the testbench reads
TREE = ("rtl", "dv", "tools", "sw")

# A mutant may take this many times the processor time of its test on the
# unchanged RTL, plus the margin, before it counts as a time-out
TIME_FACTOR = 5
TIME_MARGIN = 60

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


@dataclass
class Outcome:
    result: str
    detail: str = ""
    seconds: float = 0.0
    cpu: float = 0.0


def read_waivers(rows):
    waivers = {}
    if not WAIVERS.is_file():
        return waivers
    known = {row["id"] for row in rows}
    for number, text in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        identifier, _, reason = text.partition("\t")
        where = f"{WAIVERS.relative_to(ROOT)}:{number}"
        if identifier not in known:
            raise ValueError(f"{where}: {identifier} is not in the table")
        if not reason.strip():
            raise ValueError(f"{where}: {identifier} has no reason")
        waivers[identifier] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        raise ValueError(f"{WAIVERS.relative_to(ROOT)}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def split_test(row):
    match = re.fullmatch(r"(\w+)/(\w+)\.(\w+)", row["test"])
    if match is None:
        raise ValueError(f"{row['id']}: test {row['test']} is not written as suite/module.test")
    return match.groups()


def check_line(tree, row):
    # The old text must stand on its line exactly
    path = tree / row["file"]
    if not path.is_file():
        return f"{row['file']} is gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    if number > len(lines):
        return f"{row['file']} has no line {number}"
    if lines[number - 1].strip() != row["old"]:
        return f"{row['file']}:{number} reads '{lines[number - 1].strip()}', not the old text"
    return None


def plant(tree, row):
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))


def copy_tree(target):
    shutil.rmtree(target, ignore_errors=True)
    target.mkdir(parents=True)
    for name in TREE:
        shutil.copytree(ROOT / name, target / name, symlinks=True,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "results.xml"))


def run_test(slots, tree, build, suite, module, test, wrapper, limit, log):
    """Run one test through the project runner, and classify what it printed"""
    command = [sys.executable, str(tree / RUNNER), suite, "--filter", f"^{module}\\.{test}$",
               "--build", str(build), "-j", "1"]
    if wrapper is not None:
        command += ["--wrapper", str(wrapper)]
    with slots.slot(), open(log, "w") as log_file:
        log_file.write("$ " + " ".join(command) + "\n")
        log_file.flush()
        process = subprocess.Popen(command, cwd=tree, stdin=subprocess.DEVNULL, stdout=log_file,
                                   stderr=subprocess.STDOUT, env=slots.environment(), start_new_session=True)
        limits = Limits(process, limit)
        limits.wait()
    seconds, cpu = limits.wall, limits.cpu
    text = log.read_text(errors="replace")
    if limits.reason is not None:
        return Outcome("time-out", limits.reason, seconds, cpu)

    name = f"{module}.{test}"
    prefix = f"[{suite}] "
    failure = None
    problems = []
    done = None
    for line in text.splitlines():
        if not line.startswith(prefix):
            continue
        body = line[len(prefix):]
        if body.startswith(f"FAIL {name}:"):
            failure = body[len(f"FAIL {name}:"):].strip()
        elif body.startswith("FAIL "):
            problems.append(body[len("FAIL "):])
        match = re.match(r"done in \d+ s \(\d+ s of processor time\): (\d+) passed, (\d+) failed, "
                         r"(\d+) skipped; log (.*)$", body)
        if match:
            done = (int(match.group(1)), int(match.group(2)), int(match.group(3)), Path(match.group(4)))

    # A simulator that stops on its own has not been caught by a check
    if failure is not None and "simulation ended prematurely" in failure:
        return Outcome("sim stopped", f"the simulator stopped the run; see {log}", seconds, cpu)
    if failure is not None:
        return Outcome("failed", failure or "the test failed", seconds, cpu)
    if done is None:
        return Outcome("not run", "the runner gave no result; see " + str(log), seconds, cpu)
    passed, failed, skipped, suite_log = done
    if any(p.startswith("timed out") for p in problems):
        return Outcome("time-out", "; ".join(problems), seconds, cpu)
    if any(p == "no results file" for p in problems):
        started_tests = suite_log.is_file() and "cocotb.regression" in suite_log.read_text(errors="replace")
        kind = "no result" if started_tests else "build error"
        return Outcome(kind, f"{'; '.join(problems)}; see {suite_log}", seconds, cpu)
    if passed == 1 and failed == 0:
        if not problems:
            return Outcome("passed", "", seconds, cpu)
        if all(p.startswith("simulator error outside any test") for p in problems):
            return Outcome("failed", problems[0], seconds, cpu)
    if passed + failed + skipped == 0:
        return Outcome("not run", f"the test did not run; see {suite_log}", seconds, cpu)
    return Outcome("not run", "; ".join(problems) or f"unexpected counts; see {suite_log}", seconds, cpu)


def registered_suites(tree):
    result = subprocess.run([sys.executable, str(tree / RUNNER), "--list"], cwd=tree, capture_output=True,
                            text=True)
    if result.returncode != 0:
        raise RuntimeError(f"the runner could not list its suites: {result.stderr.strip()}")
    return {line.split(":", 1)[0] for line in result.stdout.splitlines() if ":" in line}


def main():
    parser = argparse.ArgumentParser(description="Plant each mutation row in a copy of the RTL and run its test.")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants", help="build folder")
    parser.add_argument("--wrapper", type=Path, help="simulator wrapper, passed on to the runner")
    parser.add_argument("--units", nargs="+", default=list(CI_UNITS), help="units whose rows run")
    parser.add_argument("--ids", nargs="+", help="run only these rows")
    parser.add_argument("-j", "--jobs", type=int, default=cores(),
                        help="tests run at once, within the jobserver's slots under make")
    parser.add_argument("--time-factor", type=float, default=TIME_FACTOR,
                        help="times the processor time of the test on the unchanged RTL that a mutant may take")
    parser.add_argument("--time-margin", type=float, default=TIME_MARGIN,
                        help="processor seconds a mutant may take beyond that")
    args = parser.parse_args()
    started = time.monotonic()

    rows = read_table()
    waivers = read_waivers(rows)
    selected = [r for r in rows if r["unit"] in args.units and (args.ids is None or r["id"] in args.ids)]
    unknown = sorted(set(args.ids or []) - {r["id"] for r in rows})
    if unknown:
        sys.exit(f"mutants: not in the table: {' '.join(unknown)}")
    if not selected:
        say("mutants: no row of the table matches, so nothing was checked")
        return 1
    waiting = sorted({r["unit"] for r in rows} - set(args.units) - set(CI_UNITS))
    if waiting:
        say(f"mutants: rows of {', '.join(waiting)} are not run, their units are not in CI yet")

    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    outcomes = {}

    # A wrapper inside the repository is taken from each copy
    def wrapper_in(tree):
        if args.wrapper is None:
            return None
        wrapper = args.wrapper.resolve()
        return tree / wrapper.relative_to(ROOT) if wrapper.is_relative_to(ROOT) else wrapper

    # Check every row against the unchanged tree
    base_tree = build / "base" / "tree"
    say(f"mutants: copying {', '.join(TREE)} to {base_tree}")
    copy_tree(base_tree)
    suites = registered_suites(base_tree)
    runnable = []
    for row in selected:
        try:
            suite, _, _ = split_test(row)
        except ValueError as error:
            suite, problem = None, str(error)
        else:
            problem = check_line(base_tree, row)
        if problem is None and suite not in suites:
            problem = f"suite {suite} is not registered in {RUNNER}"
        if problem is not None:
            say(f"[{row['id']}] FAIL {problem}")
            outcomes[row["id"]] = Outcome("stale", problem)
        else:
            runnable.append(row)

    # Run each test on the unchanged RTL first
    tests = sorted({split_test(r) for r in runnable})
    baseline = {}

    def run_baseline(key):
        suite, module, test = key
        folder = build / "base" / f"{suite}.{test}"
        folder.mkdir(parents=True, exist_ok=True)
        say(f"[base] {suite}/{module}.{test}: start")
        outcome = run_test(slots, base_tree, folder / "test", suite, module, test, wrapper_in(base_tree), None,
                           folder / "run.log")
        say(f"[base] {suite}/{module}.{test}: {outcome.result} in {outcome.seconds:.0f} s "
            f"({outcome.cpu:.0f} s of processor time)"
            + (f": {outcome.detail}" if outcome.detail else ""))
        return key, outcome

    jobs = max(1, args.jobs)
    slots = JobSlots(max(jobs, cores()))
    stop_on_signals()
    say(f"mutants: at most {jobs} tests at once, in {slots.source}")
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        baseline = dict(pool.map(run_baseline, tests))

    # Plant each row in its own copy and run its test
    def run_mutant(row):
        key = split_test(row)
        reference = baseline[key]
        if reference.result != "passed":
            return row["id"], Outcome("not run",
                                      f"the test does not pass on the unchanged RTL ({reference.result})")
        folder = build / row["id"]
        tree = folder / "tree"
        copy_tree(tree)
        problem = check_line(tree, row)
        if problem is not None:
            return row["id"], Outcome("stale", problem)
        plant(tree, row)
        limit = args.time_factor * reference.cpu + args.time_margin
        say(f"[{row['id']}] start: {row['file']}:{row['line']} {row['operator']}, test {row['test']}, "
            f"limit {limit:.0f} s of processor time")
        outcome = run_test(slots, tree, folder / "test", *key, wrapper_in(tree), limit, folder / "run.log")
        outcome.result = {"failed": "killed", "passed": "survived"}.get(outcome.result, outcome.result)
        say(f"[{row['id']}] {outcome.result} in {outcome.seconds:.0f} s ({outcome.cpu:.0f} s of processor time)"
            + (f": {outcome.detail}" if outcome.detail else ""))
        return row["id"], outcome

    try:
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            outcomes.update(dict(pool.map(run_mutant, runnable)))
    finally:
        slots.close()

    # Report
    report = build / "report.tsv"
    failed = 0
    with open(report, "w") as report_file:
        report_file.write("id\tunit\ttest\tresult\tseconds\tdetail\n")
        for row in selected:
            outcome = outcomes[row["id"]]
            result = outcome.result
            if result == "survived" and row["id"] in waivers:
                result = "survived, waived"
            report_file.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{result}\t{outcome.seconds:.0f}\t"
                              f"{outcome.detail}\n")
            if result not in ("killed", "survived, waived"):
                failed += 1
    say("")
    say("id   unit          result            test")
    for row in selected:
        outcome = outcomes[row["id"]]
        result = outcome.result + (", waived" if outcome.result == "survived" and row["id"] in waivers else "")
        say(f"{row['id']:<4} {row['unit']:<13} {result:<17} {row['test']}")
        if outcome.result == "killed" and row["id"] in waivers:
            say(f"     {row['id']} is killed, so its waiver can go")
        if outcome.result == "build error":
            say(f"     {row['id']} does not build, so it leaves the table as a '# left' line "
                "and the unit draws again")
        if outcome.result == "stale":
            say(f"     {row['id']}: {outcome.detail}")

    counts = {}
    for outcome in outcomes.values():
        counts[outcome.result] = counts.get(outcome.result, 0) + 1
    summary = ", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
    say(f"mutants: {len(selected)} rows: {summary}; {time.monotonic() - started:.0f} s; report {report}")
    if failed:
        say(f"mutants: {failed} rows neither killed nor waived")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
