#!/usr/bin/env python3
"""Synthesis summary of one run folder."""

import json
import re
import sys
from pathlib import Path


class Incomplete(Exception):
    pass


def read(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        raise Incomplete(f"{name} is missing or empty")
    return path.read_text(errors="replace")


def find(pattern, text, name, flags=0):
    match = re.search(pattern, text, flags)
    if not match:
        raise Incomplete(f"{name} has no line matching {pattern!r}")
    return match


def number(text):
    value = float(text)
    # Nothing timed reads as 1e30
    if abs(value) >= 1e29:
        raise Incomplete("a timing report found no timed path")
    return value


def holds_in_netlist(folder, name):
    # Look for a register name in the netlist, a line at a time
    for netlist in folder.glob("*.v"):
        with netlist.open(errors="replace") as text:
            if any(name in line for line in text):
                return True
    return False


def summarize(folder):
    info = {}
    problems = []

    # Synthesis result and estimate
    record = json.loads(read(folder, "synth.json"))
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        raise Incomplete(f"synthesis ended {record.get('end')} with {record.get('exit_code')}")
    native = record.get("native", "")
    match = find(r"(\d+) cells, (\d+) of them registers, area ([\d.]+)", native, "synth.json")
    info["cells"] = int(match.group(1))
    info["registers"] = int(match.group(2))
    info["area_um2"] = float(match.group(3))
    match = find(r"clock of [\d.]+ ps is (met with|missed by) (-?[\d.]+) ps", native, "synth.json")
    slack = float(match.group(2))
    info["estimate_slack_ps"] = slack if match.group(1) == "met with" else -slack

    log = read(folder, "synth.log")
    match = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?);", log)
    info["estimate_path"] = f"{match.group(1)} -> {match.group(2)}" if match else "not named"
    info["clock_out_of_reach"] = "[FLOW-042]" in log
    # Spare time that a build for speed would keep, when the clock is loose
    match = re.search(r"\[FLOW-041\].*?would have some (\d+) ps to spare", log)
    info["speed_spare_ps"] = int(match.group(1)) if match else 0
    sdc_warnings = re.findall(r"^Warning: \[SDC-\d+\].*$", log, re.M)
    if sdc_warnings:
        problems.append(f"{len(sdc_warnings)} constraints not applied: {sdc_warnings[0]}")

    # Ideal-clock timing of the netlist
    results = read(folder, "results.rpt")
    info["ideal_slack_ps"] = number(find(r"^worst slack (\S+)", results, "results.rpt", re.M).group(1))
    info["ideal_tns_ps"] = float(find(r"^total negative slack (\S+)", results, "results.rpt", re.M).group(1))
    paths = read(folder, "setup_paths.rpt")
    match = find(r"^Endpoint (\S+), slack (\S+)\nStartpoint (\S+),", paths, "setup_paths.rpt", re.M)
    info["ideal_path"] = f"{match.group(3)} -> {match.group(1)}"
    read(folder, "estimate.rpt")

    # Latches and loops
    checks = read(folder, "checks.rpt")
    info["latches"] = int(find(r"^latches (\d+)", checks, "checks.rpt", re.M).group(1))
    if info["latches"]:
        problems.append(f"{info['latches']} latches")
    lint_status = int(read(folder, "lint.rc").strip())
    lint_log = read(folder, "lint.log")
    info["lint"] = "clean" if lint_status == 0 else f"refused (status {lint_status})"
    if lint_status != 0:
        refused = [line for line in lint_log.splitlines() if "ERROR" in line or "LINT-" in line]
        problems.append("lint refused the design: " + (refused[0] if refused else "see lint.log"))

    # Macros
    cells = read(folder, "cells.rpt")
    macros = {}
    for count, name in re.findall(r"^\s+(\d+)\s+[\d.]+\s+(fake\w+)$", cells, re.M):
        macros[name] = macros.get(name, 0) + int(count)
    info["macros"] = " ".join(f"{name}x{count}" for name, count in sorted(macros.items())) or "none"

    # Both corners
    corners = read(folder, "corners.rpt")
    for check in ("setup", "hold"):
        for corner in ("WC", "BC"):
            text = find(rf"^{check}_slack {corner} (\S+)", corners, "corners.rpt", re.M).group(1)
            info[f"{check}_{corner}_ps"] = number(text)
    for report in ("setup_WC.rpt", "hold_WC.rpt", "setup_BC.rpt", "hold_BC.rpt"):
        find(r"slack \((MET|VIOLATED)\)", read(folder, report), report)

    # First reset stage into the second stages, in a design that holds it
    match = re.search(r"^reset_stage_ends (\d+)$", corners, re.M)
    info["reset_stage_ends"] = int(match.group(1)) if match else 0
    if info["reset_stage_ends"] == 0 and holds_in_netlist(folder, "u_rst_meta."):
        problems.append("the first reset stage reaches no second stage in the corner timing")
    if info["reset_stage_ends"]:
        for check in ("setup", "hold"):
            for corner in ("WC", "BC"):
                text = find(rf"^reset_stage_{check}_slack {corner} (\S+)$", corners, "corners.rpt", re.M).group(1)
                if text == "none":
                    raise Incomplete(f"no timed path from the first reset stage at {corner}")
                info[f"reset_stage_{check}_{corner}_ps"] = number(text)

    # Second reset stages into the reset pins of their units
    # The section is missing when the corner timing found no second stage.
    if holds_in_netlist(folder, "u_rst_release.rst_release_q"):
        match = find(r"^release_stages (\d+)$", corners, "corners.rpt", re.M)
        info["release_stages"] = int(match.group(1))
        if info["release_stages"] == 0:
            raise Incomplete("the corner timing found no second reset stage in a netlist that holds one")
        info["release_ends"] = int(find(r"^release_ends (\d+)$", corners, "corners.rpt", re.M).group(1))
        if info["release_ends"] == 0:
            raise Incomplete("the second reset stages reach no reset pin in the corner timing")
        for check in ("recovery", "removal"):
            for corner in ("WC", "BC"):
                text = find(rf"^release_{check}_slack {corner} (\S+)$", corners, "corners.rpt", re.M).group(1)
                if text == "none":
                    raise Incomplete(f"no timed {check} path from the second reset stages at {corner}")
                info[f"release_{check}_{corner}_ps"] = number(text)
        for corner in ("WC", "BC"):
            read(folder, f"release_{corner}.rpt")

    # Judge setup
    # Hold is repaired in layout, once the clock tree exists, so a hold miss
    # here is listed for layout to fix and does not fail the run.
    misses = []
    if info["estimate_slack_ps"] < 0:
        misses.append(f"setup by the layout estimate {info['estimate_slack_ps']:.0f} ps")
    for corner in ("WC", "BC"):
        value = info[f"setup_{corner}_ps"]
        if value < 0:
            misses.append(f"setup at {corner} {value:.0f} ps")
        value = info.get(f"reset_stage_setup_{corner}_ps", 0)
        if value < 0:
            misses.append(f"setup of the reset stages at {corner} {value:.0f} ps")
        value = info.get(f"release_recovery_{corner}_ps", 0)
        if value < 0:
            misses.append(f"recovery of the reset release at {corner} {value:.0f} ps")
    holds = [f"{corner} {info[f'hold_{corner}_ps']:.0f} ps" for corner in ("WC", "BC") if info[f"hold_{corner}_ps"] < 0]
    # The buffer tree of the release adds delay, which only helps removal
    holds += [
        f"removal of the reset release at {corner} {info[f'release_removal_{corner}_ps']:.0f} ps"
        for corner in ("WC", "BC")
        if info.get(f"release_removal_{corner}_ps", 0) < 0
    ]
    info["hold_to_repair"] = ", ".join(holds) if holds else "none"
    info["timing"] = "met" if not misses else "missed: " + ", ".join(misses)
    info["problems"] = "; ".join(problems) if problems else "none"
    return info, misses, problems


