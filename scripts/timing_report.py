#!/usr/bin/env python3
"""Summarize the OpenSTA reports of a synthesis run; exits 1 on a missing or unparsed section."""
import json
import sys
from collections import OrderedDict
from pathlib import Path


def fail(message):
    print(f"timing report: {message}")
    sys.exit(1)


def read_section(lines, first, last):
    if first not in lines or last not in lines:
        fail(f"section '{first}' not found")
    start = lines.index(first) + 1
    rows = []
    for line in lines[start:lines.index(last)]:
        fields = line.split()
        if not fields:
            continue
        rows.append(fields)
    return rows


def unit_of(name):
    parts = name.split("/")
    return parts[0] if len(parts) > 1 else "(port)"


def main():
    if len(sys.argv) != 2:
        fail("usage: timing_report.py REPORT_DIR")
    folder = Path(sys.argv[1])
    for needed in ("units.rpt", "slack.rpt", "paths.json"):
        if not (folder / needed).is_file():
            fail(f"{needed} missing in {folder}")

    # Cells and area by unit, macros
    lines = [line.strip() for line in (folder / "units.rpt").read_text().splitlines()]
    units = read_section(lines, "unit cells area_um2", "end units")
    macros = read_section(lines, "macro count", "end macros")
    if not units:
        fail("no cells in the netlist")
    try:
        units = [(name, int(cells), float(area)) for name, cells, area in units]
        macros = [(name, int(count)) for name, count in macros]
    except ValueError as error:
        fail(f"unparsed unit or macro line ({error})")
    total_cells = sum(cells for _, cells, _ in units)
    total_area = sum(area for _, _, area in units)
    print(f"{'unit':<28}{'cells':>10}{'area um2':>14}")
    for name, cells, area in sorted(units, key=lambda row: -row[2]):
        print(f"{name:<28}{cells:>10}{area:>14.1f}")
    print(f"{'total':<28}{total_cells:>10}{total_area:>14.1f}")
    print()
    if not macros:
        fail("no memory macro in the netlist")
    print("macros: " + ", ".join(f"{name} x{count}" for name, count in macros))
    print()

    # Slack summary
    lines = [line.strip() for line in (folder / "slack.rpt").read_text().splitlines()]
    summary = dict(read_section(["begin"] + lines, "begin", "end slack"))
    try:
        wns = float(summary["worst_setup_slack_ps"])
        recovery = float(summary["worst_recovery_slack_ps"])
        removal = float(summary["worst_removal_slack_ps"])
        tns = float(summary["tns_ps"])
        failing = int(summary["failing_endpoints"])
    except (KeyError, ValueError) as error:
        fail(f"unparsed slack summary ({error})")
    print(f"worst setup slack {wns:.1f} ps, total negative slack {tns:.1f} ps, "
          f"{failing} failing endpoints (setup and recovery)")
    print(f"worst recovery slack {recovery:.1f} ps, worst removal slack {removal:.1f} ps")
    print()

    # Worst paths, grouped by start and end unit
    try:
        checks = json.loads((folder / "paths.json").read_text())["checks"]
        paths = []
        for check in checks:
            slack = float(check["slack"]) * 1e12
            steps = check["source_path"]
            depth = sum(1 for step in steps if step["instance"] and "capacitance" in step)
            paths.append((check["startpoint"], check["endpoint"], slack, depth))
    except (KeyError, ValueError, TypeError) as error:
        fail(f"unparsed path report ({error})")
    if not paths:
        fail("no path in the path report")
    paths.sort(key=lambda path: path[2])
    groups = OrderedDict()
    for path in paths:
        groups.setdefault((unit_of(path[0]), unit_of(path[1])), []).append(path)
    print(f"{len(paths)} worst paths by start and end unit")
    for (start_unit, end_unit), members in groups.items():
        print(f"{start_unit} -> {end_unit}: {len(members)} paths, "
              f"worst {members[0][2]:.1f} ps")
        for start, end, slack, depth in members:
            print(f"    {slack:9.1f} ps  {depth:3d} cells  {start} -> {end}")

    # The fair schedulers' loop
    print()
    for name in ("u_ingress.u_wfq", "u_hnq.u_wfq", "u_mem_sched.u_wfq"):
        report = folder / f"sched_{name}.json"
        if not report.is_file():
            fail(f"{report.name} missing in {folder}")
        try:
            check = json.loads(report.read_text())["checks"][0]
            slack = float(check["slack"]) * 1e12
            start, end = check["startpoint"], check["endpoint"]
        except (KeyError, ValueError, TypeError, IndexError) as error:
            fail(f"unparsed scheduler report {report.name} ({error})")
        print(f"scheduler {name}: worst {slack:.1f} ps, {start} -> {end}")

    if min(wns, recovery, removal) < 0:
        print("\ntiming: NOT MET at the slow corner")
        sys.exit(1)
    print("\ntiming: met at the slow corner")


if __name__ == "__main__":
    main()
