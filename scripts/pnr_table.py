#!/usr/bin/env python3
"""Layout results table"""

import argparse
import json
import re
import sys
from pathlib import Path

STEPS = ("synthesis", "layout", "collect")
CORNER_REPORTS = [
    ("WC", "max"),
    ("BC", "min"),
    ("BC", "max"),
    ("WC", "min"),
]
GROUP_LINE = re.compile(r"^(max_delay/setup|min_delay/hold) group \S+$")
PATH_LINE = re.compile(
    r"^\S.*\s(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$"
)
HEADER_LINES = (
    re.compile(r"^Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
)
COUNT_KEYS = ("cells", "registers", "macros", "routed_nets", "unrouted_nets")


class ReportError(Exception):
    pass


def read_list(path):
    layouts = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) < 4 or not fields[2].isdigit():
            raise ReportError(f"{path}:{number}: cannot read the line")
        params = {}
        for field in fields[4:]:
            if field == "--":
                break
            key, _, value = field.partition("=")
            params[key] = value
        layouts.append({
            "name": fields[0], "unit": fields[1], "instances": int(fields[2]), "top": fields[3],
            "params": params,
        })
    return layouts


def layout_kind(layout, large_params):
    """Name how a layout stands for its unit, and the unit row that it adds to"""
    if layout["top"] != layout["unit"]:
        return f"part x{layout['instances']}", layout["unit"]
    small = any(
        key in large_params and value != large_params[key]
        for key, value in layout["params"].items()
    )
    if small:
        return "whole, small build", f"{layout['unit']} (small build)"
    return "whole", layout["unit"]


def read_steps(path):
    if not path.exists():
        raise ReportError("not run")
    done = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (ok|failed) (\d+)", line)
        if not match:
            raise ReportError(f"{path.name}: cannot read '{line}'")
        done[match.group(1)] = (match.group(2), int(match.group(3)))
    for step in STEPS:
        if step not in done:
            raise ReportError(f"{step} did not finish")
        if done[step][0] != "ok":
            raise ReportError(f"{step} failed")
    return sum(seconds for _, seconds in done.values())


def read_counts(path):
    if not path.exists():
        raise ReportError(f"{path.name} is missing")
    counts = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (\d+)", line)
        if not match or match.group(1) not in COUNT_KEYS:
            raise ReportError(f"{path.name}: cannot read '{line}'")
        counts[match.group(1)] = int(match.group(2))
    missing = [key for key in COUNT_KEYS if key not in counts]
    if missing:
        raise ReportError(f"{path.name}: no {', '.join(missing)}")
    return counts


def read_synth_counts(path):
    if not path.exists():
        raise ReportError(f"{path.name} is missing")
    counts = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(cells|registers) (\d+)", line)
        if not match:
            raise ReportError(f"{path.name}: cannot read '{line}'")
        counts[match.group(1)] = int(match.group(2))
    if "cells" not in counts or "registers" not in counts:
        raise ReportError(f"{path.name}: no cell or register count")
    return counts


def read_slacks(path):
    """Return the slacks of a path report by endpoints, or raise on anything unexpected"""
    if not path.exists():
        raise ReportError(f"{path.name} is missing")
    slacks = []
    sections = 0
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text or text.startswith("[WARNING") or any(h.match(text) for h in HEADER_LINES):
            continue
        if text == "No paths found.":
            sections += 1
            continue
        if GROUP_LINE.match(text):
            sections += 1
            continue
        match = PATH_LINE.match(line)
        if not match:
            raise ReportError(f"{path.name}: cannot read '{text}'")
        slacks.append(float(match.group(3)))
    if sections == 0:
        raise ReportError(f"{path.name} has no section")
    return slacks


def read_timing(final, corner, delay):
    worst = read_slacks(final / f"6_corner_{corner}_{delay}_worst.rpt")
    failing = read_slacks(final / f"6_corner_{corner}_{delay}_failing.rpt")
    if not worst:
        raise ReportError(f"no timed path at {corner} ({delay})")
    return min(worst), sum(slack for slack in failing if slack < 0)


def read_drc(final):
    report = final / "5_route_drc.rpt"
    metrics = final / "route_metrics.json"
    for path in (report, metrics):
        if not path.exists():
            raise ReportError(f"{path.name} is missing")
    try:
        count = int(json.loads(metrics.read_text())["detailedroute__route__drc_errors"])
    except (ValueError, KeyError) as error:
        raise ReportError(f"{metrics.name}: no DRC count ({error})") from error
    if count == 0 and report.read_text().strip():
        raise ReportError(f"{report.name} lists violations that the metrics do not count")
    return count


