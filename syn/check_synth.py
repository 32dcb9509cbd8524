#!/usr/bin/env python3
"""Check and summarize the reports of make synth."""

import re
import sys
from pathlib import Path

PERIOD_PS = 2500.0
CHANNELS = ["g_pc[0].u_channel", "g_pc[1].u_channel"]

# RAMs that must come out as register-file macros in every channel
MACRO_RAMS = [
    ("u_wr_data.u_wbuf", "fakeregfile_64x64", 9),
    ("u_axi_rd.u_rob.u_ram", "fakeregfile_128x64", 8),
]

NAME = r"\S+"
NUM = r"-?\d+(?:\.\d+)?"
SECTIONS = {
    "summary": rf"(\w+) ({NUM})",
    "checks": rf"(\d+) (.+)",
    "worst_paths": rf"(\d+) ({NUM}) (\d+) ({NAME}) ({NAME}) ({NAME}) ({NAME})",
    "worst_reg2reg": rf"(\d+) ({NUM}) (\d+) ({NAME}) ({NAME}) ({NAME}) ({NAME})",
    "failing_per_unit": rf"({NAME}) (\d+) ({NUM}) ({NUM})",
    "worst_per_unit": rf"({NAME}) ({NUM}) (\d+) ({NAME}) ({NAME}) ({NAME})",
    "cells_per_unit": rf"({NAME}) (\d+) (\d+) ({NUM})",
    "macros": rf"({NAME}) ({NAME})",
}
# Sections that hold at least one line in every complete report
REQUIRED = ["summary", "worst_paths", "worst_reg2reg", "worst_per_unit", "cells_per_unit", "macros"]
SUMMARY_KEYS = [
    "clock_period_ps",
    "worst_setup_slack_ps",
    "tns_ps",
    "failing_endpoints",
    "worst_hold_slack_ps",
]

# Flow steps in run order: design, variant and log
CHANNEL = ("ilo_channel", "base")
TOP = ("ilo_hbmc", "top")
JOINED = ("ilo_hbmc", "base")
STEPS = [
    ("channel read", CHANNEL, "1_1_yosys_canonicalize"),
    ("channel synthesis", CHANNEL, "1_2_yosys"),
    ("top read", TOP, "1_1_yosys_canonicalize"),
    ("top synthesis", TOP, "1_2_yosys"),
    ("join read", JOINED, "1_1_yosys_canonicalize"),
    ("join netlists", JOINED, "1_2_yosys"),
    ("netlist to database", JOINED, "1_synth"),
    ("timing", JOINED, "1_3_sta"),
]


def fail(message):
    print(f"check_synth: FAIL: {message}")
    sys.exit(1)


def flow_dir(work, kind, design):
    return work / kind / "asap7" / design[0] / design[1]


def read_sta(path):
    if not path.exists():
        fail(f"{path} is missing")
    sections = {}
    current = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("## "):
            current = line[3:].strip()
            if current not in SECTIONS:
                fail(f"{path.name}:{number}: unknown section {current}")
            sections[current] = []
            continue
        match = re.fullmatch(SECTIONS.get(current, r"(?!)"), line)
        if not match:
            fail(f"{path.name}:{number}: cannot parse '{line}'")
        sections[current].append(match.groups())
    for name in SECTIONS:
        if name not in sections:
            fail(f"{path.name}: section {name} is missing")
    for name in REQUIRED:
        if not sections[name]:
            fail(f"{path.name}: section {name} is empty")
    return sections


def read_stat(path, design):
    """Cell count and area of the top in a Yosys report, and its channel blackboxes."""
    if not path.exists():
        fail(f"{path} is missing")
    text = path.read_text()
    # A hierarchical report ends with the totals, a flat one has one module
    parts = text.rsplit("=== design hierarchy ===", 1)
    body = parts[-1]
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", body, re.M)
    area = re.search(rf"^\s+Chip area for (?:top )?module '\\{design}': ({NUM})$", body, re.M)
    if not cells or not area:
        fail(f"{path}: no cell count or chip area for {design}")
    blackboxes = re.search(r"^\s+(\d+)\s+-\s+ilo_channel$", body, re.M)
    return int(cells.group(1)), float(area.group(1)), int(blackboxes.group(1)) if blackboxes else 0


def read_runs(work):
    runs = []
    for label, design, stem in STEPS:
        path = flow_dir(work, "logs", design) / f"{stem}.log"
        if not path.exists():
            fail(f"{path} is missing")
        match = re.search(r"Elapsed time: (\S+)\[h:\]min:sec.*Peak memory: (\d+)KB", path.read_text())
        if not match:
            fail(f"{path}: no run time or peak memory")
        runs.append((label, match.group(1), int(match.group(2)) / 2**20))
    return runs


def check_netlist(path):
    """The joined netlist defines every module once and the channel once."""
    if not path.exists():
        fail(f"{path} is missing")
    modules = re.findall(r"^module (\S+?)\s*\(", path.read_text(), re.M)
    repeated = sorted({name for name in modules if modules.count(name) > 1})
    if repeated:
        fail(f"{path.name} defines {', '.join(repeated)} more than once")
    if "ilo_channel" not in modules:
        fail(f"{path.name} has no module ilo_channel")


