#!/usr/bin/env python3
"""Line, branch, cover-point and covergroup summary of a merged Verilator coverage file."""
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_GOAL = 90.0
BRANCH_GOAL = 90.0

COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)")
WAIVED_BIN = re.compile(r"`(cg_[\w.*?\[\]]+)`")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
EXCLUSION = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+'([^']*)'\s+(\S.*)$")


def read_points(path):
    # Each record is C '<key>\x02<value>\x01...' <count>
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                sys.exit(f"coverage: unparsed line {number} of {path}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def span_lines(span, first):
    if not span:
        return {first}
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_exclusions(path, root):
    exclusions = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = EXCLUSION.match(text)
        if not match:
            sys.exit(f"coverage: exclusion line {number} is not 'file:first[-last] 'text' reason'")
        name, first, last, fragment, reason = match.groups()
        first = int(first)
        last = int(last or first)
        source = root / name
        if not source.is_file():
            sys.exit(f"coverage: exclusion line {number} names a missing file {name}")
        lines = source.read_text().splitlines()
        if first > len(lines) or fragment not in lines[first - 1]:
            sys.exit(f"coverage: exclusion line {number} is stale, {name}:{first} does not hold '{fragment}'")
        exclusions.append({"file": name, "first": first, "last": last, "reason": reason,
                           "number": number, "used": 0})
    return exclusions


def cover_labels(root):
    labels = {}
    for source in sorted((root / "dv").rglob("*.sv*")):
        for number, text in enumerate(source.read_text().splitlines(), 1):
            match = COVER_LABEL.match(text)
            if match:
                labels[match.group(1)] = f"{source.relative_to(root)}:{number}"
    return labels


def covergroup_names(root):
    names = {}
    for source in sorted((root / "dv").rglob("*.sv*")):
        for number, text in enumerate(source.read_text().splitlines(), 1):
            match = COVERGROUP.match(text)
            if match:
                names[match.group(1)] = f"{source.relative_to(root)}:{number}"
    return names


def waived_bins(path):
    # Bin names or patterns in backquotes, from the Coverage section only
    waivers = []
    section = ""
    for text in path.read_text().splitlines():
        if text.startswith("## "):
            section = text[3:].strip()
            continue
        if section == "Coverage":
            for pattern in WAIVED_BIN.findall(text):
                waivers.append({"pattern": pattern, "used": 0})
    return waivers


def report_covergroups(bins, root, plan, waivers, failures):
    names = covergroup_names(root)
    groups = defaultdict(list)
    for name, count in sorted(bins.items()):
        groups[name.split(".", 1)[0]].append((name, count))
    print()
    print(f"{'covergroup':24} {'bins hit':>12}  missed, with a reason in the known issues or not")
    for group in sorted(set(names) | set(groups)):
        entries = groups.get(group, [])
        hit = sum(1 for _, count in entries if count)
        print(f"{group:24} {hit:5}/{len(entries):<6}")
        if group not in names:
            failures.append(f"covergroup {group} has data but no source")
        elif not entries:
            failures.append(f"covergroup {group} is in no coverage data")
        if f"``{group}``" not in plan:
            failures.append(f"covergroup {group} is not in the test plan")
        for name, count in entries:
            if count:
                continue
            reasons = [rule for rule in waivers if fnmatch.fnmatchcase(name, rule["pattern"])]
            for rule in reasons:
                rule["used"] += 1
            print(f"    {'listed' if reasons else 'MISSED'} {name}")
            if not reasons:
                failures.append(f"bin {name} never hit and not listed in the known issues")
    if not names:
        failures.append("no covergroup found")
    for rule in waivers:
        if not rule["used"]:
            print(f"    note: known-issue bin pattern {rule['pattern']} matches no missed bin")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--root", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--known", required=True, help="known issues, whose Coverage section lists missed bins")
    parser.add_argument("--missed", help="file for the points never hit")
    args = parser.parse_args()

    root = Path(args.root).resolve()
    exclusions = read_exclusions(Path(args.exclusions), root)
    points = read_points(args.merged)

    # Union over instances and builds, keyed by source position
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    group_bins = defaultdict(int)
    for fields, count in points:
        name = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "covergroup":
            if fields.get("bin_type") not in ("ignore", "illegal"):
                group_bins[fields.get("h", "")] += count
            continue
        if kind == "user":
            cover_hits[fields.get("o", "")] += count
            continue
        try:
            relative = str(Path(name).resolve().relative_to(root))
        except ValueError:
            continue
        if not relative.startswith("rtl/"):
            continue
        first = int(fields.get("l", "0"))
        if kind == "line":
            for line in span_lines(fields.get("S", ""), first):
                line_hits[(relative, line)] += count
        elif kind == "branch":
            key = (relative, first, fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] += count

    def excluded(relative, line):
        for rule in exclusions:
            if rule["file"] == relative and rule["first"] <= line <= rule["last"]:
                rule["used"] += 1
                return True
        return False

    per_file = defaultdict(lambda: [0, 0, 0, 0, 0])
    missed = []
    for (relative, line), count in sorted(line_hits.items()):
        if excluded(relative, line):
            per_file[relative][4] += 1
            continue
        per_file[relative][1] += 1
        if count:
            per_file[relative][0] += 1
        else:
            missed.append(f"line   {relative}:{line}")
    for (relative, line, column, comment), count in sorted(branch_hits.items()):
        if excluded(relative, line):
            per_file[relative][4] += 1
            continue
        per_file[relative][3] += 1
        if count:
            per_file[relative][2] += 1
        else:
            missed.append(f"branch {relative}:{line} col {column} {comment}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    failures = []
    print(f"{'RTL file':44} {'lines':>15} {'branches':>15} {'excluded':>8}")
    totals = [0, 0, 0, 0, 0]
    for relative in sorted(per_file):
        row = per_file[relative]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{relative:44} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}% "
              f"{row[2]:5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}% {row[4]:8}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':44} {totals[0]:5}/{totals[1]:<5} {line_total:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_total:5.1f}% {totals[4]:8}")
    if not totals[1] or not totals[3]:
        failures.append("no RTL line or branch point in the data")
    if line_total < LINE_GOAL:
        failures.append(f"line coverage {line_total:.1f}% is under {LINE_GOAL:.0f}%")
    if branch_total < BRANCH_GOAL:
        failures.append(f"branch coverage {branch_total:.1f}% is under {BRANCH_GOAL:.0f}%")
    for rule in exclusions:
        if not rule["used"]:
            failures.append(f"exclusion line {rule['number']} matches no coverage point")

    # Cover points: every labelled cover property, hit and named in the test plan
    plan = Path(args.plan).read_text() if Path(args.plan).is_file() else ""
    labels = cover_labels(root)
    print()
    print(f"{'cover point':40} {'hits':>10}  source")
    for label, where in sorted(labels.items()):
        hits = cover_hits.get(label)
        shown = "absent" if hits is None else str(hits)
        print(f"{label:40} {shown:>10}  {where}")
        if hits is None:
            failures.append(f"cover point {label} is in no coverage data")
        elif hits == 0:
            failures.append(f"cover point {label} never hit")
        if f"``{label}``" not in plan:
            failures.append(f"cover point {label} is not in the test plan")
    if not labels:
        failures.append("no cover point found")

    # Covergroup bins: every one hit, or listed with its reason
    known = Path(args.known)
    if not known.is_file():
        failures.append(f"known-issues file {args.known} is missing")
    waivers = waived_bins(known) if known.is_file() else []
    report_covergroups(group_bins, root, plan, waivers, failures)
    missed += [f"bin    {name}" for name, count in sorted(group_bins.items()) if not count]

    if args.missed:
        Path(args.missed).write_text("\n".join(missed) + "\n")
    print()
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if failures:
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
