#!/usr/bin/env python3
"""Layout summary"""

import json
import re
import sys
from pathlib import Path

from synth_report import check_crossings, check_domain_ports, check_monitor_ports, read_sections

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
PATH_FIELDS = ("slack", "startpoint", "endpoint")
DRC_METRIC = "detailedroute__route__drc_errors"
STAGES = {
    "synthesis": "1_",
    "floorplan": "2_",
    "placement": "3_",
    "clock tree": "4_",
    "global route": "5_1_",
    "detailed route": "5_2_",
    "finish": "6_",
}

# The block and the memory BIST collar, each with its clocks, its path groups, the ports
# that carry no input or output delay and those timed by a maximum delay alone, each with
# its reason
DESIGNS = {
    "block": {
        "design": "bdf_lbist_{build}",
        "title": "{build} build",
        "clocks": {"clk": 15.625, "tck": 62.5, "ssn_clk": 15.625},
        "domain_clocks": "cut_clk",
        "untimed": [
            (r"clk|tck|ssn_clk", "clock source, timed through its clock tree"),
            (r"cut_clk(\[\d+\])?",
             "generated clock of a CUT domain, the reference edge of every CUT port delay"),
            (r"rst_n|trst_n", "asynchronous reset, synchronized inside the block (false path)"),
            (r"mon_temp_toggle|mon_vdd_warn",
             "asynchronous monitor input, into a two-flop synchronizer (false path)"),
        ],
        "max_delay_only": [
            (r"mon_temp_code(\[\d+\])?",
             "asynchronous sensor code, one clk period to its capture register (maximum delay)"),
        ],
        "offset_delays": [],
        "crossings": True,
    },
    "collar": {
        "design": "bdf_mbist_collar_{build}",
        "title": "{build} collar",
        "clocks": {"clk": 15.625},
        "domain_clocks": None,
        "untimed": [
            (r"clk", "clock source, timed through its clock tree"),
            (r"rst_n", "cold reset, asynchronous and released with the clocks stopped (false path)"),
        ],
        "max_delay_only": [],
        # The memory domain clock may be 2.0 ns late or early against clk at the block.
        # Its bus and chain ports must carry that offset in their minimum delays, at most
        # the figure given here, so that the layout was repaired and checked against it.
        "offset_delays": [
            (r"sel|test_en|cmd_op\[\d+\]|cmd_addr\[\d+\]|cmd_data|cmd_background\[\d+\]"
             r"|cmd_element\[\d+\]|cmd_pass|cmd_repair|chain_si", "input min", -1.5),
            (r"chain_so", "output min", -2.5),
        ],
        "crossings": False,
    },
}


def read_path(entries, where):
    """Worst path of a section, or None where the section has no path."""
    if not entries or entries[0][0] != "paths":
        raise ValueError(f"{where}: path count missing")
    count = int(entries[0][1])
    body = entries[1:]
    if count == 0 and not body:
        return None
    if count == 0 or tuple(key for key, _ in body) != PATH_FIELDS:
        raise ValueError(f"{where}: path lines are not {', '.join(PATH_FIELDS)}")
    path = dict(body)
    path["slack"] = float(path["slack"])
    return path


def report_path(name, path, problems):
    """Print the worst path of a check and note a negative slack."""
    print(f"  {name:<18} worst slack {path['slack']:8.3f} ns")
    print(f"    from {path['startpoint']}")
    print(f"    to   {path['endpoint']}")
    if path["slack"] < 0:
        problems.append(f"{name}: negative slack {path['slack']:.3f} ns")


def read_table(entries, keys, where):
    table = dict(entries)
    missing = [key for key in keys if key not in table]
    if missing:
        raise ValueError(f"{where}: {', '.join(missing)} missing")
    return table


def read_drc_count(report_path):
    """Violations listed in the detailed router's DRC report."""
    count = 0
    for line in report_path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not line.startswith((" ", "\t")):
            raise ValueError(f"{report_path.name}: line not understood: {line}")
    return count


