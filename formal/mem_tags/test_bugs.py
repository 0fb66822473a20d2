#!/usr/bin/env python3
"""Run each memory tag property against a deliberate test bug in a copy of the tree.

Each bug is applied to a copy of rtl/ and formal/mem_tags/ under the build folder, never to the
tree itself. The copy runs the proof task as a bounded check from reset with eight tags and every
property asserted, and the bug counts as caught only when the check fails on an assertion line
that names the property's signal.
"""

import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys
import time

TAGS = "rtl/mem/ksc_mem_table.sv"
COAL = "rtl/mem/ksc_mem_coalescer.sv"
LDBUF = "rtl/mem/ksc_mem_ldbuf.sv"
PROPS = "formal/mem_tags/ksc_mem_tags_props.sv"
CREDIT = "formal/mem_tags/ksc_mem_credit_props.sv"
QUEUE = "rtl/mem/ksc_mem_queue.sv"
PIPE = "rtl/mem/ksc_mem_pipe.sv"

# id, property, task, file, old text, new text, signal named on the failing assertion line, and
# further changes to the copy. A further change only removes a supporting invariant that would fail
# a step earlier than the property it supports.
BUGS = [
    ("B01", "PresentedTagShadowed", "counts", COAL,
     "tag: tag_pick,", "tag: tag_pick + MemTagW'(Tags),", "32'(req_tag_i) < Tags"),
    ("B02", "ShadowStateLegal", "counts", PROPS,
     "shadow_q[take_tag_i] <= SH_PRESENTED;", "shadow_q[take_tag_i] <= shadow_e'(5);",
     "shadow_legal"),
    ("B03", "TableFollowsShadow", "counts", TAGS,
     "state_d[release_tag_i[s]] = TAG_FREE;", "state_d[release_tag_i[s]] = TAG_BUFFERED;",
     "table_match"),
    ("B04", "ResponseStageFollowsShadow", "counts", TAGS,
     "(state_q[mem_rsp_i.tag] == TAG_OUTSTANDING) && !r_frees_tag;",
     "(state_q[mem_rsp_i.tag] == TAG_OUTSTANDING);", "r_match"),
    ("B05", "ReturnedOnlyAnswered", "counts", PROPS,
     "answer_q <= answer;", "answer_q <= answer && !rsp_tag_i[0];", "returned_match"),
    ("B06", "AnswerLeavesReturned", "counts", PROPS,
     "shadow_q[rsp_tag_i] <= SH_RETURNED;", "shadow_q[rsp_tag_i] <= SH_OUTSTANDING;",
     "answer_returned"),
    ("B07", "TallyCountsTags", "counts", PROPS,
     "released = release_valid_i[s] && (owner_q[release_tag_i[s]] == part_t'(p));",
     "released = release_valid_i[s] && (take_part_i == part_t'(p));", "tally_match"),
    ("B18", "PrefixCountsTags", "counts", PROPS,
     "TagCountW'(take_here && (32'(take_tag_i) <= k)) -",
     "TagCountW'(take_here && (32'(take_tag_i) < k)) -", "prefix_match"),
    ("B08", "HeldFollowsTakesAndFrees", "counts", TAGS,
     "taken = take_valid_i && (take_part_i == PartW'(p));",
     "taken = take_valid_i && !take_load_i && (take_part_i == PartW'(p));", "ghost_match"),
    ("B09", "HeldCountsTags", "counts", TAGS,
     "freed = r_valid_q && r_owned && !r_buffer && (r_info.part == PartW'(p));",
     "freed = r_valid_q && r_owned && (r_info.part == PartW'(p));", "held_match"),
    ("B10", "QuotaNeverExceeded", "counts", COAL,
     "tag_room[p] = (claimed < {1'b0, quota_q[p]});",
     "tag_room[p] = (claimed <= {1'b0, quota_q[p]});", "quota_kept",
     [(PROPS, "      assert (&claim_kept);\n", "")]),
    ("B11", "ClaimWithinQuota", "counts", COAL,
     "claimed += (TagCountW + 1)'(bq_valid_q[i] && (bq_q[i].ctx == PartW'(p)));",
     "claimed += (TagCountW + 1)'(bq_valid_q[i] && (bq_q[i].ctx == PartW'(p)) && (i == 1));",
     "claim_kept"),
    ("B12", "QuotaCopyLoaded", "counts", COAL,
     "quota_q[p] <= part_cfg_i[p].tag_quota;", "quota_q[p] <= part_cfg_i[0].tag_quota;",
     "copy_kept"),
    ("B13", "RequestTagPresented", "credit", TAGS,
     "state_d[take_tag_i]  = TAG_PRESENTED;", "state_d[take_tag_i]  = TAG_OUTSTANDING;",
     "req_held"),
    ("B14", "ResponseTagOutstanding", "credit", TAGS,
     "(state_q[mem_rsp_i.tag] == TAG_OUTSTANDING) && !r_frees_tag;",
     "(state_q[mem_rsp_i.tag] != TAG_FREE) && !r_frees_tag;", "rsp_held"),
    ("B15", "PickedTagBuffered", "credit", LDBUF,
     "waiting = buffered_q[t] && !pick_hot_q[t];", "waiting = buffered_q[t];",
     "pick_held"),
    ("B16", "PlaceFreeFollowsPlaces", "credit", LDBUF,
     "tag_place_q[t] <= send_budget ? two_free[tag_bank_i[t]] : one_free[tag_bank_i[t]];",
     "tag_place_q[t] <= one_free[tag_bank_i[t]];",
     "free_follows"),
    ("B17", "PickedTagOneHot", "credit", LDBUF,
     "(first_any ? first_hot : other_hot);", "(first_any ? first_hot : first_hot);", "hot_follows"),
    ("B26", "ReclaimPlaceNeverLost", "credit", LDBUF,
     "reclaim_place_d[k] = (reclaim_place_q[k] || ld_wr_reclaim_free_i[k]) &&",
     "reclaim_place_d[k] = (reclaim_place_q[k] || ld_wr_reclaim_free_i[k]) || 1'b0 &&",
     "reclaim_place_kept"),
    # Two sub-cores
    ("B19", "BufferedToOwnSubCore", "counts2", TAGS,
     "buf_wr_valid_o[s]   = r_buffer && (r_sub == SubCoreW'(s));",
     "buf_wr_valid_o[s]   = r_buffer && (r_sub != SubCoreW'(s));", "buffered_to_own"),
    ("B20", "ReleasedByOwnSubCore", "counts2", PIPE,
     ".buf_wr_valid_i (buf_wr_valid[s]),", ".buf_wr_valid_i (|buf_wr_valid),", "released_by_own",
     [(PROPS, "      assert (&buffered_follows);\n", "")]),
    ("B21", "DoneToOwnSubCore", "counts2", TAGS,
     "rsp_done_valid_o[s] = r_live && (!r_info.load || r_err_q) && (r_sub == SubCoreW'(s));",
     "rsp_done_valid_o[s] = r_live && (!r_info.load || r_err_q);", "done_to_own"),
    ("B22", "SubCoreKeptWhileHeld", "counts2", TAGS,
     "tag_sub_d[take_tag_i] = take_subcore_i;", "tag_sub_d[take_tag_i] = take_subcore_i;\n"
     "      end\n      if (accept_valid_i) begin\n        tag_sub_d[accept_tag_i] = ~sub_q[accept_tag_i];",
     "sub_kept"),
    ("B23", "CreditsNeverLost", "credit2", QUEUE,
     "leave = pick_valid && (pick_sub == SubCoreW'(s)) && (pick == PartW'(p));",
     "leave = pick_valid && (pick == PartW'(p));", "places[s][p]"),
    ("B24", "PickedTagBuffered", "credit2", LDBUF,
     "buffered_q[t] <= 1'b0;", "buffered_q[t] <= 1'b1;", "pick_held",
     [(CREDIT, "      assert (&buffered_follows);\n", "")]),
    ("B25", "ReleasedOnlyBuffered", "counts2", LDBUF,
     "buffered_q[t] <= 1'b0;", "buffered_q[t] <= 1'b1;", "shadow_q[release_tag_i[s]] == SH_BUFFERED",
     [(PROPS, "      assert (&buffered_follows);\n", "")]),
]