def read_layout(final):
    seconds = read_steps(final / "steps.txt")
    counts = read_counts(final / "6_design_counts.rpt")
    synth = read_synth_counts(final / "synth_counts.txt")
    timing = {key: read_timing(final, *key) for key in CORNER_REPORTS}
    drc = read_drc(final)
    return {"seconds": seconds, "counts": counts, "synth": synth, "timing": timing, "drc": drc}


def meets(result):
    slacks_ok = all(worst >= 0 for worst, _ in result["timing"].values())
    return slacks_ok and result["counts"]["unrouted_nets"] == 0 and result["drc"] == 0


def print_table(heads, rows, rst):
    widths = [max(len(str(row[i])) for row in [heads] + rows) for i in range(len(heads))]
    rule = " ".join("=" * width for width in widths)
    lines = [" ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip()
             for row in [heads] + rows]
    if rst:
        lines = [rule, lines[0], rule] + lines[1:] + [rule]
    print("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, required=True)
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--only", nargs="*", help="layouts to read, all by default")
    parser.add_argument("--rst", action="store_true", help="print reStructuredText tables")
    parser.add_argument(
        "--large-params", default="NUM_LANES=8 AXI_DATA_W=256",
        help="parameters of the large build, against which a whole layout counts as small",
    )
    args = parser.parse_args()
    large_params = dict(field.partition("=")[::2] for field in args.large_params.split())

    layouts = read_list(args.list)
    if args.only:
        layouts = [layout for layout in layouts if layout["name"] in args.only]
        if not layouts:
            sys.exit(f"pnr table: none of {' '.join(args.only)} is in {args.list}")

    heads = (
        "layout", "unit", "how", "synth cells", "routed cells", "registers", "macros",
        "WC setup", "WC TNS", "BC hold", "BC TNS", "BC setup", "WC hold",
        "unrouted", "DRC", "minutes", "result",
    )
    rows = []
    units = {}
    failures = 0
    for layout in layouts:
        print(f"pnr table: reading {layout['name']}", file=sys.stderr)
        how, unit_row = layout_kind(layout, large_params)
        layout["unit_row"] = unit_row
        try:
            result = read_layout(args.dir / layout["name"] / "final")
        except ReportError as error:
            failures += 1
            rows.append([layout["name"], layout["unit"], how] + ["-"] * 13 + [f"FAIL: {error}"])
            continue
        counts = result["counts"]
        timing = result["timing"]
        verdict = "meets" if meets(result) else "misses"
        if verdict == "misses":
            failures += 1
        rows.append([
            layout["name"], layout["unit"], how,
            f"{result['synth']['cells']:,}", f"{counts['cells']:,}", f"{counts['registers']:,}",
            str(counts["macros"]),
            f"{timing[('WC', 'max')][0]:.0f}", f"{timing[('WC', 'max')][1]:.0f}",
            f"{timing[('BC', 'min')][0]:.0f}", f"{timing[('BC', 'min')][1]:.0f}",
            f"{timing[('BC', 'max')][0]:.0f}", f"{timing[('WC', 'min')][0]:.0f}",
            str(counts["unrouted_nets"]), str(result["drc"]),
            f"{result['seconds'] / 60:.0f}", verdict,
        ])
        total = units.setdefault(unit_row, [0, 0, 0])
        total[0] += layout["instances"] * result["synth"]["cells"]
        total[1] += layout["instances"] * counts["cells"]
        total[2] += layout["instances"] * counts["registers"]

    print_table(heads, rows, args.rst)

    print("\nSlacks in ps. Units laid out in parts sum each part times its instances,")
    print("without the logic between the parts. A unit laid out whole at the small build's")
    print("parameters has a row of its own.")
    unit_heads = ("unit", "synth cells", "routed cells", "registers", "layouts")
    unit_rows = [unit_heads]
    for unit in dict.fromkeys(layout["unit_row"] for layout in layouts):
        synth_cells, cells, registers = units.get(unit, (0, 0, 0))
        members = [row for layout, row in zip(layouts, rows) if layout["unit_row"] == unit]
        expected = len(members)
        read = sum(1 for row in members if not row[-1].startswith("FAIL"))
        unit_rows.append((unit, f"{synth_cells:,}", f"{cells:,}", f"{registers:,}", f"{read} of {expected}"))
    print_table(unit_heads, unit_rows[1:], args.rst)

    print(f"\npnr table: {len(rows) - failures} of {len(rows)} layouts meet")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
