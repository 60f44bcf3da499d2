#!/usr/bin/env python3
"""Synthesis and timing summary"""

import re
import sys
from pathlib import Path

CLOCKS = ("clk", "tck", "ssn_clk", "cut_clk")
TIMED = [("setup", clock, "slow") for clock in CLOCKS] + [("hold", clock, "fast") for clock in CLOCKS]
PATH_FIELDS = ("slack", "startpoint", "endpoint", "depth")
LISTED_PATHS = 10
DEFS = Path(__file__).resolve().parent.parent / "rtl" / "include" / "bdf_defs.vh"
TOP = Path(__file__).resolve().parent.parent / "rtl" / "bdf_lbist_top.v"
STATUS_BITS = 3
CLK_PERIOD = 15.625
DOMAIN_PORTS = ("cut_iso", "cut_domain_test", "rst_domains")
SINGLE_CYCLE_PORTS = ("cut_iso",)
SYNCHRONIZED_MONITORS = ("mon_temp_toggle", "mon_vdd_warn")


def crossing_widths(defs_path=DEFS):
    """Synchronized bits of each stream crossing, from the FIFO depths of the RTL."""
    text = defs_path.read_text()
    depths = {}
    for name in ("SSN_RX_DEPTH_LOG2", "SSN_TX_DEPTH_LOG2"):
        match = re.search(rf"localparam\s+integer\s+{name}\s*=\s*(\d+)\s*;", text)
        if not match:
            raise ValueError(f"{defs_path.name}: {name} not found")
        depths[name] = int(match.group(1))
    widths = {}
    for side, name in (("rx", "SSN_RX_DEPTH_LOG2"), ("tx", "SSN_TX_DEPTH_LOG2")):
        widths[f"{side}_write_pointer"] = depths[name] + 1
        widths[f"{side}_read_pointer"] = depths[name] + 1
        widths[f"{side}_empty_request"] = 1
        widths[f"{side}_empty_answer"] = 1
    widths["node_enable"] = 1
    widths["node_status"] = STATUS_BITS
    return widths


def check_crossings(entries, corner, problems, widths=None):
    """Every bit of every stream crossing timed against its maximum delay, none negative."""
    widths = crossing_widths() if widths is None else widths
    seen = set()
    for name, value in entries:
        fields = value.split()
        if name not in widths or name in seen or len(fields) not in (2, 5):
            raise ValueError(f"crossings {corner}: line not understood: {name} {value}")
        seen.add(name)
        bits, timed = int(fields[0]), int(fields[1])
        if bits != widths[name]:
            problems.append(f"crossing {name}: {bits} synchronizer bits found, {widths[name]} expected")
        if timed != bits or len(fields) == 2:
            problems.append(f"crossing {name}: {bits - timed} of {bits} bits without a maximum delay "
                            f"at the {corner} corner")
            continue
        slack, earliest, latest = (float(field) for field in fields[2:])
        print(f"  crossing {name:<17} {corner}  worst slack {slack:8.3f} ns, arrivals "
              f"{earliest:.3f} to {latest:.3f} ns over {bits} bit{'s' if bits > 1 else ''}")
        if slack < 0:
            problems.append(f"crossing {name}: negative slack {slack:.3f} ns at the {corner} corner")
    for name in widths:
        if name not in seen:
            problems.append(f"crossing {name}: missing from the {corner} corner report")


def temperature_width(top_path=TOP):
    """Bits of the temperature code bus, from the default of the top parameter."""
    match = re.search(r"parameter\s+integer\s+TEMP_WIDTH\s*=\s*(\d+)", top_path.read_text())
    if not match:
        raise ValueError(f"{top_path.name}: TEMP_WIDTH not found")
    return int(match.group(1))


