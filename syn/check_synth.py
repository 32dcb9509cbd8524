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
    "failing_per_unit": rf"({NAME}) (\d+) ({NUM}) ({NUM})",
    "cells_per_unit": rf"({NAME}) (\d+) (\d+) ({NUM})",
    "macros": rf"({NAME}) ({NAME})",
}
# Sections that hold at least one line in every complete report
REQUIRED = ["summary", "worst_paths", "cells_per_unit", "macros"]
SUMMARY_KEYS = [
    "clock_period_ps",
    "worst_setup_slack_ps",
    "tns_ps",
    "failing_endpoints",
    "worst_hold_slack_ps",
]
LOGS = ["1_1_yosys_canonicalize", "1_2_yosys", "1_synth"]


def fail(message):
    print(f"check_synth: FAIL: {message}")
    sys.exit(1)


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


def read_stat(path):
    """Total cell count and area of the top in the Yosys report."""
    if not path.exists():
        fail(f"{path} is missing")
    text = path.read_text()
    top = text.rsplit("=== design hierarchy ===", 1)
    if len(top) != 2:
        fail(f"{path.name}: no design hierarchy section")
    cells = re.search(r"^\s+(\d+)\s+\S+\s+cells$", top[1], re.M)
    area = re.search(r"^\s+Chip area for top module '.*': (" + NUM + r")$", top[1], re.M)
    if not cells or not area:
        fail(f"{path.name}: no cell count or chip area for the top")
    return int(cells.group(1)), float(area.group(1))


def read_runs(log_dir):
    runs = []
    for stem in LOGS:
        path = log_dir / f"{stem}.log"
        if not path.exists():
            fail(f"{path} is missing")
        match = re.search(r"Elapsed time: (\S+)\[h:\]min:sec.*Peak memory: (\d+)KB", path.read_text())
        if not match:
            fail(f"{path.name}: no run time or peak memory")
        runs.append((stem, match.group(1), int(match.group(2)) / 2**20))
    return runs


def main():
    work = Path(sys.argv[1])
    tail = Path("asap7/ilo_hbmc/base")
    reports = work / "reports" / tail
    sta = read_sta(reports / "ilo_sta.txt")
    stat_cells, stat_area = read_stat(reports / "synth_stat.txt")
    runs = read_runs(work / "logs" / tail)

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

    cells = {unit: (int(n), int(flops), float(area)) for unit, n, flops, area in sta["cells_per_unit"]}
    total = sum(n for n, _, _ in cells.values())
    if total != stat_cells:
        fail(f"netlist has {total} cells, the Yosys report {stat_cells}")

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
    for stem, elapsed, peak in runs:
        print(f"  {stem:24} {elapsed:>12} {peak:6.2f} GiB")

    print(f"check_synth: {total} cells, {stat_area:.1f} um2, {len(sta['macros'])} macros")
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
        print(f"  {int(rank):2d} {float(slack):8.1f} {int(levels):3d}  {units}")
        print(f"      {start}")
        print(f"      {end}")


if __name__ == "__main__":
    main()
