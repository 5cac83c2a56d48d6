#!/usr/bin/env python3

import json
import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
PLATFORM = "ihp-sg13g2"
VARIANT = "base"
SDC = Path(__file__).resolve().parent / "bat_olt.sdc"
RESETS = {"i_rst_n", "i_presetn"}
SIGNAL_DETECT = {"i_pma_sd", "i_pma_rx_sd"}
SDC_COMMANDS = {
    "create_clock", "current_design", "set_clock_uncertainty", "set_propagated_clock",
    "set_input_delay", "set_output_delay", "set_driving_cell", "set_load", "set_false_path",
}


class Miss(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise Miss(f"missing report {path}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise Miss(f"{path} does not parse: {error}") from error


def metric(data, key, path):
    if key not in data:
        raise Miss(f"{path} has no {key}")
    return data[key]


def read_signoff(path):
    if not path.is_file():
        raise Miss(f"missing report {path}")
    figures = {}
    patterns = (
        (r"(setup_slack|hold_slack) (\w+) (-?\d+\.\d+)", lambda m: ((m[1], m[2]), float(m[3]))),
        (r"(signal_nets|unrouted_nets|wiring_faults|power_grid_faults) (\d+)", lambda m: (m[1], int(m[2]))),
    )
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for pattern, take in patterns:
            match = re.fullmatch(pattern, line)
            if match:
                key, value = take(match)
                figures[key] = value
                break
        else:
            raise Miss(f"{path}:{number}: line not parsed: {line!r}")
    return figures


def port_bits(netlist, unit):
    """Port bits of the unit's module, by direction."""
    if not netlist.is_file():
        raise Miss(f"missing netlist {netlist}")
    text = netlist.read_text()
    start = re.search(rf"^module {re.escape(unit)}\b", text, re.M)
    if not start:
        raise Miss(f"{netlist} has no module {unit}")
    end = text.find("endmodule", start.end())
    bits = {"input": set(), "output": set()}
    declaration = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+|\\\S+)\s*;", re.M)
    for match in declaration.finditer(text, start.end(), end):
        direction, high, low, name = match.groups()
        if high is None:
            bits[direction].add(name)
        else:
            step = 1 if int(high) >= int(low) else -1
            for index in range(int(low), int(high) + step, step):
                bits[direction].add(f"{name}[{index}]")
    if not bits["input"] and not bits["output"]:
        raise Miss(f"{netlist} declares no ports for {unit}")
    return bits


def sdc_commands(sdc):
    """Commands of an SDC with their first line, as write_sdc breaks long ones."""
    command, start = "", 0
    for number, line in enumerate(sdc.read_text().splitlines(), 1):
        if not command:
            start = number
        if line.endswith("\\"):
            command += line[:-1].rstrip() + " "
            continue
        yield start, command + line.strip() if command else line
        command = ""
    if command:
        yield start, command.rstrip()


def port_delays(sdc):
    """Ports that carry each kind of delay in the flow's final SDC."""
    if not sdc.is_file():
        raise Miss(f"missing constraints {sdc}")
    found = {}
    clocks = set()
    exceptions = []
    for number, line in sdc_commands(sdc):
        if line.startswith("create_clock"):
            match = re.search(r"\[get_ports \{?([^}\]]+)\}?\]", line)
            if not match:
                raise Miss(f"{sdc}:{number}: clock port not parsed")
            clocks.update(match[1].split())
        command = line.split(maxsplit=1)[0] if line.strip() else ""
        if command and not command.startswith("#") and command not in SDC_COMMANDS:
            raise Miss(f"{sdc}:{number}: unexpected command {command}")
        if command == "set_false_path":
            if re.search(r"\b(i_rst_n|i_presetn)\b", line):
                raise Miss(f"{sdc}:{number}: the reset paths are not timed at the end")
            exceptions.append((number, false_path(sdc, number, line)))
        if not re.match(r"set_(input|output)_delay\b", line):
            continue
        match = re.fullmatch(
            r"set_(input|output)_delay (-?[\d.]+) -clock \[get_clocks \{\w+\}\] "
            r"(-min|-max)(?: -add_delay)? \[get_ports \{([^}]+)\}\]",
            line,
        )
        if not match:
            raise Miss(f"{sdc}:{number}: delay not parsed: {line!r}")
        direction, value, bound, ports = match.groups()
        for port in ports.split():
            found.setdefault((direction, bound[1:]), {})[port] = float(value)
    return found, clocks, exceptions


def false_path(sdc, number, line):
    """A false path as (hold only, from ports, to ports)."""
    match = re.fullmatch(r"set_false_path( -hold)? -from (.+?)(?: -to (.+))?", " ".join(line.split()))
    if not match:
        raise Miss(f"{sdc}:{number}: false path not parsed")
    hold, start, end = match.groups()
    ports = lambda text: set(re.findall(r"\[get_ports \{([^}]+)\}\]", text or ""))
    return bool(hold), ports(start), ports(end)


def hold_budget(sdc):
    """The minimum input and output delays that the shared SDC sets."""
    budget = {}
    for name, direction in (("in_min", "input"), ("reset_min", "reset"), ("out_min", "output")):
        match = re.search(rf"^set {name} (-?[\d.]+)$", sdc.read_text(), re.M)
        if not match:
            raise Miss(f"{sdc} sets no {name}")
        budget[direction] = float(match[1])
    return budget


# A unit passes with every signal net routed and free of wiring faults, both
# supply nets joined, no router DRC violation, no negative setup or hold slack
# at either corner, and a minimum and a maximum delay on every port but the
# clock.
def check(flow_dir, unit):
    logs = flow_dir / "logs" / PLATFORM / unit / VARIANT
    reports = flow_dir / "reports" / PLATFORM / unit / VARIANT
    results = flow_dir / "results" / PLATFORM / unit / VARIANT
    misses = []

    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    drc = metric(route, "detailedroute__route__drc_errors", route_path)
    if drc != 0:
        misses.append(f"{drc} router DRC violations")

    final_path = logs / "6_report.json"
    final = read_json(final_path)
    cells = metric(final, "finish__design__instance__count__stdcell", final_path)
    area = metric(final, "finish__design__instance__area__stdcell", final_path)
    macros = metric(final, "finish__design__instance__count__macros", final_path)
    macro_area = metric(final, "finish__design__instance__area__macros", final_path)
    utilisation = metric(final, "finish__design__instance__utilization", final_path)
    die = metric(final, "finish__design__die__area", final_path)

    figures = read_signoff(reports / "6_signoff.rpt")
    for key in ("signal_nets", "unrouted_nets", "wiring_faults", "power_grid_faults"):
        if key not in figures:
            raise Miss(f"6_signoff.rpt has no {key}")
    if figures["unrouted_nets"]:
        misses.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["wiring_faults"]:
        misses.append(f"{figures['wiring_faults']} wiring faults")
    if figures["power_grid_faults"]:
        misses.append(f"{figures['power_grid_faults']} supply nets not joined")
    slacks = []
    for corner in CORNERS:
        for kind in ("setup_slack", "hold_slack"):
            if (kind, corner) not in figures:
                raise Miss(f"6_signoff.rpt has no {kind} at {corner}")
            value = figures[(kind, corner)]
            slacks.append(f"{kind.split('_')[0]} {corner} {value:.3f}")
            if value < 0:
                misses.append(f"negative {kind.replace('_', ' ')} {value:.3f} ns at {corner}")

    bits = port_bits(results / "6_final.v", unit)
    delays, clocks, exceptions = port_delays(results / "6_final.sdc")
    if not clocks:
        misses.append("no clock in the final constraints")
    for direction in ("input", "output"):
        for bound in ("min", "max"):
            missing = bits[direction] - clocks - delays.get((direction, bound), {}).keys()
            if missing:
                names = ", ".join(sorted(missing)[:5])
                misses.append(f"{len(missing)} {direction}s without a {bound} delay ({names})")

    # The only exceptions are the cut of signal detect and the hold cut of the
    # paths straight through the unit, each exactly as the SDC states it.
    data_inputs = bits["input"] - clocks - RESETS
    for number, (hold, start, end) in exceptions:
        through = hold and start == data_inputs and end == bits["output"]
        detect = not hold and not end and start and start <= SIGNAL_DETECT
        if not (through or detect):
            misses.append(f"6_final.sdc:{number}: an exception that the SDC does not set")

    # The hold budget holds only if both sides of a path between units keep
    # the shared minimum delays, so a flow step that changed one fails here.
    budget = hold_budget(SDC)
    for direction, limit in budget.items():
        side = "output" if direction == "output" else "input"
        changed = sorted(port for port, value in delays.get((side, "min"), {}).items()
                         if (port in RESETS) == (direction == "reset") and abs(value - limit) > 1e-4)
        if changed:
            names = ", ".join(changed[:5])
            misses.append(f"{len(changed)} {direction}s with a min delay other than {limit} ns ({names})")

    print(
        f"layout {unit}: {cells} cells, {macros} macros, area {area + macro_area:.0f} um2 "
        f"(macros {macro_area:.0f}) on a die of {die:.0f} um2, utilisation {utilisation:.3f}; "
        f"{', '.join(slacks)} ns; DRC {drc}; "
        f"{figures['signal_nets'] - figures['unrouted_nets']} of {figures['signal_nets']} nets routed"
    )
    return misses


def main():
    if len(sys.argv) != 3:
        print("usage: check_layout.py FLOW_DIR UNIT", file=sys.stderr)
        return 2
    flow_dir, unit = Path(sys.argv[1]), sys.argv[2]
    try:
        misses = check(flow_dir, unit)
    except Miss as miss:
        misses = [str(miss)]
    for miss in misses:
        print(f"layout {unit}: FAIL {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
