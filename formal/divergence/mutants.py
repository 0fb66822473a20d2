#!/usr/bin/env python3
"""Run the deliberate test bugs of the divergence proof, each on its own copy of the tree."""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
COPY_ITEMS = ["Makefile", "rtl", "dv", "tools", "syn", "formal"]

# Id, property meant to fail, file, whole line before, line after
MUTANTS = [
    ("FD1", "ReconvergenceMask", "rtl/div/ksc_divergence.sv",
     "result.active = remain;",
     "result.active = ram_rd_data.mask;"),
    ("FD2", "DepthBounded", "rtl/div/ksc_div_warps.sv",
     "depth_d[warp_init_i.slot] = '0;",
     "depth_d[warp_init_i.slot] = StackPtrW'(Depth + 1);"),
    ("FD3", "StageDepthFollows", "rtl/div/ksc_divergence.sv",
     "stage_d.active = rest;",
     "stage_d.active = rest; stage_d.depth = top + 1'b1;"),
    ("FD4", "PushStaged", "rtl/div/ksc_divergence.sv",
     "if (top == StackPtrW'(Depth)) begin",
     "if (top > StackPtrW'(Depth)) begin"),
    ("FD5", "PopBelowTop", "rtl/div/ksc_divergence.sv",
     "stage_d.ptr = walking_q[pick.slot] ? walk_ptr_q[pick.slot] : EntryIdxW'(top - 1'b1);",
     "stage_d.ptr = walking_q[pick.slot] ? walk_ptr_q[pick.slot] : EntryIdxW'(top);"),
    ("FD6", "WalkBelowTop", "rtl/div/ksc_divergence.sv",
     "walk_ptr_q[stage_q.slot] <= stage_q.ptr - 1'b1;",
     "walk_ptr_q[stage_q.slot] <= stage_q.ptr;"),
    ("FD7", "WalkNotStaged", "rtl/div/ksc_divergence.sv",
     "walking_q[pick.slot] <= 1'b0;",
     "walking_q[pick.slot] <= walking_q[pick.slot];"),
    ("FD8", "StackMatchesShadow", "rtl/div/ksc_divergence.sv",
     "ram_wr_data = {ENTRY_RECONV, ^act, cmd.imm[PcW-1:2], act};",
     "ram_wr_data = {ENTRY_RECONV, ^launch[pick.slot], cmd.imm[PcW-1:2], launch[pick.slot]};"),
]

# Name the proof's plain assertions by the check they hold
FORMAL_NAMES = [
    ("landed_reconv", "ReconvergenceMask"),
    ("depth_bounded", "DepthBounded"),
    ("stage_follows", "StageDepthFollows"),
    ("push_staged", "PushStaged"),
    ("pop_below_top", "PopBelowTop"),
    ("walk_below_top", "WalkBelowTop"),
    ("walk_not_staged", "WalkNotStaged"),
    ("entries_match", "StackMatchesShadow"),
]


def prepare(work, mutant):
    """Copy the tree and apply one mutant; return an error text or None."""
    _, _, name, old, new = mutant
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in COPY_ITEMS:
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("build", "*.pyc"))
        else:
            shutil.copy2(source, work / item)
    path = work / name
    lines = path.read_text().splitlines(keepends=True)
    hits = [index for index, text in enumerate(lines) if text.strip() == old]
    if len(hits) != 1:
        return f"{len(hits)} lines match"
    index = hits[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new + "\n"
    path.write_text("".join(lines))
    return None


def formal_failures(work, task):
    """Return the result, the failing properties and the step of one proof task."""
    log = work / "build" / "formal" / "divergence" / f"{task}.log"
    status = work / "build" / "formal" / "divergence" / task / f"divergence_{task}" / "status"
    result = status.read_text().split()[0] if status.is_file() else "ERROR"
    props = (work / "formal" / "divergence" / "ksc_divergence_props.sv").read_text().splitlines()
    failed = set()
    step = ""
    text = log.read_text() if log.is_file() else ""
    for line in re.findall(r"Assert failed in .*?ksc_divergence_props\.sv:(\d+)", text):
        source = props[int(line) - 1]
        failed.update(name for token, name in FORMAL_NAMES if token in source)
    found = re.search(r"failed assertion .* step (\d+)", text)
    if found:
        step = found.group(1)
    return result, failed, step


def sim_failures(output):
    """Return the properties that failed in the simulator run, first one first."""
    names = []
    for name in re.findall(r"Scope: \S*u_reconv_props\.(\w+)", output):
        if name not in names:
            names.append(name)
    return names


def run_one(build, mutant, timeout):
    """Apply one mutant, then run the proof, the bounded run and the simulator run."""
    ident, target = mutant[0], mutant[1]
    work = build / ident
    error = prepare(work, mutant)
    if error:
        print(f"mutants: {ident} not applied ({error})", flush=True)
        return ident, target, "not applied", "", "", False
    print(f"mutants: {ident} applied to {mutant[2]}, running", flush=True)
    start = time.monotonic()
    subprocess.run([sys.executable, "formal/run.py", "--build", "build/formal", "--timeout",
                    str(timeout), "--jobs", "1", "divergence:prove", "divergence:bmc"],
                   cwd=work, capture_output=True, text=True, check=False)
    prove, prove_failed, _ = formal_failures(work, "prove")
    bmc, bmc_failed, step = formal_failures(work, "bmc")
    sim = subprocess.run(["make", "formal-sim-div", "BUILD=build"], cwd=work,
                         capture_output=True, text=True, check=False)
    sim_names = sim_failures(sim.stdout + sim.stderr)
    if sim.returncode == 0:
        sim_text = "passed"
    elif sim_names:
        sim_text = "failed: " + ", ".join(sim_names)
    else:
        sim_text = "failed: testbench checks only"
    killed = (bmc == "FAIL" and target in bmc_failed) or \
             (prove != "PASS" and target in prove_failed)
    prove_text = f"{prove} ({', '.join(sorted(prove_failed))})" if prove_failed else prove
    bmc_text = f"{bmc} at step {step} ({', '.join(sorted(bmc_failed))})" if bmc_failed else bmc
    print(f"mutants: {ident} done in {time.monotonic() - start:.0f} s: prove {prove_text}; "
          f"bmc {bmc_text}; simulator {sim_text}", flush=True)
    return ident, target, prove_text, bmc_text, sim_text, killed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal/mutants", help="folder for the copies")
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at once")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof task")
    parser.add_argument("ids", nargs="*", help="mutant ids, all when none are given")
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    chosen = [mutant for mutant in MUTANTS if not args.ids or mutant[0] in args.ids]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(lambda mutant: run_one(build, mutant, args.timeout), chosen))

    print()
    for ident, target, prove, bmc, sim, killed in rows:
        verdict = "killed" if killed else "NOT KILLED"
        print(f"{ident}  {target:20}  {verdict:10}  prove {prove}; bmc {bmc}; simulator {sim}")
    survivors = [row[0] for row in rows if not row[5]]
    if survivors:
        print(f"\nmutants: not killed by the proof: {' '.join(survivors)}")
        return 1
    print(f"\nmutants: all {len(rows)} killed by the proof")
    return 0


if __name__ == "__main__":
    sys.exit(main())
