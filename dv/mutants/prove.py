#!/usr/bin/env python3
"""Prove with eqy that a surviving mutant is equivalent to the unchanged RTL."""
import argparse
import json
import shutil
import subprocess
import sys
from pathlib import Path

from draw import ROOT, read_table

# Module to compare, its parameters at the size of the proof, the nets taken
# out of eqy's matching, the output ports seen one cycle late, and optionally
# the engine for what induction leaves and whether to prove in one partition.
# A reset-value fault only shows through the register that gates it, so that
# register and the nets between the two must sit inside one partition. eqy
# cuts every output port, so a gating register that drives a port directly is
# read through a register of the harness instead. Equal delayed outputs on
# every cycle mean equal outputs on every cycle.
PROOFS = {
    "M07": dict(top="ilo_sched_rdq", params={"N": 4, "NUM_BANKS": 2},
                nomatch=["u.act_q", "u.pending", "u.valid_q", "u.valid_o"],
                delay=["valid_o"], control="M06"),
    "M23": dict(top="ilo_sched_wrq", params={"N": 4, "NUM_BANKS": 2},
                nomatch=["u.col_q", "u.pending", "u.valid_q", "u.valid_o"],
                delay=["valid_o"], control="M06"),
    # The open burst is read only under its valid bit, through the beat
    # position, the next address and everything a W beat loads
    "M18": dict(top="ilo_axi_wr", params={"ADDR_W": 29, "AW_DEPTH": 2, "B_DEPTH": 2},
                nomatch=["u." + net for net in (
                    "cur_q", "cur_valid_q", "size_mask", "offset",
                    "aligned", "offset_end", "line_cross", "last_beat", "visit_end",
                    "lane_mask", "beat_strb", "aligned_addr", "step_addr", "next_addr",
                    "beat_line", "next_line", "merged_data", "merged_strb", "w_fire",
                    "w_ready_o", "load_cur", "beat_d", "acc_open_d", "acc_data_d",
                    "acc_strb_d", "out_valid_d", "out_line_d", "out_data_d", "out_strb_d",
                    "out_last_d", "out_id_d", "aw_bypass", "aw_push", "aw_pop")],
                delay=["w_ready_o"], control="M30"),
    # The hazard unit's waited flags are read only by the write queue, under
    # the entry's valid bit, and one allocation writes both. A flag's difference
    # lasts while its entry is free, so no induction of fixed depth closes. The
    # design stays in eqy's own partitions, and pdr finds the invariant for the
    # few that read a flag.
    "M26": dict(top="ilo_sched", params={"NUM_SID": 1, "RD_ENTRIES": 1, "WR_ENTRIES": 3},
                nomatch=["u.u_hazard.wr_waited_q", "u.u_hazard.wr_waited_o", "u.wr_waited",
                         "u.u_wrq.waited_i", "u.u_wrq.valid_q", "u.u_wrq.valid_o", "u.wr_valid",
                         "u.u_hazard.wr_valid_i", "u.u_wrq.queued", "u.u_wrq.valid_d",
                         "u.u_wrq.alloc_hot", "u.u_hazard.wr_alloc_hot"],
                delay=[], control="M15", engine="abc pdr", group=False),
}


def file_list(tree, mutated=None, copy=None):
    lines = []
    for line in (tree / "rtl" / "ilo_hbmc.f").read_text().split():
        if line.startswith("+incdir+"):
            continue
        lines.append(str(copy) if line == mutated else str(tree / line))
    return "\n".join(lines) + "\n"


