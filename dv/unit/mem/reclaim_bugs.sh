#!/bin/bash
# Deliberate test bugs of the reclaim rules and the fault cause after a flush

set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
sim=${SIM_RUN:?set SIM_RUN to the simulator command, as dv/unit/mem/mem.mk does}

label="reclaim bugs"
. "$root/dv/unit/mem/bug_steps.sh"

echo "reclaim bugs: planting R1 to R4 in $build"
plant r1_no_lookahead ksc_mem_queue.sv "        reclaim_blocked |= budget_next[s][p];" \
  "        reclaim_blocked |= 1'b0 && budget_next[s][p];"
plant r2_kill_before_operands ksc_mem_tracker.sv \
  "killed_q[i] <= trk_valid_q[i] && trk_in_q[i] && part_flush_i[trk_part_q[i]];" \
  "killed_q[i] <= trk_valid_q[i] && part_flush_i[trk_part_q[i]];"
plant r3_lend_reclaimed ksc_mem_ldbuf.sv "(tag_class[t] == ClassW'(c)) && !tag_reclaimed_i[t];" \
  "(tag_class[t] == ClassW'(c));"
plant r4_reclaim_ordinary_place ksc_mem_ldbuf.sv "        if (tag_reclaimed_i[t]) begin" \
  "        if (1'b0) begin"

echo "reclaim bugs: running the testbench on each copy"
run r1_no_lookahead ksc_mem_queue.sv 2 &
run r2_kill_before_operands ksc_mem_tracker.sv 1 &
wait
run r3_lend_reclaimed ksc_mem_ldbuf.sv 1 &
run r4_reclaim_ordinary_place ksc_mem_ldbuf.sv 1 &
wait

check r1_no_lookahead "holds the adders while the in-budget queue"
check r1_no_lookahead "ReclaimedTakeHoldFree"
check r2_kill_before_operands "with a collector fault, not handed over yet"
check r3_lend_reclaimed "lends a reclaimed class"
check r4_reclaim_ordinary_place "with its reclaim place taken"
exit $status
