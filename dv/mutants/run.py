#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and run the unit test that must catch it."""
import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from draw import ROOT, read_table

# Build targets and test command of each unit, @ stands for the build folder
UNITS = {
    "fe": ("make -C dv/unit/fe BUILD_DIR=@ @/large/Vilo_fe_tb @/small/Vilo_fe_tb",
           "make -C dv/unit/fe test BUILD_DIR=@"),
    "sched": ("make -C dv/unit/sched BUILD_DIR=@ @/small/Vilo_sched_tb @/large/Vilo_sched_tb",
              "make -C dv/unit/sched test BUILD_DIR=@"),
    "issue": ("make -C dv/unit/issue build BUILD=@", "make -C dv/unit/issue test BUILD=@"),
    "ecc": ("make -C dv/unit/ecc build BUILD=@", "make -C dv/unit/ecc run BUILD=@"),
    "regs": ("make -C dv/unit/regs BUILD=@ @/large/Vilo_regs_tb @/small/Vilo_regs_tb",
             "make -C dv/unit/regs test BUILD=@"),
    "top": ("make tb-build BUILD=@ TB_JOBS=@JOBS", "make tb-test BUILD=@ TB_JOBS=@JOBS"),
}
BUILD_TIMEOUT = 1800


def copy_tree(source, dest):
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(source / "rtl", dest / "rtl")
    shutil.copytree(source / "dv", dest / "dv", ignore=shutil.ignore_patterns("mutants"))
    shutil.copy(source / "Makefile", dest / "Makefile")


def apply(tree, row):
    """Change the line with the old text nearest the recorded number, and check that
    exactly that one line differs afterwards."""
    path = tree / row["file"]
    before = path.read_text().split("\n")
    hits = [i for i, line in enumerate(before) if line.strip() == row["old"].strip()]
    if not hits:
        return False
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    indent = before[index][:len(before[index]) - len(before[index].lstrip())]
    after = list(before)
    after[index] = indent + row["new"].strip()
    path.write_text("\n".join(after))
    changed = [i for i, (a, b) in enumerate(zip(before, path.read_text().split("\n"))) if a != b]
    if changed != [index]:
        raise RuntimeError(f"{row['id']}: mutant applied to lines {changed}")
    return True


def step(command, tree, build, jobs, log, timeout):
    command = command.replace("@JOBS", str(jobs)).replace("@", str(build))
    env = {k: v for k, v in os.environ.items()
           if k not in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS", "ROOT", "REPO", "BUILD", "BUILD_DIR")}
    env["TMPDIR"] = "/tmp"
    with open(log, "a") as out:
        out.write(f"$ {command} JOBS={jobs}\n")
        out.flush()
        proc = subprocess.Popen(command + f" JOBS={jobs}", shell=True, cwd=tree, env=env,
                                stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write(f"wall-clock time-out after {timeout} s\n")
            return None


def run_one(row, work, jobs, test_timeout):
    """One mutant (or the clean tree when row has no old text): build, then test."""
    folder = work / row["id"]
    tree, build, log = folder / "tree", folder / "build", folder / "log"
    copy_tree(work / "snapshot", tree)
    log.write_text("")
    if row.get("old") and not apply(tree, row):
        return "gone", 0
    start = time.time()
    build_cmd, test_cmd = UNITS[row["test"]]
    build.mkdir(parents=True, exist_ok=True)
    if step(build_cmd, tree, build, jobs, log, BUILD_TIMEOUT) != 0:
        return "not built", time.time() - start
    code = step(test_cmd, tree, build, jobs, log, test_timeout(row["test"]))
    seconds = time.time() - start
    shutil.rmtree(tree)
    shutil.rmtree(build, ignore_errors=True)
    if code is None:
        return "survived (time-out)", seconds
    return ("killed" if code else "survived"), seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", type=int, default=3, help="mutants run at once")
    parser.add_argument("--jobs", type=int, default=1, help="compile jobs of each build")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--source", default=str(ROOT), help="tree to take the snapshot from")
    parser.add_argument("ids", nargs="*", help="run only these rows")
    args = parser.parse_args()

    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    rows = [r for r in read_table()[0] if not args.ids or r["id"] in args.ids]
    units = sorted({r["test"] for r in rows})

    # One snapshot of the tree, so that the clean and mutant runs see the same sources
    copy_tree(Path(args.source), work / "snapshot")

    # Every unit test must pass on the clean tree, or a failure would prove nothing
    base = {}
    with ThreadPoolExecutor(args.j) as pool:
        runs = {u: pool.submit(run_one, {"id": f"clean-{u}", "test": u}, work, args.jobs,
                               lambda _: BUILD_TIMEOUT) for u in units}
        for unit, future in runs.items():
            base[unit] = future.result()
            verdict = "passes" if base[unit][0] == "survived" else "FAILS"
            print(f"clean {unit}: test {verdict} ({base[unit][1]:.0f} s)", flush=True)
    limit = lambda unit: int(3 * base[unit][1]) + 120

    results = {}
    with ThreadPoolExecutor(args.j) as pool:
        slow_first = sorted(rows, key=lambda r: -base[r["test"]][1])
        futures = {r["id"]: pool.submit(run_one, r, work, args.jobs, limit)
                   for r in slow_first if base[r["test"]][0] == "survived"}
        for row in rows:
            if row["id"] in futures:
                status, seconds = futures[row["id"]].result()
            else:
                status, seconds = "not run (clean test fails)", 0
            results[row["id"]] = status
            waiver = f" waived: {row['waiver']}" if row["waiver"] else ""
            print(f"{row['id']} {status} {row['test']} {row['file']}:{row['line']} "
                  f"{row['operator']} ({seconds:.0f} s){waiver}", flush=True)

    killed = sum(s == "killed" for s in results.values())
    not_built = sum(s in ("not built", "gone") for s in results.values())
    not_run = sum(s.startswith("not run") for s in results.values())
    survived = len(results) - killed - not_built - not_run
    failed = sum(s != "killed" and s not in ("not built", "gone") and not r["waiver"]
                 for r in rows for s in [results[r["id"]]])
    print(f"mutants: {killed} killed, {survived} survived, {not_built} not built, {not_run} not run")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
