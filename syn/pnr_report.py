#!/usr/bin/env python3
# Layout results table

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"
CHECKS = ("setup", "hold")

ENDPOINT_LINE = re.compile(r"^\S.*\s(-?\d+(?:\.\d+)?)\s+\((MET|VIOLATED)\)$")
SKIPPED_LINES = (
    re.compile(r"^(max|min)_delay/(setup|hold) group \S+$"),
    re.compile(r"^(recovery|removal) group \S+$"),
    re.compile(r"^Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
)


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path} cannot be parsed: {error}") from error


def metric(metrics, path, name):
    if name not in metrics:
        raise ReportError(f"{path} has no {name}")
    try:
        return float(metrics[name])
    except (TypeError, ValueError) as error:
        raise ReportError(f"{path}: {name} is not a number") from error


def split_sections(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            sections[name] = []
        elif name is not None:
            sections[name].append(line.strip())
    return sections


def endpoint_slacks(path, sections, name):
    if name not in sections:
        raise ReportError(f"{path} has no section '{name}'")
    slacks = []
    for line in sections[name]:
        if not line or line == "No paths found.":
            continue
        if any(pattern.match(line) for pattern in SKIPPED_LINES):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}, section '{name}': cannot parse '{line}'")
        slacks.append(float(match.group(1)))
    return slacks


def read_unit(unit_dir, unit, corners):
    flow = unit_dir / "flow"
    logs = flow / "logs" / PLATFORM / unit / VARIANT
    reports = flow / "reports" / PLATFORM / unit / VARIANT
    result = {"unit": unit}

    # Read size and area
    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    result["cells"] = int(
        metric(finish, finish_path, "finish__design__instance__count__stdcell")
        - metric(finish, finish_path, "finish__design__instance__count__class:tap_cell")
    )
    result["macros"] = int(
        metric(finish, finish_path, "finish__design__instance__count__macros")
    )
    result["area"] = metric(finish, finish_path, "finish__design__instance__area")
    result["utilization"] = 100.0 * metric(
        finish, finish_path, "finish__design__instance__utilization"
    )

    # Read the router's violation count
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    result["drc"] = int(metric(route, route_path, "detailedroute__route__drc_errors"))

    # Read slack by corner and the unrouted nets
    signoff_path = reports / "6_signoff.rpt"
    sections = split_sections(signoff_path)
    for corner in corners:
        for check in CHECKS:
            worst = endpoint_slacks(
                signoff_path, sections, f"corner {corner} {check} worst"
            )
            if not worst:
                raise ReportError(
                    f"{signoff_path}: no {check} path timed at corner {corner}"
                )
            failing = endpoint_slacks(
                signoff_path, sections, f"corner {corner} {check} failing"
            )
            result[f"{corner} {check} worst"] = min(worst)
            result[f"{corner} {check} total"] = sum(s for s in failing if s < 0)
    unrouted = sections.get("unrouted nets")
    values = [line for line in (unrouted or []) if line]
    if len(values) != 1 or not values[0].isdigit():
        raise ReportError(f"{signoff_path} has no count of unrouted nets")
    result["unrouted"] = int(values[0])

    # Read the equivalence verdict
    code_path = unit_dir / "equiv" / "exit_code"
    if not code_path.is_file():
        raise ReportError(f"{code_path} is missing")
    code = code_path.read_text().strip()
    if not code.lstrip("-").isdigit():
        raise ReportError(f"{code_path} cannot be parsed")
    result["equivalent"] = int(code) == 0
    return result


def misses(result, corners):
    found = []
    if result["unrouted"] != 0:
        found.append(f"{result['unrouted']} unrouted nets")
    if result["drc"] != 0:
        found.append(f"{result['drc']} router DRC violations")
    for corner in corners:
        for check in CHECKS:
            worst = result[f"{corner} {check} worst"]
            if worst < 0:
                found.append(f"{check} slack {worst:.2f} ps at {corner}")
    if not result["equivalent"]:
        found.append("not proved equivalent")
    return found


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_report.py PNR_DIR UNIT...", file=sys.stderr)
        return 2
    pnr_dir = Path(sys.argv[1])
    units = sys.argv[2:]
    corners = ("WC", "BC")

    # Gather every unit
    results = []
    failed = []
    for unit in units:
        print(f"pnr report: reading {unit}")
        try:
            result = read_unit(pnr_dir / unit, unit, corners)
        except ReportError as error:
            print(f"pnr report: {unit}: {error}")
            failed.append(unit)
            continue
        results.append(result)
        for miss in misses(result, corners):
            print(f"pnr report: {unit}: {miss}")
            if unit not in failed:
                failed.append(unit)

    # Print the table
    columns = ["unit", "cells", "macros", "area um2", "util %"]
    for corner in corners:
        for check in CHECKS:
            columns += [f"{corner} {check} WNS", f"{corner} {check} TNS"]
    columns += ["unrouted", "DRC", "equivalent"]
    rows = []
    for result in results:
        row = [
            result["unit"],
            str(result["cells"]),
            str(result["macros"]),
            f"{result['area']:.1f}",
            f"{result['utilization']:.1f}",
        ]
        for corner in corners:
            for check in CHECKS:
                row.append(f"{result[f'{corner} {check} worst']:.1f}")
                row.append(f"{result[f'{corner} {check} total']:.1f}")
        row += [
            str(result["unrouted"]),
            str(result["drc"]),
            "yes" if result["equivalent"] else "no",
        ]
        rows.append(row)
    widths = [max(len(row[i]) for row in [columns] + rows) for i in range(len(columns))]
    print("pnr report: slack in ps")
    for row in [columns] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))

    # Report the verdict
    if failed:
        print(f"pnr report: {len(failed)} of {len(units)} layouts FAILED: {' '.join(failed)}")
        return 1
    print(f"pnr report: all {len(units)} layouts passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
