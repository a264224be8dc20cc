#!/usr/bin/env python3
# Cocotb test runner

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field, replace
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from jobs import JobSlots, Limits, cores, stop_on_signals  # noqa: E402

DEFAULT_WRAPPER = ROOT / "tools" / "sim_cocotb"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
CHECKERS = ROOT / "dv" / "checkers"
BINDS = CHECKERS / "apl_binds.sv"
LOG_TAIL_LINES = 20
MESSAGE_CHARS = 300

# Processor seconds that the Verilator build of one model may take
BUILD_CPU_LIMIT = 3600


@dataclass
class Suite:
    name: str
    toplevel: str
    module: str
    file_lists: list[str]
    sources: list[str] = field(default_factory=list)
    parameters: dict[str, int] = field(default_factory=dict)
    defines: dict[str, object] = field(default_factory=dict)
    unit: str | None = None
    checkers: bool = True
    verilator_public: str | None = None
    seed: int = 1
    timeout: int = 3600
    group: str | None = None
    filter: str | None = None


# Paths are relative to the repository root. The test module is looked up in
# the unit folder if one is given, else in dv/tests. With checkers set, every
# bind whose target module is among the sources is applied. On Verilator, every
# signal is public unless verilator_public names a configuration file that says
# which are. The timeout is in seconds of processor time of the simulator and
# its children, so the load of the machine does not move it.
SUITES = [
    Suite(
        name="fifo",
        toplevel="apl_fifo",
        module="test_apl_fifo",
        file_lists=["rtl/common.f"],
        # 4,320 bits, over the flop limit, so the entries go through the RAM
        parameters={"WIDTH": 72, "DEPTH": 60},
        unit="dv/units/fifo",
        timeout=600,
    ),
    Suite(
        name="mem",
        toplevel="apl_mem",
        module="test_apl_mem",
        file_lists=["rtl/common.f", "rtl/mem.f"],
        unit="dv/units/mem",
    ),
    Suite(
        name="data",
        toplevel="apl_data",
        module="test_apl_data",
        file_lists=["rtl/common.f", "rtl/data.f"],
        parameters={"NUM_SLICES": 2, "SETS": 16, "ECC_EN": 1},
        unit="dv/units/data",
        timeout=600,
    ),
] + [
    Suite(
        name=name,
        toplevel="apl_amo",
        module="test_apl_amo",
        file_lists=["rtl/common.f", "rtl/data.f"],
        parameters={"ECC_EN": ecc},
        unit="dv/units/amo",
        timeout=600,
    )
    for name, ecc in (("amo", 1), ("amo_noecc", 0))
] + [
    Suite(
        name=name,
        toplevel="apl_ingress",
        module="test_apl_ingress",
        file_lists=["rtl/common.f", "rtl/ingress.f"],
        parameters={"AMO_EN": amo},
        unit="dv/units/ingress",
        timeout=600,
    )
    for name, amo in (("ingress", 1), ("ingress_noamo", 0))
] + [
    Suite(
        name=name,
        toplevel="apl_tagpipe_tb",
        module="test_apl_tagpipe",
        file_lists=["rtl/common.f", "rtl/tagpipe.f", "rtl/maint.f"],
        sources=["dv/units/tagpipe/apl_tagpipe_tb.v"],
        parameters={"NUM_SLICES": 2, "SETS": 16, "SLICE_ID": 1, "ECC_EN": ecc},
        unit="dv/units/tagpipe",
        timeout=1800,
    )
    for name, ecc in (("tagpipe", 1), ("tagpipe_noecc", 0))
] + [
    Suite(
        name=name,
        toplevel="apl_trk",
        module="test_apl_trk",
        file_lists=["rtl/common.f", "rtl/trk.f"],
        parameters={"NUM_SLICES": 2, "SETS": 16, "QUOTA_EN": quota},
        unit="dv/units/trk",
        verilator_public="dv/units/trk/apl_trk.vlt",
        timeout=3600,
    )
    for name, quota in (("trk", 1), ("trk_noquota", 0))
]