def read_elapsed(log_path):
    """Seconds of the last elapsed time line of a flow log."""
    found = None
    for line in log_path.read_text(errors="replace").splitlines():
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", line)
        if match:
            hours, minutes, seconds = match.groups()
            found = int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    if found is None:
        raise ValueError(f"{log_path.name}: no elapsed time")
    return found


NUMBER = re.compile(r"[-+]?(?:\d+\.?\d*|\.\d+)(?:[eE][-+]?\d+)?")
DELAY_SWITCHES = {"-min", "-max", "-rise", "-fall", "-clock_fall", "-add_delay",
                  "-network_latency_included", "-source_latency_included"}


def split_words(text):
    """Split one Tcl command into words, keeping braced and bracketed words whole."""
    words = []
    index = 0
    while index < len(text):
        if text[index].isspace():
            index += 1
            continue
        start = index
        if text[index] in "{[":
            opening = text[index]
            closing = "}" if opening == "{" else "]"
            depth = 0
            while index < len(text):
                if text[index] == opening:
                    depth += 1
                elif text[index] == closing:
                    depth -= 1
                    if depth == 0:
                        break
                index += 1
            if depth:
                raise ValueError(f"unbalanced {opening}")
            index += 1
            if index < len(text) and not text[index].isspace():
                raise ValueError(f"text after {closing}")
        else:
            while index < len(text) and not text[index].isspace():
                if text[index] in "{}[]":
                    raise ValueError(f"{text[index]} inside a word")
                index += 1
        words.append(text[start:index])
    return words


def read_collection(word, command):
    """Names of a [command names] word, with or without braces around the names."""
    inner = split_words(word[1:-1]) if word.startswith("[") and word.endswith("]") else []
    if len(inner) != 2 or inner[0] != command:
        raise ValueError(f"{word} is not [{command} ...]")
    names = inner[1]
    if names.startswith("{"):
        names = names[1:-1]
    names = names.split()
    if not names or any(char in name for name in names for char in "{}\\"):
        raise ValueError(f"{word} does not list names or patterns")
    return names


def read_delay(line):
    """Kind, clock, switches, value and ports of one set_input_delay or set_output_delay."""
    words = split_words(line)
    kind = words[0].removeprefix("set_").removesuffix("_delay")
    value = None
    clock = None
    switches = set()
    ports = None
    index = 1
    while index < len(words):
        word = words[index]
        if word == "-clock":
            if clock is not None or index + 1 == len(words):
                raise ValueError("-clock repeated or without a clock")
            index += 1
            clock_word = words[index]
            clock = read_collection(clock_word, "get_clocks") if clock_word.startswith("[") else [clock_word]
            if len(clock) != 1:
                raise ValueError(f"{clock_word} names more than one clock")
            clock = clock[0]
        elif word in DELAY_SWITCHES:
            switches.add(word[1:])
        elif NUMBER.fullmatch(word):
            if value is not None:
                raise ValueError(f"second delay value {word}")
            value = float(word)
        elif word.startswith("[get_ports"):
            if ports is not None:
                raise ValueError("second port list")
            ports = read_collection(word, "get_ports")
        else:
            raise ValueError(f"{word} not understood")
        index += 1
    if value is None or ports is None:
        raise ValueError("delay value or port list missing")
    if {"min", "max"} <= switches or {"rise", "fall"} <= switches:
        raise ValueError("both -min and -max, or both -rise and -fall")
    return kind, clock, switches, value, ports


def read_port_delays(sdc_path):
    """Input and output delays of the written SDC by port name or pattern, each as the
    values set for the rising and the falling data edge of min and of max."""
    delays = {}
    lines = []
    for number, line in enumerate(sdc_path.read_text().splitlines(), start=1):
        if lines and lines[-1][1].endswith("\\"):
            lines[-1][1] = lines[-1][1][:-1] + " " + line
        else:
            lines.append([number, line])
    for number, line in lines:
        line = line.strip()
        if not re.search(r"set_(input|output)_delay\b", line):
            continue
        try:
            if not re.match(r"set_(input|output)_delay\b", line):
                raise ValueError("not at the start of the line")
            kind, _, switches, value, names = read_delay(line)
        except ValueError as error:
            raise ValueError(f"{sdc_path.name}:{number}: delay not understood ({error}): {line}")

        # A delay without -min or -max sets both, and one without -rise or -fall both edges
        bounds = [bound for bound in ("min", "max") if bound in switches] or ["min", "max"]
        edges = [edge for edge in ("rise", "fall") if edge in switches] or ["rise", "fall"]
        for name in names:
            for bound in bounds:
                for edge in edges:
                    port = delays.setdefault(name, {}).setdefault(f"{kind} {bound}", {})
                    port.setdefault(edge, []).append(value)
    return delays


