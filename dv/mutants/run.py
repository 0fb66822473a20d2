#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its catching test."""

import argparse
import csv
import os
import re
import selectors
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from jobslots import JobSlots

HERE = os.path.dirname(os.path.abspath(__file__))
# A row with this test is decided by its equivalence proof in equiv/ instead of a testbench
EQUIV_TEST = "equiv"

# A kill is a failure reported by the running testbench, never a build error or a time-out
KILL_MARKERS = re.compile(r"^ERROR: |^FATAL: |TEST FAILED|WATCHDOG", re.M)
BUILD_ERROR = re.compile(r": error: |%Error", re.M)
COPY_ITEMS = ["Makefile", "rtl", "dv", "tools", "syn", "formal"]
# Characters of a test's output kept in its log
LOG_LIMIT = 20 * 1024 * 1024
# Memory taken by one run at its peak, with margin: a unit test build, or a miter proof (1.1 GB)
JOB_MEMORY_GB = 2.5


def prepare(root, work, row):
    """Copy the tree and apply one mutant. Returns an error text or None."""
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    for item in COPY_ITEMS:
        source = os.path.join(root, item)
        target = os.path.join(work, item)
        if os.path.isdir(source):
            shutil.copytree(source, target, ignore=shutil.ignore_patterns("build", "*.pyc"))
        else:
            shutil.copy2(source, target)
    path = os.path.join(work, row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    # Find the drawn line by its text, nearest to where it was drawn
    recorded = int(row["line"]) - 1
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda number: abs(number - recorded))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return None


def prove_one(build, row, table):
    """Run the equivalence proof of one row. Only a finished proof counts."""
    for attempt in (1, 2):
        proof = subprocess.run([sys.executable, os.path.join(HERE, "equiv", "prove.py"), row["id"],
                                "--table", table, "--build", os.path.join(build, "equiv")],
                               capture_output=True, text=True, check=False)
        print(proof.stdout.rstrip(), flush=True)
        if proof.returncode == 0:
            return row["id"], "equivalent", "proved by its miter" + (" in its second run" if attempt == 2 else "")
        # Run a proof again once when it stopped without a verdict, for example when its solver was killed
        if proof.returncode != 2:
            break
        print(f"{row['id']}: the proof stopped without a verdict, running it once more", flush=True)
    return row["id"], "error", "equivalence not proved"


def run_capped(command, log_path, timeout):
    """Run a test in its own process group, writing at most LOG_LIMIT bytes of its output to the log.

    Returns the exit code, whether the testbench reported a failure, whether the output shows a build
    error, and whether the wall-clock limit was reached. Once the testbench has reported a failure and
    the log is full, the test is stopped, because the rest of its output is not kept anyway."""
    killed = False
    build_error = False
    timed_out = False
    written = 0
    carry = ""
    deadline = time.monotonic() + timeout
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               start_new_session=True)
    selector = selectors.DefaultSelector()
    selector.register(process.stdout, selectors.EVENT_READ)
    with open(log_path, "w", encoding="utf-8") as handle:
        while True:
            left = deadline - time.monotonic()
            if left <= 0:
                timed_out = True
                break
            if not selector.select(timeout=min(left, 5.0)):
                continue
            chunk = os.read(process.stdout.fileno(), 1 << 16)
            if not chunk:
                break
            text = chunk.decode("utf-8", errors="replace")
            # Scan whole lines, carrying a partial last line over to the next chunk
            lines = (carry + text).split("\n")
            carry = lines.pop()[-4096:]
            for line in lines:
                killed = killed or bool(KILL_MARKERS.search(line))
                build_error = build_error or bool(BUILD_ERROR.search(line))
            if written < LOG_LIMIT:
                handle.write(text[:LOG_LIMIT - written])
                written += len(text)
                if written >= LOG_LIMIT:
                    handle.write(f"\n[log cut after {LOG_LIMIT} characters]\n")
            elif killed:
                break
        killed = killed or bool(KILL_MARKERS.search(carry))
    selector.close()
    if process.poll() is None:
        os.killpg(process.pid, signal.SIGKILL)
    returncode = process.wait()
    process.stdout.close()
    return returncode, killed, build_error, timed_out


def run_one(root, build, row, timeout, table):
    if row["test"] == EQUIV_TEST:
        return prove_one(build, row, table)
    work = os.path.join(build, row["id"])
    problem = prepare(root, work, row)
    if problem:
        return row["id"], "error", problem
    # Keep only the head of the test's output, because a mutant that trips an assertion in every cycle
    # prints gigabytes. The test's make shares the job slots of a parallel make that started this
    # runner, but never holds back its output, which would then pile up in a temporary file.
    log_path = os.path.join(work, "mutant.log")
    returncode, killed, build_error, timed_out = run_capped(
        ["make", "--no-print-directory", "--output-sync=none", "-C", work, row["test"]], log_path, timeout)
    if timed_out and not killed:
        return row["id"], "survived", f"wall-clock time-out after {timeout} s (not a kill)"
    if returncode != 0 and killed:
        return row["id"], "killed", ""
    if returncode != 0 and build_error:
        return row["id"], "error", "does not build"
    if returncode != 0:
        return row["id"], "error", "test failed without a testbench report"
    return row["id"], "survived", "test passed"


def memory_jobs():
    """Runs that fit in the memory available now, at JOB_MEMORY_GB each."""
    try:
        with open("/proc/meminfo", encoding="utf-8") as handle:
            fields = dict(line.split(":", 1) for line in handle)
        available_gb = int(fields["MemAvailable"].split()[0]) / (1024 * 1024)
    except (OSError, KeyError, ValueError):
        return 1
    return int(available_gb // JOB_MEMORY_GB)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--units", nargs="*", default=[], help="units whose rows run")
    parser.add_argument("--ids", nargs="*", default=[], help="run only these rows of those units")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--waived", nargs="*", default=[], help="ids waived in README.rst, two at most")
    parser.add_argument("--known", nargs="*", default=[], help="survivors listed as known issues")
    args = parser.parse_args()

    root = os.getcwd()
    with open(args.table, encoding="utf-8") as handle:
        rows = [row for row in csv.DictReader(handle) if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no mutant rows selected")
        return 1
    # Start the equivalence proofs first, because they take the longest
    rows.sort(key=lambda row: row["test"] != EQUIV_TEST)
    jobs = max(1, min(args.jobs, memory_jobs()))
    print(f"running {len(rows)} mutants of units {' '.join(args.units)}, {jobs} at a time")
    os.makedirs(args.build, exist_ok=True)
    slots = JobSlots(jobs)

    def run_in_slot(row):
        token = slots.take()
        try:
            return run_one(root, os.path.abspath(args.build), row, args.timeout, args.table)
        finally:
            slots.give(token)

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(run_in_slot, rows))
    waived = set(args.waived)
    known = set(args.known)
    if len(waived) > 2:
        print("more than two mutants waived")
        return 1
    failed = 0
    results.sort(key=lambda result: result[0])
    for ident, outcome, note in results:
        if outcome in ("killed", "equivalent"):
            tag = ""
        elif ident in waived:
            tag = " (waived)"
        elif ident in known:
            tag = " (known issue)"
        else:
            tag = ""
            failed += 1
        print(f"{ident} {outcome}{tag} {note}".rstrip())
    killed = sum(1 for _, outcome, _ in results if outcome == "killed")
    proved = sum(1 for _, outcome, _ in results if outcome == "equivalent")
    print(f"mutants: {killed} of {len(results)} killed, {proved} proved equivalent, {failed} not "
          f"killed and neither waived nor listed as known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
