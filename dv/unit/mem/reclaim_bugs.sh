#!/bin/bash
# Deliberate test bugs of the reclaim rules and the fault cause after a flush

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

# Run the testbench on the copy at the given sub-core count and keep its log
run() {
  local files=""
  for f in rtl/pkg/ksc_isa_pkg.sv rtl/pkg/ksc_pkg.sv rtl/common/ksc_age_matrix.sv rtl/common/ksc_ram_1r1w.sv \
           rtl/macros/fakeregfile_128x64.sv $(cat "$root/rtl/mem/mem.f") dv/unit/mem/tb_ksc_mem_pipe.sv; do
    if [ "$f" = "rtl/mem/$2" ]; then files="$files $build/$1/$2"; else files="$files $root/$f"; fi
  done
  (cd "$build/$1" && $sim -I "$root/rtl/include" $files --top tb_ksc_mem_pipe -G SubCores=$3 --seed 1 \
     > run.log 2>&1)
  echo $? > "$build/$1/rc"
}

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

# A bug is caught when the run fails with the message of its check
status=0
check() {
  if [ "$(cat "$build/$1/rc")" != 0 ] && grep -q "$2" "$build/$1/run.log"; then
    echo "reclaim bugs: $1 caught ($2)"
  else
    echo "reclaim bugs: $1 NOT caught by \"$2\", see $build/$1/run.log"
    status=1
  fi
}
check r1_no_lookahead "holds the adders while the in-budget queue"
check r1_no_lookahead "ReclaimedTakeHoldFree"
check r2_kill_before_operands "with a collector fault, not handed over yet"
check r3_lend_reclaimed "lends a reclaimed class"
check r4_reclaim_ordinary_place "with its reclaim place taken"
exit $status