# Run every top-level test module on both shipped builds
# The measured targets are stated for the default build, so their modules,
# the longest ones, run on that build alone. The stash grid workload needs
# the stash engine, which the reduced build leaves out.
REDUCED_BUILD = {"STASH_EN": 0, "ECC_EN": 0, "QUOTA_EN": 0, "AMO_EN": 0}
DEFAULT_BUILD_ONLY = {"test_perf", "test_isolation", "test_stash_grid"}
SUITES += [
    Suite(
        name=path.stem.removeprefix("test_") + suffix,
        toplevel="apl_tb_top",
        module=path.stem,
        file_lists=["rtl/apl_llc.f"],
        sources=["dv/tests/apl_tb_mem_shim.sv", "dv/tests/apl_tb_top.sv"],
        parameters=parameters,
        verilator_public="dv/tests/apl_tb_top.vlt",
    )
    for suffix, parameters in (("", {}), ("_reduced", REDUCED_BUILD))
    for path in sorted((ROOT / "dv" / "tests").glob("test_*.py"))
    if not (parameters and path.stem in DEFAULT_BUILD_ONLY)
]

# The longest suites run as pieces side by side, each a share of the module's
# tests picked by test or case name. The last piece of a suite takes every test
# that the others do not name, so that a new case still runs. Cases of one
# simulation can depend on the cases before them, so moving a case to another
# piece can change its outcome.
SHARES = {
    "random": [
        ("mixed_j", "mixed_f", "mixed_c", "mixed_d", "mixed_a"),
        ("mixed_k", "mixed_l", "quota_b", "mixed_b"),
    ],
    "random_faults": [("fault_a", "fault_b")],
    "errors": [
        ("test_poison_clear_during_read/cause=write",),
        ("test_poison_clear_during_read/cause=data",),
        ("test_err_count_saturation",),
    ],
}
SPLITS = {name + suffix: shares for name, shares in SHARES.items() for suffix in ("", "_reduced")}


def name_filter(names, keep):
    """A test filter that keeps, or leaves out, the tests and cases of these names"""
    alternatives = "|".join(re.escape(name) for name in names)
    if keep:
        return rf"[.=](?:{alternatives})(?:/|$)"
    return rf"^(?!.*[.=](?:{alternatives})(?:/|$))"


def split_suites(suites):
    pieces = []
    for suite in suites:
        shares = SPLITS.get(suite.name)
        if shares is None:
            pieces.append(suite)
            continue
        named = [name for share in shares for name in share]
        filters = [name_filter(share, True) for share in shares] + [name_filter(named, False)]
        pieces += [replace(suite, name=f"{suite.name}_{index}", group=suite.name, filter=test_filter)
                   for index, test_filter in enumerate(filters, 1)]
    return pieces


def pieces_of(suites):
    groups = {}
    for suite in suites:
        if suite.group is not None:
            groups.setdefault(suite.group, []).append(suite.name)
    return groups


SUITES = split_suites(SUITES)
GROUPS = pieces_of(SUITES)


def expand(names):
    """Suite names with each split suite replaced by its pieces"""
    return [piece for name in names for piece in GROUPS.get(name, [name])]


@dataclass
class TestResult:
    suite: str
    name: str
    status: str
    message: str = ""
    start: float | None = None
    stop: float | None = None
    known_reason: str | None = None

    @property
    def full_name(self):
        return f"{self.suite}/{self.name}"


@dataclass
class SuiteRun:
    suite: Suite
    tests: list[TestResult] = field(default_factory=list)
    problems: list[str] = field(default_factory=list)
    seconds: float = 0.0
    cpu: float = 0.0
    log: Path | None = None


print_lock = threading.Lock()
job_slots = None


def say(text):
    with print_lock:
        print(text, flush=True)


def shown(path):
    return path.relative_to(ROOT) if path.is_relative_to(ROOT) else path


def read_file_list(path, sources, incdirs, defines):
    if not path.is_file():
        raise FileNotFoundError(f"file list {shown(path)} is missing")
    words = []
    for line in path.read_text().splitlines():
        line = re.split(r"//|#", line, maxsplit=1)[0]
        words.extend(line.split())
    index = 0
    while index < len(words):
        word = words[index]
        if word.startswith("+incdir+"):
            incdirs.extend(ROOT / d for d in word[len("+incdir+"):].split("+") if d)
        elif word.startswith("+define+"):
            for item in word[len("+define+"):].split("+"):
                name, _, value = item.partition("=")
                defines[name] = value or 1
        elif word == "-f" and index + 1 < len(words):
            index += 1
            read_file_list(ROOT / words[index], sources, incdirs, defines)
        elif word.startswith("-") or word.startswith("+"):
            raise ValueError(f"{shown(path)}: option {word} is not understood")
        else:
            sources.append(ROOT / word)
        index += 1


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", re.sub(r"/\*.*?\*/", "", text, flags=re.S))


