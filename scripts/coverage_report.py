#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from the regression's coverage data."""

import argparse
import fnmatch
import os
import subprocess
import sys
from collections import defaultdict

# Requirement units, matched as a prefix of a file's base name
UNITS = ["scp_regs", "scp_dma", "scp_sched", "scp_tcq", "scp_sdh", "scp_bin", "scp_ctx",
         "scp_bace", "scp_pack", "scp_rc", "scp_bacd", "scp_deq"]
UNIT_ALIASES = {"scp_divider": "scp_sched", "scp_rr_arb": "scp_dma"}


class CoverageError(Exception):
    pass


def read_cases(path):
    cases = []
    with open(path) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if words:
                seed = int(words[1]) if len(words) > 1 else 1
                cases.append((words[0], seed, set(words[2:])))
    return cases


def read_known(path):
    known = {}
    if path:
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    key, _, reason = line.partition(" ")
                    known[key] = reason.strip()
    return known


def known_test(known, suite, test, seed):
    for key in (f"{suite}/{test}/{seed}", f"{suite}/{test}", f"{test}/{seed}", test):
        if key in known:
            return known[key]
    return None


def parse_dat(path):
    """Yield one dict of fields and its count for every point of a data file."""
    with open(path, encoding="utf-8", errors="strict") as handle:
        first = handle.readline()
        if not first.startswith("# SystemC::Coverage-"):
            raise CoverageError(f"{path}: not a coverage data file (first line {first.strip()!r})")
        for number, line in enumerate(handle, start=2):
            line = line.rstrip("\n")
            if not line:
                continue
            if not line.startswith("C '") or "' " not in line:
                raise CoverageError(f"{path}:{number}: cannot parse {line[:80]!r}")
            body, _, count = line[3:].rpartition("' ")
            try:
                hits = int(count)
            except ValueError as error:
                raise CoverageError(f"{path}:{number}: bad count {count!r}") from error
            fields = {}
            for item in body.split("\x01"):
                if not item:
                    continue
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise CoverageError(f"{path}:{number}: field without value {item!r}")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: point without field {key!r}")
            yield fields, hits


def relative(path, root):
    if os.path.isabs(path):
        path = os.path.relpath(path, root)
    return os.path.normpath(path)


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    if stem in UNIT_ALIASES:
        return UNIT_ALIASES[stem]
    matches = [unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")]
    if matches:
        return max(matches, key=len)
    return os.path.basename(os.path.dirname(path))


class Exclusions:
    """Entries of file glob | source text or 'first .. last' or '*' | reason."""

    def __init__(self, path, root):
        self.entries = []
        self.root = root
        self.lines_cache = {}
        with open(path) as handle:
            for number, line in enumerate(handle, start=1):
                text = line.rstrip("\n")
                if not text.strip() or text.lstrip().startswith("#"):
                    continue
                parts = [part.strip() for part in text.split("|")]
                if len(parts) != 3 or not all(parts):
                    raise CoverageError(f"{path}:{number}: need 'files | text | reason', got {text!r}")
                self.entries.append({"where": f"{path}:{number}", "files": parts[0], "text": parts[1],
                                     "reason": parts[2], "points": 0})
        self.ranges = {}

    def source(self, path):
        if path not in self.lines_cache:
            try:
                with open(os.path.join(self.root, path), errors="replace") as handle:
                    self.lines_cache[path] = handle.read().splitlines()
            except OSError as error:
                raise CoverageError(f"cannot read source {path}: {error}") from error
        return self.lines_cache[path]

    def entry_lines(self, entry, path):
        key = (entry["where"], path)
        if key in self.ranges:
            return self.ranges[key]
        lines = self.source(path)
        chosen = set()
        text = entry["text"]
        if text == "*":
            chosen = set(range(1, len(lines) + 1))
        elif " .. " in text:
            first, last = (part.strip() for part in text.split(" .. ", 1))
            index = 0
            while index < len(lines):
                if first in lines[index]:
                    end = index
                    while end < len(lines) and last not in lines[end]:
                        end += 1
                    if end == len(lines):
                        raise CoverageError(f"{entry['where']}: {last!r} does not follow "
                                            f"{first!r} in {path}")
                    chosen.update(range(index + 1, end + 2))
                    index = end + 1
                else:
                    index += 1
        else:
            chosen = {index + 1 for index, line in enumerate(lines) if text in line}
        self.ranges[key] = chosen
        return chosen

    def match(self, path, line):
        for entry in self.entries:
            if fnmatch.fnmatch(path, entry["files"]) and line in self.entry_lines(entry, path):
                return entry
        return None


def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}%" if total else "   n/a "


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True, help="folder of the regression's logs and data")
    parser.add_argument("--suite", nargs=2, action="append", default=[], metavar=("NAME", "CASES"),
                        help="suite whose every run must have left a data file")
    parser.add_argument("--known", help="known-failing test list")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-misses", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--misses", help="file for the list of uncovered points")
    parser.add_argument("--info", help="lcov file of the merged data, written by verilator_coverage")
    args = parser.parse_args()
    root = os.getcwd()

    try:
        return report(args, root)
    except (CoverageError, OSError) as error:
        print(f"coverage: ERROR {error}")
        print("coverage: FAILED, no figures reported")
        return 2


