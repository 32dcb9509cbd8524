#!/usr/bin/env python3
"""Line, branch and cover-point figures of the shipped RTL from merged Verilator coverage."""
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# The arm that an if, elsif or case item takes, as opposed to the implied else
ARM_KINDS = {"if", "elsif", "case"}

def shipped_files(filelist):
    files = set()
    for line in (ROOT / filelist).read_text().splitlines():
        line = line.strip()
        if line.endswith(".sv"):
            files.add(line)
    return files


def read_exclusions(path):
    """Rows of path, pattern and reason, separated by runs of two or more spaces."""
    rows = []
    for number, line in enumerate((ROOT / path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = re.split(r"\s{2,}", line.strip(), maxsplit=3)
        if len(fields) != 4 or fields[0] not in ("exclude", "known"):
            sys.exit(f"{path}:{number}: expected kind, file, pattern and reason")
        rows.append({"kind": fields[0], "file": fields[1], "pattern": fields[2], "reason": fields[3],
                     "where": f"{path}:{number}", "points": 0})
    return rows


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def relative(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return name
    return name


def matches(row, point, source):
    if not fnmatch.fnmatch(point["f"], row["file"]):
        return False
    pattern = row["pattern"]
    if pattern.startswith("cover:"):
        return point["t"] == "user" and point["o"] == pattern[len("cover:"):]
    if pattern.startswith("arm:"):
        if point["t"] == "user" or point.get("o") not in ARM_KINDS:
            return False
        pattern = pattern[len("arm:"):]
    lines = source.get(point["f"], [])
    index = int(point["l"]) - 1
    return 0 <= index < len(lines) and re.search(pattern, lines[index]) is not None


def figure(points):
    hit = sum(1 for count in points.values() if count > 0)
    total = len(points)
    return hit, total, (100.0 * hit / total if total else 0.0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    missing = [name for name in args.data if not Path(name).is_file()]
    if missing:
        for name in missing:
            print(f"coverage: no coverage data {name}")
        sys.exit(1)

    # Merge every run with the standard tool, then keep the points we count
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + args.data, check=True)

    shipped = shipped_files(args.filelist)
    exclusions = read_exclusions(args.exclusions)
    source = {name: (ROOT / name).read_text().splitlines() for name in shipped}
    for row in exclusions:
        tb_cover = row["file"].startswith("dv/tb/") and row["pattern"].startswith("cover:")
        if not fnmatch.filter(source, row["file"]) and not tb_cover:
            sys.exit(f"{row['where']}: {row['file']} names neither a shipped RTL file nor a testbench cover point")

    # One point per place in the source: instances, builds and runs add up
    counted = defaultdict(int)
    dropped = {}
    for line in merged.read_text().splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        point = parse_point(match.group(1))
        point["f"] = relative(point.get("f", ""))
        tb_cover = point["f"].startswith("dv/tb/") and point.get("t") == "user" and point.get("o", "").startswith("cov_")
        if point["f"] not in shipped and not tb_cover:
            continue
        key = (point["f"], int(point["l"]), int(point.get("n", 0)), point["t"], point.get("o", ""))
        counted[key] += int(match.group(2))
        if key not in dropped:
            for row in exclusions:
                if matches(row, point, source):
                    dropped[key] = row
                    row["points"] += 1
                    break

    stale = [row for row in exclusions if row["points"] == 0]
    for row in stale:
        print(f"coverage: {row['where']}: matches no point ({row['file']}  {row['pattern']})")

    kept = {key: count for key, count in counted.items() if key not in dropped}
    lines = {key: count for key, count in kept.items() if key[3] == "line"}
    branches = {key: count for key, count in kept.items() if key[3] == "branch"}
    covers = {key: count for key, count in kept.items() if key[3] == "user"}
    known = {key: count for key, count in counted.items() if dropped.get(key, {}).get("kind") == "known"}

    # Merged file of the counted points for the annotated listing
    counted_dat = out / "counted.dat"
    with counted_dat.open("w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for (name, line, column, kind, comment), count in sorted(kept.items()):
            fields = [("f", name), ("l", str(line)), ("n", str(column)), ("t", kind),
                      ("page", f"v_{kind}/" + Path(name).stem), ("o", comment)]
            key = "".join(f"\x01{field}\x02{value}" for field, value in fields)
            handle.write(f"C '{key}' {count}\n")
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-all",
                    "--annotate-points", str(counted_dat)], check=True, cwd=ROOT, stdout=subprocess.DEVNULL)

    # The figures are the tool's own summary of the counted points
    summary = subprocess.run(["verilator_coverage", "--report", "summary", str(counted_dat)], check=True,
                             capture_output=True, text=True).stdout
    tool = {}
    for kind in ("line", "branch", "user"):
        found = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", summary, re.M)
        if not found:
            sys.exit(f"coverage: no {kind} figure in the verilator_coverage summary")
        tool[kind] = (int(found.group(1)), int(found.group(2)))

    # Per-file table
    report = []
    report.append(f"{'file':44} {'lines':>23} {'branches':>23}")
    for name in sorted(shipped):
        file_lines = {k: v for k, v in lines.items() if k[0] == name}
        file_branches = {k: v for k, v in branches.items() if k[0] == name}
        if not file_lines and not file_branches:
            continue
        lh, lt, lp = figure(file_lines)
        bh, bt, bp = figure(file_branches)
        report.append(f"{name:44} {lh:>7}/{lt:<7} {lp:5.1f} % {bh:>7}/{bt:<7} {bp:5.1f} %")
    table_rows = len(report)

    # Points not hit, for the test writer
    report.append("")
    report.append("line and branch points not hit:")
    for key in sorted(k for k in set(lines) | set(branches) if kept[k] == 0):
        text = source[key[0]][key[1] - 1].strip()
        report.append(f"  {key[0]}:{key[1]}:{key[2]} {key[4]:6} {text}")

    report.append("")
    report.append("excluded points:")
    for key, row in sorted(dropped.items()):
        report.append(f"  {key[0]}:{key[1]} {key[3]} {key[4]} hit {counted[key]} ({row['kind']}: {row['reason']})")

    report.append("")
    report.append("cover points:")
    for key, count in sorted(covers.items()):
        report.append(f"  {'HIT ' if count else 'MISS'} {key[4]:36} {count:>8}  {key[0]}:{key[1]}")
    for key, count in sorted(known.items()):
        report.append(f"  {'FIXED' if count else 'KNOWN'} {key[4]:35} {count:>8}  {key[0]}:{key[1]}")
    (out / "report.txt").write_text("\n".join(report) + "\n")

    line_hit, line_total, line_pct = figure(lines)
    branch_hit, branch_total, branch_pct = figure(branches)
    cover_hit, cover_total, _ = figure(covers)
    if tool != {"line": (line_hit, line_total), "branch": (branch_hit, branch_total),
                "user": (cover_hit, cover_total)}:
        sys.exit(f"coverage: the verilator_coverage summary {tool} disagrees with the points read")
    print("\n".join(report[:table_rows]))
    for key, count in sorted(covers.items()):
        if count == 0:
            print(f"coverage: cover point {key[4]} never hit ({key[0]}:{key[1]})")
    for key, count in sorted(known.items()):
        print(f"coverage: cover point {key[4]} {'hit, take it off the known list' if count else 'KNOWN'}")
    print(f"coverage: lines {line_pct:.1f} % ({line_hit}/{line_total}), "
          f"branches {branch_pct:.1f} % ({branch_hit}/{branch_total}), "
          f"cover points {cover_hit}/{cover_total} hit, "
          f"{len(dropped)} points excluded, minimum {args.minimum:.0f} %")
    print(f"coverage: report in {out / 'report.txt'}, annotated sources in {out / 'annotated'}")

    failed = bool(stale) or line_pct < args.minimum or branch_pct < args.minimum or cover_hit < cover_total
    print("coverage: FAIL" if failed else "coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
