#!/usr/bin/env python3
"""Figures of a tile's last flow step, or a table of every tile with --tiles; exits 1 on a
missing or unparsed report and 2 on a miss."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
ROUTED = ("5_route", "6_final")


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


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
    release = {}
    for line in head.splitlines():
        words = line.split()
        if not words:
            continue
        try:
            if words[0] == "slack":
                corner, check, worst, total = words[1:5]
                slack[(corner, check)] = (float(worst), float(total))
            elif words[0] == "async":
                corner, check, worst = words[1:4]
                release[(corner, check)] = float(worst)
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
        for check in ("recovery", "removal"):
            if (corner, check) not in release:
                fail(f"no {check} slack at corner {corner}")
    return fields, slack, release, paths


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


def run_cost(logs):
    """Wall time of the flow steps in seconds and the largest step's peak memory in GB."""
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for log in sorted(logs.glob("*.log")):
        found = re.search(r"Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                          log.read_text(errors="replace"))
        if not found:
            continue
        steps += 1
        value = 0.0
        for part in found.group(1).split(":"):
            value = value * 60 + float(part)
        seconds += value
        peak_kb = max(peak_kb, int(found.group(2)))
    if not steps:
        fail(f"no step times in {logs}")
    return seconds, peak_kb / 1048576


def tile_figures(folder):
    logs = folder / "logs"
    fields, slack, release, paths = read_summary(read(folder / "pnr_sta.rpt"))
    step = fields["step"]
    source, length = wire_length(step, logs)
    drc = drc_count(step, folder, logs)
    start, end = worst_path(paths)
    seconds, peak_gb = run_cost(logs)
    misses = []
    if step not in ROUTED:
        misses.append("not routed")
    if drc:
        misses.append(f"{drc} DRC violations")
    for (corner, check), (worst, _) in sorted(slack.items()):
        if worst < 0:
            misses.append(f"negative {'setup' if check == 'max' else 'hold'} slack at {corner}")
    for (corner, check), worst in sorted(release.items()):
        if worst < 0:
            misses.append(f"negative {check} slack at {corner}")
    return {
        "fields": fields, "slack": slack, "release": release, "step": step, "source": source,
        "length": length,
        "drc": drc, "path": (start, end), "seconds": seconds, "peak_gb": peak_gb,
        "misses": misses,
    }


def print_tile(figures):
    fields = figures["fields"]
    rows = [
        ("last step reached", figures["step"]),
        ("parasitics", fields["parasitics"]),
        ("standard cells", fields["cells"]),
        ("macros", f"{fields['macros']}, {float(fields['macro_area_um2']):.0f} um2"),
        ("cell and macro area", f"{fields['design_area']:.0f} um2"),
        ("core area", f"{float(fields['core_area_um2']):.0f} um2"),
        ("utilization", f"{fields['utilization']:.0f}%"),
        (f"wire length ({figures['source']})",
         "-" if figures["length"] is None else f"{figures['length']:.0f} um"),
        ("router DRC violations", "not routed" if figures["drc"] is None else str(figures["drc"])),
    ]
    for corner in CORNERS:
        for check, name in (("max", "setup"), ("min", "hold")):
            worst, total = figures["slack"][(corner, check)]
            rows.append((f"{corner} worst {name} slack, TNS", f"{worst:.1f} ps, {total:.1f} ps"))
        rows.append((f"{corner} worst recovery, removal slack",
                     f"{figures['release'][(corner, 'recovery')]:.1f} ps, "
                     f"{figures['release'][(corner, 'removal')]:.1f} ps"))
    rows.append(("worst setup path (WC)", " -> ".join(figures["path"])))
    rows.append(("flow steps, wall time and peak memory",
                 f"{figures['seconds'] / 60:.0f} min, {figures['peak_gb']:.1f} GB"))
    for name, value in rows:
        print(f"{name:<40}{value}")
    misses = figures["misses"]
    print("sign-off: " + ("met" if not misses else "missed (" + ", ".join(misses) + ")"))


def print_table(tiles, folder):
    header = ["tile", "step", "cells", "macros", "area", "util"]
    for corner in CORNERS:
        header += [f"{corner} setup", "TNS", f"{corner} hold", "TNS", "recovery", "removal"]
    header += ["DRC", "minutes", "GB", "sign-off"]
    print(" ".join(f"{name:>10}" for name in header))
    broken = 0
    missed = 0
    for tile in tiles:
        try:
            figures = tile_figures(folder / tile)
        except ReportError as error:
            broken += 1
            print(f"{tile:>10} report: {error}")
            continue
        fields = figures["fields"]
        row = [tile, figures["step"], fields["cells"], fields["macros"],
               f"{fields['design_area']:.0f}", f"{fields['utilization']:.0f}%"]
        for corner in CORNERS:
            for check in ("max", "min"):
                row += [f"{value:.1f}" for value in figures["slack"][(corner, check)]]
            row += [f"{figures['release'][(corner, check)]:.1f}" for check in ("recovery", "removal")]
        row += ["-" if figures["drc"] is None else str(figures["drc"]),
                f"{figures['seconds'] / 60:.0f}", f"{figures['peak_gb']:.1f}",
                "met" if not figures["misses"] else "missed"]
        print(" ".join(f"{value:>10}" for value in row))
        print(f"{'':>10} worst setup path (WC) {' -> '.join(figures['path'])}")
        if figures["misses"]:
            missed += 1
            print(f"{'':>10} {', '.join(figures['misses'])}")
    print(f"{len(tiles)} tiles: {len(tiles) - broken - missed} met, {missed} missed, "
          f"{broken} without a report")
    if broken:
        sys.exit(1)
    sys.exit(2 if missed else 0)


def main():
    try:
        if len(sys.argv) == 4 and sys.argv[1] == "--tiles":
            listed = read(Path(sys.argv[2])).splitlines()
            tiles = [line.split()[0] for line in listed
                     if line.strip() and not line.lstrip().startswith("#")]
            print_table(tiles, Path(sys.argv[3]))
        if len(sys.argv) != 2:
            fail("usage: pnr_report.py REPORT_DIR, or pnr_report.py --tiles LIST REPORT_ROOT")
        figures = tile_figures(Path(sys.argv[1]))
    except ReportError as error:
        print(f"pnr report: {error}")
        sys.exit(1)
    print_tile(figures)
    sys.exit(2 if figures["misses"] else 0)


if __name__ == "__main__":
    main()