def bind_checkers(sources, run_dir):
    # Keep the binds whose targets are built, and add their checkers
    defined = set()
    for source in sources:
        defined.update(re.findall(r"^\s*module\s+(\w+)", strip_comments(source.read_text()), flags=re.M))
    if not BINDS.is_file():
        raise FileNotFoundError(f"{BINDS.relative_to(ROOT)} is missing")
    kept = []
    checkers = []
    for statement in strip_comments(BINDS.read_text()).split(";"):
        words = re.findall(r"[\w$]+|\S", statement)
        if not words:
            continue
        if words[0] != "bind" or len(words) < 3:
            raise ValueError(f"{BINDS.relative_to(ROOT)}: not a bind: {statement.strip()}")
        if words[1] not in defined:
            continue
        checker = CHECKERS / f"{words[2]}.sv"
        if not checker.is_file():
            raise FileNotFoundError(f"checker {checker.relative_to(ROOT)} is missing")
        kept.append(" ".join(statement.split()) + ";")
        checkers.append(checker)
    binds_file = run_dir / "binds.sv"
    binds_file.write_text("\n".join(kept) + "\n")
    return list(dict.fromkeys(checkers)) + [binds_file]


def write_args(suite, run_dir):
    sources = []
    incdirs = []
    defines = {}
    for name in suite.file_lists:
        read_file_list(ROOT / name, sources, incdirs, defines)
    sources.extend(ROOT / name for name in suite.sources)
    defines.update(suite.defines)
    for source in sources:
        if not source.is_file():
            raise FileNotFoundError(f"source {shown(source)} is missing")
    if suite.checkers:
        sources.extend(bind_checkers(sources, run_dir))

    lines = [f"+incdir+{d}" for d in dict.fromkeys(incdirs)]
    lines += [f"+define+{k}={v}" for k, v in defines.items()]
    lines += [f"-G{k}={v}" for k, v in suite.parameters.items()]
    lines += [str(s) for s in dict.fromkeys(sources)]
    args_file = run_dir / "sources.f"
    args_file.write_text("\n".join(lines) + "\n")
    return args_file


def cocotb_env(build):
    try:
        import find_libpython
        from cocotb_tools import config
    except ImportError:
        sys.exit(f"cocotb is not installed for {sys.executable}")
    libpython = find_libpython.find_libpython()
    if libpython is None:
        sys.exit(f"no shared libpython found for {sys.executable}")

    env = dict(os.environ)
    env["PATH"] = str(Path(sys.executable).parent) + os.pathsep + env.get("PATH", "")
    env["PYGPI_PYTHON_BIN"] = sys.executable
    env["GPI_USERS"] = f"{libpython};{config.pygpi_entry_point()}"
    env["TOPLEVEL_LANG"] = "verilog"
    env["COCOTB_ANSI_OUTPUT"] = "0"
    env["PYTHONPYCACHEPREFIX"] = str(build / "pycache")
    return env, config


def run_logged(command, cwd, env, log, timeout, suite_name, echo):
    """Run a command into the log and return its status, or None past its limit"""
    with job_slots.slot(), open(log, "a") as log_file:
        log_file.write("$ " + " ".join(str(c) for c in command) + "\n")
        log_file.flush()
        process = subprocess.Popen(
            [str(c) for c in command],
            cwd=cwd,
            env=env,
            stdin=subprocess.DEVNULL,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            errors="replace",
            start_new_session=True,
        )
        limits = Limits(process, timeout)
        for line in process.stdout:
            log_file.write(line)
            match = echo and re.search(r"cocotb\.regression\s+(\S+) (passed|failed|skipped)", line)
            if match:
                say(f"[{suite_name}] {match.group(1)} {match.group(2)}")
        status = limits.wait()
        process.stdout.close()
        log_file.write(f"processor time {limits.cpu:.1f} s, wall time {limits.wall:.1f} s\n")
        if limits.reason is not None:
            log_file.write(f"{limits.reason}\n")
    used = time_used.setdefault(threading.get_ident(), [0.0, 0.0])
    used[0] += limits.wall
    used[1] += limits.cpu
    if limits.reason is not None and status != 0:
        return None
    return status


