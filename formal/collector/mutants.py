#!/usr/bin/env python3
"""Run the deliberate test bugs of the collector proofs, each on its own copy of the tree."""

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

# Id, property meant to fail, proof folder, proof task, bounded task, file, whole line before,
# line after
MUTANTS = [
    ("FC1", "ReadInRegion", "collector_flow", "region", "region_bmc", "rtl/cu/ksc_collector.sv",
     "assign read_hold = killed_q | unit_flush_q | behind | fresh_bad;",
     "assign read_hold = killed_q | unit_flush_q | behind;"),
    ("FC2", "NoneLostWhenIdle", "collector_flow", "handoff", "handoff_bmc",
     "rtl/cu/ksc_cu_handoff.sv",
     "part_busy_o[ctrl_q.meta.part] = 1'b1;",
     "part_busy_o[ctrl_q.meta.part] = 1'b0;"),
    ("FC3", "IssueOrderInWarp", "collector", "order", "order_bmc", "rtl/cu/ksc_collector.sv",
     "assign read_hold = killed_q | unit_flush_q | behind | fresh_bad;",
     "assign read_hold = killed_q | unit_flush_q | fresh_bad;"),
    ("FC4", "RankInherited", "collector", "rank", "rank_bmc", "rtl/cu/ksc_cu_order.sv",
     "if ((same_warp[u][v] || same_mem[u][v]) && !info_i[v].meta.reclaimed) begin",
     "if ((same_warp[u][v] || same_mem[u][v]) && info_i[v].meta.reclaimed) begin"),
    ("FC5", "KilledWhenFlushed", "collector_flow", "handoff", "handoff_bmc",
     "rtl/cu/ksc_cu_handoff.sv",
     "if (flush_i[ctrl_q.meta.part]) begin",
     "if (1'b0) begin"),
    ("FC6", "TrappedLeavesEmpty", "collector_flow", "handoff", "handoff_bmc",
     "rtl/cu/ksc_cu_handoff.sv",
     "mem_in_o.mask = (mem_meta.trap == TRAP_NONE) ? exec_i[mem_unit] : '0;",
     "mem_in_o.mask = exec_i[mem_unit];"),
    ("FC7", "LeaveOnlyInside", "collector_flow", "handoff", "handoff_bmc",
     "rtl/cu/ksc_cu_handoff.sv",
     "ctrl_in_o = ctrl_q;",
     "ctrl_in_o = ctrl_q; ctrl_in_o.meta.part = ctrl_q.meta.part + 1'b1;"),
    ("FC8", "DestInRegion", "collector_flow", "region", "region_bmc", "rtl/cu/ksc_cu_issue.sv",
     "fresh_fault_o[u] = fresh_o[u] && (region_bad_q || pred_rd_err_i);",
     "fresh_fault_o[u] = fresh_o[u] && pred_rd_err_i;"),
    ("FC9", "RegionFaultFollowsIssue", "collector_flow", "region", "region_bmc",
     "rtl/cu/ksc_cu_issue.sv",
     "valid: alloc_o && region_bad,",
     "valid: alloc_o && region_bad && (src_outside != '0),"),
]

