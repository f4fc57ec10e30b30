#!/usr/bin/env python3
"""Layout sign-off figures of one unit."""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class Missing(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    return json.loads(path.read_text())


def metric(metrics, key, path):
    if key not in metrics:
        raise Missing(f"no {key} in {path}")
    return metrics[key]


def read_signoff(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or set(line.strip()) <= {"-"} or words[0] == "Group":
            continue
        if words[0] == "design":
            continue
        if words[0] == "section":
            current = tuple(words[1:])
            sections[current] = {}
            continue
        if current is None or len(words) != 2:
            raise Missing(f"unparsed line in {path}: {line}")
        sections[current][words[0]] = words[1]
    return sections


def read_ports(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    ports = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or words[0] not in ("input", "output", "inout"):
            raise Missing(f"unparsed line in {path}: {line}")
        ports[words[1]] = words[0]
    if not ports:
        raise Missing(f"no ports in {path}")
    return ports


def port_names(line):
    return [name for group in re.findall(r"\[get_ports \{([^}]*)\}\]", line) for name in group.split()]


def read_port_delays(path):
    if not path.is_file():
        raise Missing(f"no report {path}")
    clocks = set()
    delays = {"input": {}, "output": {}}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "create_clock":
            clocks.update(port_names(line))
        elif words[0] in ("set_input_delay", "set_output_delay"):
            kind = "input" if words[0] == "set_input_delay" else "output"
            names = port_names(line)
            if not names:
                raise Missing(f"unparsed line in {path}: {line}")
            bounds = {bound for bound in ("min", "max") if f"-{bound}" in words} or {"min", "max"}
            for name in names:
                delays[kind].setdefault(name, set()).update(bounds)
    return clocks, delays


def check_port_delays(ports, clocks, delays):
    lacking = []
    for name, direction in sorted(ports.items()):
        if direction == "input" and name in clocks:
            continue
        kind = "output" if direction == "output" else "input"
        have = delays[kind].get(name, set())
        for bound in ("min", "max"):
            if bound not in have:
                lacking.append(f"{name} ({bound})")
    return lacking


def print_table(summary_path):
    path = Path(summary_path)
    if not path.is_file():
        print(f"check_layout: no summary {path}", file=sys.stderr)
        return 1
    columns = ("cells", "area_um2", "utilization", "setup_WC_ps", "setup_BC_ps",
               "hold_WC_ps", "hold_BC_ps", "drc", "unrouted")
    print(f"{'unit':<14}" + "".join(f"{column:>13}" for column in columns) + "  verdict")
    for line in path.read_text().splitlines():
        row = json.loads(line)
        cells = "".join(f"{str(row.get(column, '-')):>13}" for column in columns)
        verdict = "; ".join(row["failures"]) if row["failures"] else "passed"
        print(f"{row['unit']:<14}{cells}  {verdict}")
    return 0


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--table":
        return print_table(sys.argv[2])
    if len(sys.argv) < 3:
        print("usage: check_layout.py FLOW_DIR UNIT [SUMMARY] | --table SUMMARY", file=sys.stderr)
        return 2
    flow_dir = Path(sys.argv[1])
    unit = sys.argv[2]
    reports = flow_dir / "reports" / "asap7" / unit / "base"
    logs = flow_dir / "logs" / "asap7" / unit / "base"
    failures = []
    figures = {"unit": unit}

    try:
        # Read area, cells and utilization after fill
        finish_path = logs / "6_report.json"
        finish = read_json(finish_path)
        figures["area_um2"] = metric(finish, "finish__design__instance__area__stdcell", finish_path)
        figures["cells"] = metric(finish, "finish__design__instance__count__stdcell", finish_path)
        figures["utilization"] = metric(finish, "finish__design__instance__utilization", finish_path)

        # Read the router's violation count
        route_path = logs / "5_2_route.json"
        route = read_json(route_path)
        figures["drc"] = metric(route, "detailedroute__route__drc_errors", route_path)
        drc_path = reports / "5_route_drc.rpt"
        if not drc_path.is_file():
            raise Missing(f"no report {drc_path}")
        listed = len(re.findall(r"^\s*violation type", drc_path.read_text(), re.M))
        if figures["drc"] != 0 or listed != 0:
            failures.append(f"{figures['drc']} router DRC violations ({listed} listed in {drc_path})")

        # Read the slack of each corner and the routing count
        signoff_path = reports / "6_signoff.rpt"
        sections = read_signoff(signoff_path)
        for check in CHECKS:
            for corner in CORNERS:
                groups = sections.get((check, corner))
                if not groups:
                    raise Missing(f"no {check} slack of corner {corner} in {signoff_path}")
                slack = min(float(value) for value in groups.values())
                figures[f"{check}_{corner}_ps"] = slack
                if slack < 0:
                    failures.append(f"{check} slack {slack:.1f} ps at {corner}")
        routing = sections.get(("routing",))
        if not routing or "unrouted_nets" not in routing or "signal_nets" not in routing:
            raise Missing(f"no routing section in {signoff_path}")
        figures["nets"] = int(routing["signal_nets"])
        figures["unrouted"] = int(routing["unrouted_nets"])
        if figures["nets"] == 0 or figures["unrouted"] != 0:
            failures.append(f"{figures['unrouted']} of {figures['nets']} signal nets unrouted")

        # Check that every port but the clock has a minimum and a maximum delay
        ports = read_ports(reports / "6_signoff_ports.rpt")
        clocks, delays = read_port_delays(reports / "6_signoff.sdc")
        lacking = check_port_delays(ports, clocks, delays)
        figures["ports"] = len(ports)
        figures["ports_lacking_delay"] = len(lacking)
        if lacking:
            failures.append(f"{len(lacking)} port delays missing, such as {', '.join(lacking[:5])}")

        # Check that the worst paths were written
        paths_path = reports / "6_signoff_paths.rpt"
        if not paths_path.is_file() or paths_path.stat().st_size == 0:
            raise Missing(f"no report {paths_path}")
    except (Missing, ValueError, json.JSONDecodeError) as error:
        failures.append(str(error))

    # Print the figures and the verdict
    for key, value in figures.items():
        print(f"check_layout: {unit} {key} {value}")
    if len(sys.argv) > 3:
        with open(sys.argv[3], "a") as summary:
            summary.write(json.dumps({**figures, "failures": failures}) + "\n")
    for failure in failures:
        print(f"check_layout: {unit} FAIL {failure}", file=sys.stderr)
    if failures:
        return 1
    print(f"check_layout: {unit} passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
