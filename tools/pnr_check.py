#!/usr/bin/env python3
"""Layout sign-off verdict from the flow's metrics and laypnr's sign-off report."""

import json
import re
import sys
from pathlib import Path


def load_metrics(log_dir):
    metrics = {}
    for path in sorted(log_dir.glob("*.json")):
        try:
            data = json.loads(path.read_text())
        except json.JSONDecodeError as error:
            raise SystemExit(f"pnr: {path} is not readable: {error}")
        if isinstance(data, dict):
            metrics.update(data)
    return metrics


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_check.py FLOW_LOG_DIR SIGNOFF_REPORT", file=sys.stderr)
        return 2
    log_dir = Path(sys.argv[1])
    signoff_path = Path(sys.argv[2])
    lines = []
    failed = False

    def judge(label, value, passes):
        nonlocal failed
        if value is None:
            lines.append(f"FAIL {label}: not reported")
            failed = True
            return
        verdict = "pass" if passes(value) else "FAIL"
        failed |= verdict == "FAIL"
        lines.append(f"{verdict} {label}: {value:g}")

    # Router violations
    metrics = load_metrics(log_dir)
    drc = metrics.get("detailedroute__route__drc_errors")
    judge("router DRC violations", None if drc is None else float(drc), lambda value: value == 0)

    # Opens and slack at each corner
    text = signoff_path.read_text() if signoff_path.is_file() else ""
    counts = re.findall(r"^wiring_faults (\d+)$", text, re.M)
    judge("wiring faults (opens, dead ends, rings)", max(map(float, counts)) if counts else None, lambda value: value == 0)
    for check in ("setup", "hold"):
        for corner in ("WC", "BC"):
            match = re.search(rf"^{check}_slack {corner} (\S+)$", text, re.M)
            value = float(match.group(1)) if match else None
            if value is not None and abs(value) >= 1e29:
                value = None
            judge(f"{check} slack at {corner} (ps)", value, lambda slack: slack >= 0)

    report = signoff_path.with_name("pnr_check.txt")
    report.write_text("\n".join(lines) + "\n")
    for line in lines:
        print(f"pnr: {line}")
    print(f"pnr: {'FAILED' if failed else 'passed'}, see {report}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