def report(args, root):
    known_tests = read_known(args.known)
    known_misses = read_known(args.known_misses)
    exclusions = Exclusions(args.exclusions, root)

    # Find the data file of every run
    if not args.suite:
        raise CoverageError("no suite given")
    files = []
    skipped = []
    for name, cases in args.suite:
        for test, seed, suites in read_cases(cases):
            if suites and name not in suites:
                continue
            path = os.path.join(args.logs, f"{name}.{test}.{seed}.dat")
            if os.path.exists(path):
                files.append(path)
                continue
            reason = known_test(known_tests, name, test, seed)
            if reason is None:
                raise CoverageError(f"missing data file {path}")
            skipped.append(f"{name}/{test}/{seed}")
    print(f"coverage: reading {len(files)} data files from {args.logs}", flush=True)
    for run in skipped:
        print(f"coverage: no data from known failing run {run}, not counted")

    # Merge points over runs, builds and instances
    code = defaultdict(int)
    covers = defaultdict(int)
    hit_by = defaultdict(set)
    for index, path in enumerate(files, start=1):
        run = os.path.basename(path)[:-len(".dat")]
        for fields, hits in parse_dat(path):
            kind = fields["t"]
            source = relative(fields["f"], root)
            if kind in ("line", "branch"):
                if source.startswith(args.rtl + os.sep):
                    key = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
                    code[key] += hits
            elif kind == "user":
                if not source.startswith(os.sep) and not source.startswith(".."):
                    stem = os.path.splitext(os.path.basename(source))[0]
                    name = f"{stem}.{fields.get('o', '?')}"
                    covers[(name, source, int(fields["l"]))] += hits
                    if hits:
                        hit_by[name].add(run)
            elif kind == "covergroup":
                if not source.startswith(os.sep) and not source.startswith(".."):
                    stem = os.path.splitext(os.path.basename(source))[0]
                    if "h" not in fields:
                        raise CoverageError(f"{path}: covergroup point without a name")
                    name = f"{stem}.{fields['h']}"
                    covers[(name, source, int(fields["l"]))] += hits
                    if hits:
                        hit_by[name].add(run)
        if index % 20 == 0 or index == len(files):
            print(f"coverage: merged {index} of {len(files)}", flush=True)
    if not code:
        raise CoverageError(f"no line or branch point of {args.rtl}/ in the data; "
                            "was the testbench built with COVERAGE=1?")

    # Apply exclusions
    counted = {}
    excluded = 0
    for key, hits in code.items():
        entry = exclusions.match(key[0], key[1])
        if entry is None:
            counted[key] = hits
        else:
            entry["points"] += 1
            excluded += 1

    # Sum per file, unit and folder
    totals = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _, _, kind, _), hits in counted.items():
        offset = 0 if kind == "line" else 2
        for group in ("design", f"unit {unit_of(source)}", f"folder {os.path.dirname(source)}",
                      f"file {source}"):
            totals[group][offset + 1] += 1
            if hits:
                totals[group][offset] += 1

    def row(label, values):
        line_hit, line_total, branch_hit, branch_total = values
        return (f"  {label:<44} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total)}"
                f"  {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total)}")

    header = f"  {'':<44} {'lines':^21}  {'branches':^21}"
    for title, prefix in (("per unit", "unit "), ("per folder", "folder "), ("per file", "file ")):
        print(f"\ncoverage {title}")
        print(header)
        for group in sorted(name for name in totals if name.startswith(prefix)):
            print(row(group[len(prefix):], totals[group]))
    print()
    print(header)
    print(row("design", totals["design"]))
    print(f"coverage: {excluded} points excluded by {len(exclusions.entries)} entries of {args.exclusions}")
    for entry in exclusions.entries:
        if entry["points"] == 0:
            print(f"coverage: note, {entry['where']} excludes no point ({entry['text']})")

    # Uncovered points with their source text
    if args.misses:
        with open(args.misses, "w") as handle:
            for key in sorted(key for key, hits in counted.items() if hits == 0):
                source, line, column, kind, label = key
                text = exclusions.source(source)[line - 1].strip() if line else ""
                handle.write(f"{source}:{line}:{column} {kind} {label}: {text}\n")
        print(f"coverage: uncovered points listed in {args.misses}")

    # Cover points by name
    named = defaultdict(int)
    for (name, _, _), hits in covers.items():
        named[name] += hits
    print(f"\ncover points ({len(named)})")
    failures = []
    listed_but_hit = []
    for name in sorted(named):
        hits = named[name]
        reason = known_misses.get(f"cover/{name}")
        if hits:
            runs = sorted(hit_by[name])
            shown = ", ".join(runs[:3]) + (f" and {len(runs) - 3} more" if len(runs) > 3 else "")
            print(f"  HIT    {name} ({hits}): {shown}")
            if reason is not None:
                listed_but_hit.append(name)
        elif reason is not None:
            print(f"  KNOWN  {name}: {reason}")
        else:
            print(f"  MISSED {name}")
            failures.append(f"cover point {name} not hit")
    for key in known_misses:
        if key.startswith("cover/") and key[len("cover/"):] not in named:
            raise CoverageError(f"{args.known_misses} names {key}, which is not in the data")
    hit_count = sum(1 for hits in named.values() if hits)
    print(f"coverage: {hit_count} of {len(named)} cover points hit")
    for name in listed_but_hit:
        print(f"coverage: cover point {name} is hit but listed in {args.known_misses}")

    # Figures against the target
    line_hit, line_total, branch_hit, branch_total = totals["design"]
    for label, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
        if total == 0:
            raise CoverageError(f"no {label} counted")
        value = 100.0 * hit / total
        verdict = "meets" if value >= args.target else "is below"
        print(f"coverage: {label} {value:.2f}% {verdict} the target of {args.target:g}%")
        if value < args.target:
            reason = known_misses.get(label)
            if reason is None:
                failures.append(f"{label} below target")
            else:
                print(f"coverage: known miss, {reason}")

    # Every unit against the target as well
    for group in sorted(name for name in totals if name.startswith("unit ")):
        unit = group[len("unit "):]
        line_hit, line_total, branch_hit, branch_total = totals[group]
        for label, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
            if total and 100.0 * hit / total < args.target:
                reason = known_misses.get(f"{unit}/{label}")
                print(f"coverage: {unit} {label} {100.0 * hit / total:.2f}% is below the target of "
                      f"{args.target:g}%" + (f", known miss: {reason}" if reason else ""))
                if reason is None:
                    failures.append(f"{unit} {label} below target")
    print(f"coverage: every unit checked against {args.target:g}% in lines and branches")

    # Merged data for other viewers
    if args.info:
        result = subprocess.run(["verilator_coverage", "--write-info", args.info] + files,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if result.returncode != 0:
            raise CoverageError(f"verilator_coverage failed: {result.stdout.strip()[-300:]}")
        print(f"coverage: lcov data in {args.info}")

    for failure in failures:
        print(f"coverage: FAIL {failure}")
    print("coverage: FAILED" if failures else "coverage: PASSED")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
