#!/usr/bin/env python3
"""Prove one mutant equivalent to the design with a SymbiYosys miter, on copies of the tree."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from run import prepare  # noqa: E402


def rename_module(path, name):
    """Rename the mutated module so that both designs can be read into one miter."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    text, count = re.subn(rf"^module\s+{name}\b", f"module {name}_mutant", text, count=1,
                          flags=re.M)
    if count != 1:
        return f"no module {name} in {path}"
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(text)
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ident", help="mutant id, e.g. M16")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for the proof")
    args = parser.parse_args()

    root = os.getcwd()
    with open(args.table, encoding="utf-8") as handle:
        rows = [row for row in csv.DictReader(handle) if row["id"] == args.ident]
    if len(rows) != 1:
        print(f"no single row {args.ident} in {args.table}")
        return 1
    row = rows[0]
    folder = os.path.join(HERE, args.ident)
    config = os.path.join(folder, f"{args.ident}.sby")
    if not os.path.exists(config):
        print(f"no proof script {config}")
        return 1

    # Copy the design as gold and the mutated design as gate
    work = os.path.abspath(os.path.join(args.build, args.ident))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    print(f"{args.ident}: preparing gold and gate copies in {work}", flush=True)
    problem = prepare(root, os.path.join(work, "gate"), row)
    if not problem:
        module = os.path.splitext(os.path.basename(row["file"]))[0]
        problem = rename_module(os.path.join(work, "gate", row["file"]), module)
    if problem:
        print(f"{args.ident}: {problem}")
        return 1
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "gold", "rtl"))
    for name in os.listdir(folder):
        shutil.copy2(os.path.join(folder, name), work)

    # Run the miter proof in the work folder
    print(f"{args.ident}: running the miter proof {os.path.basename(config)}", flush=True)
    start = time.monotonic()
    log_path = os.path.join(work, "sby.log")
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(["sby", "-f", os.path.basename(config)], cwd=work, stdout=log,
                                    stderr=subprocess.STDOUT, timeout=args.timeout, check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
    elapsed = time.monotonic() - start
    status_path = os.path.join(work, args.ident, "status")
    status = ""
    if os.path.exists(status_path):
        with open(status_path, encoding="utf-8") as handle:
            words = handle.read().split()
        status = words[0] if words else ""
    if code == 0 and status == "PASS":
        print(f"{args.ident}: proved equivalent in {elapsed:.0f} s")
        return 0
    outcome = "timed out" if code is None else f"ended {status or 'without a status'} (exit {code})"
    print(f"{args.ident}: not proved, the proof {outcome} after {elapsed:.0f} s, see {log_path}")
    # Show the end of the log, because a CI run keeps nothing but what is printed
    with open(log_path, encoding="utf-8", errors="replace") as log:
        for line in log.readlines()[-15:]:
            print(f"{args.ident}:   {line.rstrip()}")
    # A counterexample or a time-out is an answer; a proof that stopped without one may be run again
    return 1 if code is None or status in ("FAIL", "TIMEOUT") else 2


if __name__ == "__main__":
    sys.exit(main())
