#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of the tree and run the unit test that must catch it."""
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from draw import ROOT, read_table, write_table
from prove import PROOFS, prove

# Unit testbenches: folder, build folder variable, and the binary of each build.
# A run is a build name followed by the plusargs of the simulation.
UNITS = {
    "fe": ("dv/unit/fe", "BUILD_DIR", {"large": "large/Vilo_fe_tb", "small": "small/Vilo_fe_tb"}),
    "sched": ("dv/unit/sched", "BUILD_DIR",
              {"large": "large/Vilo_sched_tb", "small": "small/Vilo_sched_tb"}),
    "issue": ("dv/unit/issue", "BUILD", {"large": "large/tb_issue", "small": "small/tb_issue"}),
    "ecc": ("dv/unit/ecc", "BUILD", {"dec": "dec/Vilo_rs_dec_tb", "data": "data/Vilo_datapath_tb"}),
    "regs": ("dv/unit/regs", "BUILD", {"large": "large/Vilo_regs_tb", "small": "small/Vilo_regs_tb",
                                       "scrub": "scrub/Vilo_scrub_tb"}),
    "seq": ("dv/unit/seq", "BUILD", {"large": "large/Vilo_phy_seq_tb",
                                     "small": "small/Vilo_phy_seq_tb"}),
}

# Unit builds compile without optimization, because a mutant runs one short test
# and gcc at -Os takes longer than the run saves
NO_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
BUILD_TIMEOUT = 1200
CLEAN_RUN_TIMEOUT = 900


def make_list(unit_dir, name):
    """A variable of a unit make file, as make sees it."""
    out = subprocess.run(["make", "-s", "-C", str(unit_dir), "--no-print-directory",
                          "--eval", f"print-list: ; @echo $({name})", "print-list"],
                         capture_output=True, text=True, check=True)
    return out.stdout.split()


def unit_runs(tree, unit):
    """Every run of a unit test as its make file lists it, known failures left out."""
    folder = tree / UNITS[unit][0]
    if unit == "fe":
        return ["large +SEED=1 +BURSTS=300", "small +SEED=1 +BURSTS=300"] + \
            [" ".join(r.split(":")) for r in make_list(folder, "EXTRA_RUNS")]
    if unit == "sched":
        return [f"{b} +TEST={t} +SEED={s}" for b, t, s in
                (r.split(":") for r in make_list(folder, "RUNS"))] + \
            [" ".join(r.split(":")) for r in make_list(folder, "EXTRA_RUNS")]
    if unit == "issue":
        known = set(make_list(folder, "KNOWN"))
        runs = []
        for r in make_list(folder, "RUNS"):
            if r in known:
                continue
            b, t, s, p, *f = r.split(":")
            runs.append(f"{b} +TEST={t} +SEED={s} +POSTPONE={p} +FAILS={f[0] if f else 1}")
        return runs + [" ".join(r.split(":")) for r in make_list(folder, "EXTRA_RUNS")]
    if unit == "ecc":
        return ["dec +VECTORS=dv/tests/cases/rs_vectors.txt +SEED=1", "data +SEED=1"] + \
            [" ".join(r.split(":")) for r in make_list(folder, "EXTRA_RUNS")]
    if unit == "regs":
        return ["large", "small", "scrub"] + \
            [" ".join(r.split(":")) for r in make_list(folder, "EXTRA_RUNS")]
    if unit == "seq":
        return ["large +verilator+seed+1", "small +verilator+seed+1"]
    raise KeyError(unit)


def copy_tree(source, dest):
    if dest.exists():
        shutil.rmtree(dest)
    shutil.copytree(source / "rtl", dest / "rtl")
    shutil.copytree(source / "dv", dest / "dv", ignore=shutil.ignore_patterns("mutants"))
    shutil.copy(source / "Makefile", dest / "Makefile")


def locate(tree, row):
    """Line index of the row's old text, which must occur exactly once in its file."""
    path = tree / row["file"]
    if not path.exists():
        raise LookupError(f"{row['id']}: {row['file']} is gone")
    lines = path.read_text().split("\n")
    hits = [i for i, line in enumerate(lines) if line.strip() == row["old"].strip()]
    if len(hits) != 1:
        raise LookupError(f"{row['id']}: old text found {len(hits)} times in {row['file']}: "
                          f"{row['old'].strip()}")
    return hits[0]


def apply(tree, row):
    """Replace the row's line and check that exactly that one line differs afterwards."""
    path = tree / row["file"]
    index = locate(tree, row)
    before = path.read_text().split("\n")
    indent = before[index][:len(before[index]) - len(before[index].lstrip())]
    after = list(before)
    after[index] = indent + row["new"].strip()
    path.write_text("\n".join(after))
    changed = [i for i, (a, b) in enumerate(zip(before, path.read_text().split("\n"))) if a != b]
    if changed != [index]:
        raise RuntimeError(f"{row['id']}: mutant applied to lines {changed}")
    return index + 1