def delays_of(delays, name):
    """Delays that apply to one port, by its own name and by every pattern matching it."""
    found = {}
    for key, kinds in delays.items():
        if key != name:
            pattern = re.escape(key).replace(r"\*", ".*").replace(r"\?", ".")
            if "*" not in key and "?" not in key or not re.fullmatch(pattern, name):
                continue
        for kind, edges in kinds.items():
            for edge, values in edges.items():
                found.setdefault(kind, {}).setdefault(edge, []).extend(values)
    return found


def check_ports(entries, delays, untimed_ports, problems, max_delay_ports=()):
    """Both delays on every port and a timed path of each kind where the port is used, and
    on a port under a maximum delay alone no delay, no minimum path and a met maximum path."""
    untimed = {}
    max_only = {}
    unused = []
    checked = 0
    for key, value in entries:
        fields = value.split()
        if len(fields) != 7 or fields[1] != "arcs" or fields[3] != "min" or fields[5] != "max":
            raise ValueError(f"ports: line not understood: {key} {value}")
        name, direction, arcs = key, fields[0], int(fields[2])
        slacks = {"min": fields[4], "max": fields[6]}
        reason = next((why for pattern, why in untimed_ports if re.fullmatch(pattern, name)), None)
        if reason is not None:
            untimed.setdefault(reason, []).append(name)
            if slacks != {"min": "none", "max": "none"}:
                problems.append(f"port {name} is listed as untimed but has timed paths")
            continue
        reason = next((why for pattern, why in max_delay_ports if re.fullmatch(pattern, name)), None)
        if reason is not None:
            max_only.setdefault(reason, []).append(name)
            if delays_of(delays, name):
                problems.append(f"port {name} is timed by a maximum delay alone but has a port delay")
            if slacks["min"] != "none":
                problems.append(f"port {name} is timed by a maximum delay alone but has a min path")
            if slacks["max"] == "none":
                problems.append(f"{direction} port {name} has no timed max path")
            elif float(slacks["max"]) < 0:
                problems.append(f"{direction} port {name}: negative max slack {slacks['max']} ns")
            continue

        # Require both delays in the constraints
        checked += 1
        set_delays = delays_of(delays, name)
        for kind in ("min", "max"):
            edges = set_delays.get(f"{direction} {kind}", {})
            if not edges:
                problems.append(f"{direction} port {name} has no {kind} {direction} delay")
            elif len(edges) < 2:
                missing = "fall" if "rise" in edges else "rise"
                problems.append(f"{direction} port {name} has no {kind} {direction} delay for its {missing} edge")

        # Require a timed path of each kind unless the port is tied off or unused inside
        if arcs == 0:
            unused.append(name)
            if slacks != {"min": "none", "max": "none"}:
                problems.append(f"port {name} has no path inside but has timed paths")
            continue
        for kind, slack in slacks.items():
            if slack == "none":
                problems.append(f"{direction} port {name} has no timed {kind} path")
            elif float(slack) < 0:
                problems.append(f"{direction} port {name}: negative {kind} slack {slack} ns")
    print(f"  ports with min and max delay checked: {checked}")
    if unused:
        print(f"  tied off or unused inside, delays set but no path: {' '.join(unused)}")
    for reason, names in untimed.items():
        print(f"  no delay, {reason}: {' '.join(names)}")
    for reason, names in max_only.items():
        print(f"  maximum delay alone, {reason}: {' '.join(names)}")
    if checked == 0:
        problems.append("no port was checked")


