#!/usr/bin/env python3
"""Reads the layout reports of make pnr and fails on any fault or gap."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
BUDGETS = Path(__file__).resolve().parent / "budgets"


def read_timing(path):
    """Key and value lines of pnr_sta.tcl, every line parsed."""
    values = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in ("stage", "instances", "routed"):
            values[words[0]] = words[1]
        elif len(words) == 3 and words[0] == "endpoint_loss" and words[1] in ("count", "median", "max"):
            values[(words[0], words[1])] = float(words[2])
        elif len(words) == 3 and words[1] in CORNERS and re.fullmatch(
                r"(setup_ws|setup_tns|hold_ws|reg2reg_ws)", words[0]):
            values[(words[0], words[1])] = None if words[2] == "none" else float(words[2])
        else:
            raise ValueError(f"{path}: cannot parse '{line}'")
    return values


def route_violations(path):
    """Violations left by the detailed router, from its DRC report."""
    return sum(1 for line in path.read_text().splitlines()
               if line.startswith("violation type:"))


def untimed_outputs(unit):
    """Output bits that drive nothing in the whole build, from the committed
    budgets."""
    names = set()
    for corner in CORNERS:
        budget = BUDGETS / f"{unit}.{corner}.sdc"
        for line in budget.read_text().splitlines():
            match = re.fullmatch(r"ilo_untimed output \{(\S+)\}", line)
            if match:
                names.add(match.group(1))
    return names


def setup_faults(path, allowed):
    """Findings of check_setup. An unconstrained endpoint is allowed only
    where the budgets left an output untimed because nothing loads it."""
    faults = []
    endpoints = False
    for line in path.read_text().splitlines():
        if re.fullmatch(r"Warning: There (is|are) \d+ unconstrained endpoints?\.", line):
            endpoints = True
        elif endpoints and line.startswith("  ") and line.strip() in allowed:
            continue
        elif line.strip():
            faults.append("timing checks: " + line.strip())
    return faults


def check_unit(work, unit):
    faults = []
    reports = work / "reports/asap7" / unit / "small"
    logs = work / "logs/asap7" / unit / "small"
    needed = [reports / "ilo_pnr_synth.txt", reports / "ilo_pnr_final.txt",
              reports / "ilo_pnr_final_checks.txt", reports / "5_route_drc.rpt",
              logs / "5_2_route.log", logs / "6_report.log"]
    missing = [str(p) for p in needed if not p.exists()]
    if missing:
        return None, [f"missing {p}" for p in missing]

    synth = read_timing(reports / "ilo_pnr_synth.txt")
    final = read_timing(reports / "ilo_pnr_final.txt")
    for key in [("setup_ws", c) for c in CORNERS] + [("hold_ws", c) for c in CORNERS] + ["routed"]:
        if key not in final:
            faults.append(f"no {key} in the final timing")
    if ("reg2reg_ws", "WC") not in synth:
        faults.append("no register-to-register slack before placement")
    if ("endpoint_loss", "count") not in final:
        faults.append("no wire loss on the worst endpoints before placement")
    if faults:
        return None, faults

    if final["routed"] != "1":
        faults.append("nets left unrouted")
    drc = route_violations(reports / "5_route_drc.rpt")
    if drc:
        faults.append(f"{drc} router DRC violations")
    if "Design has unrouted nets" in (logs / "5_2_route.log").read_text():
        faults.append("router reports unrouted nets")
    faults += setup_faults(reports / "ilo_pnr_final_checks.txt", untimed_outputs(unit))
    for corner in CORNERS:
        for kind in ("setup_ws", "hold_ws"):
            if final[(kind, corner)] < 0:
                faults.append(f"{kind.split('_')[0]} slack {final[(kind, corner)]} ps at {corner}")

    row = (unit, int(final["instances"]), final[("setup_ws", "WC")], final[("setup_ws", "BC")],
           final[("hold_ws", "WC")], final[("hold_ws", "BC")], synth[("reg2reg_ws", "WC")],
           final[("reg2reg_ws", "WC")], final.get(("endpoint_loss", "median")),
           final.get(("endpoint_loss", "max")), drc)
    return row, faults


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: check_pnr.py WORK_HOME UNIT...")
    work = Path(sys.argv[1])
    failed = False
    print(f"{'unit':16} {'instances':>9} {'setup WC':>9} {'setup BC':>9} {'hold WC':>8} "
          f"{'hold BC':>8} {'r2r synth':>9} {'r2r route':>9} {'loss med':>8} {'loss max':>8} {'DRC':>4}")
    for unit in sys.argv[2:]:
        try:
            row, faults = check_unit(work, unit)
        except (ValueError, OSError) as error:
            row, faults = None, [str(error)]
        if row:
            pre, post = (f"{v:9.1f}" if v is not None else f"{'none':>9}" for v in row[6:8])
            median, worst = (f"{v:8.1f}" if v is not None else f"{'none':>8}" for v in row[8:10])
            print(f"{row[0]:16} {row[1]:9d} {row[2]:9.1f} {row[3]:9.1f} {row[4]:8.1f} {row[5]:8.1f} "
                  f"{pre} {post} {median} {worst} {row[10]:4d}")
        for fault in faults:
            print(f"FAIL {unit}: {fault}")
            failed = True
    print("pnr: " + ("FAIL" if failed else "every unit routed, no DRC violation, no negative slack"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
