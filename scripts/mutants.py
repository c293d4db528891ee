#!/usr/bin/env python3
"""Mutant table: draw one-line RTL faults and run them against their tests."""

import argparse
import concurrent.futures
import csv
import difflib
import fcntl
import filecmp
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
import zlib

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.csv")
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")
WAIVED = os.path.join(ROOT, "dv", "mutants", "waived.txt")
OPEN = os.path.join(ROOT, "dv", "mutants", "open.txt")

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

# Split of a mutant build whose fault changed a header, as the top-level testbenches are built
GROUPED_SPLIT = "--output-split 10000 --output-split-cfuncs 1000 --output-groups 8"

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
                # Skip assertions and cover points, which hold no design logic
                if ("SCP_ASSERT" in stripped or "SCP_COVER" in stripped
                        or "assert property" in stripped or "cover property" in stripped):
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


def added_lines(path, since):
    """Line numbers of a file that are new since a commit."""
    out = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", path],
                         check=True, capture_output=True, text=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.M):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + length))
    return lines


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
    units = args.unit.split(",")
    if any(row["unit"] in units for row in rows):
        print(f"mutants: {args.unit} already has rows; later draws only add rows with --more")
        if not args.more:
            return 1
    pool = [item + (unit,) for unit in units for item in candidates(unit)]
    # Keep only the lines that a feature added, when asked
    if args.since:
        fresh = {path: added_lines(path, args.since) for path in {item[0] for item in pool}}
        pool = [item for item in pool if item[1] in fresh[item[0]]]
    print(f"mutants: {len(pool)} candidate lines in {args.unit}")
    control = [item for item in pool if item[3] == "control"]
    data = [item for item in pool if item[3] == "data"]
    half = args.count // 2
    seed = args.seed + zlib.crc32(args.unit.encode())
    picked = shuf(control, args.count - half, seed) + shuf(data, half, seed + 1)
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for index, (path, number, text, kind, unit) in enumerate(picked):
        change = mutate(text, (seed + index) % len(OPERATORS))
        old, new = change
        column = text.index(old)
        rows.append({"id": str(next_id), "unit": unit, "file": path, "line": str(number),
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


def line_holds(row):
    """True when the row's line in rtl/ still holds the table's old text."""
    try:
        with open(os.path.join(ROOT, row["file"]), encoding="utf-8") as handle:
            lines = handle.readlines()
    except OSError:
        return False
    number = int(row["line"])
    return number <= len(lines) and lines[number - 1].strip() == row["old"]


def mapped_line(path, number):
    """Where line number of a file, as it stood when the table was last committed, is now.
    None when git cannot tell or the line itself changed."""
    try:
        commit = subprocess.run(["git", "log", "-1", "--format=%H", "--", os.path.relpath(TABLE, ROOT)],
                                cwd=ROOT, check=True, capture_output=True, text=True).stdout.strip()
        before = subprocess.run(["git", "show", f"{commit}:{path}"], cwd=ROOT, check=True,
                                capture_output=True, text=True).stdout.splitlines()
    except (OSError, subprocess.CalledProcessError):
        return None
    with open(os.path.join(ROOT, path), encoding="utf-8") as handle:
        after = handle.read().splitlines()
    matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
    for old_start, new_start, size in matcher.get_matching_blocks():
        if old_start < number <= old_start + size:
            return new_start + number - old_start
    return None


def relocate(args):
    """Follow rows whose line moved within its file: the same line in git's view of the change
    since the table was last committed, else the one line that holds the old text."""
    rows = read_table()
    moved = 0
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        try:
            with open(path, encoding="utf-8") as handle:
                lines = [line.strip() for line in handle]
        except OSError:
            print(f"mutants: row {row['id']} {row['file']}: no such file")
            continue
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        found = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        mapped = mapped_line(row["file"], number)
        if mapped in found:
            found = [mapped]
        if len(found) == 1:
            print(f"mutants: row {row['id']} {row['file']}: line {number} -> {found[0]}")
            row["line"] = str(found[0])
            moved += 1
        else:
            print(f"mutants: row {row['id']} {row['file']}:{number}: {len(found)} lines hold its text")
    write_table(rows)
    print(f"mutants: {moved} rows moved")
    return 0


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


def make(args, cwd=ROOT, log=None):
    """Run make quietly; return its exit status."""
    with open(log or os.devnull, "a") as handle:
        return subprocess.run(["make", "-s"] + args, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL).returncode


def sync_generated(generated, objects):
    """Copy into the object folder only the generated sources that changed, so that make
    recompiles just those. The makefiles keep the base's copy, which differs only in paths."""
    changed = []
    for name in sorted(os.listdir(generated)):
        if not name.endswith((".cpp", ".h", "_classes.mk")):
            continue
        source = os.path.join(generated, name)
        target = os.path.join(objects, name)
        if os.path.exists(target) and filecmp.cmp(source, target, shallow=False):
            continue
        shutil.copyfile(source, target)
        changed.append(name)
    return changed


def build_base(build, jobs):
    """Build the unchanged small testbench that every mutant build starts from, one run at a time."""
    os.makedirs(build, exist_ok=True)
    with open(os.path.join(build, "base.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return build_base_locked(build, jobs)


def build_base_locked(build, jobs):
    base = os.path.join(build, "base")
    objects = os.path.join(base, "obj")
    generated = os.path.join(base, "gen")
    log = os.path.join(build, "base.log")
    os.makedirs(base, exist_ok=True)
    open(log, "w").close()
    print("mutants: building the base testbench", flush=True)
    if make([f"BUILD_DIR={build}", os.path.join(build, "model", "libscp_model.a")], log=log):
        return None
    shutil.rmtree(generated, ignore_errors=True)
    if make(["mutant-gen", f"GEN_DIR={generated}", f"BUILD_DIR={build}"], log=log):
        return None
    if not os.path.exists(objects):
        shutil.copytree(generated, objects)
    else:
        sync_generated(generated, objects)
    if make(["-C", objects, "-f", "Vtb.mk", f"-j{jobs}", "Vtb"], log=log):
        return None
    return objects


def verdict_of(status, log_path):
    """Killed, survived or no verdict, read from a test's exit status and log."""
    try:
        with open(log_path, errors="replace") as handle:
            text = handle.read()
    except OSError:
        text = ""
    if status == "time-out":
        return "time-out"
    if status == 0 and ("TEST PASSED" in text or " 0 failed" in text):
        return "survived"
    if status != 0 and any(word in text for word in ("TEST FAILED", "%Error", "%Fatal", "Assertion", " FAILED")):
        return "killed"
    return "not run"


def run_unit(row, work, seed, timeout, jobs):
    """Run a unit testbench (test column unit:NAME/SEED) on the mutated copy; its script exits 2
    when the testbench does not build."""
    unit = row["test"].split(":", 1)[1].partition("/")[0]
    environment = dict(os.environ, RTL_DIR=os.path.join(work, "rtl"), BUILD_DIR=os.path.join(work, "unit"),
                       SEED=str(seed), UNIT_BUILDS="small", UNIT_BUILD_JOBS=str(jobs))
    # A variant's script sits beside its unit's, as in scripts/unit_test.sh
    script = os.path.join("dv", "unit", unit, "run.sh")
    if not os.path.exists(os.path.join(ROOT, script)):
        folder, _, variant = unit.partition("_")
        script = os.path.join("dv", "unit", folder, f"run_{variant}.sh")
    log_path = os.path.join(work, "test.log")
    with open(log_path, "w") as log:
        try:
            status = subprocess.run(["bash", script], cwd=ROOT, env=environment,
                                    stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                    timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            status = "time-out"
    if status == 2:
        return "build error"
    return verdict_of(status, log_path)


def clean_run(base, build, test):
    """Run a test on the unchanged base; return its cycle count, or None when it does not pass."""
    name, _, seed = test.partition("/")
    seed = seed or "1"
    folder = os.path.join(build, "clean")
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, f"{name}.{seed}.log")
    with open(log_path, "w") as log:
        status = subprocess.run([os.path.join(base, "Vtb"), f"+test={name}", f"+seed={seed}",
                                 f"+verilator+seed+{seed}", "+verilator+rand+reset+0"], cwd=folder, stdout=log,
                                stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL).returncode
    with open(log_path, errors="replace") as handle:
        found = re.search(r"TEST PASSED \S+ seed \d+ in (\d+) cycles", handle.read())
    return int(found.group(1)) if status == 0 and found else None


def run_row(row, base, build, jobs, timeout, keep, cycles=None):
    """Apply one fault to a copy of rtl/, rebuild what it changed and run its test."""
    work = os.path.join(build, "rows", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    try:
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, "rtl"))
        target = os.path.join(work, row["file"])
        with open(target, encoding="utf-8") as handle:
            lines = handle.readlines()
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            return "line gone"
        current = lines[number - 1]
        indent = current[:len(current) - len(current.lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        with open(target, "w", encoding="utf-8") as handle:
            handle.writelines(lines)

        test, _, seed = row["test"].partition("/")
        seed = int(seed or 1)
        if test.startswith("unit:"):
            return run_unit(row, work, seed, timeout, jobs)

        # Generate from relative paths, as the base was, so that unchanged files compare equal
        for name in ("Makefile", "dv", "tools"):
            os.symlink(os.path.join(ROOT, name), os.path.join(work, name))
        log_path = os.path.join(work, "build.log")
        generated = os.path.join(work, "gen")
        objects = os.path.join(work, "obj")
        start = time.time()
        if make(["mutant-gen", f"GEN_DIR={generated}", f"BUILD_DIR={build}"], cwd=work, log=log_path):
            return "build error"
        generated_at = time.time()
        shutil.copytree(base, objects, symlinks=True)
        changed = sync_generated(generated, objects)
        # Compile without optimization when a header changed, because nearly every file then
        # recompiles, which takes minutes at -O1, while a mutant's test is short or stops early.
        # Such a row is generated again in groups of files, so each group parses the headers once.
        options = []
        if any(name.endswith(".h") for name in changed):
            options = ["OPT_FAST=-O0"]
            shutil.rmtree(objects)
            if make(["mutant-gen", f"GEN_DIR={objects}", f"BUILD_DIR={build}", f"MUTANT_SPLIT={GROUPED_SPLIT}"],
                    cwd=work, log=log_path):
                return "build error"
            changed = ["every file, in groups"]
        with open(log_path, "a") as handle:
            handle.write("recompiled: " + " ".join(changed) + (" at -O0" if options else "") + "\n")
        if make(["-C", objects, "-f", "Vtb.mk", f"-j{jobs}", "Vtb"] + options, log=log_path):
            return "build error"
        with open(log_path, "a") as handle:
            handle.write(f"generated in {generated_at - start:.0f} s, compiled in {time.time() - generated_at:.0f} s\n")

        log_path = os.path.join(work, "test.log")
        command = [os.path.join(objects, "Vtb"), f"+test={test}", f"+seed={seed}", f"+verilator+seed+{seed}",
                   "+verilator+rand+reset+0", "+max_errors=1"]
        if cycles:
            command.append(f"+timeout={cycles}")
        with open(log_path, "w") as log:
            try:
                status = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                        stdin=subprocess.DEVNULL, timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                status = "time-out"
        return verdict_of(status, log_path)
    finally:
        # Keep the logs, drop the copies
        for name in ("rtl", "gen", "obj", "unit"):
            if not keep:
                shutil.rmtree(os.path.join(work, name), ignore_errors=True)


def run(args):
    rows = read_table()
    if args.units_file:
        with open(os.path.join(ROOT, args.units_file), encoding="utf-8") as handle:
            units = {line.split()[0] for line in handle if line.strip() and not line.startswith("#")}
    else:
        units = set(args.units.split(",")) if args.units else None
    selected = [row for row in rows if units is None or row["unit"] in units]
    if args.rows:
        wanted = set(args.rows.split(","))
        selected = [row for row in selected if row["id"] in wanted]
    if args.test:
        selected = [dict(row, test=args.test) for row in selected]
    build = os.path.abspath(args.build)
    start = time.time()

    # A row proved equivalent, or waived, survives by construction, so only its line is checked
    # against the table and no test runs. A moved or lost line still fails the run.
    proved = listed_rows(EQUIVALENT)
    waived = listed_rows(WAIVED)
    verdicts = {}
    if not args.simulate_settled:
        for row in selected:
            if row["id"] in proved or row["id"] in waived:
                listed = "proved" if row["id"] in proved else "waived"
                verdicts[row["id"]] = listed if line_holds(row) else "line gone"
                print(f"mutants: row {row['id']} {row['file']}:{row['line']}: {verdicts[row['id']]}"
                      + (", not simulated" if verdicts[row["id"]] == listed else ""), flush=True)
        selected = [row for row in selected if row["id"] not in verdicts]

    base = None
    if any(not row["test"].startswith("unit:") for row in selected):
        if args.base:
            base = os.path.abspath(args.base)
            if not os.path.exists(os.path.join(base, "Vtb")):
                print(f"mutants: no testbench in {base}")
                return 2
            print(f"mutants: base is the small testbench in {base}", flush=True)
        else:
            base = build_base(build, args.jobs * args.build_jobs)
            if base is None:
                print(f"mutants: the base testbench did not build, see {os.path.join(build, 'base.log')}")
                return 2
            print(f"mutants: base built in {time.time() - start:.0f} s", flush=True)

    # Give each mutant's watchdog three times the cycles of its test's clean run, so that a
    # mutant that hangs is caught in seconds rather than at the frame time-out
    tests = sorted({row["test"] for row in selected if not row["test"].startswith("unit:")})
    budget = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, cycles in zip(tests, pool.map(lambda name: clean_run(base, build, name), tests)):
            budget[test] = 3 * cycles + 50000 if cycles else None
            print(f"mutants: clean run of {test}: " + (f"{cycles} cycles" if cycles else "FAILED"), flush=True)

    # Start the longest rows first: unit rows, which build their own testbench, then rows
    # whose test runs longest, since a survivor runs its test to the end
    selected.sort(key=lambda row: (not row["test"].startswith("unit:"), -(budget.get(row["test"]) or 0),
                                   int(row["id"])))
    print(f"mutants: running {len(selected)} rows with {args.jobs} at a time", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for row in selected:
            if row["test"] in budget and budget[row["test"]] is None:
                verdicts[row["id"]] = "test fails unchanged"
                print(f"mutants: row {row['id']}: {row['test']} fails without the fault, so it cannot kill it")
                continue
            futures[pool.submit(timed, run_row, row, base, build, args.build_jobs, args.timeout, args.keep,
                                budget.get(row["test"]))] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdicts[row["id"]], seconds = future.result()
            print(f"mutants: row {row['id']} {row['file']}:{row['line']} "
                  f"against {row['test']}: {verdicts[row['id']]} ({seconds:.0f} s)", flush=True)
    killed = [key for key, value in verdicts.items() if value == "killed"]
    survived = sorted((key for key, value in verdicts.items() if value == "survived"), key=int)
    settled = sorted((key for key, value in verdicts.items() if value in ("proved", "waived")), key=int)
    other = sorted((key for key, value in verdicts.items()
                    if value not in ("killed", "survived", "proved", "waived")), key=int)
    print(f"mutants: {len(killed)} killed, survived {survived}, proved or waived without a run {settled}, "
          f"not run to a verdict {other} in {time.time() - start:.0f} s")
    gone = sorted((key for key, value in verdicts.items() if value == "line gone"), key=int)
    if gone:
        print(f"mutants: rows {gone} no longer hold their old text; scripts/mutants.py relocate follows "
              "a line that moved")

    # A survivor needs an equivalence proof or one of the few waivers
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows are waived, and at most two may be")
        return 1
    for key in survived:
        if key in proved:
            print(f"mutants: row {key} survives and is proved equivalent (make mutants-equiv)")
        elif key in waived:
            print(f"mutants: row {key} survives and is waived: {waived[key]}")
    # Survivors still without a proof stay listed, like known-failing tests
    still_open = listed_rows(OPEN)
    for key in survived:
        if key in still_open and key not in proved and key not in waived:
            print(f"mutants: row {key} survives with no proof yet (known issues): {still_open[key]}")
    unexplained = [key for key in survived
                   if key not in proved and key not in waived and key not in still_open]
    if unexplained:
        print(f"mutants: rows {unexplained} survive with neither a proof nor a waiver")
    if other:
        return 2
    return 1 if unexplained else 0


def listed_rows(path):
    """Rows named in the first column of a list, with the rest of the first line of each."""
    rows = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split(None, 1)
                if words and not words[0].startswith("#"):
                    rows.setdefault(words[0], words[1].strip() if len(words) > 1 else "")
    return rows


def timed(function, *arguments):
    start = time.time()
    result = function(*arguments)
    return result, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="verb", required=True)
    one = sub.add_parser("draw")
    one.add_argument("--unit", required=True, help="a unit, or several comma separated")
    one.add_argument("--since", default="", help="draw only from lines added since this commit")
    one.add_argument("--count", type=int, required=True)
    one.add_argument("--seed", type=int, required=True)
    one.add_argument("--test", required=True)
    one.add_argument("--more", action="store_true")
    two = sub.add_parser("run")
    two.add_argument("--units", default="")
    two.add_argument("--units-file", default="")
    two.add_argument("--jobs", type=int, default=4)
    two.add_argument("--rows", default="", help="only these row ids, comma separated")
    two.add_argument("--test", default="", help="run the rows against this test/seed instead of their own")
    two.add_argument("--build", default=os.path.join(ROOT, "build", "mutants"))
    two.add_argument("--build-jobs", type=int, default=2, help="compile jobs of each mutant build")
    two.add_argument("--base", default="", help="a built small testbench folder to start each mutant build from")
    two.add_argument("--timeout", type=int, default=900)
    two.add_argument("--keep", action="store_true", help="keep each row's sources and objects")
    two.add_argument("--simulate-settled", action="store_true",
                     help="run the rows proved equivalent or waived against their tests as well")
    three = sub.add_parser("apply")
    three.add_argument("--row", type=int, required=True)
    three.add_argument("--out", required=True)
    sub.add_parser("relocate")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "apply": apply, "relocate": relocate}[args.verb](args)


if __name__ == "__main__":
    sys.exit(main())
