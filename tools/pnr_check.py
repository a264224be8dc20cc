#!/usr/bin/env python3
"""Layout sign-off verdict from the flow's metrics and the reports of make pnr."""

import json
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

STEPS = ("synth", "layout", "signoff", "gates", "reset-x", "equiv")
TIMEOUT_STATUS = 124


class Verdict:
    def __init__(self):
        self.lines = []
        self.failed = False

    def record(self, passes, label, detail):
        self.failed |= not passes
        self.lines.append(f"{'pass' if passes else 'FAIL'} {label}: {detail}")

    def judge(self, label, value, passes):
        if value is None:
            self.record(False, label, "not reported")
        else:
            self.record(passes(value), label, f"{value:g}")

    def note(self, text):
        self.lines.append(f"note {text}")


def read_keys(verdict, path, keys):
    # Read a report of "key value" lines, refusing any other line
    if not path.is_file():
        verdict.record(False, str(path), "missing")
        return None
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(\w+) (\S.*)", line)
        if not match or match.group(1) not in keys or match.group(1) in values:
            verdict.record(False, f"{path}:{number}", f"line not understood: {line!r}")
            return None
        values[match.group(1)] = match.group(2)
    missing = [key for key in keys if key not in values]
    if missing:
        verdict.record(False, str(path), f"no {', '.join(missing)}")
        return None
    return values


def step_status(verdict, label, values):
    # A step that crashed or ran out of time fails whatever its log says
    status = values["status"]
    if status == str(TIMEOUT_STATUS):
        verdict.record(False, label, f"timed out after {values['seconds']} s")
        return False
    if status != "0":
        verdict.record(False, label, f"ended with status {status} after {values['seconds']} s")
        return False
    return True


def load_metrics(verdict, log_dir):
    metrics = {}
    for path in sorted(log_dir.glob("*.json")):
        try:
            data = json.loads(path.read_text())
        except json.JSONDecodeError as error:
            verdict.record(False, str(path), f"not readable: {error}")
            continue
        if isinstance(data, dict):
            metrics.update(data)
    return metrics


def check_layout(verdict, build, log_dir):
    # Router violations
    metrics = load_metrics(verdict, log_dir)
    drc = metrics.get("detailedroute__route__drc_errors")
    verdict.judge("router DRC violations", None if drc is None else float(drc), lambda value: value == 0)

    # Opens, slack, reset release and ports at each corner
    slack_keys = ("setup_slack", "hold_slack", "release_recovery_slack", "release_removal_slack",
                  "input_setup_slack", "input_hold_slack", "output_setup_slack", "output_hold_slack")
    count_keys = ("release_stages", "release_reached", "release_foreign")
    for corner in ("WC", "BC"):
        values = read_keys(verdict, build / f"signoff_{corner}.rpt", ("wiring_faults",) + count_keys + slack_keys)
        if values is None:
            continue
        try:
            faults = float(values["wiring_faults"])
            numbers = {}
            for key in count_keys + slack_keys:
                words = values[key].split()
                if len(words) != 2 or words[0] != corner:
                    raise ValueError(f"{key} is not for {corner}")
                numbers[key] = None if words[1] == "none" else float(words[1])
        except ValueError as error:
            verdict.record(False, f"sign-off at {corner}", f"not understood: {error}")
            continue
        verdict.judge(f"wiring faults at {corner} (opens, dead ends, rings)", faults, lambda value: value == 0)
        verdict.judge(f"reset release stages at {corner}", numbers["release_stages"], lambda value: value == 1)
        verdict.judge(f"reset pins that the release reaches at {corner}", numbers["release_reached"],
                      lambda value: value > 0)
        verdict.judge(f"reset pins reached from elsewhere at {corner}", numbers["release_foreign"],
                      lambda value: value == 0)
        for key in slack_keys:
            value = numbers[key]
            if value is not None and abs(value) >= 1e29:
                value = None
            label = key.replace("release_", "reset release ").replace("_slack", " slack").replace("_", " ")
            verdict.judge(f"{label} at {corner} (ps)", value, lambda slack: slack >= 0)


def check_port_constraints(verdict, sdc):
    # The routed design must still carry the port loads and drivers
    if not sdc.is_file():
        verdict.record(False, str(sdc), "missing")
        return
    text = sdc.read_text()
    for command in ("set_load", "set_driving_cell"):
        count = len(re.findall(rf"^\s*{command}\b", text, re.M))
        verdict.record(count > 0, f"{command} lines in the routed constraints", str(count))