def check_offset_delays(entries, delays, offset_delays, problems):
    """Minimum delays that carry the memory domain clock offset on the bus and chain ports."""
    ports = [key for key, _ in entries]
    for pattern, kind, limit in offset_delays:
        names = [name for name in ports if re.fullmatch(pattern, name)]
        if not names:
            problems.append(f"no port matches {pattern}, so its clock offset is not checked")
            continue
        for name in names:
            values = [value for edge in delays_of(delays, name).get(kind, {}).values() for value in edge]
            if not values:
                problems.append(f"port {name} has no {kind} delay for the clock offset")
            elif max(values) > limit + 1e-6:
                problems.append(f"port {name}: {kind} delay {max(values):.3f} ns, at most "
                                f"{limit:.3f} ns carries the memory clock offset")
        print(f"  {kind} delay at most {limit:.1f} ns (memory clock offset): {len(names)} ports")


def summarize(sections, delays, mode, build, expected_macros):
    problems = []
    clock_periods = mode["clocks"]
    domain_clocks = mode["domain_clocks"]
    groups = (*clock_periods, *([domain_clocks] if domain_clocks else []), "all")
    required = ["clocks", "cells", "area", "route", "ports", "end"]
    required += [f"{check} {clock} {corner}" for check in CHECKS for corner in CORNERS
                 for clock in groups]
    missing = [name for name in required if name not in sections]
    if missing:
        return [f"report section missing: {name}" for name in missing]

    # Check the clock periods
    periods = {}
    for key, value in sections["clocks"]:
        periods[key] = float(value.split()[0])
    for clock, period in clock_periods.items():
        if clock not in periods:
            problems.append(f"clock {clock} is not defined")
        elif abs(periods[clock] - period) > 1e-6:
            problems.append(f"clock {clock} has period {periods[clock]} ns, {period} ns required")

    # Require the CUT domain clocks as generated clocks, and no other clock
    # OpenSTA gives a generated clock no period property, so the period is not compared.
    kinds = {key: value.split()[-1] for key, value in sections["clocks"]}
    generated = []
    if domain_clocks:
        generated = [name for name in kinds if re.fullmatch(domain_clocks + r"_\d+", name)]
        if not generated:
            problems.append(f"no {domain_clocks} domain clock is defined")
        for clock in generated:
            if kinds[clock] != "generated":
                problems.append(f"clock {clock} is not a generated clock")
    for clock in kinds:
        if clock not in clock_periods and clock not in generated:
            problems.append(f"clock {clock} is not expected, so its paths are not reported")

    # Print size
    cells = read_table(sections["cells"], ("standard", "buffer", "physical", "macro"), "cells")
    area = read_table(sections["area"], ("standard", "macro", "core", "die"), "area")
    core_x, core_y = (float(value) for value in area["core"].split())
    die_x, die_y = (float(value) for value in area["die"].split())
    used = float(area["standard"]) + float(area["macro"])
    print(f"pnr: {mode['title'].format(build=build)}")
    print(f"  standard cells        {int(cells['standard']):>10}")
    print(f"    of them buffers     {int(cells['buffer']):>10}")
    print(f"  fill and decap cells  {int(cells['physical']):>10}")
    print(f"  macros                {int(cells['macro']):>10}")
    print(f"  standard cell area    {float(area['standard']):>10.0f} um2")
    print(f"  macro area            {float(area['macro']):>10.0f} um2")
    print(f"  die                   {die_x:.1f} x {die_y:.1f} um")
    print(f"  core                  {core_x:.1f} x {core_y:.1f} um")
    print(f"  utilization           {100 * used / (core_x * core_y):>9.1f} %")
    if int(cells["macro"]) != expected_macros:
        problems.append(f"{cells['macro']} RAM macros in the layout, {expected_macros} expected")

    # Check the routing
    route = read_table(sections["route"], ("routed", "unrouted"), "route")
    print(f"  routed signal nets    {int(route['routed']):>10}")
    print(f"  unrouted signal nets  {int(route['unrouted']):>10}")
    if int(route["unrouted"]) or not int(route["routed"]):
        names = [value for key, value in sections["route"] if key == "unrouted_net"]
        problems.append(f"{route['unrouted']} signal nets unrouted, first {' '.join(names[:5])}")

    # Print the worst path of each check
    for check in CHECKS:
        for corner in CORNERS:
            for clock in groups:
                name = f"{check} {clock} {corner}"
                path = read_path(sections[name], name)
                if path is None:
                    print(f"  {name:<18} no timed path")
                    problems.append(f"{name}: no timed path, so it is not checked")
                    continue
                report_path(name, path, problems)

    # Print the worst paths into the RAM macro
    for check, corner in (("setup", "slow"), ("hold", "fast")):
        name = f"{check} macro {corner}"
        if name not in sections:
            problems.append(f"report section missing: {name}")
            continue
        path = read_path(sections[name], name)
        if path is None:
            if expected_macros:
                problems.append(f"{name}: no timed path into the RAM macro")
            continue
        report_path(name, path, problems)

    # Check the stream crossings and the ports of the run of one domain at both corners
    if mode["crossings"]:
        for corner in CORNERS:
            name = f"crossings {corner}"
            if name not in sections:
                problems.append(f"report section missing: {name}")
                continue
            check_crossings(sections[name], corner, problems)
        if "domain_ports" not in sections:
            problems.append("report section missing: domain_ports")
        else:
            check_domain_ports(sections["domain_ports"], CORNERS, problems)
        if "monitor_ports" not in sections:
            problems.append("report section missing: monitor_ports")
        else:
            check_monitor_ports(sections["monitor_ports"], CORNERS, problems)

    check_ports(sections["ports"], delays, mode["untimed"], problems, mode["max_delay_only"])
    check_offset_delays(sections["ports"], delays, mode["offset_delays"], problems)
    return problems