def check_monitor_ports(entries, corners, problems, code_bits=None):
    """The temperature code bus under a maximum delay of one period to the capture register
    at every corner, and the toggle and the supply warning untimed into their synchronizers."""
    code_bits = temperature_width() if code_bits is None else code_bits
    code_lines = {}
    sync_lines = {}
    for name, value in entries:
        fields = value.split()
        if name == "mon_temp_code" and len(fields) in (4, 6) and fields[0] in corners \
                and fields[0] not in code_lines:
            code_lines[fields[0]] = fields[1:]
        elif name in SYNCHRONIZED_MONITORS and len(fields) == 3 and name not in sync_lines:
            sync_lines[name] = fields
        else:
            raise ValueError(f"monitor_ports: line not understood: {name} {value}")
    for corner in corners:
        where = f"mon_temp_code {corner}"
        fields = code_lines.get(corner)
        if fields is None:
            problems.append(f"{where}: missing from the report")
            continue
        bits, timed, captured = (int(field) for field in fields[:3])
        if bits != code_bits:
            problems.append(f"{where}: {bits} port bits found, {code_bits} expected")
        if timed != bits or len(fields) == 3:
            problems.append(f"{where}: {bits - timed} of {bits} bits without a maximum delay")
            continue
        if captured != bits:
            problems.append(f"{where}: {bits - captured} of {bits} bits end elsewhere than at one "
                            f"capture register of the throttle")
        slack, required = float(fields[3]), float(fields[4])
        print(f"  {where:<22} worst slack {slack:8.3f} ns over {bits} bits, required {required:.3f} ns")
        if slack < 0:
            problems.append(f"{where}: negative slack {slack:.3f} ns")

        # A looser bound than one period would let the bits settle after the capturing edge
        if required > CLK_PERIOD + 1e-3:
            problems.append(f"{where}: required time {required:.3f} ns, more than one cycle")
    for name in SYNCHRONIZED_MONITORS:
        fields = sync_lines.get(name)
        if fields is None:
            problems.append(f"{name}: missing from the monitor report")
            continue
        ports, timed, synchronized = (int(field) for field in fields)
        print(f"  {name:<22} {ports} port, {timed} timed, {synchronized} into its synchronizer")
        if ports != 1:
            problems.append(f"{name}: {ports} ports found, 1 expected")
            continue
        if timed:
            problems.append(f"{name}: has a timed path, so it is not constrained as asynchronous")
        if synchronized != 1:
            problems.append(f"{name}: does not end at the first flop of its synchronizer alone")


def read_sections(lines):
    """Split the summary into named sections of key and value pairs."""
    sections = {}
    current = None
    for number, line in enumerate(lines, start=1):
        if not line.strip():
            continue
        key, _, value = line.strip().partition(" ")
        if key == "SECTION":
            current = value
            if current in sections:
                raise ValueError(f"line {number}: section {current} appears twice")
            sections[current] = []
        elif current is None:
            raise ValueError(f"line {number}: text before the first section")
        else:
            sections[current].append((key, value))
    return sections


def read_paths(entries, where):
    """Group the path lines of a section, checking every field."""
    if not entries or entries[0][0] != "paths":
        raise ValueError(f"{where}: path count missing")
    count = int(entries[0][1])
    body = entries[1:]
    if len(body) != count * len(PATH_FIELDS):
        raise ValueError(f"{where}: {count} paths announced, {len(body)} lines follow")
    paths = []
    for index in range(count):
        chunk = body[index * len(PATH_FIELDS) : (index + 1) * len(PATH_FIELDS)]
        if tuple(key for key, _ in chunk) != PATH_FIELDS:
            raise ValueError(f"{where}: path {index} is not {', '.join(PATH_FIELDS)}")
        path = dict(chunk)
        path["slack"] = float(path["slack"])
        path["depth"] = int(path["depth"])
        paths.append(path)
    return paths


def read_constraint_warnings(lines):
    """Collect the warnings of check_setup with the objects listed under each."""
    warnings = []
    for line in lines:
        if line.startswith("Warning:"):
            warnings.append([line.removeprefix("Warning:").strip(), []])
        elif line.startswith(" ") and warnings:
            warnings[-1][1].append(line.strip())
        elif line.strip():
            raise ValueError(f"check_setup line not understood: {line}")
    return warnings


def check_domain_ports(entries, corners, problems):
    """Both checks of every port of the run of one domain at every corner, no negative slack,
    and cut_iso timed as a single-cycle path."""
    lines = {}
    for name, value in entries:
        fields = value.split()
        if (name not in DOMAIN_PORTS or len(fields) not in (4, 6) or fields[0] not in ("setup", "hold")
                or fields[1] not in corners or (name, fields[0], fields[1]) in lines):
            raise ValueError(f"domain_ports: line not understood: {name} {value}")
        lines[(name, fields[0], fields[1])] = fields[2:]
    for name in DOMAIN_PORTS:
        for check in ("setup", "hold"):
            for corner in corners:
                where = f"{name} {check} {corner}"
                fields = lines.get((name, check, corner))
                if fields is None:
                    problems.append(f"{where}: missing from the report")
                    continue
                ports, timed = int(fields[0]), int(fields[1])
                if ports == 0:
                    problems.append(f"{where}: no such port in the netlist")
                    continue
                if timed != ports or len(fields) == 2:
                    problems.append(f"{where}: {ports - timed} of {ports} ports without a timed path")
                    continue
                slack, required = float(fields[2]), float(fields[3])
                print(f"  {where:<28} worst slack {slack:8.3f} ns over {ports} ports")
                if slack < 0:
                    problems.append(f"{where}: negative slack {slack:.3f} ns")

                # A multicycle exception would move the required time by a whole period
                if name in SINGLE_CYCLE_PORTS:
                    if check == "setup" and required > CLK_PERIOD + 1e-3:
                        problems.append(f"{where}: required time {required:.3f} ns, more than one cycle")
                    if check == "hold" and required < -CLK_PERIOD / 2:
                        problems.append(f"{where}: required time {required:.3f} ns, a cycle early")


