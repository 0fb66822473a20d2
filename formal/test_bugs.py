#!/usr/bin/env python3
"""Run the deliberate test bugs of one proof table, each on its own copy of the tree."""

import argparse
import concurrent.futures
import importlib.util
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
COPY_ITEMS = ["Makefile", "rtl", "dv", "tools", "syn", "formal"]


def load_table(path):
    """Read a table of test bugs (MUTANTS, SOURCES, SIM_TARGET, SIM_SCOPE) from a Python file."""
    spec = importlib.util.spec_from_file_location("bug_table", path)
    table = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(table)
    return table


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


def formal_failures(table, work, folder, task):
    """Return the result of one proof task and the first failing step of each property."""
    log = work / "build" / "formal" / folder / f"{task}.log"
    status = work / "build" / "formal" / folder / task / f"{folder}_{task}" / "status"
    result = status.read_text().split()[0] if status.is_file() else "ERROR"
    text = log.read_text() if log.is_file() else ""
    failed = {}

    # Name each failing assertion of the log, with the first step the summary gives for it
    summary = re.findall(r"failed assertion .*? at (\S+\.sv):(\d+)\S* step (\d+)", text)
    found = re.findall(r"Assert failed in .*?: (\S+\.sv):(\d+)", text)
    found += [(source, line) for source, line, _ in summary]
    steps = {}
    for source, line, step in summary:
        steps.setdefault((source, line), int(step))
    for source, line in found:
        if source not in table.SOURCES:
            continue
        source_folder, names = table.SOURCES[source]
        code = (work / "formal" / source_folder / source).read_text().splitlines()[int(line) - 1]
        step = steps.get((source, line))
        for token, name in names:
            if re.search(rf"\b{token}\b", code):
                known = failed.get(name)
                if known is None or (step is not None and step < known):
                    failed[name] = step
    return result, failed


def failures_text(result, failed, target, bounded):
    """Describe a task's result, naming the failing properties, the step first for bounded runs."""
    if not failed:
        return result
    names = ", ".join(sorted(failed))
    if bounded and failed.get(target) is not None:
        return f"{result}, {target} at step {failed[target]} ({names})"
    return f"{result} ({names})"


def sim_failures(table, output):
    """Return the bound properties that failed in the simulator run, first one first."""
    names = []
    for name in re.findall(rf"Scope: \S*{table.SIM_SCOPE}\.(\w+)", output):
        if name not in names:
            names.append(name)
    return names


def run_one(table, build, mutant, timeout):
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
    prove, prove_failed = formal_failures(table, work, folder, prove_task)
    bmc, bmc_failed = formal_failures(table, work, folder, bmc_task)
    sim = subprocess.run(["make", table.SIM_TARGET, "BUILD=build"], cwd=work,
                         capture_output=True, text=True, check=False)
    sim_names = sim_failures(table, sim.stdout + sim.stderr)
    if sim.returncode == 0:
        sim_text = "passed"
    elif sim_names:
        sim_text = "failed: " + ", ".join(sim_names)
    else:
        sim_text = "failed: testbench checks only"

    # Count a bug as caught only when its own property fails, in the bounded run from reset or in
    # the proof. The bounded tasks keep going past the first failure, so a supporting invariant that
    # fails in the same step does not hide the property.
    killed = (bmc == "FAIL" and target in bmc_failed) or \
             (prove != "PASS" and target in prove_failed)
    prove_text = failures_text(prove, prove_failed, target, False)
    bmc_text = failures_text(bmc, bmc_failed, target, True)
    print(f"mutants: {ident} done in {time.monotonic() - start:.0f} s: {prove_task} {prove_text}; "
          f"{bmc_task} {bmc_text}; simulator {sim_text}", flush=True)
    return ident, target, prove_text, bmc_text, sim_text, killed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True, help="Python file with the table of test bugs")
    parser.add_argument("--build", required=True, help="folder for the copies")
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at once")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof task")
    parser.add_argument("ids", nargs="*", help="mutant ids, all when none are given")
    args = parser.parse_args()

    table = load_table(args.table)
    build = pathlib.Path(args.build).resolve()
    chosen = [mutant for mutant in table.MUTANTS if not args.ids or mutant[0] in args.ids]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(lambda mutant: run_one(table, build, mutant, args.timeout), chosen))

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