def prepare(root, work, bug, depth):
    """Copy the sources, apply the bug and turn the task into a bounded run with eight tags."""
    ident, _, task, path, old, new = bug[:6]
    changes = [(path, old, new)] + (list(bug[7]) if len(bug) > 7 else [])
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(root / "rtl", work / "rtl")
    shutil.copytree(root / "formal" / "mem_tags", work / "formal" / "mem_tags")
    for change_path, change_old, change_new in changes:
        target = work / change_path
        text = target.read_text()
        if text.count(change_old) != 1:
            raise RuntimeError(f"{ident}: the text to change occurs {text.count(change_old)} times in "
                               f"{change_path}")
        target.write_text(text.replace(change_old, change_new))
    sby = work / "formal" / "mem_tags" / "mem_tags.sby"
    lines = []
    for line in sby.read_text().splitlines():
        if line.startswith(f"{task}: mode "):
            line = f"{task}: mode bmc"
        elif line.startswith(f"{task}: depth "):
            line = f"{task}: depth {depth}"
        elif line.startswith(f"{task}: read_slang"):
            if "-G Tags=" not in line:
                line = line.replace(" --top ", " -G Tags=8 --top ")
        lines.append(line)
    sby.write_text("\n".join(lines) + "\n")


def run_bug(root, build, bug, depth, timeout):
    ident, prop, task = bug[:3]
    signal = bug[6]
    work = build / ident
    prepare(root, work, bug, depth)
    print(f"test_bugs: {ident} {prop} started", flush=True)
    start = time.monotonic()
    folder = work / "formal" / "mem_tags"
    log_path = build / f"{ident}.log"
    with open(log_path, "w") as log:
        try:
            subprocess.run(["sby", "-f", "mem_tags.sby", task], cwd=folder, stdout=log,
                           stderr=subprocess.STDOUT, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return ident, prop, "TIMEOUT", "", time.monotonic() - start
    elapsed = time.monotonic() - start
    text = log_path.read_text()
    failed = re.findall(r"Assert failed in \S+ (\S+?\.sv):(\d+)\.", text)
    named = []
    for name, line in failed:
        source = (folder / name).read_text().splitlines()[int(line) - 1]
        named.append(source.strip())
    if not failed:
        outcome = "NOT CAUGHT" if "DONE (PASS" in text else "ERROR"
    elif any(signal in source for source in named):
        outcome = "CAUGHT"
    else:
        outcome = "OTHER ASSERTION"
    steps = re.findall(r"Checking assertions in step (\d+)", text)
    where = f"step {steps[-1]}" if steps and failed else ""
    return ident, prop, outcome, where + (" " + "; ".join(named) if named else ""), elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="output folder")
    parser.add_argument("--depth", type=int, default=20, help="cycles from reset")
    parser.add_argument("--timeout", type=int, default=900, help="seconds per bug")
    parser.add_argument("--jobs", type=int, default=2, help="bugs run at once")
    parser.add_argument("bugs", nargs="*", help="bug identifiers, all when none are given")
    args = parser.parse_args()

    root = pathlib.Path(__file__).resolve().parents[2]
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    chosen = [bug for bug in BUGS if not args.bugs or bug[0] in args.bugs]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda bug: run_bug(root, build, bug, args.depth, args.timeout),
                                chosen))

    missed = 0
    print(f"{'bug':<5} {'property':<28} {'outcome':<16} {'time':>6}  failing assertion")
    for ident, prop, outcome, detail, elapsed in results:
        print(f"{ident:<5} {prop:<28} {outcome:<16} {elapsed:5.0f}s  {detail}")
        missed += outcome != "CAUGHT"
    if missed:
        print(f"test_bugs: {missed} of {len(results)} bugs not caught by their property")
        sys.exit(1)
    print(f"test_bugs: all {len(results)} bugs caught")


if __name__ == "__main__":
    main()
