#!/usr/bin/env python3
"""Timing model of a black-box module at its pins, from the port budgets of the constraints."""

import argparse
import json
import re
import sys

# Output drive, close to the buffer that the constraints put on the ports
DRIVE_PS_PER_FF = 3.0
LOAD_INDEX_FF = (1.0, 100.0)
SLEW_INDEX_PS = (10.0, 300.0)
PIN_CAPACITANCE_FF = 0.6


def read_budget(sdc_path):
    """Return the clock period and the port budget in picoseconds."""
    text = open(sdc_path).read()
    period = re.search(r"^set clk_period\s+([\d.]+)", text, re.M)
    share = re.search(r"^set io_max\s+\[expr\s+\{([\d.]+)\s*\*\s*\$clk_period\}\]", text, re.M)
    if not period or not share:
        sys.exit(f"box_liberty: no clock period or port budget found in {sdc_path}")
    return float(period.group(1)), float(share.group(1)) * float(period.group(1))


def table(name, values):
    """Write one 2 x 2 lookup table."""
    lines = [f"        {name} (box_delay) {{"]
    lines.append("          values (" + ", ".join(f'"{a:.1f}, {b:.1f}"' for a, b in values) + ");")
    lines.append("        }")
    return lines


def timing_arcs(direction, budget, clock):
    """Write the arcs of one pin: a setup to the clock or a delay from it."""
    lines = ["      timing () {", f'        related_pin : "{clock}";']
    if direction == "input":
        lines.append("        timing_type : setup_rising;")
        for kind in ("rise_constraint", "fall_constraint"):
            lines += [f"        {kind} (box_check) {{",
                      f'          values ("{budget:.1f}, {budget:.1f}", "{budget:.1f}, {budget:.1f}");',
                      "        }"]
    else:
        lines.append("        timing_type : rising_edge;")
        delay = [(budget, budget + DRIVE_PS_PER_FF * (LOAD_INDEX_FF[1] - LOAD_INDEX_FF[0]))] * 2
        slew = [(SLEW_INDEX_PS[0], SLEW_INDEX_PS[1])] * 2
        for kind in ("cell_rise", "cell_fall"):
            lines += table(kind, delay)
        for kind in ("rise_transition", "fall_transition"):
            lines += table(kind, slew)
    lines.append("      }")
    return lines


def pin_lines(name, width, direction, budget, clock):
    """Write a pin or a bus with its arcs."""
    lines = []
    if width > 1:
        lines += [f"    bus ({name}) {{", f"      bus_type : bits_{width};"]
    else:
        lines.append(f"    pin ({name}) {{")
    lines.append(f"      direction : {direction};")
    if direction == "input":
        lines.append(f"      capacitance : {PIN_CAPACITANCE_FF};")
    else:
        lines.append(f"      max_capacitance : {LOAD_INDEX_FF[1]};")
    lines += timing_arcs(direction, budget, clock)
    lines.append("    }")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ports", required=True, help="port list in the JSON layout of Yosys")
    parser.add_argument("--sdc", required=True, help="constraints with clk_period and io_max")
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--library", default="scp_boxes")
    parser.add_argument("--out", required=True)
    parser.add_argument("modules", nargs="+")
    args = parser.parse_args()

    period, budget = read_budget(args.sdc)
    ports = json.load(open(args.ports))["modules"]
    print(f"box_liberty: period {period:.0f} ps, {budget:.0f} ps at each pin")

    # Collect the cells and the bus widths they need
    cells = []
    widths = set()
    for module in args.modules:
        if module not in ports:
            sys.exit(f"box_liberty: {module} is not in {args.ports}")
        pins = ports[module]["ports"]
        if args.clock not in pins:
            sys.exit(f"box_liberty: {module} has no clock pin {args.clock}")
        cells.append((module, pins))
        widths.update(len(pin["bits"]) for pin in pins.values() if len(pin["bits"]) > 1)
        print(f"box_liberty: {module}, {len(pins)} ports")

    # Header and templates
    lines = [f"library ({args.library}) {{",
             "  delay_model : table_lookup;",
             '  time_unit : "1ps";',
             '  voltage_unit : "1V";',
             '  current_unit : "1mA";',
             "  capacitive_load_unit (1, ff);",
             "  nom_process : 1;",
             "  nom_voltage : 0.63;",
             "  nom_temperature : 100;",
             "  input_threshold_pct_rise : 50;",
             "  input_threshold_pct_fall : 50;",
             "  output_threshold_pct_rise : 50;",
             "  output_threshold_pct_fall : 50;",
             "  slew_lower_threshold_pct_rise : 10;",
             "  slew_upper_threshold_pct_rise : 90;",
             "  slew_lower_threshold_pct_fall : 10;",
             "  slew_upper_threshold_pct_fall : 90;",
             "  lu_table_template (box_delay) {",
             "    variable_1 : input_net_transition;",
             "    variable_2 : total_output_net_capacitance;",
             f'    index_1 ("{SLEW_INDEX_PS[0]}, {SLEW_INDEX_PS[1]}");',
             f'    index_2 ("{LOAD_INDEX_FF[0]}, {LOAD_INDEX_FF[1]}");',
             "  }",
             "  lu_table_template (box_check) {",
             "    variable_1 : related_pin_transition;",
             "    variable_2 : constrained_pin_transition;",
             f'    index_1 ("{SLEW_INDEX_PS[0]}, {SLEW_INDEX_PS[1]}");',
             f'    index_2 ("{SLEW_INDEX_PS[0]}, {SLEW_INDEX_PS[1]}");',
             "  }"]
    for width in sorted(widths):
        lines += [f"  type (bits_{width}) {{",
                  "    base_type : array;",
                  "    data_type : bit;",
                  f"    bit_width : {width};",
                  f"    bit_from : {width - 1};",
                  "    bit_to : 0;",
                  "    downto : true;",
                  "  }"]

    # One cell a module, its clock first
    for module, pins in cells:
        lines += [f"  cell ({module}) {{",
                  "    area : 0;",
                  f"    pin ({args.clock}) {{",
                  "      direction : input;",
                  "      clock : true;",
                  f"      capacitance : {PIN_CAPACITANCE_FF};",
                  "    }"]
        for name, pin in pins.items():
            if name == args.clock:
                continue
            if pin["direction"] not in ("input", "output"):
                sys.exit(f"box_liberty: {module}.{name} is {pin['direction']}")
            lines += pin_lines(name, len(pin["bits"]), pin["direction"], budget, args.clock)
        lines.append("  }")
    lines.append("}")

    with open(args.out, "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"box_liberty: wrote {args.out}")


if __name__ == "__main__":
    main()