def check_equivalence(verdict, build):
    folder = build / "equiv"
    values = read_keys(verdict, folder / "result.txt", ("step", "top", "stage", "status", "seconds"))
    if values is None:
        return
    label = f"equivalence of the routed {values['top']} and its RTL"
    if values["stage"] != "proof":
        verdict.record(False, label, f"stopped at the {values['stage']} with status {values['status']}")
        return
    if not step_status(verdict, label, values):
        return
    for job in ("layout", "rtl"):
        report = folder / job / "report.json"
        try:
            data = json.loads(report.read_text())
        except (OSError, json.JSONDecodeError) as error:
            verdict.record(False, label, f"report {report} not readable: {error}")
            return
        result = data.get("verdict") if isinstance(data, dict) else None
        if result != "EQUIVALENT" or data.get("exit_code") != 0:
            verdict.record(False, label, f"{report} gives {result or 'no verdict'}")
            return
    verdict.record(True, label, f"equivalent through the synthesized netlist, {values['seconds']} s")


def check_gate_test(verdict, build, test):
    folder = build / "gates"
    values = read_keys(verdict, folder / "result.txt", ("step", "test", "synthesis_status", "status", "seconds"))
    if values is None:
        return
    label = f"gate-level test {test}"
    if values["test"] != test:
        verdict.record(False, label, f"the run was of {values['test']}")
        return
    if values["synthesis_status"] not in ("0", "3"):
        verdict.record(False, label, f"synthesis of the netlist ended with status {values['synthesis_status']}")
        return
    if not step_status(verdict, label, values):
        return

    # The simulator exits 0 on a failed cocotb test, so read the results
    suite, name = test.split(".", 1)
    results = folder / "test" / "sim" / suite / "results.xml"
    try:
        cases = list(ElementTree.parse(results).iter("testcase"))
    except (OSError, ElementTree.ParseError) as error:
        verdict.record(False, label, f"results {results} not readable: {error}")
        return
    names = [case.get("name") for case in cases]
    if names != [name]:
        verdict.record(False, label, f"results list {', '.join(names) or 'no test'}")
        return
    if cases[0].find("failure") is not None or cases[0].find("error") is not None or \
            cases[0].find("skipped") is not None:
        verdict.record(False, label, "failed or skipped in results.xml")
        return
    log = (folder / "test.log").read_text(errors="replace").splitlines() if (folder / "test.log").is_file() else []
    closing = log[-1] if log else ""
    if closing != "1 passed, 0 failed":
        verdict.record(False, label, f"the runner closed with {closing!r}")
        return
    verdict.record(True, label, f"passed on the netlist, {values['seconds']} s with synthesis")


def check_reset_x(verdict, build):
    for design in ("slice", "llc"):
        folder = build / "reset_x" / design
        values = read_keys(verdict, folder / "result.txt", ("step", "top", "status", "seconds"))
        if values is None:
            continue
        label = f"reset from X of {values['top']}"
        if not step_status(verdict, label, values):
            continue
        log = (folder / "sim.log").read_text(errors="replace") if (folder / "sim.log").is_file() else ""
        passes = re.findall(r"^reset_x: PASS (.*)$", log, re.M)
        if len(passes) != 1 or re.search(r"^(ERROR|FATAL)|^reset_x: FAIL", log, re.M):
            verdict.record(False, label, "no single PASS line, or an error, in the simulation log")
            continue
        verdict.record(True, label, f"{passes[0]}, {values['seconds']} s")


def check_steps(verdict, build):
    path = build / "steps.txt"
    if not path.is_file():
        verdict.note(f"{path} is missing, so the steps were run one by one")
        return
    seen = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 3 or words[0] not in STEPS or not words[1].isdigit():
            verdict.record(False, f"{path}:{number}", f"line not understood: {line!r}")
            continue
        seen.append(words[0])
        verdict.note(f"step {words[0]} took {words[1]} s, status {words[2]}")
    if sorted(seen) != sorted(STEPS):
        verdict.record(False, str(path), f"steps run: {' '.join(seen)}")


def main():
    if len(sys.argv) != 5:
        print("usage: pnr_check.py PNR_BUILD FLOW_LOG_DIR GATE_TEST ROUTED_SDC", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    verdict = Verdict()

    check_layout(verdict, build, Path(sys.argv[2]))
    check_port_constraints(verdict, Path(sys.argv[4]))
    check_equivalence(verdict, build)
    check_gate_test(verdict, build, sys.argv[3])
    check_reset_x(verdict, build)
    check_steps(verdict, build)

    report = build / "pnr_check.txt"
    report.write_text("\n".join(verdict.lines) + "\n")
    for line in verdict.lines:
        print(f"pnr: {line}")
    print(f"pnr: {'FAILED' if verdict.failed else 'passed'}, see {report}")
    return 1 if verdict.failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Exception as error:  # noqa: BLE001
        print(f"pnr: the check itself failed: {error!r}", file=sys.stderr)
        sys.exit(1)
