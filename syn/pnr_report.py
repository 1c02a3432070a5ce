#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : read the layout reports and judge the run
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")

# The stated clock, which every layout is timed at
CLOCK_PERIOD_PS = 2200.0


class ReportError(Exception):
    pass


def sections(text):
    """Split the timing log at its '== name' lines."""
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def need(found, name):
    if name not in found:
        raise ReportError(f"missing section '{name}'")
    return found[name]


def parse_slack(text, what):
    """A slack printed as -0.000 is a violation below the last digit."""
    value = parse_number(text, what)
    if text.startswith("-") and value == 0:
        value = -0.0001
    return value


def parse_number(text, what):
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"cannot parse {what}: '{text}'") from error


# ============================================================================
# Timing log
# ============================================================================


def read_sta(path):
    text = Path(path).read_text()
    found = sections(text)
    if "end" not in found:
        raise ReportError(f"{path} stops before its last section")
    if not re.search(r"^ time 1ps$", text, re.M):
        raise ReportError(f"{path} does not time in picoseconds")
    result = {}

    area_lines = [line for line in need(found, "area") if line.strip()]
    match = re.fullmatch(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.", area_lines[0]) \
        if len(area_lines) == 1 else None
    if not match:
        raise ReportError(f"cannot parse the area section: {area_lines}")
    result["area"] = float(match.group(1))
    result["utilization"] = float(match.group(2))

    for line in need(found, "cells"):
        match = re.fullmatch(r"(cells|macros) (\d+)", line)
        if not match:
            raise ReportError(f"cannot parse cell line '{line}'")
        result[match.group(1)] = int(match.group(2))
    if "cells" not in result or "macros" not in result:
        raise ReportError("cell or macro count missing")

    unrouted_names = []
    for line in need(found, "routing"):
        if line.startswith("unrouted net "):
            unrouted_names.append(line.split(" ", 2)[2])
            continue
        match = re.fullmatch(r"unrouted (\d+)", line)
        if not match:
            raise ReportError(f"cannot parse routing line '{line}'")
        result["unrouted"] = int(match.group(1))
    if "unrouted" not in result:
        raise ReportError("unrouted net count missing")
    result["unrouted_names"] = unrouted_names

    # check_setup prints nothing when every endpoint is timed
    result["unconstrained"] = [line.strip() for line in need(found, "unconstrained") if line.strip()]

    ports = {}
    for line in need(found, "ports"):
        match = re.fullmatch(r"port (\S+) (input|output|bidirect|power|ground)", line)
        if not match:
            raise ReportError(f"cannot parse port line '{line}'")
        if match.group(2) == "bidirect":
            raise ReportError(f"bidirectional port {match.group(1)} has no delay rule")
        if match.group(2) in ("input", "output"):
            ports[match.group(1)] = match.group(2)
    if not ports:
        raise ReportError("no ports listed")
    result["ports"] = ports

    for corner in CORNERS:
        for delay in ("max", "min"):
            # One row per path group under a header, the worst is kept
            values = []
            for line in need(found, f"{delay} {corner}"):
                if not line.strip() or re.fullmatch(r"Group\s+Slack|-+", line.strip()):
                    continue
                match = re.fullmatch(r"(\S+)\s+(-?[\d.]+)", line.strip())
                if not match:
                    raise ReportError(f"cannot parse {delay} {corner} slack line '{line}'")
                values.append(parse_slack(match.group(2), f"{delay} {corner} slack"))
            if not values:
                raise ReportError(f"no {delay} slack at {corner}")
            result[f"slack_{delay}_{corner}"] = min(values)

    for line in need(found, "tns"):
        match = re.fullmatch(r"tns (max|min) (-?[\d.]+)", line.strip())
        if not match:
            raise ReportError(f"cannot parse tns line '{line}'")
        result[f"tns_{match.group(1)}"] = float(match.group(2))
    if "tns_max" not in result or "tns_min" not in result:
        raise ReportError("tns missing")

    for corner in CORNERS:
        result[f"setup_paths_{corner}"] = need(found, f"setup {corner} paths")
        result[f"hold_paths_{corner}"] = need(found, f"hold {corner} paths")
    return result


# ============================================================================
# Port delays in the final constraints
# ============================================================================


def read_clocks(path):
    """Clock periods of the final constraints, which must all be the stated clock."""
    text = Path(path).read_text().replace("\\\n", " ")
    clocks = {}
    for line in text.splitlines():
        words = line.split()
        if not words or words[0] != "create_clock":
            continue
        name = re.search(r"-name (\S+)", line)
        period = re.search(r"-period (\S+)", line)
        if not name or not period:
            raise ReportError(f"cannot parse clock line '{line}'")
        clocks[name.group(1)] = parse_number(period.group(1), "clock period")
    if "clk" not in clocks:
        raise ReportError(f"no clock clk in {path}")
    return [f"{name} {period:g} ps" for name, period in clocks.items() if period != CLOCK_PERIOD_PS]


def read_port_delays(path, ports):
    """Ports that carry a minimum and a maximum delay, by command."""
    text = Path(path).read_text().replace("\\\n", " ")
    seen = {"set_input_delay": {"min": set(), "max": set()},
            "set_output_delay": {"min": set(), "max": set()}}
    for line in text.splitlines():
        words = line.split()
        if not words or words[0] not in seen:
            continue
        names = set()
        for group in re.findall(r"get_ports \{([^}]*)\}", line):
            names.update(group.split())
        for group in re.findall(r"get_ports (\S+?)\]", line):
            if not group.startswith("{"):
                names.add(group)
        if not names:
            raise ReportError(f"cannot parse constraint line '{line}'")
        unknown = names - set(ports)
        if unknown:
            raise ReportError(f"constraint names unknown ports {sorted(unknown)[:5]}")
        flags = [flag for flag in ("min", "max") if f"-{flag}" in words]
        for flag in flags or ("min", "max"):
            seen[words[0]][flag] |= names
    missing = []
    for name, direction in ports.items():
        if name == "clk":
            continue
        command = "set_input_delay" if direction == "input" else "set_output_delay"
        for flag in ("min", "max"):
            if name not in seen[command][flag]:
                missing.append(f"{name} -{flag}")
    return missing


# ============================================================================
# Synthesis, routing and run time
# ============================================================================


def read_synth_cells(path, top):
    """Cells of the top, submodules included."""
    blocks = {}
    name = None
    for line in Path(path).read_text().splitlines():
        match = re.fullmatch(r"=== (.+) ===", line.strip())
        if match:
            name = match.group(1)
            blocks[name] = []
        elif name is not None:
            blocks[name].append(line.split())
    # A top with submodules is summed in the hierarchy block, a flat one
    # counts its cells in its own block
    if "design hierarchy" in blocks:
        rows, label = blocks["design hierarchy"], top
    else:
        rows, label = blocks.get(top, []), "cells"
    for words in rows:
        if len(words) >= 2 and words[-1] == label and words[0].isdigit():
            return int(words[0])
    raise ReportError(f"no cell count for {top} in {path}")


def read_drc(path):
    counts = re.findall(r"Number of violations = (\d+)", Path(path).read_text())
    if not counts:
        raise ReportError(f"no violation count in {path}")
    return int(counts[-1])


def read_run_time(logs):
    total = 0.0
    stages = 0
    for log in sorted(Path(logs).glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.", line)
            if not match:
                raise ReportError(f"cannot parse run time line '{line}' in {log}")
            hours = int(match.group(1) or 0)
            total += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
            stages += 1
    if stages == 0:
        raise ReportError(f"no run times in {logs}")
    return total, stages


# ============================================================================
# Report
# ============================================================================

COLUMNS = (
    ("Unit", 22), ("Cells synth", 11), ("Cells layout", 12), ("Macros", 6), ("Area um2", 9),
    ("Util %", 6), ("Setup WC", 8), ("Setup BC", 8), ("Hold WC", 8), ("Hold BC", 8),
    ("TNS ps", 9), ("THS ps", 9), ("DRC", 5),
    ("Unrouted", 8), ("Time min", 8), ("Result", 0),
)


def row(values):
    return "  ".join(f"{value:<{width}}" if width else f"{value}"
                     for value, (_, width) in zip(values, COLUMNS))


def header():
    return row([name for name, _ in COLUMNS])


def failed_row(name, reason):
    return row([name] + ["-"] * (len(COLUMNS) - 2) + [f"FAIL {reason}"])


def judge(args):
    for path in (args.sta, args.sdc, args.synth_stat, args.route_log, args.wall, args.paths):
        if not Path(path).is_file() or Path(path).stat().st_size == 0:
            raise ReportError(f"missing report {path}")

    sta = read_sta(args.sta)
    missing_delays = read_port_delays(args.sdc, sta["ports"])
    wrong_clocks = read_clocks(args.sdc)
    synth_cells = read_synth_cells(args.synth_stat, args.design)
    drc = read_drc(args.route_log)
    stage_seconds, stages = read_run_time(args.logs)
    wall = parse_number(Path(args.wall).read_text().strip(), "wall time")

    problems = []
    if sta["unrouted"]:
        problems.append(f"{sta['unrouted']} unrouted nets")
    if drc:
        problems.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        if sta[f"slack_max_{corner}"] < 0:
            problems.append(f"setup slack {sta[f'slack_max_{corner}']} ps at {corner}")
        if sta[f"slack_min_{corner}"] < 0:
            problems.append(f"hold slack {sta[f'slack_min_{corner}']} ps at {corner}")
    # A violation smaller than the last printed digit shows as a zero slack,
    # but its endpoint is still marked
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if any("VIOLATED" in line for line in sta[f"{check}_paths_{corner}"]):
                problems.append(f"{check} endpoint violated at {corner}")
    if missing_delays:
        problems.append(f"ports without min or max delay: {missing_delays[:5]}")
    if wrong_clocks:
        problems.append(f"clocks not at {CLOCK_PERIOD_PS:g} ps: {wrong_clocks}")
    if sta["unconstrained"]:
        problems.append(f"timing check: {'; '.join(sta['unconstrained'][:3])}")
    verdict = "FAIL " + "; ".join(problems) if problems else "PASS"

    rows = [
        ("Unit", f"{args.top}, {args.variant} variant"),
        ("Size", args.size),
        ("Cells after synthesis", f"{synth_cells}"),
        ("Cells after layout", f"{sta['cells']} ({sta['macros']} macros)"),
        ("Area (um2)", f"{sta['area']:.0f}"),
        ("Utilization (%)", f"{sta['utilization']:.1f}"),
        ("Worst setup slack WC (ps)", f"{sta['slack_max_WC']:.1f}"),
        ("Worst setup slack BC (ps)", f"{sta['slack_max_BC']:.1f}"),
        ("Worst hold slack WC (ps)", f"{sta['slack_min_WC']:.1f}"),
        ("Worst hold slack BC (ps)", f"{sta['slack_min_BC']:.1f}"),
        ("Total negative setup slack, all corners (ps)", f"{sta['tns_max']:.1f}"),
        ("Total negative hold slack, all corners (ps)", f"{sta['tns_min']:.1f}"),
        ("Router DRC violations", f"{drc}"),
        ("Unrouted nets", f"{sta['unrouted']}"),
        ("Ports without min or max delay", f"{len(missing_delays)}"),
        ("Timing check findings", f"{len(sta['unconstrained'])}"),
        ("Run time, stages (min)", f"{stage_seconds / 60:.1f} over {stages} steps"),
        ("Run time, wall (min)", f"{wall / 60:.1f}"),
    ]
    details = [f"== {args.top} layout at {CLOCK_PERIOD_PS:,.0f} ps"]
    details += [f"{label:44} {value}" for label, value in rows]
    for corner in CORNERS:
        details.append(f"== worst setup endpoints, {corner}")
        details += [line for line in sta[f"setup_paths_{corner}"] if line.strip()]
        details.append(f"== worst hold endpoints, {corner}")
        details += [line for line in sta[f"hold_paths_{corner}"] if line.strip()]
    details.append(f"full worst paths in {args.paths}")
    details.append(verdict)
    Path(args.details).write_text("\n".join(details) + "\n")

    line = row([f"{args.variant} {args.top}", synth_cells, sta["cells"], sta["macros"],
                f"{sta['area']:.0f}", f"{sta['utilization']:.1f}",
                *(f"{sta[f'slack_{delay}_{corner}']:.1f}"
                  for delay in ("max", "min") for corner in CORNERS),
                f"{sta['tns_max']:.1f}", f"{sta['tns_min']:.1f}", drc, sta["unrouted"],
                f"{wall / 60:.1f}", verdict])
    return line, not problems


# ============================================================================
# Synthesis and floorplan only
# ============================================================================

EARLY_COLUMNS = (
    ("Unit", 22), ("Size", 17), ("Step", 9), ("Cells synth", 11), ("Macros", 24),
    ("Die um", 13), ("Util %", 6), ("Time min", 8), ("Result", 0),
)


def early_row(values):
    return "  ".join(f"{value:<{width}}" if width else f"{value}"
                     for value, (_, width) in zip(values, EARLY_COLUMNS))


def read_synth_macros(path, top):
    """Macro masters and their counts, submodules included."""
    blocks = {}
    name = None
    for line in Path(path).read_text().splitlines():
        match = re.fullmatch(r"=== (.+) ===", line.strip())
        if match:
            name = match.group(1)
            blocks[name] = []
        elif name is not None:
            blocks[name].append(line.split())
    rows = blocks.get("design hierarchy", blocks.get(top))
    if rows is None:
        raise ReportError(f"no cell list for {top} in {path}")
    return {words[-1]: int(words[0]) for words in rows
            if len(words) >= 2 and words[0].isdigit() and words[-1].startswith("fake")}


def read_floorplan(path):
    text = Path(path).read_text()
    found = sections(text)
    if "end" not in found:
        raise ReportError(f"{path} stops before its last section")
    result = {}
    for line in need(found, "floorplan"):
        words = line.split()
        if not words:
            continue
        if words[0] == "die" and len(words) == 3:
            result["die"] = (parse_number(words[1], "die width"), parse_number(words[2], "die height"))
        elif words[0] in ("macros", "unplaced") and len(words) == 2:
            result[words[0]] = int(parse_number(words[1], words[0]))
        else:
            match = re.fullmatch(r"Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.", line.strip())
            if not match:
                raise ReportError(f"cannot parse floorplan line '{line}'")
            result["utilization"] = float(match.group(2))
    for key in ("die", "macros", "unplaced", "utilization"):
        if key not in result:
            raise ReportError(f"{key} missing in {path}")
    return result


def early(argv):
    parser = argparse.ArgumentParser(prog="pnr_report.py early")
    for name in ("variant", "top", "design", "size", "mode", "synth-stat", "wall", "result"):
        parser.add_argument(f"--{name}", required=True)
    parser.add_argument("--floorplan")
    args = parser.parse_args(argv)

    name = f"{args.variant} {args.top}"
    try:
        for path in (args.synth_stat, args.wall):
            if not Path(path).is_file() or Path(path).stat().st_size == 0:
                raise ReportError(f"missing report {path}")
        cells = read_synth_cells(args.synth_stat, args.design)
        macros = read_synth_macros(args.synth_stat, args.design)
        wall = parse_number(Path(args.wall).read_text().strip(), "wall time")
        macro_text = ", ".join(f"{count} {master}" for master, count in sorted(macros.items())) or "0"
        die, utilization, verdict = "-", "-", "PASS"
        if args.mode == "floorplan":
            if not args.floorplan:
                raise ReportError("no floorplan report given")
            floorplan = read_floorplan(args.floorplan)
            die = f"{floorplan['die'][0]:.0f} x {floorplan['die'][1]:.0f}"
            utilization = f"{floorplan['utilization']:.1f}"
            if floorplan["macros"] != sum(macros.values()):
                verdict = (f"FAIL {floorplan['macros']} macros in the floorplan, "
                           f"{sum(macros.values())} after synthesis")
            elif floorplan["unplaced"]:
                verdict = f"FAIL {floorplan['unplaced']} macros unplaced"
        line = early_row([name, args.size, args.mode, cells, macro_text, die, utilization,
                          f"{wall / 60:.1f}", verdict])
        passed = verdict == "PASS"
    except ReportError as error:
        line = early_row([name] + ["-"] * (len(EARLY_COLUMNS) - 2) + [f"FAIL pnr_report: {error}"])
        passed = False
    Path(args.result).write_text(line + "\n")
    print(line)
    return 0 if passed else 1


def early_summary(results):
    """One line per unit after synthesis or floorplan, a missing result is a failure."""
    lines = []
    passed = 0
    for path in results:
        path = Path(path)
        text = path.read_text().strip() if path.is_file() else ""
        if len(text.splitlines()) != 1 or re.search(r"\s(PASS|FAIL)\b", text) is None:
            name = f"{path.parent.parent.name} {path.parent.name}"
            lines.append(early_row([name] + ["-"] * (len(EARLY_COLUMNS) - 2)
                                   + [f"FAIL no result in {path}"]))
            continue
        lines.append(text)
        if re.search(r"\sPASS$", text):
            passed += 1
    print(early_row([name for name, _ in EARLY_COLUMNS]))
    print("\n".join(lines))
    verdict = "PASS" if passed == len(results) and results else "FAIL"
    print(f"pnr: {passed} of {len(results)} units passed their early step, {verdict}")
    return 0 if verdict == "PASS" else 1


def summary(results):
    """One line per unit, a missing result is a failure."""
    lines = []
    passed = 0
    for path in results:
        path = Path(path)
        name = f"{path.parent.parent.name} {path.parent.name}"
        text = path.read_text().strip() if path.is_file() else ""
        if len(text.splitlines()) != 1:
            lines.append(failed_row(name, f"no result in {path}"))
            continue
        lines.append(text)
        if re.search(r"\s(PASS|FAIL)\b", text) is None:
            lines[-1] = failed_row(name, f"cannot parse result line in {path}")
        elif re.search(r"\sPASS$", text):
            passed += 1
    print(header())
    print("\n".join(lines))
    verdict = "PASS" if passed == len(results) and results else "FAIL"
    print(f"pnr: {passed} of {len(results)} units passed, {verdict}")
    return 0 if verdict == "PASS" else 1


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "summary":
        return summary(sys.argv[2:])
    if len(sys.argv) > 1 and sys.argv[1] == "early-summary":
        return early_summary(sys.argv[2:])
    if len(sys.argv) > 1 and sys.argv[1] == "early":
        return early(sys.argv[2:])

    parser = argparse.ArgumentParser()
    for name in ("variant", "top", "design", "size", "sta", "sdc", "synth-stat", "route-log",
                 "logs", "wall", "paths", "details", "result"):
        parser.add_argument(f"--{name}", required=True)
    args = parser.parse_args()

    try:
        line, passed = judge(args)
    except ReportError as error:
        line, passed = failed_row(f"{args.variant} {args.top}", f"pnr_report: {error}"), False
    Path(args.result).write_text(line + "\n")
    print(line)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
