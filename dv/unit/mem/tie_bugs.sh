#!/bin/bash
# Deliberate test bugs of the queue tie rule

set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
sim=${SIM_RUN:?set SIM_RUN to the simulator command, as dv/unit/mem/mem.mk does}

label="tie bugs"
. "$root/dv/unit/mem/bug_steps.sh"

echo "tie bugs: planting T1 to T3 in $build"
plant t1_one_turn ksc_mem_queue.sv "(own_tie_q[queue_reclaimed[s][p]][p] == SubCoreW'(t))" \
  "(tie_q[queue_reclaimed[s][p]] == SubCoreW'(t))"
python3 - "$build/t1_one_turn/ksc_mem_queue.sv" <<'PY'
import sys
path = sys.argv[1]
old = "      if (pick_valid && pick_tie) begin\n        tie_q[pick_reclaimed] <= ~pick_sub;"
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"{path}: the text to replace is not there exactly once")
open(path, "w").write(text.replace(old, "      if (pick_valid && (pick_tie || pick_own_tie)) begin\n        tie_q[pick_reclaimed] <= ~pick_sub;"))
PY
plant t2_offer_turn_only ksc_mem_queue.sv "if ((key[t][o] > key[s][p]) || ((key[t][o] == key[s][p]) &&" \
  "if ((1'b0) || ((1'b1) &&"
plant t3_ctx_age_only ksc_mem_coalescer.sv \
  "((ctx_key[q] > ctx_key[p]) || ((ctx_key[q] == ctx_key[p]) && ctx_older[q][p]))" "ctx_older[q][p]"

echo "tie bugs: running the testbench on each copy"
run t1_one_turn ksc_mem_queue.sv &
run t2_offer_turn_only ksc_mem_queue.sv &
run t3_ctx_age_only ksc_mem_coalescer.sv &
wait

check t1_one_turn "OwnTieAlternates"
check t1_one_turn "more than 2:1 apart\|was never served"
check t1_one_turn "won two ties of partition 2 in a row"
check t1_one_turn "the model expected"
check t2_offer_turn_only "took the queue turn of partition 2"
check t3_ctx_age_only "stage A passed over the context of partition 2"
exit $status
