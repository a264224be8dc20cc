#!/usr/bin/env python3
"""Coverage report of the design and the test plan's cover points"""

import argparse
import ast
import fnmatch
import re
import shlex
import shutil
import subprocess
import sys
from collections import defaultdict
from dataclasses import dataclass, field
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parent.parent.parent
EXCLUSIONS = ROOT / "dv" / "cover" / "exclusions.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
TARGET = 90.0
MEASURED = ("line", "branch")

# Builds of the top-level testbench, and the module whose instances are the slices
TOP_BENCH = "apl_tb_top"
BUILDS = ("default", "reduced")
UNIT_BENCHES = "units"
SLICE_MODULE = "apl_slice"

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import REDUCED_BUILD, SUITES, expand  # noqa: E402
from tb.coverage import OUTCOMES, ROWS  # noqa: E402


def say(text=""):
    print(text, flush=True)


@dataclass
class Point:
    path: str
    line: int
    kind: str
    comment: str
    lines: list[int]
    count: int = 0


@dataclass
class Record:
    key: tuple
    point: Point
    module: str
    hierarchy: str
    build: str
    count: int


@dataclass
class Exclusion:
    number: int
    path: str
    selector: str
    reason: str
    lines: set = field(default_factory=set)
    branches: int = 0

    def matches(self, point, source):
        if not fnmatch.fnmatch(point.path, self.path):
            return False
        if self.selector == "*":
            return True
        if self.selector.startswith("/") and self.selector.endswith("/") and len(self.selector) > 2:
            return re.search(self.selector[1:-1], source.get((point.path, point.line), "")) is not None
        first, _, last = self.selector.partition("-")
        return int(first) <= point.line <= int(last or first)


def fail_now(text):
    say(f"coverage: FAIL {text}")
    sys.exit(1)


def read_known():
    known = {}
    if not KNOWN_FAILURES.is_file():
        return known
    for line in KNOWN_FAILURES.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, *rest = line.split(None, 1)
        reason = rest[0] if rest else ""
        if name.startswith("coverage/"):
            if not reason.strip():
                fail_now(f"{KNOWN_FAILURES.relative_to(ROOT)}: {name} has no reason")
            known[name] = reason.strip()
    return known