def run_on_wrapper(suite, run_dir, args_file, seed, env, wrapper, log):
    command = [wrapper, suite.toplevel, args_file, seed]
    return run_logged(command, run_dir, env, log, suite.timeout, suite.name, True)


VERILATOR_OPTIONS = [
    "--cc",
    "--exe",
    "--vpi",
    "--coverage-line",
    "--coverage-user",
    "--coverage-per-instance",
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "--timescale",
    "1ns/1ps",
    "--prefix",
    "Vtop",
]

verilator_builds = {}
verilator_builds_lock = threading.Lock()

# Wall and processor seconds of the commands that each worker thread has run,
# leaving out the time spent waiting for a job slot
time_used = {}


def build_on_verilator(suite, run_dir, args_file, env, config, log, build_root):
    # Suites with the same sources and parameters share one model, built by
    # the first of them while the others wait for it
    binds = run_dir / "binds.sv"
    binds_text = binds.read_text() if binds.is_file() else ""
    text = args_file.read_text()
    if suite.verilator_public:
        public = ROOT / suite.verilator_public
        if not public.is_file():
            raise FileNotFoundError(f"{suite.verilator_public} is missing")
        options = VERILATOR_OPTIONS + [public]
        public_text = public.read_text()
    else:
        options = VERILATOR_OPTIONS + ["--public-flat-rw"]
        public_text = ""
    key_text = "\n".join([str(o) for o in options] + [suite.toplevel, text.replace(str(binds), ""), binds_text,
                                                       public_text])
    key = hashlib.sha1(key_text.encode()).hexdigest()[:12]
    with verilator_builds_lock:
        entry = verilator_builds.setdefault(key, {"lock": threading.Lock(), "status": None, "by": None})
    with entry["lock"]:
        build_dir = build_root / f"build-{key}"
        obj_dir = build_dir / "obj"
        if entry["by"] is not None:
            with open(log, "a") as log_file:
                log_file.write(f"model {obj_dir} built for suite {entry['by']}, status {entry['status']}\n")
            return entry["status"], obj_dir
        entry["by"] = suite.name

        # Give the build its own copy of the binds
        build_dir.mkdir(parents=True, exist_ok=True)
        build_args = build_dir / "sources.f"
        if binds_text:
            (build_dir / "binds.sv").write_text(binds_text)
            text = text.replace(str(binds), str(build_dir / "binds.sv"))
        build_args.write_text(text)

        say(f"[{suite.name}] verilating {suite.toplevel} into {obj_dir}")
        libs = config.libs_dir
        build = ["verilator"] + options + [
            "--top-module",
            suite.toplevel,
            "-Mdir",
            obj_dir,
            "-o",
            suite.toplevel,
            "-LDFLAGS",
            f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
            config.share_dir / "lib" / "verilator" / "verilator.cpp",
            "-f",
            build_args,
        ]
        status = run_logged(build, run_dir, env, log, BUILD_CPU_LIMIT, suite.name, False)
        if status == 0:
            say(f"[{suite.name}] compiling the model")
            # Compile without optimization. The model of the whole block takes
            # many times longer to compile at the default -Os. Make gets no -j,
            # so that it takes its jobs from the jobserver in MAKEFLAGS.
            make = ["make", "-C", obj_dir, "-f", "Vtop.mk", "OPT_FAST=-O0", "OPT_GLOBAL=-O0"]
            status = run_logged(make, run_dir, env, log, BUILD_CPU_LIMIT, suite.name, False)
        entry["status"] = status
        return status, obj_dir


