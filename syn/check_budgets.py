#!/usr/bin/env python3
"""Committed port budgets of the laid-out units against those of the present RTL
and against each other on every net between units."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COMMITTED = ROOT / "syn" / "budgets"
CORNERS = {"WC": "-max", "BC": "-min"}
HEADER = "# Written by syn/check_budgets.py for make pnr-budgets. Do not edit."

# Guard band per corner and grid, in tenths of a ps. Hold budgets get no
# guard, only the grid: a guard at both ends of a feed-through (the 512 line
# data bits that ilo_enq passes straight on) asked for about 50 ps of hold
# buffers on every bit, past the resizer's buffer limit (RSZ-0060).
GUARD = {"WC": 250, "BC": 0}
STEP = 50

# Clock period less the setup uncertainty of pnr.sdc, in ps
CYCLE = 2400

LINE = re.compile(r"(?:(ilo_untimed) (input|output)"
                  r"|(ilo_budget|ilo_budget_port) (input|output) (-max|-min) (-?\d+(?:\.\d+)?))"
                  r" \{([\w\[\]]+)\}")
NET = re.compile(r"ilo_net (\w+) \{([\w\[\]]+)\} (\w+) \{([\w\[\]]+)\}")


def read_budgets(path, corner):
    """Port bit (direction, name) to its delay in ps, None where untimed."""
    budgets = {}
    command = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = LINE.fullmatch(line)
        if not match or (match.group(5) and match.group(5) != CORNERS[corner]):
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        if match.group(3):
            if command not in (None, match.group(3)):
                raise ValueError(f"{path}:{number}: both ilo_budget and ilo_budget_port")
            command = match.group(3)
        direction = match.group(2) or match.group(4)
        key = (direction, match.group(7))
        if key in budgets:
            raise ValueError(f"{path}:{number}: {direction} {key[1]} given twice")
        budgets[key] = float(match.group(6)) if match.group(6) else None
    return budgets, command or "ilo_budget"


def margin(corner, now, budget):
    """Room left in ps, negative where the present delay is tighter. Tighter
    is a later arrival or earlier required time at WC (larger max delays),
    and an earlier arrival or later hold requirement at BC (smaller min
    delays)."""
    return budget - now if corner == "WC" else now - budget


def guarded(corner, value, guard=True):
    """The derived delay moved by the guard toward the tight side, then
    rounded outward to the grid."""
    tenths = round(value * 10)
    margin = GUARD[corner] if guard else 0
    if corner == "WC":
        return -(-(tenths + margin) // STEP) * STEP // 10
    return (tenths - margin) // STEP * STEP // 10


def compare(unit, corner, fresh_dir, budget_dir=COMMITTED):
    """Faults of one unit and corner, and the least margin over its timed bits."""
    committed, _ = read_budgets(Path(budget_dir) / f"{unit}.{corner}.sdc", corner)
    fresh, _ = read_budgets(Path(fresh_dir) / f"{unit}.{corner}.sdc", corner)
    faults = []
    margins = []
    for key in sorted(set(committed) | set(fresh), key=bit_order):
        direction, name = key
        where = f"{unit} {corner} {direction} {name}"
        if key not in fresh:
            faults.append(f"{where}: port bit gone")
        elif key not in committed:
            faults.append(f"{where}: new port bit")
        elif committed[key] is None:
            if fresh[key] is not None:
                faults.append(f"{where}: untimed in the budgets, now timed at {fresh[key]:.1f} ps")
        elif fresh[key] is not None:
            margins.append(margin(corner, fresh[key], committed[key]))
            if margins[-1] < 0:
                faults.append(f"{where}: {fresh[key]:.1f} ps now, tighter than its budget of "
                              f"{committed[key]:g} ps")
    return faults, len(committed), min(margins, default=None)


def read_nets(path):
    """Unit-to-unit nets as (driver unit, output bit, receiver unit, input bit)."""
    nets = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = NET.fullmatch(line)
        if not match:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        nets.append(match.groups())
    return nets


def pair_faults(units, fresh_dir, budget_dir=COMMITTED):
    """Faults of the nets between units, and the least margin per corner. The
    driver's output budget and the receiver's input budget must together
    leave no more than the cycle to the two units at WC, and no hold margin
    that both ends count on at BC."""
    nets = read_nets(Path(fresh_dir) / "nets.txt")
    files = {}
    faults = []
    margins = {corner: [] for corner in CORNERS}

    def budget(unit, corner, direction, bit):
        if (unit, corner) not in files:
            try:
                files[(unit, corner)] = read_budgets(Path(budget_dir) / f"{unit}.{corner}.sdc", corner)
            except (ValueError, OSError) as error:
                files[(unit, corner)] = error
        if isinstance(files[(unit, corner)], Exception):
            raise ValueError(files[(unit, corner)])
        budgets, command = files[(unit, corner)]
        name = bit.partition("[")[0] if command == "ilo_budget_port" else bit
        if (direction, name) not in budgets:
            raise KeyError(f"{unit} {corner} has no {direction} {name}")
        return budgets[(direction, name)]

    checked = 0
    for driver, output, receiver, input_bit in nets:
        if driver not in units and receiver not in units:
            continue
        checked += 1
        for corner, limit in CORNERS.items():
            where = f"{corner} {driver} {output} to {receiver} {input_bit}"
            try:
                out_delay = budget(driver, corner, "output", output)
                in_delay = budget(receiver, corner, "input", input_bit)
            except (KeyError, ValueError) as error:
                faults.append(f"{where}: {error.args[0]}")
                continue
            if in_delay is None:
                continue
            if out_delay is None:
                faults.append(f"{where}: output untimed, input {limit} {in_delay:g} ps")
                continue
            total = out_delay + in_delay
            if corner == "WC":
                margins[corner].append(total - CYCLE)
                if total < CYCLE:
                    faults.append(f"{where}: {limit} {out_delay:g} + {in_delay:g} = {total:g} ps, "
                                  f"below the cycle of {CYCLE} ps")
            else:
                margins[corner].append(-total)
                if total > 0:
                    faults.append(f"{where}: {limit} {out_delay:g} + {in_delay:g} = {total:g} ps, "
                                  f"a hold margin that both ends count on")
    least = {corner: min(values, default=None) for corner, values in margins.items()}
    return faults, checked, least


def report_pairs(units, fresh_dir, budget_dir=COMMITTED):
    try:
        faults, checked, least = pair_faults(units, fresh_dir, budget_dir)
    except (ValueError, OSError) as error:
        faults, checked, least = [str(error)], 0, {corner: None for corner in CORNERS}
    least = ", ".join(f"{corner} {'none' if value is None else f'{round(value, 1) + 0.0:.1f} ps'}"
                      for corner, value in least.items())
    print(f"{'unit pairs':16} {'fail' if faults else 'pass'} {checked} nets, least margin {least}")
    for fault in faults:
        print(f"FAIL pair {fault}")
    return bool(faults)


def bit_order(key):
    direction, name = key
    base, _, index = name.partition("[")
    return (direction, base, int(index.rstrip("]") or -1))


def check(args):
    failed = False
    for unit in args.units:
        for corner in CORNERS:
            try:
                faults, bits, least = compare(unit, corner, args.fresh, args.budgets)
            except (ValueError, OSError) as error:
                faults, bits, least = [f"{unit} {corner}: {error}"], 0, None
            least = "none" if least is None else f"{least:.1f} ps"
            print(f"{unit:16} {corner} {'fail' if faults else 'pass'} {bits} entries, least margin {least}")
            for fault in faults:
                print(f"FAIL {fault}")
            failed |= bool(faults)
    failed |= report_pairs(args.units, args.fresh, args.budgets)
    print("budgets: " + ("FAIL" if failed else "every port bit within its committed budget, "
                         "every net between units within the cycle"))
    return 1 if failed else 0


def write(args):
    """Budgets of every unit whose contract is broken or missing, with the
    guard band. Units whose committed budgets still hold keep them, so their
    layout records stay current."""
    COMMITTED.mkdir(exist_ok=True)
    block_ports = {}
    for spec in args.block_ports.split():
        unit, _, ports = spec.partition(":")
        block_ports[unit] = set(ports.split(","))
    for unit in args.units:
        broken = args.all
        for corner in CORNERS:
            try:
                broken |= bool(compare(unit, corner, args.fresh)[0])
            except (ValueError, OSError):
                broken = True
        if not broken:
            print(f"{unit:16} kept")
            continue

        for corner, limit in CORNERS.items():
            fresh, command = read_budgets(Path(args.fresh) / f"{unit}.{corner}.sdc", corner)
            unguarded = block_ports.get(unit, set())
            lines = [HEADER, f"# {limit} port budgets of {unit} from the whole small build, "
                             f"{GUARD[corner] / 10:g} ps guard toward the tight side on a {STEP / 10:g} ps grid"]
            if unguarded:
                lines.append(f"# no guard on the block's own pins: {' '.join(sorted(unguarded))}")
            lines += [f"ilo_untimed {direction} {{{name}}}"
                      for direction, name in sorted(fresh, key=bit_order) if fresh[(direction, name)] is None]
            lines += [f"{command} {direction} {limit} "
                      f"{guarded(corner, fresh[(direction, name)], name.partition('[')[0] not in unguarded)} "
                      f"{{{name}}}"
                      for direction, name in sorted(fresh, key=bit_order) if fresh[(direction, name)] is not None]
            (COMMITTED / f"{unit}.{corner}.sdc").write_text("\n".join(lines) + "\n")
        print(f"{unit:16} written")
    return 1 if report_pairs(args.units, args.fresh) else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=("check", "write"))
    parser.add_argument("--fresh", required=True, help="budgets derived from the present RTL")
    parser.add_argument("--budgets", default=COMMITTED, help="committed budgets (check only)")
    parser.add_argument("--all", action="store_true", help="write every unit, broken or not")
    parser.add_argument("--block-ports", default="",
                        help="unit:port,port ... wired straight to the block's pins, written without a guard")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    return check(args) if args.command == "check" else write(args)


if __name__ == "__main__":
    sys.exit(main())
