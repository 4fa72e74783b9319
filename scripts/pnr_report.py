#!/usr/bin/env python3
"""Figures of the last flow step reached; exits 1 on a missing or unparsed report, 2 on a miss."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ROUTED = ("5_route", "6_final")


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"{path.name} missing in {path.parent}")
    return path.read_text(errors="replace")


def last_number(pattern, text, what):
    found = re.findall(pattern, text, re.M)
    if not found:
        fail(f"{what} not found")
    return float(found[-1])


def read_summary(text):
    head, marker, paths = text.partition("end summary")
    if not marker:
        fail("timing summary not closed")
    fields = {}
    slack = {}
    for line in head.splitlines():
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "slack":
                corner, check, worst, total = words[1:5]
                slack[(corner, check)] = (float(worst), float(total))
            elif words[0] == "design_area":
                fields["design_area"] = float(words[1])
                fields["utilization"] = float(words[2])
            else:
                fields[words[0]] = words[1]
        except (ValueError, IndexError):
            fail(f"unparsed summary line '{line}'")
    for key in ("step", "parasitics", "cells", "macros", "macro_area_um2", "core_area_um2",
                "design_area"):
        if key not in fields:
            fail(f"summary has no {key}")
    for corner in CORNERS:
        for check in ("max", "min"):
            if (corner, check) not in slack:
                fail(f"no {check} slack at corner {corner}")
    return fields, slack, paths


def worst_path(paths):
    start = re.search(r"^Startpoint: (\S+)", paths, re.M)
    end = re.search(r"^Endpoint: (\S+)", paths, re.M)
    if not start or not end:
        fail("no setup path in the timing report")
    return start.group(1), end.group(1)


def wire_length(step, logs):
    if step in ROUTED:
        text = read(logs / "5_2_route.log")
        return "detailed route", last_number(r"Total wire length = ([\d.]+) um", text,
                                             "routed wire length")
    if step == "5_1_grt":
        text = read(logs / "5_1_grt.log")
        return "global route", last_number(r"Total wirelength: ([\d.]+) um", text,
                                           "global route wire length")
    if step in ("3_place", "4_cts"):
        text = read(logs / "3_5_place_dp.log")
        return "placement HPWL", last_number(r"legalized HPWL\s+([\d.]+) u", text,
                                             "legalized HPWL")
    return "none before placement", None


def drc_count(step, folder, logs):
    if step not in ROUTED:
        return None
    listed = len(re.findall(r"violation type", read(folder / "5_route_drc.rpt")))
    logged = int(last_number(r"Number of violations = (\d+)", read(logs / "5_2_route.log"),
                             "router violation count"))
    if listed != logged:
        fail(f"DRC report lists {listed} violations, router log says {logged}")
    return logged


def main():
    if len(sys.argv) != 2:
        fail("usage: pnr_report.py REPORT_DIR")
    folder = Path(sys.argv[1])
    logs = folder / "logs"
    fields, slack, paths = read_summary(read(folder / "pnr_sta.rpt"))
    step = fields["step"]
    source, length = wire_length(step, logs)
    drc = drc_count(step, folder, logs)
    start, end = worst_path(paths)

    rows = [
        ("last step reached", step),
        ("parasitics", fields["parasitics"]),
        ("standard cells", fields["cells"]),
        ("macros", f"{fields['macros']}, {float(fields['macro_area_um2']):.0f} um2"),
        ("cell and macro area", f"{fields['design_area']:.0f} um2"),
        ("core area", f"{float(fields['core_area_um2']):.0f} um2"),
        ("utilization", f"{fields['utilization']:.0f}%"),
        (f"wire length ({source})", "-" if length is None else f"{length:.0f} um"),
        ("router DRC violations", "not routed" if drc is None else str(drc)),
    ]
    for corner in CORNERS:
        for check, name in (("max", "setup"), ("min", "hold")):
            worst, total = slack[(corner, check)]
            rows.append((f"{corner} worst {name} slack, TNS", f"{worst:.1f} ps, {total:.1f} ps"))
    rows.append(("worst setup path (WC)", f"{start} -> {end}"))
    for name, value in rows:
        print(f"{name:<40}{value}")

    misses = []
    if step not in ROUTED:
        misses.append("not routed")
    if drc:
        misses.append(f"{drc} DRC violations")
    for (corner, check), (worst, _) in sorted(slack.items()):
        if worst < 0:
            misses.append(f"negative {'setup' if check == 'max' else 'hold'} slack at {corner}")
    print("sign-off: " + ("met" if not misses else "missed (" + ", ".join(misses) + ")"))
    sys.exit(2 if misses else 0)


if __name__ == "__main__":
    main()