def run_on_verilator(suite, run_dir, args_file, seed, env, config, log, build_root):
    status, obj_dir = build_on_verilator(suite, run_dir, args_file, env, config, log, build_root)
    if status != 0:
        return status

    # Keep running past failed assertions, and list them as the wrapper does.
    # The harness collapses the counters of repeated instances into one record
    # unless it is asked at run time to keep them apart.
    run = [
        obj_dir / suite.toplevel,
        "--coverage-per-instance",
        f"+verilator+seed+{seed}",
        "+verilator+rand+reset+2",
        "+verilator+error+limit+1000000",
    ]
    start = log.stat().st_size
    status = run_logged(run, run_dir, env, log, suite.timeout, suite.name, True)
    with open(log) as log_file, open(run_dir / "sim_errors.tsv", "w") as errors:
        log_file.seek(start)
        for line in log_file:
            match = re.match(r"\[(\d+)\] %(?:Error|Fatal): (.*)", line)
            if match:
                errors.write(f"{int(match.group(1)) / 1000.0:.3f}\t{match.group(2)}\t-\n")
    return status


def read_stop_reason(log):
    lines = [line for line in log.read_text(errors="replace").splitlines() if line.startswith("stopped after ")]
    return lines[-1] if lines else "stopped past its limit"


def read_results(suite, path):
    tests = []
    for case in ElementTree.parse(path).iter("testcase"):
        properties = {p.get("name"): p.get("value") for p in case.iter("property")}
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            status = "failed"
            message = (failure.get("message") or failure.text or "").strip()
        elif case.find("skipped") is not None:
            status = "skipped"
            message = ""
        else:
            status = "passed"
            message = ""
        start = properties.get("sim_time_start")
        stop = properties.get("sim_time_stop")
        tests.append(
            TestResult(
                suite=suite.group or suite.name,
                name=f"{case.get('classname')}.{case.get('name')}",
                status=status,
                message=message,
                start=float(start) if start is not None else None,
                stop=float(stop) if stop is not None else None,
            )
        )
    return tests


def read_skip_reasons(result):
    # The results file gives no reason for a skip, so take it from the log
    skipped = {test.name: test for test in result.tests if test.status == "skipped"}
    if not skipped:
        return
    for line in result.log.read_text(errors="replace").splitlines():
        match = re.search(r"skipping (\S+?)(?::\s*(.*))?$", line)
        if match and match.group(1) in skipped:
            skipped[match.group(1)].message = (match.group(2) or "").strip()
    for test in skipped.values():
        if not test.message:
            result.problems.append(f"{test.name} was skipped without a reason")


def charge_errors(result, errors_file):
    # Each simulator error fails the test whose simulated time holds it
    charged = 0
    for line in errors_file.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) != 3:
            result.problems.append(f"unreadable simulator error record: {line}")
            continue
        when, text, scope = fields
        owner = None
        if when != "-":
            moment = float(when)
            for test in result.tests:
                if test.start is not None and test.start - 0.0005 <= moment <= test.stop + 0.0005:
                    owner = test
                    break
        if owner is None:
            result.problems.append(f"simulator error outside any test at {when} ns: {text} ({scope})")
            continue
        owner.status = "failed"
        note = f"simulator error at {when} ns: {text}"
        owner.message = f"{owner.message}; {note}" if owner.message else note
        charged += 1
    return charged


