#!/usr/bin/env python3
"""Run SymbiYosys proofs and print a summary table."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dv"))
from jobslots import JobSlots


def task_options(sby_file, task):
    """Return mode, depth and engine of one task of a .sby file."""
    section = None
    options = {}
    engine = ""
    for raw in sby_file.read_text().splitlines():
        line = raw.strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1]
            continue
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^([\w ]+):\s*(.*)$", line)
        if match:
            if task not in match.group(1).split():
                continue
            line = match.group(2)
        if section == "options":
            key, _, value = line.partition(" ")
            options[key] = value.strip()
        elif section == "engines" and not engine:
            engine = line
    return options.get("mode", "?"), options.get("depth", "20"), engine


def depth_label(mode, depth, engine):
    """Describe what the depth means for this mode and engine."""
    if mode == "prove" and engine.startswith("abc pdr"):
        return "unbounded (pdr)"
    if mode == "prove":
        return f"k={depth}"
    return f"{depth} cycles"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="output folder")
    parser.add_argument("--timeout", type=int, default=600, help="seconds per proof")
    parser.add_argument("--jobs", type=int, default=1, help="proofs run at once")
    parser.add_argument("proofs", nargs="+", help="proof folders as FOLDER:TASK")
    args = parser.parse_args()

    root = pathlib.Path(__file__).resolve().parent
    build = pathlib.Path(args.build).resolve()

    slots = JobSlots(args.jobs)

    def run_one(spec):
        token = slots.take()
        try:
            return prove_one(spec)
        finally:
            slots.give(token)

    def prove_one(spec):
        name, _, task = spec.partition(":")
        folder = root / name
        sby_file = folder / f"{name}.sby"
        mode, depth, engine = task_options(sby_file, task)
        # A folder per task, because tasks of one file share a status database inside the prefix
        prefix = build / name / task / name
        workdir = pathlib.Path(f"{prefix}_{task}")
        prefix.parent.mkdir(parents=True, exist_ok=True)
        print(f"formal: {name} {task} ({mode}, {engine}) started", flush=True)
        start = time.monotonic()
        log_path = build / name / f"{task}.log"
        # Start each proof in a session of its own, so that a time-out stops its solvers too
        with open(log_path, "w") as log:
            proc = subprocess.Popen(
                ["sby", "-f", "--prefix", str(prefix), sby_file.name, task],
                cwd=folder, stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
            try:
                code = proc.wait(timeout=args.timeout)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                code = None
        elapsed = time.monotonic() - start
        status_file = workdir / "status"
        if code is None:
            result = "TIMEOUT"
        elif status_file.is_file() and status_file.read_text().split():
            result = status_file.read_text().split()[0]
        else:
            result = "ERROR"
        # Only a proof that says PASS and exits 0 counts
        if result == "PASS" and code != 0:
            result = "ERROR"
        print(f"formal: {name} {task} {result} in {elapsed:.0f} s (log {log_path})", flush=True)
        return (f"{name}:{task}", mode, depth_label(mode, depth, engine), result,
                f"{elapsed:.1f} s")

    # Run the proofs in the order given, a few at a time
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, spec) for spec in args.proofs]
        rows = [future.result() for future in futures]

    header = ("proof", "mode", "depth", "result", "time")
    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    print()
    for row in [header, tuple("-" * w for w in widths)] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)))
    failed = [row[0] for row in rows if row[3] != "PASS"]
    if failed:
        print(f"\nformal: not proved: {' '.join(failed)}")
        return 1
    print(f"\nformal: all {len(rows)} proofs passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
