#!/usr/bin/env python3
"""Result records of make pnr, one per unit, kept in syn/pnr_records."""

import argparse
import hashlib
import subprocess
import sys
from pathlib import Path

import check_pnr

ROOT = Path(__file__).resolve().parent.parent
RECORDS = ROOT / "syn" / "pnr_records"
FLOW_FILES = ("syn/pnr_config.mk", "syn/pnr.sdc", "syn/pnr_pins.tcl", "syn/pnr_sta.tcl")
HEADER = "# Written by syn/pnr_record.py at the end of make pnr-{unit}. Do not edit."


def rtl_files(unit, params):
    """Source and include files that the unit reads, as slang resolves them
    with the flow's defines and the unit's parameters. The register-file
    macros are the platform's and have no source here."""
    depfile = Path("/tmp") / f"ilo_pnr_deps.{unit}.{Path.cwd().stat().st_ino}.txt"
    words = params.split()
    overrides = [f"-G{name}={value}" for name, value in zip(words[0::2], words[1::2])]
    command = ["slang", "--top", unit, "-f", "rtl/ilo_hbmc.f", "rtl/prim/ilo_ram_tiled.sv",
               "-Irtl/prim", "-DILO_RAM_MACRO", "-DSYNTHESIS", "--ignore-unknown-modules", "--depfile-trim",
               "--Mall", str(depfile), "--quiet"] + overrides
    run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, check=False)
    if run.returncode != 0:
        raise RuntimeError(f"slang cannot resolve {unit}: {run.stderr.strip()}")
    files = [name for name in depfile.read_text().split() if name.startswith("rtl/")]
    depfile.unlink()
    if not files:
        raise RuntimeError(f"slang lists no source file for {unit}")
    return files


def input_hash(unit, params, settings):
    """Hash over every file the unit's layout reads and its settings. The
    budgets are the committed ones, so a change of RTL elsewhere leaves the
    record current unless the unit's budgets are written again."""
    digest = hashlib.sha256()
    digest.update(f"unit {unit}\nparams {params}\nsettings {settings}\n".encode())
    budgets = [f"syn/budgets/{unit}.{corner}.sdc" for corner in check_pnr.CORNERS]
    for name in rtl_files(unit, params) + list(FLOW_FILES) + budgets:
        digest.update(f"file {name}\n".encode())
        digest.update((ROOT / name).read_bytes())
    return digest.hexdigest()


def read_record(unit):
    path = RECORDS / f"{unit}.txt"
    if not path.exists():
        return None
    record = {"faults": []}
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        key, _, value = line.partition(" ")
        if key == "fault":
            record["faults"].append(value)
        elif key in ("unit", "inputs", "result", "row"):
            record[key] = value
        else:
            raise ValueError(f"{path}: cannot parse '{line}'")
    for key in ("unit", "inputs", "result", "row"):
        if key not in record:
            raise ValueError(f"{path}: no {key} line")
    return record


def format_row(row):
    if row is None:
        return "none"
    pre, post = ("none" if v is None else f"{v:.1f}" for v in row[6:8])
    median, worst = ("none" if v is None else f"{v:.1f}" for v in row[8:10])
    return (f"instances {row[1]} setup_wc {row[2]:.1f} setup_bc {row[3]:.1f} hold_wc {row[4]:.1f} "
            f"hold_bc {row[5]:.1f} r2r_synth {pre} r2r_route {post} loss_median {median} "
            f"loss_worst {worst} drc {row[10]}")


def write(args):
    """Record of one unit from its reports, with the hash taken when its run
    started. A tree that changed during the run gives a failing record."""
    start = Path(args.start_hash).read_text().strip()
    now = input_hash(args.unit, args.params, args.settings)
    try:
        row, faults = check_pnr.check_unit(Path(args.work), args.unit)
    except (ValueError, OSError) as error:
        row, faults = None, [str(error)]
    if args.flow_status != "0":
        faults.insert(0, f"flow stopped with status {args.flow_status}")
    if start != now:
        faults.append("inputs changed while the layout ran")
    faults = [fault.replace(str(Path(args.work).resolve()) + "/", "") for fault in faults]
    lines = [HEADER.format(unit=args.unit), f"unit {args.unit}", f"inputs {start}",
             f"result {'fail' if faults else 'pass'}", f"row {format_row(row)}"]
    lines += [f"fault {fault}" for fault in faults]
    RECORDS.mkdir(exist_ok=True)
    (RECORDS / f"{args.unit}.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines[1:]))
    return 1 if faults else 0


def state(unit, params, settings):
    """pass, fail, stale or missing, with the record."""
    record = read_record(unit)
    if record is None:
        return "missing", None
    if record["unit"] != unit:
        raise ValueError(f"record of {unit} names {record['unit']}")
    if record["inputs"] != input_hash(unit, params, settings):
        return "stale", record
    if record["result"] == "pass" and not record["faults"]:
        return "pass", record
    return "fail", record


def current(args):
    """Exit 0 if the unit's record passes on the present inputs."""
    result, _ = state(args.unit, args.params, args.settings)
    print(f"pnr record {args.unit}: {result}")
    return 0 if result == "pass" else 1


def check(args):
    """Every unit's record, against the present inputs. Only a current and
    passing record counts."""
    failed = False
    for spec in args.units:
        unit, params, settings = (spec.split(":") + ["", ""])[:3]
        try:
            result, record = state(unit, params.replace(",", " "), settings.replace(",", " "))
        except (ValueError, OSError, RuntimeError, subprocess.CalledProcessError) as error:
            result, record = "fail", {"row": "none", "faults": [str(error)]}
        print(f"{unit:16} {result:8} {record['row'] if record else ''}")
        for fault in (record or {}).get("faults", []):
            print(f"FAIL {unit}: {fault}")
        failed |= result != "pass"
    print("pnr: " + ("FAIL" if failed else "every record current and passing"))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    for name in ("hash", "write", "current"):
        one = sub.add_parser(name)
        one.add_argument("unit")
        one.add_argument("--params", default="")
        one.add_argument("--settings", default="")
        if name == "write":
            one.add_argument("--work", required=True)
            one.add_argument("--start-hash", required=True)
            one.add_argument("--flow-status", default="0")
    every = sub.add_parser("check")
    every.add_argument("units", nargs="+", help="unit:params:settings, words joined by commas")
    args = parser.parse_args()
    if args.command == "hash":
        print(input_hash(args.unit, args.params, args.settings))
        return 0
    return {"write": write, "current": current, "check": check}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