def step(command, cwd, log, timeout):
    """One shell command with its output in log, or None on a wall-clock time-out."""
    env = {k: v for k, v in os.environ.items()
           if k not in ("MAKEFLAGS", "MAKELEVEL", "MFLAGS", "ROOT", "REPO", "BUILD", "BUILD_DIR")}
    env["TMPDIR"] = "/tmp"
    with open(log, "a") as out:
        out.write(f"$ {command}\n")
        out.flush()
        proc = subprocess.Popen(command, shell=True, cwd=cwd, env=env, stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write(f"wall-clock time-out after {timeout} s\n")
            return None


class Bench:
    """Builds of one tree, made when a run first needs them."""

    def __init__(self, tree, build, log, jobs):
        self.tree, self.build, self.log, self.jobs = tree, build, log, jobs
        self.built = {}

    def binary(self, unit, config):
        folder, var, bins = UNITS[unit]
        target = self.build / unit / bins[config]
        if (unit, config) not in self.built:
            code = step(f"make -C {folder} {var}={self.build / unit} JOBS={self.jobs} "
                        f"{NO_OPT} {target}", self.tree, self.log, BUILD_TIMEOUT)
            self.built[unit, config] = code == 0 and target.exists()
        return target if self.built[unit, config] else None

    def run(self, unit, run, timeout):
        """Pass, fail, time-out or no build for one run."""
        config, *plusargs = run.split()
        binary = self.binary(unit, config)
        if binary is None:
            return "not built"
        # Runs of one bench can go in parallel, so each has its own output file
        self.build.mkdir(parents=True, exist_ok=True)
        name = re.sub(r"[^\w]+", "_", f"{unit} {run}").strip("_")
        out = self.build / f"{name}.log"
        out.write_text("")
        code = step(f"{binary} {' '.join(plusargs)}", self.tree, out, timeout)
        text = out.read_text()
        with open(self.log, "a") as log:
            log.write(text)
        if code is None:
            return "time-out"
        # The unit make files ask for a clean exit and a PASS line, and an
        # assertion or a watchdog ends the run with an error first
        passed = code == 0 and re.search(r"^PASS", text, re.M) and \
            not re.search(r"^%(Error|Fatal)", text, re.M)
        return "pass" if passed else "fail"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", type=int, default=2, help="mutants run at once")
    parser.add_argument("--jobs", type=int, default=1, help="compile jobs of each build")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--source", default=str(ROOT), help="tree to take the snapshot from")
    parser.add_argument("--units", default="", help="run only the rows of these units")
    parser.add_argument("--all-runs", action="store_true",
                        help="try every run of the unit, not only the row's own")
    parser.add_argument("--record", action="store_true",
                        help="write the run that killed each row into the table")
    parser.add_argument("ids", nargs="*", help="run only these rows")
    args = parser.parse_args()
    started = time.time()

    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    table, left = read_table()
    units = set(args.units.split(",")) if args.units else set(UNITS)
    rows = [r for r in table if (not args.ids or r["id"] in args.ids) and r["test"] in units]

    # One snapshot of the tree, so that the clean and mutant runs see the same sources
    snapshot = work / "snapshot"
    copy_tree(Path(args.source), snapshot)

    # Every row's line must be found before anything runs, and at most two rows are waived
    lost = {}
    waived = [r["id"] for r in table if r["waiver"]]
    if len(waived) > 2:
        print(f"ERROR {len(waived)} rows waived ({' '.join(waived)}), at most two may be")
        return 1
    for row in rows:
        try:
            row["found"] = locate(snapshot, row) + 1
        except LookupError as error:
            lost[row["id"]] = str(error)
            print(f"ERROR {error}", flush=True)

    # Runs of each row, quickest first once the clean runs are timed
    plans = {}
    for row in rows:
        if row["waiver"] and not args.all_runs:
            continue
        if row["test"] not in UNITS:
            lost[row["id"]] = f"{row['id']}: no unit test named {row['test']}"
            print(f"ERROR {lost[row['id']]}", flush=True)
        elif row["run"] == "eqy":
            # An equivalent mutant has no test to fail, and its proof runs instead
            if row["id"] not in PROOFS:
                lost[row["id"]] = f"{row['id']}: no eqy proof set up"
                print(f"ERROR {lost[row['id']]}", flush=True)
            else:
                plans[row["id"]] = []
        elif row.get("run") and not args.all_runs:
            plans[row["id"]] = [row["run"]]
        else:
            plans[row["id"]] = unit_runs(snapshot, row["test"])

    # The clean tree must build and pass every run the mutants use, or a failure proves nothing
    clean_log = work / "clean.log"
    clean_log.write_text("")
    clean = Bench(snapshot, work / "clean", clean_log, args.jobs)
    needed = sorted({(row["test"], run) for row in rows if row["id"] in plans
                     for run in plans[row["id"]]})
    configs = sorted({(unit, run.split()[0]) for unit, run in needed})
    with ThreadPoolExecutor(args.j) as pool:
        for (unit, config), ok in zip(configs, pool.map(lambda c: clean.binary(*c), configs)):
            print(f"clean {unit} {config}: {'built' if ok else 'BUILD FAILS'}", flush=True)
    base = {}

    def clean_run(item):
        start = time.time()
        return clean.run(*item, CLEAN_RUN_TIMEOUT), time.time() - start

    with ThreadPoolExecutor(args.j) as pool:
        for item, (status, seconds) in zip(needed, pool.map(clean_run, needed)):
            base[item] = (status, seconds)
            if status != "pass":
                print(f"clean {item[0]} {item[1]}: {status.upper()} ({seconds:.0f} s)", flush=True)
    print(f"clean tree: {len(configs)} builds, {len(needed)} runs, "
          f"{sum(s != 'pass' for s, _ in base.values())} failing "
          f"({time.time() - started:.0f} s)", flush=True)

    lock = threading.Lock()

    def mutant(row):
        """Build the mutant and try its runs until one fails."""
        start = time.time()
        folder = work / row["id"]
        if row["run"] == "eqy":
            folder.mkdir(parents=True, exist_ok=True)
            status = "equivalent" if prove(row, work / "eqy", args.j, folder / "log", tree=snapshot) \
                else "survived"
            with lock:
                print(f"{row['id']} {status} {row['file']}:{row['found']} {row['operator']}, "
                      f"eqy proof ({time.time() - start:.0f} s)", flush=True)
            return status, "eqy" if status == "equivalent" else ""
        tree, log = folder / "tree", folder / "log"
        copy_tree(snapshot, tree)
        log.write_text("")
        apply(tree, row)
        bench = Bench(tree, folder / "build", log, args.jobs)
        runs = sorted(plans[row["id"]], key=lambda r: base[row["test"], r][1])
        status, killer = "survived", ""
        for run in runs:
            result = bench.run(row["test"], run, int(3 * base[row["test"], run][1]) + 60)
            if result == "fail":
                status, killer = "killed", run
                break
            if result == "not built":
                status = "not built"
                break
            if result == "time-out":
                status = "survived (time-out)"
        shutil.rmtree(tree)
        shutil.rmtree(folder / "build", ignore_errors=True)
        with lock:
            what = f"by {row['test']} {killer}" if killer else f"{len(runs)} runs of {row['test']}"
            print(f"{row['id']} {status} {row['file']}:{row['found']} {row['operator']}, "
                  f"{what} ({time.time() - start:.0f} s)", flush=True)
        return status, killer

    results = {}
    runnable = [r for r in rows if r["id"] in plans and r["id"] not in lost and
                all(base[r["test"], run][0] == "pass" for run in plans[r["id"]])]
    with ThreadPoolExecutor(args.j) as pool:
        slow_first = sorted(runnable, key=lambda r: -min([base[r["test"], x][1]
                                                          for x in plans[r["id"]]] or [600]))
        futures = {r["id"]: pool.submit(mutant, r) for r in slow_first}
        for row in rows:
            if row["id"] in lost:
                results[row["id"]] = ("line not found", "")
            elif row["id"] not in plans:
                results[row["id"]] = ("waived, not run", "")
            elif row["id"] in futures:
                results[row["id"]] = futures[row["id"]].result()
            else:
                results[row["id"]] = ("not run (clean test fails)", "")

    with open(work / "results.tsv", "w") as out:
        for row in rows:
            status, killer = results[row["id"]]
            out.write(f"{row['id']}\t{row['test']}\t{status}\t{killer}\t{row['waiver']}\n")

    if args.record:
        for row in table:
            status, killer = results.get(row["id"], ("", ""))
            if status == "killed":
                row["run"] = killer
        write_table(table, left)

    killed = sum(s in ("killed", "equivalent") for s, _ in results.values())
    survived = sum(s.startswith("survived") for s, _ in results.values())
    waived = sum(s.startswith("waived") for s, _ in results.values())
    other = len(results) - killed - survived - waived
    failed = [r["id"] for r in rows if results[r["id"]][0] not in ("killed", "equivalent") and
              not (r["waiver"] and results[r["id"]][0].startswith(("survived", "waived")))]
    print(f"mutants: {killed} killed or proved equivalent, {survived} survived, {waived} waived, {other} not built or not run, "
          f"{len(failed)} failing {' '.join(failed)} ({time.time() - started:.0f} s)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
