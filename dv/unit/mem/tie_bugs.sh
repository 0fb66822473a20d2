#!/bin/bash
# Deliberate test bugs of the queue tie rule

set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
sim=${SIM_RUN:?set SIM_RUN to the simulator command, as dv/unit/mem/mem.mk does}

# Copy one file of rtl/mem into the bug's folder and replace one text in the copy
plant() {
  mkdir -p "$build/$1"
  cp "$root/rtl/mem/$2" "$build/$1/$2"
  python3 - "$build/$1/$2" "$3" "$4" <<'PY'
import sys
path, old, new = sys.argv[1:4]
text = open(path).read()
if text.count(old) != 1:
    sys.exit(f"{path}: the text to replace is not there exactly once")
open(path, "w").write(text.replace(old, new))
PY
}

# Run the two-sub-core testbench on the copy and keep its log
run() {
  local files=""
  for f in rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_age_matrix.sv rtl/common/ksc_ram_1r1w.sv \
           rtl/macros/fakeregfile_128x64.sv $(cat "$root/rtl/mem/mem.f") dv/unit/mem/tb_ksc_mem_pipe.sv; do
    if [ "$f" = "rtl/mem/$2" ]; then files="$files $build/$1/$2"; else files="$files $root/$f"; fi
  done
  (cd "$build/$1" && $sim -I "$root/rtl/include" $files --top tb_ksc_mem_pipe -G SubCores=2 --seed 1 \
     > run.log 2>&1)
  echo $? > "$build/$1/rc"
}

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

# A bug is caught when the run fails with the message of its check
status=0
check() {
  if [ "$(cat "$build/$1/rc")" != 0 ] && grep -q "$2" "$build/$1/run.log"; then
    echo "tie bugs: $1 caught ($2)"
  else
    echo "tie bugs: $1 NOT caught by \"$2\", see $build/$1/run.log"
    status=1
  fi
}
check t1_one_turn "OwnTieAlternates"
check t1_one_turn "more than 2:1 apart"
check t1_one_turn "won two ties of partition 2 in a row"
check t1_one_turn "the model expected"
check t2_offer_turn_only "took the queue turn of partition 2"
check t3_ctx_age_only "stage A passed over the context of partition 2"
exit $status
