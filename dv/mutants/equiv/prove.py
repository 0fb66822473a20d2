#!/usr/bin/env python3
"""Prove one mutant equivalent to the design with eqy, on copies of the tree."""

import argparse
import csv
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

from run import prepare  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ident", help="mutant id, e.g. M16")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    root = os.getcwd()
    with open(args.table, encoding="utf-8") as handle:
        rows = [row for row in csv.DictReader(handle) if row["id"] == args.ident]
    if len(rows) != 1:
        print(f"no single row {args.ident} in {args.table}")
        return 1
    config = os.path.join(HERE, args.ident, f"{args.ident}.eqy")
    if not os.path.exists(config):
        print(f"no proof script {config}")
        return 1

    # Copy the design as gold and the mutated design as gate
    work = os.path.abspath(os.path.join(args.build, args.ident))
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    print(f"preparing gold and gate copies in {work}")
    problem = prepare(root, os.path.join(work, "gate"), rows[0])
    if problem:
        print(f"{args.ident}: {problem}")
        return 1
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "gold", "rtl"))

    # Run the proof from the work folder
    print(f"running eqy on {config}")
    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", "proof", config], cwd=work,
                            capture_output=True, text=True)
    log = result.stdout + result.stderr
    with open(os.path.join(work, "eqy.log"), "w", encoding="utf-8") as handle:
        handle.write(log)
    summary = [line for line in log.splitlines()
               if "prove" in line.lower() or "DONE" in line or "rror" in line]
    print("\n".join(summary[-12:]))
    if result.returncode == 0 and "DONE (PASS" in log:
        print(f"{args.ident}: proved equivalent")
        return 0
    print(f"{args.ident}: not proved (eqy returned {result.returncode}), see {work}/eqy.log")
    return 1


if __name__ == "__main__":
    sys.exit(main())