def run_suite(suite, args, env, config):
    result = SuiteRun(suite=suite)
    backend = "verilator" if args.verilator else "sim"
    run_dir = args.build / backend / suite.name
    shutil.rmtree(run_dir, ignore_errors=True)
    run_dir.mkdir(parents=True)
    result.log = run_dir / "run.log"
    result.log.touch()
    seed = args.seed if args.seed is not None else suite.seed

    test_dir = ROOT / (suite.unit or "dv/tests")
    suite_env = dict(env)
    suite_env["PYTHONPATH"] = os.pathsep.join(
        [str(test_dir), str(ROOT / "dv"), str(ROOT)] + [p for p in [env.get("PYTHONPATH")] if p]
    )
    suite_env["COCOTB_TEST_MODULES"] = suite.module
    suite_env["COCOTB_TOPLEVEL"] = suite.toplevel
    suite_env["COCOTB_RESULTS_FILE"] = str(run_dir / "results.xml")
    suite_env["COCOTB_RANDOM_SEED"] = str(seed)
    test_filter = args.filter
    if suite.filter:
        test_filter = suite.filter if not args.filter else f"^(?=.*(?:{suite.filter}))(?=.*(?:{args.filter}))"
    if test_filter:
        suite_env["COCOTB_TEST_FILTER"] = test_filter

    say(f"[{suite.name}] start: {suite.toplevel}, {suite.module}, seed {seed}, {backend}")
    started = time.monotonic()
    time_used[threading.get_ident()] = [0.0, 0.0]
    try:
        if not (test_dir / f"{suite.module}.py").is_file():
            raise FileNotFoundError(f"test module {suite.module}.py is missing in {test_dir.relative_to(ROOT)}")
        args_file = write_args(suite, run_dir)
        if args.verilator:
            status = run_on_verilator(suite, run_dir, args_file, seed, suite_env, config, result.log,
                                      args.build / backend)
        else:
            status = run_on_wrapper(suite, run_dir, args_file, seed, suite_env, args.wrapper, result.log)
    except (FileNotFoundError, ValueError) as error:
        result.problems.append(str(error))
        result.seconds = time.monotonic() - started
        return result
    result.seconds, result.cpu = time_used[threading.get_ident()]

    if status is None:
        result.problems.append(f"timed out: {read_stop_reason(result.log)}")
    results_file = run_dir / "results.xml"
    if not results_file.is_file():
        result.problems.append("no results file")
        return result
    try:
        result.tests = read_results(suite, results_file)
    except ElementTree.ParseError as error:
        result.problems.append(f"results file is not readable: {error}")
        return result
    # A piece of a split suite may hold none of the tests that a filter of the
    # command line picks, and the count of all tests still catches a run of none
    if not result.tests and not (suite.filter and args.filter):
        result.problems.append("results file lists no test")

    read_skip_reasons(result)
    errors_file = run_dir / "sim_errors.tsv"
    charged = charge_errors(result, errors_file) if errors_file.is_file() else 0
    if status not in (0, None) and charged == 0 and not result.problems:
        result.problems.append(f"simulator exited with status {status} and named no error")
    return result