def table(folders):
    columns = [
        ("unit", None),
        ("cells", "cells"),
        ("regs", "registers"),
        ("latches", "latches"),
        ("lint", "lint"),
        ("est ps", "estimate_slack_ps"),
        ("spare ps", "speed_spare_ps"),
        ("ideal ps", "ideal_slack_ps"),
        ("WC hold", "hold_WC_ps"),
        ("BC hold", "hold_BC_ps"),
        ("setup", "timing"),
    ]
    rows = []
    for folder in folders:
        folder = Path(folder)
        summary = folder / "summary.txt"
        values = {"unit": folder.name}
        if summary.is_file():
            for line in summary.read_text().splitlines():
                key, _, value = line.partition(" ")
                values[key] = value
        else:
            values["timing"] = "no complete run"
        rows.append([values["unit"]] + [values.get(key, "-") for _, key in columns[1:]])
    widths = [max(len(str(cell)) for cell in column) for column in zip([name for name, _ in columns], *rows)]
    lines = ["  ".join(name.ljust(width) for (name, _), width in zip(columns, widths))]
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    print("\n".join(line.rstrip() for line in lines))


def main():
    if len(sys.argv) > 2 and sys.argv[1] == "--table":
        table(sys.argv[2:])
        return 0
    if len(sys.argv) != 2:
        print("usage: syn_summary.py RUN_FOLDER | --table RUN_FOLDER..", file=sys.stderr)
        return 2
    folder = Path(sys.argv[1])
    try:
        info, misses, problems = summarize(folder)
    except (Incomplete, ValueError, json.JSONDecodeError) as error:
        print(f"syn: {folder}: incomplete run: {error}", file=sys.stderr)
        (folder / "summary.txt").unlink(missing_ok=True)
        return 1
    lines = [f"{key} {round(value, 1) if isinstance(value, float) else value}" for key, value in info.items()]
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    for line in lines:
        print(f"syn: {line}")
    if problems:
        print(f"syn: {folder}: FAILED, see summary.txt and the reports beside it", file=sys.stderr)
        return 1
    # A complete run that only misses setup ends with 3, so layout can still be tried
    if misses:
        print(f"syn: {folder}: setup MISSED, see summary.txt and the reports beside it", file=sys.stderr)
        return 3
    print(f"syn: {folder}: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
