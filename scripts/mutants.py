#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults and run them against their tests."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import tempfile
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order from a drawn starting point
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
    (" >> ", " << "),
    (" & ", " | "),
    (" | ", " & "),
]

RESET_BRANCH = re.compile(r"if\s*\(\s*!\s*rst_n\w*\s*\)")
CONTROL_WORDS = re.compile(r"\b(if|else|case|state\w*|\w*_valid\w*|\w*_ready\w*|\w*_q\b)")
SKIP_LINE = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|"
                       r"logic|end\b|begin\b|\)|\(|assert|\w+:\s*assert|`SCP)")


def unit_files(unit):
    """Return the RTL files of a unit, relative to the root."""
    files = []
    for folder, _, names in os.walk(os.path.join(ROOT, "rtl")):
        for name in sorted(names):
            if name.startswith(unit) and name.endswith(".sv"):
                files.append(os.path.relpath(os.path.join(folder, name), ROOT))
    return sorted(files)


def candidates(unit):
    """List (file, line number, text, kind) of lines a fault may go on."""
    found = []
    for path in unit_files(unit):
        in_assert = False
        in_reset = False
        with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
            for number, text in enumerate(handle, start=1):
                stripped = text.strip()
                # Skip reset branches, whose constant values make weak faults
                if RESET_BRANCH.search(text):
                    in_reset = True
                    continue
                if in_reset:
                    in_reset = not stripped.startswith("end")
                    continue
                if "SCP_ASSERT" in stripped or "assert property" in stripped:
                    in_assert = not stripped.endswith(")") and not stripped.endswith(";")
                    continue
                if in_assert:
                    in_assert = not (stripped.endswith(")") or stripped.endswith(";"))
                    continue
                if not stripped or SKIP_LINE.match(text):
                    continue
                if not any(old in text for old, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                found.append((path, number, text.rstrip("\n"), kind))
    return found


def shuf(items, count, seed):
    """Draw lines with shuf, seeded so a draw can be repeated."""
    if not items or count <= 0:
        return []
    with tempfile.NamedTemporaryFile("w", delete=False) as listing, \
            tempfile.NamedTemporaryFile("w", delete=False) as source:
        listing.write("\n".join(str(index) for index in range(len(items))) + "\n")
        source.write((str(seed) * 4096))
    try:
        out = subprocess.run(["shuf", "-n", str(count), "--random-source", source.name, listing.name],
                             check=True, capture_output=True, text=True).stdout.split()
    finally:
        os.unlink(listing.name)
        os.unlink(source.name)
    return [items[int(index)] for index in out]


def mutate(text, start):
    """Apply the first operator that fits, starting at a given index."""
    for offset in range(len(OPERATORS)):
        old, new = OPERATORS[(start + offset) % len(OPERATORS)]
        if old in text:
            return old, new
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="", encoding="utf-8") as handle:
        return list(csv.DictReader(handle))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="", encoding="utf-8") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    if any(row["unit"] == args.unit for row in rows):
        print(f"mutants: {args.unit} already has rows; later draws only add rows with --more")
        if not args.more:
            return 1
    pool = candidates(args.unit)
    control = [item for item in pool if item[3] == "control"]
    data = [item for item in pool if item[3] == "data"]
    half = args.count // 2
    seed = args.seed + zlib.crc32(args.unit.encode())
    picked = shuf(control, args.count - half, seed) + shuf(data, half, seed + 1)
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for index, (path, number, text, kind) in enumerate(picked):
        change = mutate(text, (seed + index) % len(OPERATORS))
        old, new = change
        column = text.index(old)
        rows.append({"id": str(next_id), "unit": args.unit, "file": path, "line": str(number),
                     "kind": kind, "old": text.strip(),
                     "new": (text[:column] + new + text[column + len(old):]).strip(),
                     "test": args.test})
        print(f"mutants: row {next_id} {path}:{number} {kind}: {old!r} -> {new!r}")
        next_id += 1
    write_table(rows)
    return 0


def apply_row(row, work):
    """Copy rtl/ into work and apply the row's fault; False when its line is gone."""
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    current = lines[number - 1]
    indent = current[:len(current) - len(current.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return True


def apply(args):
    rows = [row for row in read_table() if row["id"] == str(args.row)]
    if not rows:
        print(f"mutants: no row {args.row}")
        return 2
    if os.path.exists(os.path.join(args.out, "rtl")):
        shutil.rmtree(os.path.join(args.out, "rtl"))
    os.makedirs(args.out, exist_ok=True)
    if not apply_row(rows[0], args.out):
        print(f"mutants: row {args.row} {rows[0]['file']}:{rows[0]['line']}: line gone")
        return 2
    print(f"mutants: row {args.row} applied to {os.path.join(args.out, rows[0]['file'])}")
    return 0


def run_row(row, command, timeout):
    """Apply one fault to a copy of rtl/ and run its test."""
    work = tempfile.mkdtemp(prefix="scp_mutant_")
    try:
        if not apply_row(row, work):
            return "line gone"
        line = command.format(test=row["test"], rtl=os.path.join(work, "rtl"),
                              build=os.path.join(work, "build"))
        try:
            status = subprocess.run(line, shell=True, cwd=ROOT, timeout=timeout,
                                    stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL).returncode
        except subprocess.TimeoutExpired:
            return "time-out"
        return {0: "survived", 1: "killed"}.get(status, "build error")
    finally:
        shutil.rmtree(work, ignore_errors=True)


def run(args):
    rows = read_table()
    if args.units_file:
        with open(os.path.join(ROOT, args.units_file), encoding="utf-8") as handle:
            units = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    else:
        units = set(args.units.split(",")) if args.units else None
    selected = [row for row in rows if units is None or row["unit"] in units]
    print(f"mutants: running {len(selected)} rows with {args.jobs} at a time")
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, args.command, args.timeout): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdicts[row["id"]] = future.result()
            print(f"mutants: row {row['id']} {row['file']}:{row['line']} "
                  f"against {row['test']}: {verdicts[row['id']]}", flush=True)
    killed = [key for key, value in verdicts.items() if value == "killed"]
    survived = sorted((key for key, value in verdicts.items() if value == "survived"), key=int)
    other = sorted((key for key, value in verdicts.items() if value not in ("killed", "survived")),
                   key=int)
    print(f"mutants: {len(killed)} killed, survived {survived}, not run to a verdict {other}")
    return 0 if not other else 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="verb", required=True)
    one = sub.add_parser("draw")
    one.add_argument("--unit", required=True)
    one.add_argument("--count", type=int, required=True)
    one.add_argument("--seed", type=int, required=True)
    one.add_argument("--test", required=True)
    one.add_argument("--more", action="store_true")
    two = sub.add_parser("run")
    two.add_argument("--units", default="")
    two.add_argument("--units-file", default="")
    two.add_argument("--jobs", type=int, default=4)
    two.add_argument("--timeout", type=int, default=900)
    two.add_argument("--command", default="make -s mutant-test TEST={test} RTL_DIR={rtl} BUILD_DIR={build} JOBS=2")
    three = sub.add_parser("apply")
    three.add_argument("--row", type=int, required=True)
    three.add_argument("--out", required=True)
    args = parser.parse_args()
    return {"draw": draw, "run": run, "apply": apply}[args.verb](args)


if __name__ == "__main__":
    sys.exit(main())