def read_known_failures():
    known = {}
    if not KNOWN_FAILURES.is_file():
        return known
    for number, line in enumerate(KNOWN_FAILURES.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            sys.exit(f"{KNOWN_FAILURES.relative_to(ROOT)}:{number}: {parts[0]} has no reason")
        known[parts[0]] = parts[1]
    return known


def netlist_suites(selected, netlist_list):
    # Put the netlist under the top-level testbench
    # The bound checkers name RTL modules and signals, which a netlist lacks,
    # so they are left out. APL_GATES drops the parameters of the apl_llc
    # instance, because the netlist was built at the testbench's values.
    unfit = [suite.name for suite in selected if suite.toplevel != "apl_tb_top" or suite.parameters]
    if unfit:
        sys.exit(f"a netlist runs only in the top-level suites of the default build, not in {' '.join(unfit)}")
    return [replace(suite, file_lists=[str(netlist_list)], checkers=False,
                    defines={**suite.defines, "APL_GATES": 1}, verilator_public=None)
            for suite in selected]


def main():
    parser = argparse.ArgumentParser(description="Run the cocotb suites and check their results.")
    parser.add_argument("suites", nargs="*", help="suites to run (all if none)")
    parser.add_argument("--first", nargs="+", action="extend", default=[], metavar="SUITE",
                        help="start these suites ahead of the others, so the longest do not end the run")
    parser.add_argument("--exclude", nargs="+", action="extend", default=[], metavar="SUITE",
                        help="suites to leave out")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "test", help="build folder")
    parser.add_argument("--wrapper", type=Path, default=DEFAULT_WRAPPER, help="simulator wrapper")
    parser.add_argument("--verilator", action="store_true", help="run on Verilator with coverage and assertions")
    parser.add_argument("--seed", type=int, help="seed for every suite instead of its own")
    parser.add_argument("--filter", help="run only tests whose name matches this regular expression")
    parser.add_argument("-j", "--jobs", type=int, default=cores(),
                        help="suites run at once, within the jobserver's slots under make")
    parser.add_argument("--list", action="store_true", help="list the suites and stop")
    parser.add_argument("--netlist", type=Path,
                        help="file list of a netlist of apl_llc with its cell and macro models, to run in place of "
                             "the RTL in the top-level suites of the default build")
    parser.add_argument("--timeout", type=float,
                        help="processor seconds each suite may take instead of its own limit")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="set a parameter of every selected suite's top, for example SETS=2048")
    args = parser.parse_args()

    if args.list:
        for suite in SUITES:
            piece = f" (piece of {suite.group}, filter {suite.filter})" if suite.group else ""
            print(f"{suite.name}: {suite.toplevel} {suite.module} {' '.join(suite.file_lists)}{piece}")
        return 0

    args.suites, args.exclude, args.first = expand(args.suites), expand(args.exclude), expand(args.first)
    by_name = {suite.name: suite for suite in SUITES}
    unknown = [name for name in args.suites + args.exclude + args.first if name not in by_name]
    if unknown:
        sys.exit(f"unknown suite: {' '.join(unknown)}")
    selected = [by_name[name] for name in args.suites] or SUITES
    if args.exclude:
        say(f"leaving out {' '.join(args.exclude)}")
        selected = [suite for suite in selected if suite.name not in args.exclude]
    if args.first:
        selected = sorted(selected, key=lambda suite: suite.name not in args.first)
    if args.param:
        overrides = {}
        for text in args.param:
            name, _, value = text.partition("=")
            if not name or not value.lstrip("-").isdigit():
                sys.exit(f"--param takes NAME=VALUE with an integer value, not {text}")
            overrides[name] = int(value)
        say(f"setting {' '.join(f'{k}={v}' for k, v in overrides.items())} in every suite")
        selected = [replace(suite, parameters={**suite.parameters, **overrides}) for suite in selected]
    if args.netlist:
        selected = netlist_suites(selected, args.netlist.resolve())
    if args.timeout is not None:
        selected = [replace(suite, timeout=args.timeout) for suite in selected]
    if args.seed is not None and args.seed < 1:
        sys.exit("the seed must be 1 or more")

    known = read_known_failures()
    args.build = args.build.resolve()
    args.wrapper = args.wrapper.resolve()
    args.jobs = max(1, min(args.jobs, len(selected)))
    global job_slots
    job_slots = JobSlots(max(args.jobs, cores()))
    stop_on_signals()
    env, config = cocotb_env(args.build)
    env = job_slots.environment(env)

    # Run the suites
    say(f"running {len(selected)} suites, at most {args.jobs} at once, in {job_slots.source}")
    try:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            runs = list(pool.map(lambda s: run_suite(s, args, env, config), selected))
    finally:
        job_slots.close()

    # Judge every test
    passed = failed = skipped = 0
    known_failed = []
    known_passed = []
    for run in runs:
        for test in run.tests:
            reason = known.get(test.full_name, known.get(test.name))
            if test.status == "passed":
                passed += 1
                if reason is not None:
                    known_passed.append(test)
            elif test.status == "skipped":
                skipped += 1
                say(f"[{run.suite.name}] SKIP {test.name}: {test.message}")
            elif reason is not None:
                test.known_reason = reason
                known_failed.append(test)
            else:
                failed += 1
                first_line = test.message.splitlines()[0] if test.message else ""
                say(f"[{run.suite.name}] FAIL {test.name}: {first_line[:MESSAGE_CHARS]}")
        for problem in run.problems:
            failed += 1
            say(f"[{run.suite.name}] FAIL {problem}")
        if run.problems and run.log.is_file():
            tail = run.log.read_text(errors="replace").splitlines()[-LOG_TAIL_LINES:]
            say("\n".join(f"[{run.suite.name}]   {line}" for line in tail))
        counts = {status: sum(t.status == status for t in run.tests) for status in ("passed", "failed", "skipped")}
        say(
            f"[{run.suite.name}] done in {run.seconds:.0f} s ({run.cpu:.0f} s of processor time): "
            f"{counts['passed']} passed, "
            f"{counts['failed']} failed, {counts['skipped']} skipped; log {run.log}"
        )

    for test in known_failed:
        say(f"known failure, not counted as failed: {test.full_name} ({test.known_reason})")
    for test in known_passed:
        say(f"listed as a known failure but passed, take it off the list: {test.full_name}")
    if passed + failed + len(known_failed) == 0:
        say("no test ran")
        failed += 1

    closing = f"{passed} passed, {failed} failed"
    if skipped:
        closing += f", {skipped} skipped"
    print(closing, flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