def main(argv):
    args = argv[1:]
    mode = DESIGNS["block"]
    if args[:1] == ["--collar"]:
        mode = DESIGNS["collar"]
        args = args[1:]
    if len(args) != 3:
        print("usage: pnr_report.py [--collar] FLOW_DIR BUILD MACROS", file=sys.stderr)
        return 2
    flow_dir, build, expected_macros = Path(args[0]), args[1], int(args[2])
    design = f"{PLATFORM}/{mode['design'].format(build=build)}/base"
    summary_path = flow_dir / "timing" / "summary.txt"
    sdc_path = flow_dir / "timing" / "constraints.sdc"
    metrics_path = flow_dir / "logs" / design / "5_2_route.json"
    drc_path = flow_dir / "reports" / design / "5_route_drc.rpt"
    for path in (summary_path, sdc_path, metrics_path, drc_path):
        if not path.is_file():
            print(f"pnr: {path} not found", file=sys.stderr)
            return 1

    problems = []
    try:
        delays = read_port_delays(sdc_path)
        problems += summarize(read_sections(summary_path.read_text().splitlines()), delays, mode,
                              build, expected_macros)

        # Check the detailed router's violations in its metrics and its report
        metrics = json.loads(metrics_path.read_text())
        if DRC_METRIC not in metrics:
            raise ValueError(f"{metrics_path.name}: {DRC_METRIC} missing")
        drc_metric = int(metrics[DRC_METRIC])
        drc_listed = read_drc_count(drc_path)
        print(f"  router DRC violations {drc_metric:>10} (report lists {drc_listed})")
        if drc_metric or drc_listed:
            problems.append(f"{max(drc_metric, drc_listed)} router DRC violations")

        # Print the run time of each stage
        logs = [path for path in sorted((flow_dir / "logs" / design).glob("[1-6]_*.log"))
                if not path.name.endswith(".tmp.log")]
        total = 0.0
        for stage, prefix in STAGES.items():
            stage_logs = [path for path in logs if path.name.startswith(prefix)]
            if not stage_logs:
                raise ValueError(f"no {stage} log in {flow_dir / 'logs' / design}")
            seconds = sum(read_elapsed(path) for path in stage_logs)
            total += seconds
            print(f"  run time {stage:<15} {seconds / 60:8.1f} min")
        print(f"  run time total          {total / 60:8.1f} min")
    except (ValueError, OSError) as error:
        problems.append(str(error))

    for problem in problems:
        print(f"pnr: error: {problem}", file=sys.stderr)
    if problems:
        return 1
    print("pnr: every net routed, no router DRC violation, no negative slack at either corner")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