def print_path(slack, levels, units, start, end, label):
    print(f"  {label:>3} {float(slack):8.1f} {int(levels):3d}  {units}")
    print(f"      {start}")
    print(f"      {end}")


def main():
    work = Path(sys.argv[1])
    reports = flow_dir(work, "reports", JOINED)
    sta = read_sta(reports / "ilo_sta.txt")
    channel_cells, channel_area, _ = read_stat(flow_dir(work, "reports", CHANNEL) / "synth_stat.txt", "ilo_channel")
    top_cells, top_area, channel_count = read_stat(flow_dir(work, "reports", TOP) / "synth_stat.txt", "ilo_hbmc")
    check_netlist(flow_dir(work, "results", JOINED) / "1_2_yosys.v")
    runs = read_runs(work)

    summary = dict(sta["summary"])
    for key in SUMMARY_KEYS:
        if key not in summary:
            fail(f"summary has no {key}")
    if float(summary["clock_period_ps"]) != PERIOD_PS:
        fail(f"clock period is {summary['clock_period_ps']} ps, not {PERIOD_PS:.0f}")

    for count, message in sta["checks"]:
        print(f"check_synth: timing check: {count} {message}")
    if sta["checks"]:
        fail("the netlist has unconstrained or unclocked points")

    failing = sum(int(count) for _, count, _, _ in sta["failing_per_unit"])
    if failing != int(summary["failing_endpoints"]):
        fail(f"{failing} failing endpoints per unit, {summary['failing_endpoints']} in the summary")

    # The top report counts each channel as one blackbox cell
    if channel_count != len(CHANNELS):
        fail(f"the top has {channel_count} ilo_channel blackboxes, expected {len(CHANNELS)}")
    stat_cells = top_cells - channel_count + channel_count * channel_cells
    stat_area = top_area + channel_count * channel_area
    cells = {unit: (int(n), int(flops), float(area)) for unit, n, flops, area in sta["cells_per_unit"]}
    total = sum(n for n, _, _ in cells.values())
    if total != stat_cells:
        fail(f"netlist has {total} cells, the Yosys reports {stat_cells}")

    macros = {}
    for master, instance in sta["macros"]:
        ram = instance.split(".u_tiled.", 1)[0]
        macros.setdefault((ram, master), 0)
        macros[(ram, master)] += 1
    for channel in CHANNELS:
        for ram, master, tiles in MACRO_RAMS:
            found = macros.get((f"{channel}.{ram}", master), 0)
            if found != tiles:
                fail(f"{channel}.{ram} has {found} {master}, expected {tiles}")

    print("check_synth: run time and peak memory")
    for label, elapsed, peak in runs:
        print(f"  {label:24} {elapsed:>12} {peak:6.2f} GiB")

    print(
        f"check_synth: {total} cells, {stat_area:.1f} um2, {len(sta['macros'])} macros "
        f"(channel {channel_cells} cells, {channel_area:.1f} um2 each)"
    )
    print(f"  {'unit':44} {'cells':>8} {'flops':>7} {'area um2':>10}")
    for unit, (n, flops, area) in sorted(cells.items()):
        print(f"  {unit:44} {n:8d} {flops:7d} {area:10.1f}")
    print("check_synth: macros per RAM")
    for (ram, master), count in sorted(macros.items()):
        print(f"  {ram:44} {count:3d} x {master}")

    worst = float(summary["worst_setup_slack_ps"])
    verdict = "met" if worst >= 0 else "NOT met"
    print(
        f"check_synth: worst setup slack {worst:.1f} ps, TNS {float(summary['tns_ps']):.1f} ps, "
        f"{summary['failing_endpoints']} failing endpoints, worst hold slack "
        f"{float(summary['worst_hold_slack_ps']):.1f} ps (ideal clock)"
    )
    print(f"check_synth: {PERIOD_PS:.0f} ps target {verdict}")
    if sta["failing_per_unit"]:
        print(f"  {'unit with failing endpoints':44} {'count':>8} {'worst':>9} {'TNS':>12}")
        for unit, count, unit_worst, tns in sta["failing_per_unit"]:
            print(f"  {unit:44} {int(count):8d} {float(unit_worst):9.1f} {float(tns):12.1f}")
    print("check_synth: worst paths (slack ps, levels, units passed, start, end)")
    for rank, slack, levels, units, _, start, end in sta["worst_paths"]:
        print_path(slack, levels, units, start, end, rank)
    print("check_synth: worst register-to-register paths (slack ps, levels, units passed, start, end)")
    for rank, slack, levels, units, _, start, end in sta["worst_reg2reg"]:
        print_path(slack, levels, units, start, end, rank)
    print("check_synth: worst path ending in each unit (slack ps, levels, units passed, start, end)")
    for unit, slack, levels, units, start, end in sta["worst_per_unit"]:
        print(f"  {unit}")
        print_path(slack, levels, units, start, end, "")


if __name__ == "__main__":
    main()