# Name the proofs' plain assertions by the signal they check
FORMAL_NAMES = [
    ("leave_ok", "LeaveOnlyInside"),
    ("lost_ok", "NoneLostWhenIdle"),
    ("killed_ok", "KilledWhenFlushed"),
    ("trapped_ok", "TrappedLeavesEmpty"),
    ("read_owner_ok", "ReadInRegion"),
    ("held_ok", "HeldMatchesInside"),
    ("flush_copy_ok", "FlushCopiesAgree"),
    ("ctrl_slot_ok", "ControlFreesUnit"),
    ("halves_ok", "StagingHalvesPaired"),
    ("stage_killed_ok", "StagingHalfKilled"),
    ("stage_masked_ok", "StagingHalfMasked"),
    ("owner_ok", "OwnerMatchesUnit"),
    ("part_range_ok", "PartitionInRange"),
    ("age_ok", "AgeOrderTotal"),
    ("dest_ok", "DestInRegion"),
    ("half_one_ok", "DestInRegion"),
    ("read_ok", "ReadInRegion"),
    ("fault_ok", "RegionFaultFollowsIssue"),
    ("unit_rows_ok", "HeldRowsInRegion"),
    ("ctrl_dest_ok", "HeldRowsInRegion"),
    ("stage_dest_ok", "HeldRowsInRegion"),
    ("last_used_q", "RegionHeldInUse"),
]
ORDER_NAMES = [
    ("order_ok", "IssueOrderInWarp"),
    ("rank_ok", "RankInherited"),
    ("age_ok", "AgeIsIssueOrder"),
    ("owner_ok", "OwnerIsPartition"),
    ("key_ok", "KeysFollowRank"),
]
SOURCES = {
    "ksc_collector_flow_props.sv": ("collector_flow", FORMAL_NAMES),
    "ksc_collector_flow_formal.sv": ("collector_flow", FORMAL_NAMES),
    "ksc_collector_order_props.sv": ("collector", ORDER_NAMES),
}


def prepare(work, mutant):
    """Copy the tree and apply one mutant; return an error text or None."""
    name, old, new = mutant[5], mutant[6], mutant[7]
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


def formal_failures(work, folder, task):
    """Return the result, the failing properties and the step of one proof task."""
    log = work / "build" / "formal" / folder / f"{task}.log"
    status = work / "build" / "formal" / folder / task / f"{folder}_{task}" / "status"
    result = status.read_text().split()[0] if status.is_file() else "ERROR"
    text = log.read_text() if log.is_file() else ""
    failed = set()
    for source, line in re.findall(r"Assert failed in .*?: (\S+\.sv):(\d+)", text):
        if source not in SOURCES:
            continue
        source_folder, names = SOURCES[source]
        code = (work / "formal" / source_folder / source).read_text().splitlines()[int(line) - 1]
        failed.update(name for token, name in names if re.search(rf"\b{token}\b", code))
    found = re.search(r"failed assertion .* step (\d+)", text)
    return result, failed, found.group(1) if found else ""


def sim_failures(output):
    """Return the bound properties that failed in the simulator run, first one first."""
    names = []
    for name in re.findall(r"Scope: \S*u_(?:flow|order|ownership)_props\.(\w+)", output):
        if name not in names:
            names.append(name)
    return names


def run_one(build, mutant, timeout):
    """Apply one mutant, then run the proof, the bounded run and the simulator run."""
    ident, target, folder, prove_task, bmc_task = mutant[:5]
    work = build / ident
    error = prepare(work, mutant)
    if error:
        print(f"mutants: {ident} not applied ({error})", flush=True)
        return ident, target, "not applied", "", "", False
    print(f"mutants: {ident} applied to {mutant[5]}, running", flush=True)
    start = time.monotonic()
    subprocess.run([sys.executable, "formal/run.py", "--build", "build/formal", "--timeout",
                    str(timeout), "--jobs", "1", f"{folder}:{prove_task}", f"{folder}:{bmc_task}"],
                   cwd=work, capture_output=True, text=True, check=False)
    prove, prove_failed, _ = formal_failures(work, folder, prove_task)
    bmc, bmc_failed, step = formal_failures(work, folder, bmc_task)
    sim = subprocess.run(["make", "formal-sim-cu", "BUILD=build"], cwd=work,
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
    print(f"mutants: {ident} done in {time.monotonic() - start:.0f} s: {prove_task} {prove_text}; "
          f"{bmc_task} {bmc_text}; simulator {sim_text}", flush=True)
    return ident, target, prove_text, bmc_text, sim_text, killed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/formal/mutants_cu", help="folder for the copies")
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
        print(f"{ident}  {target:18}  {verdict:10}  proof {prove}; bounded {bmc}; simulator {sim}")
    survivors = [row[0] for row in rows if not row[5]]
    if survivors:
        print(f"\nmutants: not killed by the proof: {' '.join(survivors)}")
        return 1
    print(f"\nmutants: all {len(rows)} killed by the proof")
    return 0


if __name__ == "__main__":
    sys.exit(main())