def read_exclusions():
    if not EXCLUSIONS.is_file():
        fail_now(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
    entries = []
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        try:
            words = shlex.split(text)
        except ValueError as error:
            fail_now(f"{EXCLUSIONS.name}:{number}: {error}")
        if len(words) < 3:
            fail_now(f"{EXCLUSIONS.name}:{number}: give a path, a selector and a reason")
        path, selector = words[0], words[1]
        if not (selector == "*" or re.fullmatch(r"\d+(-\d+)?", selector)
                or (len(selector) > 2 and selector[0] == selector[-1] == "/")):
            fail_now(f"{EXCLUSIONS.name}:{number}: selector {selector} is not *, N, N-M or /REGEX/")
        entries.append(Exclusion(number, path, selector, " ".join(words[2:])))
    return entries


def merge(data_files, merged):
    tool = shutil.which("verilator_coverage")
    if tool is None:
        fail_now("verilator_coverage is not on PATH")
    merged.parent.mkdir(parents=True, exist_ok=True)
    say(f"coverage: merging {len(data_files)} data files into {merged.name}")
    status = subprocess.run([tool, "--write", str(merged)] + [str(f) for f in data_files],
                            stdin=subprocess.DEVNULL, capture_output=True, text=True)
    if status.returncode != 0 or not merged.is_file():
        fail_now(f"verilator_coverage exited with {status.returncode}: {status.stderr.strip()[-400:]}")


def span_lines(span, line):
    lines = []
    for part in (span or str(line)).split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_records(data, build):
    # One record per point and instance of the design
    records = []
    record = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(data.read_text(errors="replace").splitlines(), 1):
        if not text or text.startswith("#"):
            continue
        match = record.match(text)
        if not match:
            fail_now(f"{data.name}:{number}: unparsed line: {text[:120]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        try:
            kind = fields["t"]
            path = Path(fields["f"]).resolve()
            line = int(fields["l"])
            column = fields.get("n", "")
            module = fields["page"].partition("/")[2].split("__")[0]
            hierarchy = fields["h"]
        except (KeyError, ValueError):
            fail_now(f"{data.name}:{number}: point without a file, line, type, page or hierarchy: {text[:120]}")
        if kind not in MEASURED:
            continue
        try:
            relative = path.relative_to(ROOT / "rtl").as_posix()
        except ValueError:
            relative = None
        key = (relative, line, column, kind, fields.get("o", ""))
        point = Point("rtl/" + relative if relative else str(path), line, kind, fields.get("o", ""),
                      span_lines(fields.get("S"), line))
        records.append(Record(key, point, module, hierarchy, build, int(match.group(2))))
    return records


def sum_points(records):
    # Sum each point of the design over the given instances and builds
    points = {}
    for record in records:
        if record.key[0] is None:
            continue
        point = points.get(record.key)
        if point is None:
            point = Point(**{**record.point.__dict__, "count": 0})
            points[record.key] = point
        point.count += record.count
    return list(points.values())


def find_slices(records):
    # A slice is an instance of the slice module, named by its index
    slices = {}
    for record in records:
        if record.build not in BUILDS or record.module != SLICE_MODULE:
            continue
        if "*" in record.hierarchy:
            fail_now(f"slice instances were merged into {record.hierarchy}, so the counters are not per instance")
        index = re.findall(r"\[(\d+)\]", record.hierarchy)
        name = f"slice{index[-1]}" if index else record.hierarchy
        if slices.setdefault(name, record.hierarchy) != record.hierarchy:
            fail_now(f"slice instances {slices[name]} and {record.hierarchy} share the name {name}")
    return slices


def check_merged_instances(records, slices):
    # Verilator writes one record for repeated instances, with * in the
    # hierarchy, unless the model keeps its counters per instance. Such a
    # record cannot be given to one slice when the * stands for part of a
    # slice's own path.
    for record in records:
        if record.build not in BUILDS or record.key[0] is None or "*" not in record.hierarchy:
            continue
        fixed = record.hierarchy[:record.hierarchy.index("*")]
        if any(prefix.startswith(fixed) for prefix in slices.values()):
            fail_now(f"instances were merged into {record.hierarchy} ({record.point.path}), "
                     "so the figures per slice cannot be told apart")


def in_instance(hierarchy, prefix):
    return hierarchy == prefix or hierarchy.startswith(prefix + ".")


def read_sources(points):
    source = {}
    for path in {p.path for p in points}:
        file = ROOT / path
        if not file.is_file():
            fail_now(f"{path} has coverage points but is not in the tree")
        for number, text in enumerate(file.read_text(errors="replace").splitlines(), 1):
            source[(path, number)] = text
    return source


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def tally(points, exclusions, source, record=False):
    # Lines are the source lines that Verilator puts in a point's span, and a
    # line is hit when any point that spans it was reached
    lines = defaultdict(bool)
    branches = {}
    excluded_lines = set()
    for index, point in enumerate(points):
        owner = next((e for e in exclusions if e.matches(point, source)), None)
        if owner is not None:
            for line in point.lines:
                excluded_lines.add((point.path, line))
                if record:
                    owner.lines.add((point.path, line))
            if point.kind == "branch" and record:
                owner.branches += 1
            continue
        for line in point.lines:
            lines[(point.path, line)] |= point.count > 0
        if point.kind == "branch":
            branches[index] = point
    for key in excluded_lines:
        lines.pop(key, None)

    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (path, _), hit in lines.items():
        for name in (unit_of(path), "all"):
            units[name]["line"][0] += hit
            units[name]["line"][1] += 1
    for point in branches.values():
        for name in (unit_of(point.path), "all"):
            units[name]["branch"][0] += point.count > 0
            units[name]["branch"][1] += 1
    return units, lines, branches


def read_cover_points(run_dirs):
    # The database of one simulator run only grows, so each bin's hits in a
    # run are the largest in its files, and runs add up
    bins = {("rows", key): 0 for key in ROWS}
    bins.update({("outcomes", key): 0 for key in OUTCOMES})
    files = 0
    for run_dir in run_dirs:
        best = defaultdict(int)
        for path in sorted(run_dir.glob("coverage_*.yml")):
            try:
                data = yaml.safe_load(path.read_text())
            except yaml.YAMLError as error:
                fail_now(f"{path} is not readable: {error}")
            files += 1
            for group in ("rows", "outcomes"):
                item = (data or {}).get(f"apl.model.{group}")
                if not item or "bins:_hits" not in item:
                    fail_now(f"{path} has no apl.model.{group} bins")
                for text, hits in item["bins:_hits"].items():
                    try:
                        key = ast.literal_eval(text)
                    except (ValueError, SyntaxError):
                        fail_now(f"{path}: unparsed bin {text}")
                    if (group, key) not in bins:
                        fail_now(f"{path}: bin {text} is not in the test plan's list")
                    best[(group, key)] = max(best[(group, key)], int(hits))
        for key, hits in best.items():
            bins[key] += hits
    return bins, files


def cover_name(key):
    return "coverage/cover/" + "/".join(key).replace(" ", "_")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def build_of(name):
    suite = next((s for s in SUITES if s.name == name), None)
    if suite is None:
        fail_now(f"suite {name} is not one of the runner's suites")
    if suite.toplevel != TOP_BENCH:
        return UNIT_BENCHES
    if not suite.parameters:
        return "default"
    if suite.parameters == REDUCED_BUILD:
        return "reduced"
    fail_now(f"suite {name} runs {TOP_BENCH} with the parameters of no shipped build")


@dataclass
class Scope:
    name: str
    title: str
    label: str
    judged: bool
    points: list
    units: dict = field(default_factory=dict)
    lines: dict = field(default_factory=dict)
    branches: dict = field(default_factory=dict)


def print_table(scope):
    say()
    say(f"{scope.title}{'' if scope.judged else ', not judged'}")
    say(f"  {'Unit':<10} {'Lines':>16} {'':>7} {'Branches':>16} {'':>7}")
    for name in unit_order(scope.units):
        row = f"  {name:<10}"
        for kind in MEASURED:
            hit, total = scope.units[name][kind]
            row += f" {hit:>7} of {total:<6} {percent(hit, total):>6.1f}%"
        say(row)


def unit_order(units):
    return sorted(name for name in units if name != "all") + ["all"]


def write_uncovered(path, scope, source):
    with open(path, "w") as out:
        for file, line in sorted(key for key, hit in scope.lines.items() if not hit):
            out.write(f"{file}:{line}: line: {source.get((file, line), '').strip()}\n")
        for point in sorted(scope.branches.values(), key=lambda p: (p.path, p.line)):
            if point.count == 0:
                out.write(f"{point.path}:{point.line}: branch {point.comment}: "
                          f"{source.get((point.path, point.line), '').strip()}\n")


def main():
    parser = argparse.ArgumentParser(description="Merge Verilator coverage and report it against the targets.")
    parser.add_argument("--runs", type=Path, required=True, help="folder of the suites' Verilator runs")
    parser.add_argument("--out", type=Path, required=True, help="folder for the merged data and reports")
    parser.add_argument("suites", nargs="+", help="suites whose data must be there, a split suite standing for its pieces")
    args = parser.parse_args()

    known = read_known()
    exclusions = read_exclusions()
    used = set()
    problems = []

    # Collect the data files of each build, from every piece of a split suite
    run_dirs = [args.runs / suite for suite in expand(args.suites)]
    by_build = defaultdict(list)
    for run_dir in run_dirs:
        data = run_dir / "coverage.dat"
        if not data.is_file() or data.stat().st_size == 0:
            fail_now(f"{data} is missing or empty, so suite {run_dir.name} did not finish")
        by_build[build_of(run_dir.name)].append(data)
    for build in BUILDS:
        if not by_build[build]:
            fail_now(f"no suite of the {build} build was run, so its figures cannot be reported")

    # Merge each build, and all of them for annotation
    records = []
    for build, data_files in sorted(by_build.items()):
        merged = args.out / f"{build}.dat"
        merge(data_files, merged)
        build_records = read_records(merged, build)
        if not any(r.key[0] for r in build_records):
            fail_now(f"the {build} build holds no line or branch point of rtl/")
        records.extend(build_records)
    merge([f for files in by_build.values() for f in files], args.out / "merged.dat")

    # Find the slice instances
    slices = find_slices(records)
    if not slices:
        fail_now(f"no point lies in an instance of {SLICE_MODULE}, so no slice can be reported")
    check_merged_instances(records, slices)
    say(f"coverage: slice instances {', '.join(f'{n} ({h})' for n, h in sorted(slices.items()))}")

    # Tally every scope
    scopes = [Scope("merged", "Merged over every suite, build and instance", "", True, sum_points(records))]
    for build in BUILDS:
        scopes.append(Scope(build, f"The {build} build, both slices and the rest of the design", f"{build}/", True,
                            sum_points(r for r in records if r.build == build)))
    for name, prefix in sorted(slices.items()):
        scopes.append(Scope(name, f"Instance {prefix}, both builds", f"{name}/", True,
                            sum_points(r for r in records if r.build in BUILDS and in_instance(r.hierarchy, prefix))))
    if by_build[UNIT_BENCHES]:
        scopes.append(Scope(UNIT_BENCHES, "The unit testbenches", f"{UNIT_BENCHES}/", False,
                            sum_points(r for r in records if r.build == UNIT_BENCHES)))
    source = read_sources(scopes[0].points)
    for scope in scopes:
        if not scope.points:
            fail_now(f"scope {scope.name} holds no line or branch point of rtl/")
        scope.units, scope.lines, scope.branches = tally(scope.points, exclusions, source,
                                                         record=scope is scopes[0])
        if not scope.units["all"]["line"][1] or not scope.units["all"]["branch"][1]:
            fail_now(f"no line or branch is left to measure in scope {scope.name}")

    say()
    say("Exclusions")
    for entry in exclusions:
        say(f"  {EXCLUSIONS.name}:{entry.number} {entry.path} {entry.selector}: "
            f"{len(entry.lines)} lines, {entry.branches} branches ({entry.reason})")
        if not entry.lines and not entry.branches:
            problems.append(f"exclusion {EXCLUSIONS.name}:{entry.number} matches no point")

    # Report and judge each scope
    summary = args.out / "summary.tsv"
    with open(summary, "w") as out:
        out.write("scope\tunit\tkind\thit\ttotal\tpercent\n")
        for scope in scopes:
            print_table(scope)
            for name in unit_order(scope.units):
                for kind in MEASURED:
                    hit, total = scope.units[name][kind]
                    out.write(f"{scope.name}\t{name}\t{kind}\t{hit}\t{total}\t{percent(hit, total):.1f}\n")
    say()
    for scope in scopes:
        if not scope.judged:
            continue
        for name in unit_order(scope.units):
            for kind in MEASURED:
                hit, total = scope.units[name][kind]
                figure = percent(hit, total)
                if figure >= TARGET:
                    continue
                label = f"coverage/{kind}/{scope.label}{name}"
                if label in known:
                    used.add(label)
                    say(f"known shortfall: {label} {figure:.1f}% against {TARGET:.0f}% ({known[label]})")
                else:
                    problems.append(f"{kind} coverage of {name} in scope {scope.name} is {figure:.1f}% "
                                    f"({hit} of {total}), below {TARGET:.0f}%, as {label}")

    # Cover points of the test plan
    bins, files = read_cover_points(run_dirs)
    if files == 0:
        fail_now("no cover point file was written by any suite")
    say()
    say(f"Cover points, merged over {files} test exports")
    for (group, key), hits in bins.items():
        say(f"  {hits:>6}  {group:<8} {' / '.join(key)}")
    for (group, key), hits in bins.items():
        if hits:
            continue
        label = cover_name(key)
        if label in known:
            used.add(label)
            say(f"known shortfall: {label} never hit ({known[label]})")
        else:
            problems.append(f"cover point {' / '.join(key)} was never hit")
    hit_bins = sum(1 for hits in bins.values() if hits)
    say(f"  {hit_bins} of {len(bins)} cover points hit")

    # Write the uncovered lines and branches for reading
    for scope in scopes:
        name = "uncovered.txt" if scope is scopes[0] else f"uncovered_{scope.name}.txt"
        write_uncovered(args.out / name, scope, source)
    say(f"coverage: figures in {summary}, uncovered lines and branches in {args.out}/uncovered*.txt")

    for label in sorted(set(known) - used):
        say(f"listed as a known shortfall but met, take it off the list: {label}")
    say()
    for problem in problems:
        say(f"coverage: FAIL {problem}")
    if problems:
        return 1
    say("coverage: every figure and cover point met or listed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