def summarize(sections, build, expected_macros):
    problems = []
    required = ["cells", "area", "repair"] + [" ".join(name) for name in TIMED]
    required += ["setup_internal clk slow", "setup_paths clk slow", "crossings slow", "domain_ports",
                 "monitor_ports", "end"]
    for name in required:
        if name not in sections:
            problems.append(f"report section missing: {name}")
    if problems:
        return problems

    # Print size
    cells = dict(sections["cells"])
    area = dict(sections["area"])
    repair = dict(sections["repair"])
    for key, table in (("standard", cells), ("buffer", cells), ("macro", cells),
                       ("standard", area), ("macro", area), ("buffers_added", repair)):
        if key not in table:
            problems.append(f"report line missing: {key}")
    if problems:
        return problems
    print(f"synth: {build} build")
    print(f"  standard cells        {int(cells['standard']):>10}")
    print(f"    of them buffers     {int(cells['buffer']):>10}")
    print(f"    other cells         {int(cells['standard']) - int(cells['buffer']):>10}")
    print(f"  macros                {int(cells['macro']):>10}")
    print(f"  standard cell area    {float(area['standard']):>10.0f} um2")
    print(f"  macro area            {float(area['macro']):>10.0f} um2")
    print(f"  buffers added by pre-placement repair {int(repair['buffers_added'])}")
    if int(cells["macro"]) != expected_macros:
        problems.append(f"{cells['macro']} RAM macros in the netlist, {expected_macros} expected")

    # Print the worst path of each check
    for check, clock, corner in TIMED:
        name = f"{check} {clock} {corner}"
        entries = sections[name]
        if entries and entries[0][0] == "clock":
            problems.append(f"{clock}: clock not defined in the timing run")
            continue
        paths = read_paths(entries, name)
        if not paths:
            print(f"  {name:<18} no timed path")
            problems.append(f"{clock}: no timed path at the {corner} corner, so its {check} is not checked")
            continue
        worst = paths[0]
        print(f"  {name:<18} worst slack {worst['slack']:8.3f} ns, {worst['depth']} cells")
        print(f"    from {worst['startpoint']}")
        print(f"    to   {worst['endpoint']}")

        # Leave hold to the layout, which repairs it after the clock tree is built
        if worst["slack"] < 0 and check == "setup":
            problems.append(f"{clock}: negative setup slack {worst['slack']:.3f} ns at the {corner} corner")
        elif worst["slack"] < 0:
            print("    hold is repaired after clock tree synthesis, not checked here")

    # Print the worst register to register path
    internal = read_paths(sections["setup_internal clk slow"], "internal setup path")
    if not internal:
        problems.append("no register to register path on clk")
    else:
        worst = internal[0]
        print(f"  register to register, setup clk slow, worst slack {worst['slack']:8.3f} ns, {worst['depth']} cells")
        print(f"    from {worst['startpoint']}")
        print(f"    to   {worst['endpoint']}")

    # List failing setup endpoints
    failing = [path for path in read_paths(sections["setup_paths clk slow"], "setup paths") if path["slack"] < 0]
    if failing:
        print(f"  failing setup endpoints at the slow corner (first {LISTED_PATHS}):")
        for path in failing[:LISTED_PATHS]:
            print(f"    {path['slack']:8.3f} ns  {path['depth']:>3} cells  {path['startpoint']} -> {path['endpoint']}")

    check_crossings(sections["crossings slow"], "slow", problems)
    check_domain_ports(sections["domain_ports"], ("slow", "fast"), problems)
    check_monitor_ports(sections["monitor_ports"], ("slow", "fast"), problems)
    return problems


def main(argv):
    if len(argv) != 4:
        print("usage: synth_report.py SUMMARY BUILD MACROS", file=sys.stderr)
        return 2
    summary_path = Path(argv[1])
    if not summary_path.is_file():
        print(f"synth: {summary_path} not found", file=sys.stderr)
        return 1

    check_path = summary_path.with_name("check_setup.rpt")
    if not check_path.is_file():
        print(f"synth: {check_path} not found", file=sys.stderr)
        return 1

    try:
        problems = summarize(read_sections(summary_path.read_text().splitlines()), argv[2], int(argv[3]))
        warnings = read_constraint_warnings(check_path.read_text().splitlines())
    except ValueError as error:
        problems = [f"{summary_path.name}: {error}"]
        warnings = []

    # Print the constraint warnings
    for text, objects in warnings:
        print(f"  constraint check: {text} {' '.join(objects)}")
    for problem in problems:
        print(f"synth: error: {problem}", file=sys.stderr)
    if problems:
        return 1
    print("synth: every clock timed with no negative setup slack")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
