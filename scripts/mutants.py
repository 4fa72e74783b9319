#!/usr/bin/env python3
"""Draw one-line RTL mutants with shuf, and apply one to a copy of the tree."""
import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.environ.get("DSY_ROOT", os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest"

# Units, their RTL files and the bench whose tests must catch a mutant in them
UNITS = {
    "wfq": (["rtl/front/dsy_wfq.v"], "wfq"),
    "ingress": (["rtl/front/dsy_ingress.v"], "ingress"),
    "hnq": (["rtl/front/dsy_hnq*.v"], "hnq"),
    "regs": (["rtl/regs/dsy_regs*.v"], "regs"),
    "tag_pipe": (["rtl/pipe/*.v"], "tag_pipe"),
    "data_array": (["rtl/data/*.v"], "data_array"),
    "mshr": (["rtl/miss/dsy_mshr*.v"], "mshr"),
    "wbb": (["rtl/miss/dsy_wbb*.v"], "wbb"),
    "mem_sched": (["rtl/miss/dsy_mem_sched*.v"], "wbb"),
    "client_port": (["rtl/port/dsy_client*.v"], "ports"),
    "axi_port": (["rtl/port/dsy_axi*.v"], "ports"),
}

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!\s*(?=[a-z_(])", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|wait|credit|count|ptr|done|grant|gnt|req|busy|full|empty)\b")


def glob_files(patterns):
    import glob
    files = []
    for pattern in patterns:
        files.extend(sorted(glob.glob(os.path.join(ROOT, pattern))))
    return [os.path.relpath(f, ROOT) for f in files]


def candidate(text):
    body = text.split("//")[0].strip()
    if not body or body.startswith(("input", "output", "parameter", "localparam", "`", "module", "endmodule", "wire", "reg", "integer", "genvar", "/*", "*", "for ")):
        return False
    # Reset branches, generate loops and the testbench observation signals are left alone
    if "rst_n" in body or re.search(r"\bcs_", body):
        return False
    return mutate(body) is not None


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + (("//" + comment) if comment else "")
    return None


def draw(count, seed, control, taken):
    rows = []
    pool_control = []
    pool_data = []
    for unit, (patterns, test) in UNITS.items():
        for path in glob_files(patterns):
            with open(os.path.join(ROOT, path)) as handle:
                for number, line in enumerate(handle, 1):
                    if candidate(line) and (path, line.strip()) not in taken:
                        entry = f"{unit}\t{path}\t{number}"
                        (pool_control if CONTROL.search(line) else pool_data).append(entry)
    source = f"<(yes {seed})"
    chosen = []
    if control is None:
        control = count // 2
    for pool, share in ((pool_control, control), (pool_data, count - control)):
        listing = "\n".join(pool) + "\n"
        result = subprocess.run(["bash", "-c", f"shuf -n {share} --random-source={source}"],
                                input=listing, capture_output=True, text=True, check=True)
        kind = "control" if pool is pool_control else "data"
        chosen += [(line.split("\t"), kind) for line in result.stdout.splitlines()]
    for (unit, path, number), kind in chosen:
        with open(os.path.join(ROOT, path)) as handle:
            old = handle.readlines()[int(number) - 1].rstrip("\n")
        new = mutate(old)
        rows.append([unit, path, number, kind, old.strip(), new.strip(), UNITS[unit][1]])
    return rows


def cmd_draw(args):
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if not line.startswith("id\t")]
    # Lines already in the table are not drawn again
    taken = {(row[2], row[5]) for row in existing if len(row) > 5}
    rows = draw(args.count, args.seed, args.control, taken)
    next_id = max([int(row[0][1:]) for row in existing if row[0].startswith("M")] + [0]) + 1
    with open(TABLE, "a" if existing else "w") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL to check that the tests catch them\n")
            handle.write(HEADER + "\n")
        for row in rows:
            handle.write("\t".join([f"M{next_id:02d}"] + row) + "\n")
            next_id += 1
    print(f"drew {len(rows)} mutants into {os.path.relpath(TABLE, ROOT)}")


def cmd_apply(args):
    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.startswith("M")]
    row = next(r for r in rows if r[0] == args.id)
    _, unit, path, number, _, old, new, _ = row
    if os.path.exists(args.dest):
        shutil.rmtree(args.dest)
    shutil.copytree(ROOT, args.dest, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(args.dest, path)
    with open(target) as handle:
        lines = handle.readlines()
    index = int(number) - 1
    if index >= len(lines) or lines[index].strip() != old:
        # The line may have moved since the draw: take it only where its text is unique
        matches = [i for i, text in enumerate(lines) if text.strip() == old]
        if len(matches) != 1:
            print(f"{args.id}: line {path}:{number} is gone")
            return 3
        index = matches[0]
        print(f"{args.id}: line {path}:{number} moved to {index + 1}")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--seed", default="dursey")
    p_draw.add_argument("--control", type=int, help="rows from control lines, half of the count by default")
    p_apply = sub.add_parser("apply")
    p_apply.add_argument("id")
    p_apply.add_argument("dest")
    args = parser.parse_args()
    if args.command == "draw":
        cmd_draw(args)
        return 0
    return cmd_apply(args)


if __name__ == "__main__":
    sys.exit(main())