def harness(folder, spec, tree):
    """A wrapper of the module with the delayed ports, from the port list yosys elaborates."""
    params = " ".join(f"-G {k}={v}" for k, v in spec["params"].items())
    subprocess.run(["yosys", "-q", "-p", f"read_slang -f gold.f -I {tree}/rtl/prim --top "
                    f"{spec['top']} {params} -DSYNTHESIS; hierarchy -top {spec['top']}; "
                    "write_json -noscopeinfo ports.json"], cwd=folder, check=True,
                   capture_output=True)
    ports = json.loads((folder / "ports.json").read_text())["modules"][spec["top"]]["ports"]
    decl, conn, body = [], [], []
    for name, port in ports.items():
        width = len(port["bits"])
        direction = "input" if port["direction"] == "input" else "output"
        decl.append(f"    {direction} logic [{width - 1}:0] {name}")
        if name in spec["delay"]:
            body.append(f"  logic [{width - 1}:0] {name}_now;\n"
                        f"  always_ff @(posedge clk_i) {name} <= {name}_now;")
            conn.append(f"      .{name}({name}_now)")
        else:
            conn.append(f"      .{name}({name})")
    overrides = ", ".join(f".{k}({v})" for k, v in spec["params"].items())
    (folder / "harness.sv").write_text(
        f"module ilo_proof_harness (\n{(','+chr(10)).join(decl)}\n);\n" + "\n".join(body) +
        f"\n  {spec['top']} #({overrides}) u (\n{(','+chr(10)).join(conn)}\n  );\nendmodule\n")


def prove(row, work, jobs, log=None, proof=None, tree=ROOT):
    """Run eqy on the module of a proof, gold against the row's mutant. True when equivalent."""
    spec = PROOFS[proof or row["id"]]
    folder = work / (row["id"] if not proof else f"{proof}-control-{row['id']}")
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    # Gate is the unchanged file with the row's one line replaced
    source = (tree / row["file"]).read_text().split("\n")
    hits = [i for i, line in enumerate(source) if line.strip() == row["old"].strip()]
    if len(hits) != 1:
        raise LookupError(f"{row['id']}: old text found {len(hits)} times in {row['file']}")
    indent = source[hits[0]][:len(source[hits[0]]) - len(source[hits[0]].lstrip())]
    source[hits[0]] = indent + row["new"].strip()
    gate = folder / Path(row["file"]).name
    gate.write_text("\n".join(source))
    (folder / "gold.f").write_text(file_list(tree))
    (folder / "gate.f").write_text(file_list(tree, row["file"], gate))

    harness(folder, spec, tree)
    design = {}
    for side in ("gold", "gate"):
        design[side] = (f"read_slang -f {side}.f harness.sv -I {tree}/rtl/prim "
                        "--top ilo_proof_harness --relax-enum-conversions -DSYNTHESIS\n"
                        "prep -flatten -top ilo_proof_harness\nmemory_map\n")
    nets = spec["nomatch"] + [f"{port}_now" for port in spec["delay"]]
    nomatch = "".join(f"gold-nomatch {net}\ngate-nomatch {net}\n" for net in nets)
    engine = spec.get("engine", "smtbmc bitwuzla")
    strategies = f"[strategy sat]\nuse sat\ndepth 5\n\n[strategy sby]\nuse sby\ndepth 3\nengine {engine}\n"
    (folder / "proof.eqy").write_text(
        f"[gold]\n{design['gold']}\n[gate]\n{design['gate']}\n"
        f"[match ilo_proof_harness]\n{nomatch}\n" +
        (f"[collect ilo_proof_harness]\ngroup *\n\n" if spec.get("group", True) else "") +
        strategies)
    with open(log or folder / "eqy.log", "a") as out:
        code = subprocess.run(["eqy", "-j", str(jobs), "-f", "proof.eqy"], cwd=folder,
                              stdout=out, stderr=subprocess.STDOUT).returncode
    return code == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", type=int, default=2, help="eqy partitions run at once")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants" / "eqy"))
    parser.add_argument("--control", action="store_true",
                        help="also check that each proof finds its control row not equivalent")
    parser.add_argument("ids", nargs="*", help="prove only these rows")
    args = parser.parse_args()
    rows = {r["id"]: r for r in read_table()[0]}
    work = Path(args.work).resolve()
    failed = 0
    for name in args.ids or sorted(PROOFS):
        ok = prove(rows[name], work, args.j)
        print(f"{name} {'equivalent' if ok else 'NOT PROVED'} ({PROOFS[name]['top']})", flush=True)
        failed += not ok
        # A killed row inside the same harness must fail, or the set-up proves nothing
        if args.control:
            control = PROOFS[name]["control"]
            same = prove(rows[control], work, args.j, proof=name)
            print(f"{name} control {control} {'EQUIVALENT' if same else 'not equivalent'}",
                  flush=True)
            failed += same
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
